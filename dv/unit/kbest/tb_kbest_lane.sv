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
  localparam int YtAt = `HL_T_YT_SIGN - `HL_T_VEC;
  localparam int KselMax = K_MAX / 4 - 1;

  // DUT
  logic                         rst_n = 1'b0;
  logic                         vec_valid = 1'b0;
  logic [        `HL_CTX_W-1:0] vec_ctx = '0;
  logic [         `HL_YR_W-1:0] vec_yr = '0;
  logic [       `HL_RGRP_W-1:0] vec_rgrp = '0;
  logic [                  7:0] yt_sign = '0;
  wire                          list_valid;
  wire  [        `HL_CTX_W-1:0] list_ctx;
  wire  [            K_MAX-1:0] list_live;
  wire  [  K_MAX*`HL_MET_W-1:0] list_metric;
  wire  [ K_MAX*`HL_PATH_W-1:0] list_path;
  wire  [      `HL_SIGMA_W-1:0] list_sigma;
  wire  [      `HL_ISIG2_W-1:0] list_isig2;
  wire  [       `HL_PERM_W-1:0] list_perm;
  wire  [                  3:0] list_gzero;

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
      .yt_sign_i    (yt_sign),
      .list_valid_o (list_valid),
      .list_ctx_o   (list_ctx),
      .list_live_o  (list_live),
      .list_metric_o(list_metric),
      .list_path_o  (list_path),
      .list_sigma_o (list_sigma),
      .list_isig2_o (list_isig2),
      .list_perm_o  (list_perm),
      .list_gzero_o (list_gzero)
  );

  // RANDOM SOURCE
  localparam int unsigned RngSalt = 7;
`include "tb_rng.svh"

  // Signed value of up to 2^(w-1) - 1 in magnitude, spread over magnitudes.
  function automatic longint spread(int w);
    longint mag;
    int bits;
    bits = 1 + below(w - 1);
    mag = longint'(rnd()) & ((longint'(1) << bits) - 1);
    if (mag > (longint'(1) << (w - 1)) - 1) mag = (longint'(1) << (w - 1)) - 1;
    return below(2) ? -mag : mag;
  endfunction

  // STIMULUS
  typedef struct {
    logic [`HL_CTX_W-1:0]  ctx;
    logic [`HL_YR_W-1:0]   yr;
    logic [`HL_RGRP_W-1:0] rgrp;
    logic [7:0]            yt_sign;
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
    logic [`HL_ISIG2_W-1:0]    isig2;
    logic [`HL_PERM_W-1:0]     perm;
    logic [3:0]                gzero;
  } expect_t;

  function automatic vector_t make_vector(int style);
    vector_t v;
    int nss, perm[4], ksel, det;
    bit [11:0] mods;
    longint value;
    logic [`HL_RGRP_W+31:0] wide;

    wide = '0;
    for (int k = 0; k < `HL_RGRP_W; k += 32) wide[k+:32] = rnd();
    v.rgrp = wide[`HL_RGRP_W-1:0];
    v.ctx = {rnd(), rnd()};

    nss = 1 + below(MAX_STREAMS);
    ksel = below(KselMax + 1);
    det = below(10) == 0 ? below(2) : 2;
    for (int s = 0; s < 4; s++) mods[3*s+:3] = 3'(below(7));
    if (style == 1) for (int s = 0; s < 4; s++) mods[3*s+:3] = 3'(below(2) ? 6 : 2);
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
      value = (longint'(rnd()) & 20'h7FFFF);
      if (style != 3) value = value >> below(8);
      v.rgrp[`HL_RGRP_RDIAG_LSB+20*i+:20] = 20'(value);
    end
    for (int n = 0; n < 12; n++) begin
      value = (style == 3) ? 0 : spread(`HL_ROFF_W);
      v.rgrp[`HL_RGRP_ROFF_LSB+`HL_ROFF_W*n+:`HL_ROFF_W] = `HL_ROFF_W'(value);
    end
    for (int n = 0; n < 8; n++) begin
      value = (style == 3) ? 0 : spread(20);
      v.yr[20*n+:20] = 20'(value);
    end
    v.yt_sign = 8'(rnd());
    return v;
  endfunction

  // EXPECTED LIST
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
      yr_re[i] = longint'($signed(v.yr[40*i+:20]));
      yr_im[i] = longint'($signed(v.yr[40*i+20+:20]));
    end
    tree_list(rec, yr_re, yr_im, nss, mods, k, presel, v.yt_sign, metric, path_i, path_q);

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

    x.gzero = '0;
    for (int i = 0; i < nss; i++) begin
      code = int'(mods[3*rec.perm[i]+:3]);
      x.gzero[i] = hl_model_pkg::rnd(mul(rec.rdiag[i], const_a(code)), 20) == 0;
    end
    x.sigma = v.rgrp[`HL_RGRP_SIGMA_LSB+:`HL_SIGMA_W];
    x.isig2 = v.rgrp[`HL_RGRP_ISIG2_LSB+:`HL_ISIG2_W];
    x.perm = v.rgrp[`HL_RGRP_PERM_LSB+:`HL_PERM_W];
    return x;
  endfunction

  // DRIVER
  // Signs are random in every cycle and carry the vector's values only in
  // the cycles where the unit has to take them.
  longint cycle = 0;
  expect_t pending[$];
  logic [7:0] yt_at[longint];
  int sent = 0;
  int tree_sent = 0;
  int lists = 0;
  int presel_lists = 0;
  int full_lists = 0;
  bit covered[4][4][2];  // nss, K, preselection of tree vectors
  int error_sent = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    yt_sign <= yt_at.exists(cycle) ? yt_at[cycle] : 8'(rnd());
  end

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
      style = below(8);
      if (style > 3) style = 0;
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
        if (v.ctx[`HL_CTX_MW_LSB+`HL_MW_PRESEL_BIT]) presel_lists++;
        covered[v.ctx[`HL_CTX_NSS_LSB+:2]][v.ctx[`HL_CTX_MW_LSB+`HL_MW_KSEL_LSB+:2]]
               [v.ctx[`HL_CTX_MW_LSB+`HL_MW_PRESEL_BIT]] = 1'b1;
      end
      if (v.ctx[`HL_CTX_ERR_BIT]) error_sent++;
      yt_at[cycle+YtAt] = v.yt_sign;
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
    if (error_sent == 0 || sent == tree_sent || full_lists == 0) begin
      errors++;
      $display("ERROR K_MAX=%0d MAX_STREAMS=%0d error, non-tree or full-list vectors missing", K_MAX, MAX_STREAMS);
    end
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
        if (list_sigma !== x.sigma || list_isig2 !== x.isig2 || list_perm !== x.perm)
          fail($sformatf("vector %0d sigma, isig2 or perm", x.index));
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
