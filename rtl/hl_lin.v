// Linear detection of one received vector: yt, gains, back-substitution and lattice estimate.
`include "hl_defs.vh"

module hl_lin #(
    parameter MAX_STREAMS = 4
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    vec_valid_i,
    input  wire [   `HL_CTX_W-1:0] vec_ctx_i,
    input  wire [    `HL_YR_W-1:0] vec_yr_i,
    input  wire [  `HL_RGRP_W-1:0] vec_rgrp_i,
    output wire                    est_valid_o,
    output wire [   `HL_CTX_W-1:0] est_ctx_o,
    output wire [ `HL_EST_U_W-1:0] est_u_o,
    output wire [`HL_EST_GL_W-1:0] est_gl_o,
    output wire [  `HL_PERM_W-1:0] est_perm_o,
    output wire                    ev_sat_rot_o
);

  // A vector arrives at most every second cycle, so most units take the real
  // part of a vector, or a first stream, in one cycle and the rest in the next.
  localparam NS = MAX_STREAMS;
  localparam LATENCY = `HL_T_EST - `HL_T_VEC;
  localparam STREAMS = 4;
  localparam PAIRS = 6;
  localparam HALF_W = `HL_HALF_W;
  localparam SIDE_W = `HL_MOD_W + 2;
  localparam YW = `HL_Y_W;
  localparam FW = `HL_YN_W;  // yr field
  localparam YT_W = `HL_Y_W + `HL_RINV_W - 15;  // Q17.16
  localparam XW = `HL_X_W;
  localparam RW = `HL_RTIL_W;
  localparam GL_UNITS = (NS + 1) / 2;
  localparam GL_LANE_W = `HL_SCALE_W + GL_UNITS * (`HL_MOD_W + `HL_SINR_W);
  localparam GL_DELAY = LATENCY - 5;
  localparam MACRO_W = 64;  // width of one register-file macro
  localparam GL_RAM_W = (GL_LANE_W < MACRO_W) ? GL_LANE_W : MACRO_W;

  // Higher stream of the pair (0,1) (0,2) (0,3) (1,2) (1,3) (2,3)
  function integer pair_top;
    input integer pair;
    begin
      pair_top = (pair == 0) ? 1 : (pair == 1 || pair == 3) ? 2 : 3;
    end
  endfunction

  integer i;
  genvar g;

  // VALID PIPE
  reg  [LATENCY-1:0] valid_reg;
  reg  [LATENCY-1:0] valid_next;
  wire [  LATENCY:0] vld = {valid_reg, vec_valid_i};

  always @(*) begin
    valid_next = vld[LATENCY-1:0];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {LATENCY{1'b0}};
    end else begin
      valid_reg <= valid_next;
    end
  end

  // CONTEXT FIELDS
  wire [`HL_DET_W-1:0] det = vec_ctx_i[`HL_CTX_MW_LSB+`HL_MW_DET_LSB+:`HL_DET_W];
  wire [STREAMS*`HL_MOD_W-1:0] mods = vec_ctx_i[`HL_CTX_MW_LSB+`HL_MW_MOD_LSB+:STREAMS*`HL_MOD_W];
  wire [`HL_SCALE_W-1:0] scale = vec_ctx_i[`HL_CTX_MW_LSB+`HL_MW_SCALE_LSB+:`HL_SCALE_W];
  wire [`HL_GEO_W-1:0] nss_m1 = vec_ctx_i[`HL_CTX_NSS_LSB+:`HL_GEO_W];
  wire [2*NS-1:0] perm = vec_rgrp_i[`HL_RGRP_PERM_LSB+:2*NS];
  wire sic = det == `HL_DET_SIC;

  reg [NS*`HL_MOD_W-1:0] modp;
  reg [NS*`HL_UNB_W-1:0] unb;
  reg [NS*`HL_SINR_W-1:0] sinr;
  reg [NS-1:0] used;

  always @(*) begin
    for (i = 0; i < NS; i = i + 1) begin
      modp[i*`HL_MOD_W+:`HL_MOD_W] = mods[perm[2*i+:2]*`HL_MOD_W+:`HL_MOD_W];
      used[i] = i <= nss_m1;
      if (sic) begin
        unb[i*`HL_UNB_W+:`HL_UNB_W] = vec_rgrp_i[`HL_RGRP_UNBS_LSB+i*`HL_UNB_W+:`HL_UNB_W];
        sinr[i*`HL_SINR_W+:`HL_SINR_W] = vec_rgrp_i[`HL_RGRP_SINRS_LSB+i*`HL_SINR_W+:`HL_SINR_W];
      end else begin
        unb[i*`HL_UNB_W+:`HL_UNB_W] = vec_rgrp_i[`HL_RGRP_UNBM_LSB+i*`HL_UNB_W+:`HL_UNB_W];
        sinr[i*`HL_SINR_W+:`HL_SINR_W] = vec_rgrp_i[`HL_RGRP_SINRM_LSB+i*`HL_SINR_W+:`HL_SINR_W];
      end
    end
  end

  // INPUT CAPTURE
  // Second halves for cycle 1; streams 2 and 0 of the gains again for cycle 2.
  reg [              NS*YW-1:0] yr_im_c1_reg;
  reg [              NS*YW-1:0] yr_im_c1_next;
  reg [      NS*`HL_RINV_W-1:0] rinv_c1_reg;
  reg [      NS*`HL_RINV_W-1:0] rinv_c1_next;
  reg [       NS*`HL_UNB_W-1:0] unb_c1_reg;
  reg [       NS*`HL_UNB_W-1:0] unb_c1_next;
  reg [       NS*`HL_MOD_W-1:0] mod_c1_reg;
  reg [       NS*`HL_MOD_W-1:0] mod_c1_next;
  reg [                 NS-1:0] used_c1_reg;
  reg [                 NS-1:0] used_c1_next;
  reg                           sic_c1_reg;
  reg                           sic_c1_next;
  reg [`HL_SINR_W*GL_UNITS-1:0] sinr_c1_reg;
  reg [`HL_SINR_W*GL_UNITS-1:0] sinr_c1_next;
  reg [ `HL_MOD_W*GL_UNITS-1:0] mod_gl_c1_reg;
  reg [ `HL_MOD_W*GL_UNITS-1:0] mod_gl_c1_next;
  reg [               2*NS-1:0] perm_c1_reg;
  reg [               2*NS-1:0] perm_c1_next;

  always @(*) begin
    for (i = 0; i < NS; i = i + 1) begin
      yr_im_c1_next[i*YW+:YW] = vec_yr_i[2*i*FW+FW+:YW];
    end
    rinv_c1_next = vec_rgrp_i[`HL_RGRP_RINV_LSB+:NS*`HL_RINV_W];
    unb_c1_next = unb;
    mod_c1_next = modp;
    used_c1_next = used;
    sic_c1_next = sic;
    sinr_c1_next = sinr[0+:`HL_SINR_W*GL_UNITS];
    mod_gl_c1_next = modp[0+:`HL_MOD_W*GL_UNITS];
    perm_c1_next = perm;
  end

  always @(posedge clk) begin
    yr_im_c1_reg <= yr_im_c1_next;
    rinv_c1_reg <= rinv_c1_next;
    unb_c1_reg <= unb_c1_next;
    mod_c1_reg <= mod_c1_next;
    used_c1_reg <= used_c1_next;
    sic_c1_reg <= sic_c1_next;
    sinr_c1_reg <= sinr_c1_next;
    mod_gl_c1_reg <= mod_gl_c1_next;
    perm_c1_reg <= perm_c1_next;
  end

  wire unused_yr = ^vec_yr_i;
  wire unused_rgrp = ^vec_rgrp_i;

  // SCALED SAMPLES
  // Real parts at cycle 0 from the ports, imaginary parts at cycle 1. Only
  // the saturated copy of the top stream is used, as x of the top level.
  wire [NS*YT_W-1:0] yt_lane;
  wire [NS*XW-1:0] x_lane;
  wire unused_x = ^x_lane[0+:(NS-1)*XW];

  generate
    for (g = 0; g < NS; g = g + 1) begin : g_yt
      hl_lin_yt #(
          .YT_W(YT_W)
      ) u_yt (
          .clk(clk),
          .y_i(vld[1] ? yr_im_c1_reg[g*YW+:YW] : vec_yr_i[2*g*FW+:YW]),
          .rinv_i(vld[1] ? rinv_c1_reg[g*`HL_RINV_W+:`HL_RINV_W]
              : vec_rgrp_i[`HL_RGRP_RINV_LSB+g*`HL_RINV_W+:`HL_RINV_W]),
          .used_i(vld[1] ? used_c1_reg[g] : used[g]),
          .yt_o(yt_lane[g*YT_W+:YT_W]),
          .x_o(x_lane[g*XW+:XW])
      );
    end
  endgenerate

  // LATTICE GAINS
  // Unit a takes stream 3 at cycle 1 and stream 2 at cycle 2, unit b streams
  // 1 and 0; a build of two streams has no unit a.
  wire [`HL_GU_W+SIDE_W-1:0] gain_lane   [0:1];
  reg  [      `HL_UNB_W-1:0] unb_c2_reg  [0:1];
  reg  [      `HL_UNB_W-1:0] unb_c2_next [0:1];
  reg  [      `HL_MOD_W-1:0] mod_c2_reg  [0:1];
  reg  [      `HL_MOD_W-1:0] mod_c2_next [0:1];
  reg                        used_c2_reg [0:1];
  reg                        used_c2_next[0:1];
  reg                        sic_c2_reg;
  reg                        sic_c2_next;

  always @(*) begin
    sic_c2_next = sic_c1_reg;
  end

  always @(posedge clk) begin
    sic_c2_reg <= sic_c2_next;
  end

  generate
    for (g = 0; g < 2; g = g + 1) begin : g_gain
      localparam FIRST = 3 - 2 * g;
      localparam SECOND = 2 - 2 * g;

      if (SECOND < NS) begin : g_unit
        wire [`HL_UNB_W-1:0] unb_in;
        wire [`HL_MOD_W-1:0] mod_in;
        wire used_in;
        wire [`HL_A_W-1:0] a_unused;
        wire [`HL_INVA_W-2:0] ia;
        wire [`HL_A2M_W-1:0] a2m_unused;
        wire [`HL_A2E_W-1:0] a2e_unused;
        wire [HALF_W-1:0] half_unused;
        wire bpsk_unused;
        wire [`HL_GU_W-1:0] gu;
        wire [SIDE_W-1:0] side;

        always @(*) begin
          unb_c2_next[g]  = unb_c1_reg[SECOND*`HL_UNB_W+:`HL_UNB_W];
          mod_c2_next[g]  = mod_c1_reg[SECOND*`HL_MOD_W+:`HL_MOD_W];
          used_c2_next[g] = used_c1_reg[SECOND];
        end

        always @(posedge clk) begin
          unb_c2_reg[g]  <= unb_c2_next[g];
          mod_c2_reg[g]  <= mod_c2_next[g];
          used_c2_reg[g] <= used_c2_next[g];
        end

        if (FIRST < NS) begin : g_first
          assign unb_in  = vld[2] ? unb_c2_reg[g] : unb_c1_reg[FIRST*`HL_UNB_W+:`HL_UNB_W];
          assign mod_in  = vld[2] ? mod_c2_reg[g] : mod_c1_reg[FIRST*`HL_MOD_W+:`HL_MOD_W];
          assign used_in = vld[2] ? used_c2_reg[g] : used_c1_reg[FIRST];
        end else begin : g_second_only
          assign unb_in  = unb_c2_reg[g];
          assign mod_in  = mod_c2_reg[g];
          assign used_in = used_c2_reg[g];
        end

        hl_lin_const #(
            .HALF_W(HALF_W)
        ) u_const (
            .mod_i (mod_in),
            .a_o   (a_unused),
            .ia_o  (ia),
            .a2m_o (a2m_unused),
            .a2e_o (a2e_unused),
            .half_o(half_unused),
            .bpsk_o(bpsk_unused)
        );

        wire unused_const = ^{a_unused, a2m_unused, a2e_unused, half_unused, bpsk_unused};

        hl_lin_gain #(
            .SIDE_W(SIDE_W)
        ) u_gain (
            .clk   (clk),
            .unb_i (unb_in),
            .ia_i  (ia),
            .side_i({vld[2] ? sic_c2_reg : sic_c1_reg, used_in, mod_in}),
            .gu_o  (gu),
            .side_o(side)
        );

        assign gain_lane[g] = {side, gu};
      end else begin : g_no_unit
        assign gain_lane[g] = {(`HL_GU_W + SIDE_W) {1'b0}};
      end
    end
  endgenerate

  // BACK-SUBSTITUTION
  // rtil of the pairs of present streams, real parts at cycle 0, imaginary at 1.
  reg [PAIRS*RW-1:0] r_im_c1_reg;
  reg [PAIRS*RW-1:0] r_im_c1_next;
  reg [PAIRS*RW-1:0] r_lane;

  always @(*) begin
    r_im_c1_next = {PAIRS * RW{1'b0}};
    r_lane = {PAIRS * RW{1'b0}};
    for (i = 0; i < PAIRS; i = i + 1) begin
      if (pair_top(i) < NS) begin
        r_im_c1_next[i*RW+:RW] = vec_rgrp_i[`HL_RGRP_RTIL_LSB+2*i*RW+RW+:RW];
        if (vld[1]) begin
          r_lane[i*RW+:RW] = r_im_c1_reg[i*RW+:RW];
        end else begin
          r_lane[i*RW+:RW] = vec_rgrp_i[`HL_RGRP_RTIL_LSB+2*i*RW+:RW];
        end
      end
    end
  end

  always @(posedge clk) begin
    r_im_c1_reg <= r_im_c1_next;
  end

  hl_lin_bsub #(
      .MAX_STREAMS(NS),
      .YT_W       (YT_W),
      .HALF_W     (HALF_W),
      .SIDE_W     (SIDE_W)
  ) u_bsub (
      .clk     (clk),
      .rst_n   (rst_n),
      .vld_i   (vld),
      .yt_i    (yt_lane),
      .x_top_i (x_lane[(NS-1)*XW+:XW]),
      .r_i     (r_lane),
      .gain_a_i(gain_lane[0]),
      .gain_b_i(gain_lane[1]),
      .u_o     (est_u_o)
  );

  // LLR GAINS
  // With four streams, 3 and 2 pass the register file at cycle 0 and 1 and 0
  // with the permutation at cycle 1; with two, stream 1 then stream 0. They
  // come out at cycles 13 and 14.
  localparam GL_HI = GL_UNITS;  // first stream of cycle 0
  localparam TAG_LSB = GL_UNITS * (`HL_SINR_W + `HL_MOD_W);

  reg  [GL_LANE_W-1:0] gl_in;
  wire [GL_LANE_W-1:0] gl_lane;

  always @(*) begin
    gl_in = {GL_LANE_W{1'b0}};
    if (vld[1]) begin
      gl_in[TAG_LSB+:2*NS] = perm_c1_reg;
      gl_in[GL_UNITS*`HL_SINR_W+:GL_UNITS*`HL_MOD_W] = mod_gl_c1_reg;
      gl_in[0+:GL_UNITS*`HL_SINR_W] = sinr_c1_reg;
    end else begin
      gl_in[TAG_LSB+:`HL_SCALE_W] = scale;
      for (i = 0; i < GL_UNITS; i = i + 1) begin
        if (GL_HI + i < NS) begin
          gl_in[GL_UNITS*`HL_SINR_W+i*`HL_MOD_W+:`HL_MOD_W] = modp[(GL_HI+i)*`HL_MOD_W+:`HL_MOD_W];
          gl_in[i*`HL_SINR_W+:`HL_SINR_W] = sinr[(GL_HI+i)*`HL_SINR_W+:`HL_SINR_W];
        end
      end
    end
  end

  // Bits past one macro width go through flops, which take less area than a
  // second, mostly empty macro.
  hl_lin_rdelay #(
      .WIDTH(GL_RAM_W),
      .DEPTH(GL_DELAY)
  ) u_gl_rdelay (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (gl_in[0+:GL_RAM_W]),
      .q_o  (gl_lane[0+:GL_RAM_W])
  );

  generate
    if (GL_LANE_W > GL_RAM_W) begin : g_gl_spill
      hl_lin_delay #(
          .WIDTH(GL_LANE_W - GL_RAM_W),
          .DEPTH(GL_DELAY)
      ) u_gl_delay (
          .clk(clk),
          .d_i(gl_in[GL_LANE_W-1:GL_RAM_W]),
          .q_o(gl_lane[GL_LANE_W-1:GL_RAM_W])
      );
    end
  endgenerate

  reg [`HL_SCALE_W-1:0] scale_c14_reg;
  reg [`HL_SCALE_W-1:0] scale_c14_next;

  always @(*) begin
    scale_c14_next = gl_lane[TAG_LSB+:`HL_SCALE_W];
  end

  always @(posedge clk) begin
    scale_c14_reg <= scale_c14_next;
  end

  wire [`HL_SCALE_W-1:0] gl_scale = vld[GL_DELAY+1] ? scale_c14_reg : gl_lane[TAG_LSB+:`HL_SCALE_W];
  wire [`HL_GL_W-1:0] gl_lane_out[0:GL_UNITS-1];

  generate
    for (g = 0; g < GL_UNITS; g = g + 1) begin : g_gl
      hl_lin_gl u_gl (
          .clk    (clk),
          .sinr_i (gl_lane[g*`HL_SINR_W+:`HL_SINR_W]),
          .scale_i(gl_scale),
          .mod_i  (gl_lane[GL_UNITS*`HL_SINR_W+g*`HL_MOD_W+:`HL_MOD_W]),
          .gl_o   (gl_lane_out[g])
      );
    end
  endgenerate

  reg [GL_UNITS*`HL_GL_W-1:0] gl_hi_reg;
  reg [GL_UNITS*`HL_GL_W-1:0] gl_hi_next;
  reg [`HL_EST_GL_W-1:0] gl_all;

  always @(*) begin
    gl_all = {`HL_EST_GL_W{1'b0}};
    for (i = 0; i < GL_UNITS; i = i + 1) begin
      gl_hi_next[i*`HL_GL_W+:`HL_GL_W] = gl_lane_out[i];
      gl_all[i*`HL_GL_W+:`HL_GL_W] = gl_lane_out[i];
      if (GL_HI + i < NS) begin
        gl_all[(GL_HI+i)*`HL_GL_W+:`HL_GL_W] = gl_hi_reg[i*`HL_GL_W+:`HL_GL_W];
      end
    end
  end

  always @(posedge clk) begin
    gl_hi_reg <= gl_hi_next;
  end

  assign est_gl_o = gl_all;

  wire [2*NS-1:0] perm_out;

  hl_lin_delay #(
      .WIDTH(2 * NS),
      .DEPTH(LATENCY - GL_DELAY - 1)
  ) u_perm_delay (
      .clk(clk),
      .d_i(gl_lane[TAG_LSB+:2*NS]),
      .q_o(perm_out)
  );

  assign est_perm_o = {{(2 * (STREAMS - NS)) {1'b0}}, perm_out};

  // CONTEXT ALIGNMENT
  hl_lin_rdelay #(
      .WIDTH(`HL_CTX_W),
      .DEPTH(LATENCY)
  ) u_ctx_rdelay (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (vec_ctx_i),
      .q_o  (est_ctx_o)
  );

  assign est_valid_o  = vld[LATENCY];
  assign ev_sat_rot_o = vld[LATENCY] & est_ctx_o[`HL_CTX_SATR_BIT] & ~est_ctx_o[`HL_CTX_ERR_BIT];

endmodule
