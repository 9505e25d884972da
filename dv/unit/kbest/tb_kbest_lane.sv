`include "hl_defs.vh"
`include "tb_lane_ports.svh"

module tb_kbest_lane
  import hl_model_pkg::*;
#(
    parameter int K_MAX   = 16,
    parameter int MAX_STREAMS = 4,
    parameter int SEED    = 1,
    parameter int VECTORS = 2000
) (
    `TB_LANE_PORTS,
    output int   checked,
    output int   latency
);

  localparam int Latency = `HL_T_LIST - `HL_T_VEC;
  localparam int KselMax = K_MAX / 4 - 1;
  localparam int Styles = 7;
  localparam longint YMax = (longint'(1) << (`HL_YN_W - 1)) - 1;
  localparam longint RdiagMax = (longint'(1) << `HL_RDIAG_W) - 1;
  localparam longint MetMax = (longint'(1) << `HL_MET_W) - 1;
  localparam longint BMax = (longint'(1) << (`HL_B_W - 1)) - 1;

  // DUT
  logic                         rst_n = 1'b0;
  logic                         vec_valid = 1'b0;
  logic [        `HL_CTX_W-1:0] vec_ctx = '0;
  logic [         `HL_YR_W-1:0] vec_yr = '0;
  logic [       `HL_RGRP_W-1:0] vec_rgrp = '0;
  wire                          list_valid;
  wire  [        `HL_CTX_W-1:0] list_ctx;
  wire  [            K_MAX-1:0] list_live;
  wire  [  K_MAX*`HL_MET_W-1:0] list_metric;
  wire  [ K_MAX*`HL_PATH_W-1:0] list_path;
  wire  [      `HL_SIGMA_W-1:0] list_sigma;
  wire  [       `HL_NINV_W-1:0] list_ninv;
  wire  [       `HL_PERM_W-1:0] list_perm;
  wire  [      `HL_GZERO_W-1:0] list_gzero;

  hl_kbest #(
      .K_MAX      (K_MAX),
      .MAX_STREAMS(MAX_STREAMS)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .vec_valid_i  (vec_valid),
      .vec_ctx_i    (vec_ctx),
      .vec_yr_i     (vec_yr),
      .vec_rgrp_i   (vec_rgrp),
      .list_valid_o (list_valid),
      .list_ctx_o   (list_ctx),
      .list_live_o  (list_live),
      .list_metric_o(list_metric),
      .list_path_o  (list_path),
      .list_sigma_o (list_sigma),
      .list_ninv_o  (list_ninv),
      .list_perm_o  (list_perm),
      .list_gzero_o (list_gzero)
  );

  // RANDOM SOURCE
  localparam int unsigned RngSalt = 7;
`include "tb_rng.svh"

  function automatic longint wide_rnd();
    return longint'({rnd(), rnd()}) & 64'h7FFF_FFFF_FFFF_FFFF;
  endfunction

  // Signed value of up to 2^(w-1) - 1 in magnitude, spread over magnitudes.
  function automatic longint spread(int w);
    longint mag;
    int bits;
    bits = 1 + below(w - 1);
    mag = wide_rnd() & ((longint'(1) << bits) - 1);
    if (mag > (longint'(1) << (w - 1)) - 1) mag = (longint'(1) << (w - 1)) - 1;
    return below(2) ? -mag : mag;
  endfunction

  function automatic longint clip(longint v, longint limit);
    if (v > limit) return limit;
    if (v < -limit) return -limit;
    return v;
  endfunction

  // STIMULUS
  typedef struct {
    logic [`HL_CTX_W-1:0]  ctx;
    logic [`HL_YR_W-1:0]   yr;
    logic [`HL_RGRP_W-1:0] rgrp;
    bit                    tree;
  } vector_t;

  typedef struct {
    int                        index;
    longint                    sent;
    logic [`HL_CTX_W-1:0]      ctx;
    logic [K_MAX-1:0]          live;
    logic [K_MAX*`HL_MET_W-1:0] metric;
    logic [K_MAX*`HL_PATH_W-1:0] path;
    logic [`HL_SIGMA_W-1:0]    sigma;
    logic [`HL_NINV_W-1:0]     ninv;
    logic [`HL_PERM_W-1:0]     perm;
    logic [`HL_GZERO_W-1:0]    gzero;
  } expect_t;

  // Styles: 0 random fields, 1 high orders, 2 BPSK and QPSK, 3 zero
  // channel and vector, 4 a lattice point seen through R with noise of a few
  // units, 5 the same at the largest rdiag and roff, 6 extreme fields that
  // saturate residuals and limit metrics.
  function automatic vector_t make_vector(int style);
    vector_t v;
    int nss, perm[4], ksel, det, code[4], pam[4];
    bit [11:0] mods;
    longint value, rdiag[4], roff_re[4][4], roff_im[4][4], y_re[4], y_im[4], s_re[4], s_im[4];
    logic [`HL_RGRP_W+31:0] wide;
    int n;

    wide = '0;
    for (int k = 0; k < `HL_RGRP_W; k += 32) wide[k+:32] = rnd();
    v.rgrp = wide[`HL_RGRP_W-1:0];
    v.ctx = {rnd(), rnd()};

    nss = 1 + below(MAX_STREAMS);
    ksel = below(KselMax + 1);
    det = below(10) == 0 ? below(2) : 2;
    for (int s = 0; s < 4; s++) mods[3*s+:3] = 3'(below(7));
    if (style == 1) for (int s = 0; s < 4; s++) mods[3*s+:3] = 3'(below(2) ? 6 : 2 + below(4));
    if (style == 2) for (int s = 0; s < 4; s++) mods[3*s+:3] = 3'(below(2));

    v.ctx[`HL_CTX_NSS_LSB+:2] = 2'(nss - 1);
    v.ctx[`HL_CTX_ERR_BIT] = below(16) == 0;
    v.ctx[`HL_CTX_MW_LSB+`HL_MW_DET_LSB+:2] = 2'(det);
    v.ctx[`HL_CTX_MW_LSB+`HL_MW_KSEL_LSB+:2] = 2'(ksel);
    v.ctx[`HL_CTX_MW_LSB+`HL_MW_MOD_LSB+:12] = mods;
    v.tree = det == 2;

    // Sorted streams below nss take the columns below nss in random order.
    for (int i = 0; i < 4; i++) perm[i] = i;
    for (int i = nss - 1; i > 0; i--) begin
      int j, t;
      j = below(i + 1);
      t = perm[i];
      perm[i] = perm[j];
      perm[j] = t;
    end
    for (int i = 0; i < 4; i++) v.rgrp[`HL_RGRP_PERM_LSB+2*i+:2] = 2'(perm[i]);
    for (int i = 0; i < 4; i++) begin
      code[i] = int'(mods[3*perm[i]+:3]);
      pam[i] = pam_size(code[i]);
    end

    // CHANNEL
    for (int i = 0; i < 4; i++) begin
      case (style)
        3: rdiag[i] = 0;
        5, 6: rdiag[i] = below(2) ? RdiagMax : RdiagMax - below(1 << 16);
        4: rdiag[i] = (wide_rnd() & 22'h3F_FFFF) >> below(12);
        default: rdiag[i] = (wide_rnd() & RdiagMax) >> below(10);
      endcase
      for (int j = 0; j < 4; j++) begin
        case (style)
          3: value = 0;
          5, 6: value = below(2) ? YMax : -YMax;
          4: value = spread(`HL_ROFF_W - 1) >>> below(6);
          default: value = spread(`HL_ROFF_W);
        endcase
        roff_re[i][j] = value;
        case (style)
          3: value = 0;
          5, 6: value = below(2) ? YMax : -YMax;
          4: value = spread(`HL_ROFF_W - 1) >>> below(6);
          default: value = spread(`HL_ROFF_W);
        endcase
        roff_im[i][j] = value;
      end
    end

    // RECEIVED VECTOR
    // A point s of every stream, y = R A s in Q16.8 plus noise, where rdiag
    // and roff are Q15.8 and Q16.8 and A is Q1.16.
    for (int i = 0; i < 4; i++) begin
      s_re[i] = 2 * below(pam[i]) - pam[i] + 1;
      s_im[i] = (code[i] == 0) ? 0 : 2 * below(pam[i]) - pam[i] + 1;
    end
    for (int i = 0; i < 4; i++) begin
      longint acc_re, acc_im;
      acc_re = rdiag[i] * const_a(code[i]) * s_re[i];
      acc_im = rdiag[i] * const_a(code[i]) * s_im[i];
      for (int j = i + 1; j < nss; j++) begin
        acc_re += const_a(code[j]) * (roff_re[i][j] * s_re[j] - roff_im[i][j] * s_im[j]);
        acc_im += const_a(code[j]) * (roff_re[i][j] * s_im[j] + roff_im[i][j] * s_re[j]);
      end
      case (style)
        3: begin
          y_re[i] = 0;
          y_im[i] = 0;
        end
        4, 5: begin
          y_re[i] = clip((acc_re >>> 16) + spread(11 + below(4)), YMax);
          y_im[i] = clip((acc_im >>> 16) + spread(11 + below(4)), YMax);
        end
        6: begin
          y_re[i] = below(2) ? YMax : -YMax;
          y_im[i] = below(3) == 0 ? 0 : (below(2) ? YMax : -YMax);
        end
        default: begin
          y_re[i] = clip(spread(`HL_YN_W), YMax);
          y_im[i] = clip(spread(`HL_YN_W), YMax);
        end
      endcase
    end

    for (int i = 0; i < 4; i++) v.rgrp[`HL_RGRP_RDIAG_LSB+`HL_RDIAG_W*i+:`HL_RDIAG_W] = `HL_RDIAG_W'(rdiag[i]);
    n = 0;
    for (int i = 0; i < 4; i++)
      for (int j = i + 1; j < 4; j++) begin
        v.rgrp[`HL_RGRP_ROFF_LSB+2*`HL_ROFF_W*n+:`HL_ROFF_W] = `HL_ROFF_W'(roff_re[i][j]);
        v.rgrp[`HL_RGRP_ROFF_LSB+2*`HL_ROFF_W*n+`HL_ROFF_W+:`HL_ROFF_W] = `HL_ROFF_W'(roff_im[i][j]);
        n++;
      end
    for (int i = 0; i < 4; i++) begin
      v.yr[2*`HL_YN_W*i+:`HL_YN_W] = `HL_YN_W'(y_re[i]);
      v.yr[2*`HL_YN_W*i+`HL_YN_W+:`HL_YN_W] = `HL_YN_W'(y_im[i]);
    end
    return v;
  endfunction

  // EXPECTED LIST
  bit covered_code[7];
  int limited_lists = 0;
  int near_lists = 0;  // best metric below 64 noise variances

  function automatic expect_t reference(vector_t v, int index);
    expect_t x;
    hl_record rec = new();
    int nss, k, code;
    bit presel;
    bit [11:0] mods;
    longint yr_re[4], yr_im[4];
    longint metric[$];
    int path_i[$][4], path_q[$][4];

    nss = int'(v.ctx[`HL_CTX_NSS_LSB+:2]) + 1;
    k = 4 * (int'(v.ctx[`HL_CTX_MW_LSB+`HL_MW_KSEL_LSB+:2]) + 1);
    presel = v.ctx[`HL_CTX_MW_LSB+`HL_MW_PRESEL_BIT];
    mods = v.ctx[`HL_CTX_MW_LSB+`HL_MW_MOD_LSB+:12];
    rec.unpack('0, v.rgrp);
    for (int i = 0; i < 4; i++) begin
      yr_re[i] = longint'($signed(v.yr[2*`HL_YN_W*i+:`HL_YN_W]));
      yr_im[i] = longint'($signed(v.yr[2*`HL_YN_W*i+`HL_YN_W+:`HL_YN_W]));
    end
    tree_list(rec, yr_re, yr_im, nss, mods, k, presel, metric, path_i, path_q);

    x.index = index;
    x.ctx = v.ctx;
    x.live = '0;
    x.metric = '0;
    x.path = '0;
    for (int e = 0; e < metric.size() && e < K_MAX; e++) begin
      x.live[e] = 1'b1;
      x.metric[e*`HL_MET_W+:`HL_MET_W] = `HL_MET_W'(metric[e]);
      for (int i = 0; i < 4; i++) begin
        x.path[e*`HL_PATH_W+`HL_SYM_W*i+:`HL_LVL_W] = `HL_LVL_W'(path_i[e][i]);
        x.path[e*`HL_PATH_W+`HL_SYM_W*i+`HL_LVL_W+:`HL_LVL_W] = `HL_LVL_W'(path_q[e][i]);
      end
    end
    if (metric.size() > 0 && metric[metric.size()-1] == MetMax) limited_lists++;
    if (metric.size() > 0 && metric[0] < (longint'(64) << 8)) near_lists++;

    x.gzero = '0;
    for (int i = 0; i < nss; i++) begin
      code = int'(mods[3*rec.perm[i]+:3]);
      x.gzero[i] = tree_half_spacing(rec.rdiag[i], code) == 0;
      covered_code[code] = 1'b1;
    end
    x.sigma = v.rgrp[`HL_RGRP_SIGMA_LSB+:`HL_SIGMA_W];
    x.ninv = v.rgrp[`HL_RGRP_NINV_LSB+:`HL_NINV_W];
    x.perm = v.rgrp[`HL_RGRP_PERM_LSB+:`HL_PERM_W];
    return x;
  endfunction

  // RESIDUALS AT THE LIMIT
  // Every residual of a level that reaches the limit of its format, seen
  // in the unit. An exact sum of the limit is as rare as it is harmless.
  int resid_limited = 0;

  for (genvar s = 1; s < MAX_STREAMS; s++) begin : g_resid_slot
    for (genvar p = 0; p < K_MAX / 2; p++) begin : g_resid_parent
      wire [`HL_B_W-1:0] b_re = u_dut.g_level[s].u_level.g_parent[p].b_re;
      wire [`HL_B_W-1:0] b_im = u_dut.g_level[s].u_level.g_parent[p].b_im;

      always @(posedge clk) begin
        if ((longint'($signed(b_re)) == BMax || longint'($signed(b_re)) == -BMax ||
             longint'($signed(b_im)) == BMax || longint'($signed(b_im)) == -BMax) && rst_n)
          resid_limited++;
      end
    end
  end

  // DRIVER
  longint cycle = 0;
  expect_t pending[$];
  int sent = 0;
  int tree_sent = 0;
  int lists = 0;
  int full_lists = 0;
  bit covered[4][4][2];  // nss, K, preselection of tree vectors
  bit covered_style[Styles];
  int error_sent = 0;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    vector_t v;
    expect_t x;
    int gap;
    int style;
    errors = 0;
    checked = 0;
    latency = -1;
    done = 1'b0;
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    repeat (2) @(negedge clk);
    for (int n = 0; n < VECTORS; n++) begin
      style = below(Styles + 3);
      if (style >= Styles) style = (style == Styles) ? 0 : 4;
      v = make_vector(style);
      vec_valid <= 1'b1;
      vec_ctx <= v.ctx;
      vec_yr <= v.yr;
      vec_rgrp <= v.rgrp;
      if (v.tree) begin
        x = reference(v, n);
        x.sent = cycle;
        pending.push_back(x);
        tree_sent++;
        covered_style[style] = 1'b1;
        covered[v.ctx[`HL_CTX_NSS_LSB+:2]][v.ctx[`HL_CTX_MW_LSB+`HL_MW_KSEL_LSB+:2]]
               [v.ctx[`HL_CTX_MW_LSB+`HL_MW_PRESEL_BIT]] = 1'b1;
      end
      if (v.ctx[`HL_CTX_ERR_BIT]) error_sent++;
      sent++;
      @(negedge clk);
      vec_valid <= 1'b0;
      vec_ctx <= {`HL_CTX_W{1'b1}};
      vec_yr <= {`HL_YR_W{1'b1}};
      vec_rgrp <= {`HL_RGRP_W{1'b1}};
      gap = below(3) == 0 ? below(12) : 0;
      repeat (1 + gap) @(negedge clk);
    end
    repeat (Latency + 10) @(negedge clk);
    if (pending.size() != 0) begin
      errors++;
      $display("ERROR K_MAX=%0d MAX_STREAMS=%0d %0d lists never came", K_MAX, MAX_STREAMS, pending.size());
    end

    // STIMULUS COVERAGE
    for (int nss = 0; nss < MAX_STREAMS; nss++)
      for (int ksel = 0; ksel <= KselMax; ksel++)
        for (int presel = 0; presel < 2; presel++)
          if (!covered[nss][ksel][presel]) begin
            errors++;
            $display("ERROR K_MAX=%0d MAX_STREAMS=%0d no tree vector with nss %0d, K %0d, preselection %0d", K_MAX, MAX_STREAMS, nss + 1,
                     4 * (ksel + 1), presel);
          end
    foreach (covered_code[c])
      if (!covered_code[c]) begin
        errors++;
        $display("ERROR K_MAX=%0d MAX_STREAMS=%0d no tree vector with modulation %0d", K_MAX, MAX_STREAMS, c);
      end
    foreach (covered_style[c])
      if (!covered_style[c]) begin
        errors++;
        $display("ERROR K_MAX=%0d MAX_STREAMS=%0d no tree vector of style %0d", K_MAX, MAX_STREAMS, c);
      end
    if (error_sent == 0 || sent == tree_sent || full_lists == 0 || limited_lists == 0 ||
        near_lists == 0 || (MAX_STREAMS > 1 && resid_limited == 0)) begin
      errors++;
      $display("ERROR K_MAX=%0d MAX_STREAMS=%0d error, non-tree, full-list, near, limited-metric or limited-residual vectors missing",
               K_MAX, MAX_STREAMS);
    end
    $display("FIGURE kbest K_MAX=%0d MAX_STREAMS=%0d lists near the point %0d, with a limited metric %0d, limited residuals %0d",
             K_MAX, MAX_STREAMS, near_lists, limited_lists, resid_limited);
    done = 1'b1;
  end

  // CHECK
  task automatic fail(string msg);
    errors++;
    if (errors <= 10) $display("ERROR K_MAX=%0d MAX_STREAMS=%0d cycle %0d %s", K_MAX, MAX_STREAMS, cycle, msg);
  endtask

  always @(posedge clk) begin
    if (rst_n && list_valid) begin
      expect_t x;
      if (pending.size() == 0) begin
        fail("list without a tree vector");
      end else begin
        x = pending.pop_front();
        latency = int'(cycle - x.sent);
        if (cycle - x.sent != Latency) fail($sformatf("vector %0d latency %0d", x.index, cycle - x.sent));
        if (list_ctx !== x.ctx) fail($sformatf("vector %0d context", x.index));
        if (list_sigma !== x.sigma || list_ninv !== x.ninv || list_perm !== x.perm)
          fail($sformatf("vector %0d sigma, ninv or perm", x.index));
        if (list_gzero !== x.gzero)
          fail($sformatf("vector %0d gzero %b expected %b", x.index, list_gzero, x.gzero));
        if (list_live !== x.live)
          fail($sformatf("vector %0d live %h expected %h", x.index, list_live, x.live));

        // LIST SHAPE
        if ((list_live & (list_live + 1'b1)) != '0)
          fail($sformatf("vector %0d live %h is no prefix", x.index, list_live));
        for (int e = 1; e < K_MAX; e++)
          if (list_live[e] && list_metric[e*`HL_MET_W+:`HL_MET_W] < list_metric[(e-1)*`HL_MET_W+:`HL_MET_W])
            fail($sformatf("vector %0d entry %0d metric below entry %0d", x.index, e, e - 1));

        for (int e = 0; e < K_MAX; e++) begin
          if (list_metric[e*`HL_MET_W+:`HL_MET_W] !== x.metric[e*`HL_MET_W+:`HL_MET_W])
            fail($sformatf("vector %0d (nss %0d, mode word %h) entry %0d metric %0d expected %0d",
                           x.index, x.ctx[`HL_CTX_NSS_LSB+:2] + 1, x.ctx[`HL_CTX_MW_LSB+:`HL_MW_W], e,
                           list_metric[e*`HL_MET_W+:`HL_MET_W], x.metric[e*`HL_MET_W+:`HL_MET_W]));
          if (list_path[e*`HL_PATH_W+:`HL_PATH_W] !== x.path[e*`HL_PATH_W+:`HL_PATH_W])
            fail($sformatf("vector %0d entry %0d path %h expected %h", x.index, e,
                           list_path[e*`HL_PATH_W+:`HL_PATH_W], x.path[e*`HL_PATH_W+:`HL_PATH_W]));
        end
        if (&x.live) full_lists++;
        checked++;
        lists++;
      end
    end
  end

endmodule
