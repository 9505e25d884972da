`include "hl_defs.vh"
`include "tb_lane_ports.svh"

module tb_llr_lane
  import hl_model_pkg::*;
#(
    parameter int KMax = 16,
    parameter int MaxStreams = 4,
    parameter int Seed = 1
) (
    `TB_LANE_PORTS,
    output int   checked_lin,
    output int   checked_tree,
    output int   dropped,
    output int   sat_events,
    output int   model_checked,
    output int   cm_checked,
    output int   lin_latency,
    output int   tree_latency
);

  localparam int MaxVectors = 10000;
  localparam int EstW = `HL_PERM_W + `HL_EST_GL_W + `HL_EST_U_W + `HL_CTX_W;
  localparam int ListW = `HL_CTX_W + KMax + KMax * `HL_MET_W + KMax * `HL_PATH_W
                       + `HL_SIGMA_W + `HL_NINV_W + `HL_PERM_W + 4;
  localparam int ExpW = `HL_LLR_DATA_W + 1;
  localparam int DueEst = `HL_T_EST;
  localparam int DueList = `HL_T_LIST;
  localparam int DueLin = `HL_T_WR_LIN;
  localparam int DueTree = `HL_T_WR_TREE;
  localparam int CmDelay = 6;  // list to corrected metrics in hl_llr_bias

  // DUT
  logic                          rst_n = 1'b0;
  logic                          est_valid = 1'b0;
  logic [         `HL_CTX_W-1:0] est_ctx = '0;
  logic [       `HL_EST_U_W-1:0] est_u = '0;
  logic [      `HL_EST_GL_W-1:0] est_gl = '0;
  logic [        `HL_PERM_W-1:0] est_perm = '0;
  logic                          list_valid = 1'b0;
  logic [         `HL_CTX_W-1:0] list_ctx = '0;
  logic [              KMax-1:0] list_live = '0;
  logic [   KMax*`HL_MET_W-1:0]  list_metric = '0;
  logic [  KMax*`HL_PATH_W-1:0]  list_path = '0;
  logic [       `HL_SIGMA_W-1:0] list_sigma = '0;
  logic [        `HL_NINV_W-1:0] list_ninv = '0;
  logic [        `HL_PERM_W-1:0] list_perm = '0;
  logic [                    3:0] list_gzero = '0;
  wire                           llr_valid;
  wire  [         `HL_CTX_W-1:0] llr_ctx;
  wire  [    `HL_LLR_DATA_W-1:0] llr_data;
  wire                           ev_sat_llr;

  hl_llr #(
      .K_MAX      (KMax),
      .MAX_STREAMS(MaxStreams)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .est_valid_i  (est_valid),
      .est_ctx_i    (est_ctx),
      .est_u_i      (est_u),
      .est_gl_i     (est_gl),
      .est_perm_i   (est_perm),
      .list_valid_i (list_valid),
      .list_ctx_i   (list_ctx),
      .list_live_i  (list_live),
      .list_metric_i(list_metric),
      .list_path_i  (list_path),
      .list_sigma_i (list_sigma),
      .list_ninv_i  (list_ninv),
      .list_perm_i  (list_perm),
      .list_gzero_i (list_gzero),
      .llr_valid_o  (llr_valid),
      .llr_ctx_o    (llr_ctx),
      .llr_data_o   (llr_data),
      .ev_sat_llr_o (ev_sat_llr)
  );

  // VECTORS
  logic [EstW-1:0] est_mem    [MaxVectors];
  logic [ListW-1:0] list_mem  [MaxVectors];
  logic [ExpW-1:0] expect_mem [MaxVectors];
  longint          adm        [MaxVectors];
  bit              tree       [MaxVectors];
  bit              late       [MaxVectors];
  int              list_index [MaxVectors];
  int              count;
  int              tree_count;
  longint          reset_at;
  longint          cm_want    [MaxVectors][KMax];
  bit              cm_live    [MaxVectors][KMax];
  longint          cm_due[$];
  int              cm_vector[$];

  function automatic logic [ListW-1:0] noise_list();
    logic [ListW-1:0] word;
    for (int b = 0; b < ListW; b += 32) word[b+:32] = $urandom;
    return word;
  endfunction

  function automatic logic [EstW-1:0] noise_est();
    logic [EstW-1:0] word;
    for (int b = 0; b < EstW; b += 32) word[b+:32] = $urandom;
    return word;
  endfunction

  task automatic fail(longint cycle, string msg);
    errors++;
    if (errors <= 10) $display("ERROR MAX_STREAMS %0d K_MAX %0d cycle %0d %s", MaxStreams, KMax, cycle, msg);
  endtask

  // A vector is driven and expected in full unless the mid-run reset cuts it.
  function automatic bit driven(int n, longint at);
    return late[n] || at < reset_at;
  endfunction

  function automatic bit expected(int n);
    return late[n] || adm[n] + (tree[n] ? DueTree : DueLin) <= reset_at;
  endfunction

  task automatic check_word(int n, longint cycle);
    logic [ExpW-1:0] want = expect_mem[n];
    logic [`HL_CTX_W-1:0] ctx = est_mem[n][`HL_CTX_W-1:0];
    if (llr_ctx !== ctx) fail(cycle, $sformatf("vector %0d ctx %h expected %h", n, llr_ctx, ctx));
    for (int l = 0; l < `HL_LLR_LANES; l++) begin
      byte seen = llr_data[8*l+:8];
      byte good = want[8*l+:8];
      if (seen !== good)
        fail(cycle, $sformatf("%s vector %0d lane %0d llr %0d expected %0d", tree[n] ? "tree" : "linear",
                              n, l, seen, good));
    end
    if (ev_sat_llr !== want[ExpW-1])
      fail(cycle, $sformatf("vector %0d ev_sat_llr_o %b expected %b", n, ev_sat_llr, want[ExpW-1]));
    if (ev_sat_llr) sat_events++;
  endtask

  // SECOND REFERENCE
  // The LLR rules of the reference model must agree with the expected words.
  task automatic model_check_linear(int n);
    logic [EstW-1:0] word = est_mem[n];
    logic [ExpW-1:0] want = expect_mem[n];
    logic [`HL_CTX_W-1:0] ctx = word[`HL_CTX_W-1:0];
    logic [`HL_MW_W-1:0] mw = ctx[`HL_CTX_MW_LSB+:`HL_MW_W];
    logic [`HL_EST_U_W-1:0] u = word[`HL_CTX_W+:`HL_EST_U_W];
    logic [`HL_EST_GL_W-1:0] gl = word[`HL_CTX_W+`HL_EST_U_W+:`HL_EST_GL_W];
    logic [`HL_PERM_W-1:0] perm = word[`HL_CTX_W+`HL_EST_U_W+`HL_EST_GL_W+:`HL_PERM_W];
    int nss = int'(ctx[`HL_CTX_NSS_LSB+:2]) + 1;
    int clip = int'(mw[`HL_MW_CLIP_LSB+:`HL_CLIP_W]);
    int lane = 0;
    bit [`HL_LLR_DATA_W-1:0] lanes = '0;
    bit sat = 1'b0;
    if (ctx[`HL_CTX_ERR_BIT]) return;
    for (int stream = 0; stream < nss; stream++)
      for (int i = 0; i < 4; i++)
        if (int'(perm[2*i+:2]) == stream) begin
          int code = int'(mw[`HL_MW_MOD_LSB+3*stream+:3]);
          longint gain = longint'(gl[i*`HL_GL_W+:`HL_GL_W]);
          longint u_re = longint'($signed(u[i*2*`HL_U_W+:`HL_U_W]));
          longint u_im = longint'($signed(u[i*2*`HL_U_W+`HL_U_W+:`HL_U_W]));
          axis_llrs(u_re, pam_size(code), gain, clip, lane, lanes, sat);
          if (code != 0) axis_llrs(u_im, pam_size(code), gain, clip, lane, lanes, sat);
        end
    if (lanes !== want[`HL_LLR_DATA_W-1:0] || sat !== want[ExpW-1])
      fail(0, $sformatf("linear vector %0d: reference model and expected word disagree", n));
    model_checked++;
  endtask

  task automatic model_check_tree(int n);
    logic [ListW-1:0] word = list_mem[list_index[n]];
    logic [ExpW-1:0] want = expect_mem[n];
    logic [`HL_CTX_W-1:0] ctx = word[`HL_CTX_W-1:0];
    logic [`HL_MW_W-1:0] mw = ctx[`HL_CTX_MW_LSB+:`HL_MW_W];
    int pos = `HL_CTX_W;
    int nss = int'(ctx[`HL_CTX_NSS_LSB+:2]) + 1;
    hl_record rec = new();
    longint metric[$];
    int path_m_i[$][4];
    int path_m_q[$][4];
    bit [`HL_LLR_DATA_W-1:0] lanes;
    bit sat;
    int point_i[4];
    int point_q[4];
    int entry[$];
    longint corrected[$];
    for (int e = 0; e < KMax; e++) cm_live[n][e] = 1'b0;
    if (ctx[`HL_CTX_ERR_BIT]) return;
    pos += KMax + KMax * `HL_MET_W + KMax * `HL_PATH_W;
    rec.sigma = longint'(word[pos+:`HL_SIGMA_W]);
    rec.ninv = longint'(word[pos+`HL_SIGMA_W+:`HL_NINV_W]);
    for (int i = 0; i < 4; i++) begin
      rec.perm[i] = int'(word[pos+`HL_SIGMA_W+`HL_NINV_W+2*i+:2]);
      // any non-zero rdiag gives a non-zero g
      rec.rdiag[i] = word[pos+`HL_SIGMA_W+`HL_NINV_W+`HL_PERM_W+i] ? 0 : 65536;
    end
    for (int e = 0; e < KMax; e++) begin
      if (word[`HL_CTX_W+e]) begin
        metric.push_back(longint'(word[`HL_CTX_W+KMax+e*`HL_MET_W+:`HL_MET_W]));
        for (int i = 0; i < 4; i++) begin
          logic [`HL_SYM_W-1:0] sym = word[`HL_CTX_W+KMax+KMax*`HL_MET_W+e*`HL_PATH_W+i*`HL_SYM_W+:`HL_SYM_W];
          point_i[i] = int'(sym[`HL_LVL_W-1:0]);
          point_q[i] = int'(sym[`HL_SYM_W-1:`HL_LVL_W]);
        end
        path_m_i.push_back(point_i);
        path_m_q.push_back(point_q);
        entry.push_back(e);
      end
    end
    tree_corrected(rec, nss, mw[`HL_MW_MOD_LSB+:12], metric, path_m_i, path_m_q, corrected);
    foreach (entry[x]) begin
      cm_want[n][entry[x]] = corrected[x];
      cm_live[n][entry[x]] = 1'b1;
    end
    tree_llrs(rec, nss, mw[`HL_MW_MOD_LSB+:12], mw[`HL_MW_SCALE_LSB+:`HL_SCALE_W],
              mw[`HL_MW_CLIP_LSB+:`HL_CLIP_W], metric, path_m_i, path_m_q, lanes, sat);
    if (lanes !== want[`HL_LLR_DATA_W-1:0] || sat !== want[ExpW-1])
      fail(0, $sformatf("tree vector %0d: reference model and expected word disagree", n));
    model_checked++;
  endtask

  // CORRECTED METRICS
  // The bias removal is checked inside the unit, because a one-code error in a
  // corrected metric seldom reaches an LLR.
  task automatic check_corrected(int n, longint cycle);
    for (int e = 0; e < KMax; e++) begin
      logic signed [`HL_CM_W-1:0] seen = u_dut.u_tree.cm[e*`HL_CM_W+:`HL_CM_W];
      if (cm_live[n][e] && longint'(seen) != cm_want[n][e])
        fail(cycle, $sformatf("tree vector %0d entry %0d corrected metric %0d expected %0d", n, e, seen,
                              cm_want[n][e]));
    end
    cm_checked++;
  endtask

  // RUN
  initial begin
    string  build;
    string  prefix;
    int     handle;
    int     tree_seen;
    int     est_next;
    int     list_next;
    int     out_next;
    longint last_due;
    longint due;
    longint a;
    int     t;
    int     p;

    done = 1'b0;
    errors = 0;
    checked_lin = 0;
    checked_tree = 0;
    dropped = 0;
    sat_events = 0;
    model_checked = 0;
    cm_checked = 0;
    lin_latency = -1;
    tree_latency = -1;
    void'($urandom(Seed));
    if (!$value$plusargs("BUILD=%s", build)) build = ".";
    if (MaxStreams == 4) prefix = $sformatf("%s/llr_k%0d", build, KMax);
    else prefix = $sformatf("%s/llr_s%0dk%0d", build, MaxStreams, KMax);

    handle = $fopen({prefix, "_sched.txt"}, "r");
    if (handle == 0) begin
      fail(0, $sformatf("no stimulus %s_sched.txt", prefix));
      done = 1'b1;
    end else begin
      void'($fscanf(handle, "%d %d %d", count, tree_count, reset_at));
      tree_seen = 0;
      for (int n = 0; n < count; n++) begin
        void'($fscanf(handle, "%d %d %d", a, t, p));
        adm[n] = a;
        tree[n] = t != 0;
        late[n] = p != 0;
        list_index[n] = tree[n] ? tree_seen : -1;
        if (tree[n]) tree_seen++;
      end
      $fclose(handle);
      if (count <= 0 || count > MaxVectors || tree_seen != tree_count) begin
        fail(0, $sformatf("bad schedule, %0d vectors", count));
        done = 1'b1;
      end
    end

    if (!done) begin
      $readmemh({prefix, "_est.hex"}, est_mem);
      $readmemh({prefix, "_list.hex"}, list_mem);
      $readmemh({prefix, "_expect.hex"}, expect_mem);
      for (int n = 0; n < count; n++) begin
        if (tree[n]) model_check_tree(n);
        else model_check_linear(n);
      end

      est_next = 0;
      list_next = 0;
      out_next = 0;
      while (out_next < count && !expected(out_next)) begin
        dropped++;
        out_next++;
      end
      last_due = adm[count-1] + DueTree + 8;

      for (longint cycle = 0; cycle <= last_due; cycle++) begin
        @(negedge clk);
        rst_n = !(cycle < 4 || (cycle >= reset_at && cycle < reset_at + 2));
        while (cm_due.size() > 0 && cm_due[0] <= cycle) begin
          check_corrected(cm_vector.pop_front(), cycle);
          void'(cm_due.pop_front());
        end

        // estimates of every vector, lists of tree vectors
        while (est_next < count && adm[est_next] + DueEst < cycle) est_next++;
        if (est_next < count && adm[est_next] + DueEst == cycle && driven(est_next, cycle)) begin
          est_valid = 1'b1;
          {est_perm, est_gl, est_u, est_ctx} = est_mem[est_next];
        end else begin
          est_valid = 1'b0;
          {est_perm, est_gl, est_u, est_ctx} = noise_est();
        end

        while (list_next < count && (!tree[list_next] || adm[list_next] + DueList < cycle)) list_next++;
        if (list_next < count && adm[list_next] + DueList == cycle && driven(list_next, cycle)) begin
          list_valid = 1'b1;
          {list_gzero, list_perm, list_ninv, list_sigma, list_path, list_metric, list_live, list_ctx} =
              list_mem[list_index[list_next]];
          if (expected(list_next)) begin
            cm_due.push_back(cycle + CmDelay);
            cm_vector.push_back(list_next);
          end
        end else begin
          list_valid = 1'b0;
          {list_gzero, list_perm, list_ninv, list_sigma, list_path, list_metric, list_live, list_ctx} = noise_list();
        end

        // output words in admission order at their exact cycle
        if (out_next < count) begin
          due = adm[out_next] + (tree[out_next] ? DueTree : DueLin);
          if (llr_valid) begin
            if (due != cycle) begin
              fail(cycle, $sformatf("word without a vector due, next vector %0d due at %0d", out_next, due));
            end else begin
              check_word(out_next, cycle);
              if (tree[out_next]) begin
                checked_tree++;
                if (tree_latency < 0) tree_latency = int'(cycle - adm[out_next] - DueList);
              end else begin
                checked_lin++;
                if (lin_latency < 0) lin_latency = int'(cycle - adm[out_next] - DueEst);
              end
            end
          end else if (due == cycle) begin
            fail(cycle, $sformatf("%s vector %0d missing", tree[out_next] ? "tree" : "linear", out_next));
          end
          if (due <= cycle) begin
            out_next++;
            while (out_next < count && !expected(out_next)) begin
              dropped++;
              out_next++;
            end
          end
        end else if (llr_valid) begin
          fail(cycle, "word after the last vector");
        end
      end
      if (checked_lin + checked_tree + dropped != count)
        fail(last_due, $sformatf("%0d checked, %0d dropped of %0d", checked_lin + checked_tree, dropped, count));
      done = 1'b1;
    end
  end

endmodule
