// K-best tree search over the sorted streams of a tree vector, one level per pipeline slot.
`include "hl_defs.vh"
`include "hl_enum.vh"

module hl_kbest #(
    parameter K_MAX = 16,
    parameter MAX_STREAMS = 4
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        vec_valid_i,
    input  wire [       `HL_CTX_W-1:0] vec_ctx_i,
    input  wire [        `HL_YR_W-1:0] vec_yr_i,
    input  wire [      `HL_RGRP_W-1:0] vec_rgrp_i,
    output wire                        list_valid_o,
    output wire [       `HL_CTX_W-1:0] list_ctx_o,
    output wire [           K_MAX-1:0] list_live_o,
    output wire [ K_MAX*`HL_MET_W-1:0] list_metric_o,
    output wire [K_MAX*`HL_PATH_W-1:0] list_path_o,
    output wire [     `HL_SIGMA_W-1:0] list_sigma_o,   // noise-unit sigma sn
    output wire [      `HL_NINV_W-1:0] list_ninv_o,
    output wire [      `HL_PERM_W-1:0] list_perm_o,
    output wire [     `HL_GZERO_W-1:0] list_gzero_o    // bit i: g of sorted stream i is 0
);

  // Cycles count from vec_valid_i. The root list is registered at ROOT_OUT and
  // every later slot takes LEVEL_LAT, so all stream counts share one latency.
  localparam LATENCY = `HL_T_LIST - `HL_T_VEC;
  localparam LEVEL_LAT = 25;
  localparam ROOT_OUT = LATENCY - 3 * LEVEL_LAT - 1;
  localparam ROOT_LAT = (K_MAX == `HL_CHILDREN) ? `HL_ENUM_LAT : `HL_ENUM_ROOT_LAT;
  localparam ROOT_IN = ROOT_OUT - ROOT_LAT;
  localparam CONST_AT = 3;
  localparam ROOT_WAIT = ROOT_IN - CONST_AT;
  localparam ROOT_LEVEL_WAIT = ROOT_IN - `HL_ENUM_LEVEL_LAT - CONST_AT;
  localparam SIDE_LAT = ROOT_OUT + LEVEL_LAT;
  localparam RAM_DELAY_MAX = 64;
  localparam LAST_SLOT = MAX_STREAMS - 1;
  localparam [`HL_GEO_W:0] STREAMS_BUILT = MAX_STREAMS[`HL_GEO_W:0];
  localparam MISSING_LAT = (3 - LAST_SLOT) * LEVEL_LAT;

  localparam MW = `HL_MET_W;
  localparam PW = `HL_PART_W;
  localparam SW = `HL_SYM_W;
  localparam DW = `HL_RDIAG_W;
  localparam OW = `HL_ROFF_W;
  localparam CW = `HL_PJ_W;
  localparam YW = `HL_YN_W;
  localparam GW = `HL_G_W;
  localparam MODW = `HL_MOD_W;
  localparam KW = `HL_KSEL_W;
  localparam SIDE_W = `HL_CTX_W + `HL_SIGMA_W + `HL_NINV_W + `HL_PERM_W;
  localparam [MW-1:0] MET_MAX = {MW{1'b1}};

  integer e;
  genvar s;
  genvar i;

  // Line of slot s: {yr, roff of the slots above, g, modulations, ksel,
  // active, nss - 1}, and the zero-spacing flags on top for slot 2.
  function integer const_width;
    input integer slot;
    begin
      const_width = 2 * YW + slot * 2 * OW + GW + (slot + 1) * MODW + KW + 3 + ((slot == 2) ? 4 : 0);
    end
  endfunction

  // TREE VECTORS
  wire [`HL_MW_W-1:0] mode_word = vec_ctx_i[`HL_CTX_MW_LSB+:`HL_MW_W];
  wire tree_valid = vec_valid_i && mode_word[`HL_MW_DET_LSB+:`HL_DET_W] == `HL_DET_KBEST;

  reg [ROOT_OUT:1] valid_reg;
  reg [ROOT_OUT:1] valid_next;
  wire [ROOT_OUT:0] vld = {valid_reg, tree_valid};

  always @(*) begin
    valid_next = vld[ROOT_OUT-1:0];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {ROOT_OUT{1'b0}};
    end else begin
      valid_reg <= valid_next;
    end
  end

  // LEVEL CONSTANTS
  wire [4*GW-1:0] g_all;
  wire [4*MODW-1:0] mod_slot;
  wire [4*2*YW-1:0] yr_slot;
  wire [6*2*OW-1:0] roff_slot;
  wire presel;
  wire [KW-1:0] ksel;
  wire [`HL_GEO_W-1:0] nss_m1;

  hl_kbest_const u_const (
      .clk     (clk),
      .mods_i  (mode_word[`HL_MW_MOD_LSB+:4*MODW]),
      .presel_i(mode_word[`HL_MW_PRESEL_BIT]),
      .ksel_i  (mode_word[`HL_MW_KSEL_LSB+:KW]),
      .nss_m1_i(vec_ctx_i[`HL_CTX_NSS_LSB+:`HL_GEO_W]),
      .perm_i  (vec_rgrp_i[`HL_RGRP_PERM_LSB+:`HL_PERM_W]),
      .rdiag_i (vec_rgrp_i[`HL_RGRP_RDIAG_LSB+:4*DW]),
      .roff_i  (vec_rgrp_i[`HL_RGRP_ROFF_LSB+:6*2*OW]),
      .yr_i    (vec_yr_i),
      .g_o     (g_all),
      .mod_o   (mod_slot),
      .yr_o    (yr_slot),
      .roff_o  (roff_slot),
      .presel_o(presel),
      .ksel_o  (ksel),
      .nss_m1_o(nss_m1)
  );

  // The record fields of the linear detectors and the LLR fields of the
  // mode pass by.
  wire unused_inputs = ^{vec_rgrp_i[`HL_RGRP_CLAMP_BIT:`HL_RGRP_RANK_LSB],
      vec_rgrp_i[`HL_RGRP_NINV_LSB-1:`HL_RGRP_RTIL_LSB], mode_word[`HL_MW_W-1:`HL_MW_SCALE_LSB]};

  // ROOT LEVEL
  // The root residual is yr of slot 0, and its signs are the preselection
  // signs. A smaller root enumerator is faster, so its inputs wait until the
  // root list lines up with the slots.
  wire [2*YW-1:0] root_b_in;
  wire root_select;
  wire [GW+MODW-1:0] root_level_in;

  hl_lin_delay #(
      .WIDTH(2 * YW + 1),
      .DEPTH(ROOT_WAIT)
  ) u_root_wait (
      .clk(clk),
      .d_i({yr_slot[0+:2*YW], presel}),
      .q_o({root_b_in, root_select})
  );

  generate
    if (ROOT_LEVEL_WAIT > 0) begin : g_level_wait
      hl_lin_delay #(
          .WIDTH(GW + MODW),
          .DEPTH(ROOT_LEVEL_WAIT)
      ) u_root_level_wait (
          .clk(clk),
          .d_i({mod_slot[0+:MODW], g_all[0+:GW]}),
          .q_o(root_level_in)
      );
    end else begin : g_level_now
      assign root_level_in = {mod_slot[0+:MODW], g_all[0+:GW]};
    end
  endgenerate

  wire [`HL_ELV_W-1:0] root_level_bus;

  hl_enum_level u_root_level (
      .clk    (clk),
      .g_i    (root_level_in[0+:GW]),
      .mod_i  (root_level_in[GW+:MODW]),
      .level_o(root_level_bus)
  );

  wire [K_MAX-1:0] root_live;
  wire [K_MAX*PW-1:0] root_part;
  wire [K_MAX*SW-1:0] root_sym;

  hl_enum #(
      .CHILDREN(K_MAX)
  ) u_root_enum (
      .clk     (clk),
      .b_re_i  (root_b_in[0+:YW]),
      .b_im_i  (root_b_in[YW+:YW]),
      .level_i (root_level_bus),
      .presel_i(root_select),
      .live_o  (root_live),
      .part_o  (root_part),
      .sym_o   (root_sym)
  );

  // STREAMS WITH A ZERO SPACING
  reg [`HL_GZERO_W-1:0] gzero;
  reg [`HL_GEO_W-1:0] gzero_slot;
  reg [4*GW-1:0] g_built;

  always @(*) begin
    g_built = {4 * GW{1'b0}};
    g_built[0+:MAX_STREAMS*GW] = g_all[0+:MAX_STREAMS*GW];
    for (e = 0; e < 4; e = e + 1) begin
      gzero_slot = nss_m1 - e[1:0];
      gzero[e] = e < MAX_STREAMS && e <= nss_m1 && {1'b0, gzero_slot} < STREAMS_BUILT
          && g_built[gzero_slot*GW+:GW] == {GW{1'b0}};
    end
  end

  // Constants of the slots a smaller build lacks are left unused.
  localparam PAIRS_BUILT = MAX_STREAMS * (MAX_STREAMS - 1) / 2;

  generate
    if (MAX_STREAMS < 4) begin : g_slots_unused
      wire unused_slots = ^{g_all[4*GW-1:MAX_STREAMS*GW], mod_slot[4*MODW-1:MAX_STREAMS*MODW],
          yr_slot[4*2*YW-1:MAX_STREAMS*2*YW], roff_slot[6*2*OW-1:PAIRS_BUILT*2*OW]};
    end
  endgenerate

  // LEVELS
  // Each slot keeps its constants in a delay line until two cycles before
  // its level starts, and forms its pj = rnd(roff A, 10) in the last cycle,
  // which keeps the narrower roff in the line. Slot 2 also carries the
  // zero-spacing flags to the side path. A build with fewer streams has
  // levels up to slot MAX_STREAMS - 1 only.
  localparam PJ_PROD_W = OW + `HL_A_W + 1;
  localparam PJ_RND = 10;  // roff A in Q.24 to pj in Q16.14

  reg [K_MAX-1:0] root_live_reg;
  reg [K_MAX-1:0] root_live_next;
  reg [K_MAX*MW-1:0] root_metric_reg;
  reg [K_MAX*MW-1:0] root_metric_next;
  reg [K_MAX*SW-1:0] root_path_reg;
  reg [K_MAX*SW-1:0] root_path_next;

  generate
    for (s = 1; s < MAX_STREAMS; s = s + 1) begin : g_level
      localparam EXTRA_W = (s == 2) ? `HL_GZERO_W : 0;
      localparam LINE_W = const_width(s);
      localparam LEVEL_W = LINE_W + s * 2 * (CW - OW);
      localparam START = ROOT_OUT + (s - 1) * LEVEL_LAT;
      localparam WAIT = START - CONST_AT - 1;
      localparam IN_W = s * SW;
      localparam OUT_SYMS = (s == LAST_SLOT) ? 4 : s + 1;
      wire [LINE_W-1:0] line_in;
      wire [LINE_W-1:0] line_out;

      if (s == 2) begin : g_flags
        assign line_in = {
          gzero,
          yr_slot[s*2*YW+:2*YW],
          roff_slot[(s*(s-1)/2)*2*OW+:s*2*OW],
          g_all[s*GW+:GW],
          mod_slot[0+:(s+1)*MODW],
          ksel,
          s[1:0] <= nss_m1,
          nss_m1
        };
      end else begin : g_plain
        assign line_in = {
          yr_slot[s*2*YW+:2*YW],
          roff_slot[(s*(s-1)/2)*2*OW+:s*2*OW],
          g_all[s*GW+:GW],
          mod_slot[0+:(s+1)*MODW],
          ksel,
          s[1:0] <= nss_m1,
          nss_m1
        };
      end

      if (WAIT > RAM_DELAY_MAX) begin : g_two
        wire [LINE_W-1:0] line_mid;

        hl_lin_rdelay #(
            .WIDTH(LINE_W),
            .DEPTH(WAIT / 2)
        ) u_const_rdelay_a (
            .clk  (clk),
            .rst_n(rst_n),
            .d_i  (line_in),
            .q_o  (line_mid)
        );

        hl_lin_rdelay #(
            .WIDTH(LINE_W),
            .DEPTH(WAIT - WAIT / 2)
        ) u_const_rdelay_b (
            .clk  (clk),
            .rst_n(rst_n),
            .d_i  (line_mid),
            .q_o  (line_out)
        );
      end else begin : g_one
        hl_lin_rdelay #(
            .WIDTH(LINE_W),
            .DEPTH(WAIT)
        ) u_const_rdelay (
            .clk  (clk),
            .rst_n(rst_n),
            .d_i  (line_in),
            .q_o  (line_out)
        );
      end

      // OFF-DIAGONAL CONSTANTS
      wire [2*YW-1:0] line_yr;
      wire [s*2*OW-1:0] line_roff;
      wire [LINE_W-EXTRA_W-2*YW-s*2*OW-1:0] line_rest;
      wire [s*`HL_A_W-1:0] a_above;
      reg [s*2*CW-1:0] pj;
      reg signed [PJ_PROD_W-1:0] pj_sum;
      integer n;
      reg [LEVEL_W-1:0] level_const_reg;
      reg [LEVEL_W-1:0] level_const_next;

      assign {line_yr, line_roff, line_rest} = line_out[LINE_W-EXTRA_W-1:0];

      for (i = 0; i < s; i = i + 1) begin : g_scale
        wire [`HL_INVA_W-2:0] ia_unused;
        wire [`HL_A2M_W-1:0] a2m_unused;
        wire [`HL_A2E_W-1:0] a2e_unused;
        wire [`HL_HALF_W-1:0] half_unused;
        wire bpsk_unused;

        hl_lin_const #(
            .HALF_W(`HL_HALF_W)
        ) u_const (
            .mod_i (line_rest[KW+1+`HL_GEO_W+i*MODW+:MODW]),
            .a_o   (a_above[i*`HL_A_W+:`HL_A_W]),
            .ia_o  (ia_unused),
            .a2m_o (a2m_unused),
            .a2e_o (a2e_unused),
            .half_o(half_unused),
            .bpsk_o(bpsk_unused)
        );

        wire unused_const = ^{ia_unused, a2m_unused, a2e_unused, half_unused, bpsk_unused};
      end

      always @(*) begin
        for (n = 0; n < 2 * s; n = n + 1) begin
          pj_sum = $signed(line_roff[n*OW+:OW]) * $signed({1'b0, a_above[(n/2)*`HL_A_W+:`HL_A_W]}) +
              $signed({{(PJ_PROD_W - PJ_RND) {1'b0}}, 1'b1, {(PJ_RND - 1) {1'b0}}});
          pj[n*CW+:CW] = pj_sum[PJ_RND+:CW];
        end
      end

      if (s == 2) begin : g_flags_on
        wire [`HL_GZERO_W-1:0] gzero_line = level_const_reg[LEVEL_W-1-:`HL_GZERO_W];

        always @(*) begin
          level_const_next = {line_out[LINE_W-1-:`HL_GZERO_W], line_yr, pj, line_rest};
        end
      end else begin : g_flags_off
        always @(*) begin
          level_const_next = {line_yr, pj, line_rest};
        end
      end

      always @(posedge clk) begin
        level_const_reg <= level_const_next;
      end

      wire unused_pj_sum = ^{pj_sum[PJ_RND-1:0], pj_sum[PJ_PROD_W-1:PJ_RND+CW]};

      wire [2*YW-1:0] yr;
      wire [s*2*CW-1:0] lcoef;
      wire [GW-1:0] g;
      wire [(s+1)*MODW-1:0] mods;
      wire [KW-1:0] lksel;
      wire active;
      wire [`HL_GEO_W-1:0] lnss;

      assign {yr, lcoef, g, mods, lksel, active, lnss} = level_const_reg[LEVEL_W-EXTRA_W-1:0];

      wire valid_in;
      wire valid_out;
      wire [K_MAX-1:0] parent_live;
      wire [K_MAX*MW-1:0] parent_metric;
      wire [K_MAX*IN_W-1:0] parent_path;
      wire [K_MAX-1:0] list_live;
      wire [K_MAX*MW-1:0] list_metric;
      wire [K_MAX*OUT_SYMS*SW-1:0] list_path;

      if (s == 1) begin : g_from_root
        assign valid_in = vld[ROOT_OUT];
        assign parent_live = root_live_reg;
        assign parent_metric = root_metric_reg;
        assign parent_path = root_path_reg;
      end else begin : g_from_level
        assign valid_in = g_level[s-1].valid_out;
        assign parent_live = g_level[s-1].list_live;
        assign parent_metric = g_level[s-1].list_metric;
        assign parent_path = g_level[s-1].list_path;
      end

      hl_kbest_level #(
          .K_MAX(K_MAX),
          .SLOT (s),
          .LAST (s == LAST_SLOT)
      ) u_level (
          .clk            (clk),
          .rst_n          (rst_n),
          .valid_i        (valid_in),
          .yr_i           (yr),
          .coef_i         (lcoef),
          .g_i            (g),
          .mod_i          (mods),
          .ksel_i         (lksel),
          .active_i       (active),
          .nss_m1_i       (lnss),
          .parent_live_i  (parent_live),
          .parent_metric_i(parent_metric),
          .parent_path_i  (parent_path),
          .valid_o        (valid_out),
          .list_live_o    (list_live),
          .list_metric_o  (list_metric),
          .list_path_o    (list_path)
      );
    end
  endgenerate

  // ROOT LIST
  // Entries at or above K are dropped here and again at every level, and
  // the metric of a child is its partial metric limited to 2^22 - 1.
  wire [KW-1:0] root_ksel = g_level[1].lksel;
  reg  [PW-1:0] root_one;

  always @(*) begin
    root_live_next   = root_live_reg;
    root_metric_next = root_metric_reg;
    root_path_next   = root_path_reg;
    root_one         = {PW{1'b0}};
    if (vld[ROOT_OUT]) begin
      for (e = 0; e < K_MAX; e = e + 1) begin
        root_live_next[e] = root_live[e] && (e >> 2) <= root_ksel;
        root_one = root_part[e*PW+:PW];
        if (!root_live_next[e]) root_metric_next[e*MW+:MW] = {MW{1'b0}};
        else if (|root_one[PW-1:MW]) root_metric_next[e*MW+:MW] = MET_MAX;
        else root_metric_next[e*MW+:MW] = root_one[MW-1:0];
        root_path_next[e*SW+:SW] = root_live_next[e] ? root_sym[e*SW+:SW] : {SW{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    root_live_reg   <= root_live_next;
    root_metric_reg <= root_metric_next;
    root_path_reg   <= root_path_next;
  end


  // OUTPUTS
  reg  list_valid_reg;
  reg  list_valid_next;
  wire last_valid;

  always @(*) begin
    list_valid_next = last_valid;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      list_valid_reg <= 1'b0;
    end else begin
      list_valid_reg <= list_valid_next;
    end
  end

  assign list_valid_o = list_valid_reg;

  // MISSING LEVELS
  // The list of the last built level waits in a delay line for the levels the
  // build lacks, so it leaves at the same cycle in every build.
  localparam BUILT_W = MAX_STREAMS * SW;
  localparam WAIT_LIST_W = K_MAX * (1 + MW + BUILT_W);

  generate
    if (MAX_STREAMS == 4) begin : g_all_levels
      assign last_valid = g_level[3].valid_out;
      assign list_live_o = g_level[3].list_live;
      assign list_metric_o = g_level[3].list_metric;
      assign list_path_o = g_level[3].list_path;
    end else begin : g_missing_levels
      wire [K_MAX*`HL_PATH_W-1:0] last_path = g_level[LAST_SLOT].list_path;
      reg [WAIT_LIST_W-1:0] wait_in;
      wire [WAIT_LIST_W-1:0] wait_out;
      reg [K_MAX*`HL_PATH_W-1:0] path_out;
      reg [MISSING_LAT-1:0] wait_valid_reg;
      reg [MISSING_LAT-1:0] wait_valid_next;

      always @(*) begin
        for (e = 0; e < K_MAX; e = e + 1) begin
          wait_in[e*BUILT_W+:BUILT_W] = last_path[e*`HL_PATH_W+:BUILT_W];
          path_out[e*`HL_PATH_W+:`HL_PATH_W] = {`HL_PATH_W{1'b0}};
          path_out[e*`HL_PATH_W+:BUILT_W] = wait_out[e*BUILT_W+:BUILT_W];
        end
        wait_in[K_MAX*BUILT_W+:K_MAX*(1+MW)] = {
          g_level[LAST_SLOT].list_live, g_level[LAST_SLOT].list_metric
        };
        wait_valid_next = {wait_valid_reg[0+:MISSING_LAT-1], g_level[LAST_SLOT].valid_out};
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          wait_valid_reg <= {MISSING_LAT{1'b0}};
        end else begin
          wait_valid_reg <= wait_valid_next;
        end
      end

      hl_lin_rdelay #(
          .WIDTH(WAIT_LIST_W),
          .DEPTH(MISSING_LAT)
      ) u_list_rdelay (
          .clk  (clk),
          .rst_n(rst_n),
          .d_i  (wait_in),
          .q_o  (wait_out)
      );

      wire unused_path = ^last_path;

      assign last_valid = wait_valid_reg[MISSING_LAT-1];
      assign list_live_o = wait_out[K_MAX*(BUILT_W+MW)+:K_MAX];
      assign list_metric_o = wait_out[K_MAX*BUILT_W+:K_MAX*MW];
      assign list_path_o = path_out;
    end
  endgenerate

  // SIDE FIELDS
  // The zero-spacing flags join the record fields halfway, where the
  // constants of slot 2 leave their delay line.
  wire [SIDE_W-1:0] side_mid;

  hl_lin_rdelay #(
      .WIDTH(SIDE_W),
      .DEPTH(SIDE_LAT)
  ) u_side_rdelay_a (
      .clk(clk),
      .rst_n(rst_n),
      .d_i({
        vec_ctx_i,
        vec_rgrp_i[`HL_RGRP_SIGMA_LSB+:`HL_SIGMA_W],
        vec_rgrp_i[`HL_RGRP_NINV_LSB+:`HL_NINV_W],
        vec_rgrp_i[`HL_RGRP_PERM_LSB+:`HL_PERM_W]
      }),
      .q_o(side_mid)
  );

  wire [`HL_GZERO_W-1:0] gzero_mid;

  generate
    if (MAX_STREAMS > 2) begin : g_gzero_level
      assign gzero_mid = g_level[2].g_flags_on.gzero_line;
    end else begin : g_gzero_line
      hl_lin_rdelay #(
          .WIDTH(`HL_GZERO_W),
          .DEPTH(SIDE_LAT - CONST_AT)
      ) u_gzero_rdelay (
          .clk  (clk),
          .rst_n(rst_n),
          .d_i  (gzero),
          .q_o  (gzero_mid)
      );
    end
  endgenerate

  hl_lin_rdelay #(
      .WIDTH(SIDE_W + `HL_GZERO_W),
      .DEPTH(LATENCY - SIDE_LAT)
  ) u_side_rdelay_b (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  ({side_mid, gzero_mid}),
      .q_o  ({list_ctx_o, list_sigma_o, list_ninv_o, list_perm_o, list_gzero_o})
  );

endmodule
