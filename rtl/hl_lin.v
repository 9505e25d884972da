// Linear detection of one received vector: yt, gains, back-substitution and lattice estimate.
`include "hl_defs.vh"

module hl_lin (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    vec_valid_i,
    input  wire [   `HL_CTX_W-1:0] vec_ctx_i,
    input  wire [    `HL_YR_W-1:0] vec_yr_i,
    input  wire [  `HL_RGRP_W-1:0] vec_rgrp_i,
    output wire [             7:0] yt_sign_o,    // 5 cycles after vec_valid_i
    output wire                    est_valid_o,
    output wire [   `HL_CTX_W-1:0] est_ctx_o,
    output wire [ `HL_EST_U_W-1:0] est_u_o,
    output wire [`HL_EST_GL_W-1:0] est_gl_o,
    output wire [  `HL_PERM_W-1:0] est_perm_o,
    output wire                    ev_sat_rot_o
);

  // A vector arrives at most every second cycle, so most units take the real
  // part of a vector, or a first stream, in one cycle and the rest in the next.
  localparam LATENCY = 18;
  localparam STREAMS = 4;
  localparam PAIRS = 6;
  localparam HALF_W = 6;
  localparam SIDE_W = `HL_MOD_W + 2;
  localparam YW = `HL_Y_W;
  localparam RW = `HL_R_W;
  localparam GL_LANE_W = `HL_SCALE_W + 2 * `HL_MOD_W + 2 * `HL_SINR_W;
  localparam GL_DELAY = LATENCY - 5;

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
  wire [1:0] nss_m1 = vec_ctx_i[`HL_CTX_NSS_LSB+:2];
  wire [`HL_PERM_W-1:0] perm = vec_rgrp_i[`HL_RGRP_PERM_LSB+:`HL_PERM_W];
  wire sic = det == `HL_DET_SIC;

  reg [STREAMS*`HL_MOD_W-1:0] modp;
  reg [STREAMS*`HL_UNB_W-1:0] unb;
  reg [STREAMS*`HL_SINR_W-1:0] sinr;
  reg [STREAMS-1:0] used;

  always @(*) begin
    for (i = 0; i < STREAMS; i = i + 1) begin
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
  reg [        STREAMS*YW-1:0] yr_im_c1_reg;
  reg [        STREAMS*YW-1:0] yr_im_c1_next;
  reg [STREAMS*`HL_RINV_W-1:0] rinv_c1_reg;
  reg [STREAMS*`HL_RINV_W-1:0] rinv_c1_next;
  reg [          PAIRS*RW-1:0] r_im_c1_reg;
  reg [          PAIRS*RW-1:0] r_im_c1_next;
  reg [ STREAMS*`HL_UNB_W-1:0] unb_c1_reg;
  reg [ STREAMS*`HL_UNB_W-1:0] unb_c1_next;
  reg [ STREAMS*`HL_MOD_W-1:0] mod_c1_reg;
  reg [ STREAMS*`HL_MOD_W-1:0] mod_c1_next;
  reg [           STREAMS-1:0] used_c1_reg;
  reg [           STREAMS-1:0] used_c1_next;
  reg                          sic_c1_reg;
  reg                          sic_c1_next;
  reg [      2*`HL_SINR_W-1:0] sinr_c1_reg;
  reg [      2*`HL_SINR_W-1:0] sinr_c1_next;
  reg [        `HL_PERM_W-1:0] perm_c1_reg;
  reg [        `HL_PERM_W-1:0] perm_c1_next;
  reg [       2*`HL_UNB_W-1:0] unb_c2_reg;
  reg [       2*`HL_UNB_W-1:0] unb_c2_next;
  reg [       2*`HL_MOD_W-1:0] mod_c2_reg;
  reg [       2*`HL_MOD_W-1:0] mod_c2_next;
  reg [                   1:0] used_c2_reg;
  reg [                   1:0] used_c2_next;
  reg                          sic_c2_reg;
  reg                          sic_c2_next;

  always @(*) begin
    for (i = 0; i < STREAMS; i = i + 1) begin
      yr_im_c1_next[i*YW+:YW] = vec_yr_i[2*i*YW+YW+:YW];
    end
    for (i = 0; i < PAIRS; i = i + 1) begin
      r_im_c1_next[i*RW+:RW] = vec_rgrp_i[`HL_RGRP_RTIL_LSB+2*i*RW+RW+:RW];
    end
    rinv_c1_next = vec_rgrp_i[`HL_RGRP_RINV_LSB+:STREAMS*`HL_RINV_W];
    unb_c1_next  = unb;
    mod_c1_next  = modp;
    used_c1_next = used;
    sic_c1_next  = sic;
    sinr_c1_next = sinr[2*`HL_SINR_W-1:0];
    perm_c1_next = perm;
    unb_c2_next  = {unb_c1_reg[2*`HL_UNB_W+:`HL_UNB_W], unb_c1_reg[0+:`HL_UNB_W]};
    mod_c2_next  = {mod_c1_reg[2*`HL_MOD_W+:`HL_MOD_W], mod_c1_reg[0+:`HL_MOD_W]};
    used_c2_next = {used_c1_reg[2], used_c1_reg[0]};
    sic_c2_next  = sic_c1_reg;
  end

  always @(posedge clk) begin
    yr_im_c1_reg <= yr_im_c1_next;
    rinv_c1_reg  <= rinv_c1_next;
    r_im_c1_reg  <= r_im_c1_next;
    unb_c1_reg   <= unb_c1_next;
    mod_c1_reg   <= mod_c1_next;
    used_c1_reg  <= used_c1_next;
    sic_c1_reg   <= sic_c1_next;
    sinr_c1_reg  <= sinr_c1_next;
    perm_c1_reg  <= perm_c1_next;
    unb_c2_reg   <= unb_c2_next;
    mod_c2_reg   <= mod_c2_next;
    used_c2_reg  <= used_c2_next;
    sic_c2_reg   <= sic_c2_next;
  end

  // SCALED SAMPLES
  // Real parts at cycle 0 from the ports, imaginary parts at cycle 1.
  wire [STREAMS*YW-1:0] yt_lane;
  wire [   STREAMS-1:0] yt_sat;

  generate
    for (g = 0; g < STREAMS; g = g + 1) begin : g_yt
      hl_lin_yt u_yt (
          .clk(clk),
          .y_i(vld[1] ? yr_im_c1_reg[g*YW+:YW] : vec_yr_i[2*g*YW+:YW]),
          .rinv_i(vld[1] ? rinv_c1_reg[g*`HL_RINV_W+:`HL_RINV_W]
              : vec_rgrp_i[`HL_RGRP_RINV_LSB+g*`HL_RINV_W+:`HL_RINV_W]),
          .used_i(vld[1] ? used_c1_reg[g] : used[g]),
          .yt_o(yt_lane[g*YW+:YW]),
          .sat_o(yt_sat[g])
      );
    end
  endgenerate

  // The flag of the real parts at cycle 3 joins that of the imaginary parts.
  reg sat_c4_reg;
  reg sat_c4_next;
  reg sat_c5_reg;
  reg sat_c5_next;

  always @(*) begin
    sat_c4_next = |yt_sat;
    sat_c5_next = sat_c4_reg | (|yt_sat);
  end

  always @(posedge clk) begin
    sat_c4_reg <= sat_c4_next;
    sat_c5_reg <= sat_c5_next;
  end

  wire sat_c18;

  hl_lin_delay #(
      .WIDTH(1),
      .DEPTH(LATENCY - 5)
  ) u_sat_delay (
      .clk(clk),
      .d_i(sat_c5_reg),
      .q_o(sat_c18)
  );

  // YT SIGNS
  // Held until the next vector, so the tree search may sample them late.
  reg [STREAMS-1:0] yt_re_sign_reg;
  reg [STREAMS-1:0] yt_re_sign_next;
  reg [2*STREAMS-1:0] yt_sign_reg;
  reg [2*STREAMS-1:0] yt_sign_next;

  always @(*) begin
    yt_re_sign_next = yt_re_sign_reg;
    yt_sign_next = yt_sign_reg;
    for (i = 0; i < STREAMS; i = i + 1) begin
      if (vld[3]) begin
        yt_re_sign_next[i] = yt_lane[i*YW+YW-1];
      end
      if (vld[4]) begin
        yt_sign_next[2*i] = yt_re_sign_reg[i];
        yt_sign_next[2*i+1] = yt_lane[i*YW+YW-1];
      end
    end
  end

  always @(posedge clk) begin
    yt_re_sign_reg <= yt_re_sign_next;
    yt_sign_reg <= yt_sign_next;
  end

  assign yt_sign_o = yt_sign_reg;

  // LATTICE GAINS
  // Unit a takes stream 3 at cycle 1 and stream 2 at cycle 2, unit b streams 1 and 0.
  wire [`HL_UNB_W-1:0] gu_unb[0:1];
  wire [`HL_MOD_W-1:0] gu_mod[0:1];
  wire [SIDE_W-1:0] gu_side[0:1];
  wire [`HL_GU_W+SIDE_W-1:0] gain_lane[0:1];

  generate
    for (g = 0; g < 2; g = g + 1) begin : g_gain
      wire [`HL_A_W-1:0] a_unused;
      wire [`HL_INVA_W-2:0] ia;
      wire [19:0] a2m_unused;
      wire [2:0] a2e_unused;
      wire [HALF_W-1:0] half_unused;
      wire bpsk_unused;
      wire [`HL_GU_W-1:0] gu;
      wire [SIDE_W-1:0] side;

      assign gu_unb[g] = vld[2] ? unb_c2_reg[(1-g)*`HL_UNB_W+:`HL_UNB_W]
          : unb_c1_reg[(3-2*g)*`HL_UNB_W+:`HL_UNB_W];
      assign gu_mod[g] = vld[2] ? mod_c2_reg[(1-g)*`HL_MOD_W+:`HL_MOD_W]
          : mod_c1_reg[(3-2*g)*`HL_MOD_W+:`HL_MOD_W];
      assign gu_side[g] = vld[2] ? {sic_c2_reg, used_c2_reg[1-g], gu_mod[g]}
          : {sic_c1_reg, used_c1_reg[3-2*g], gu_mod[g]};

      hl_lin_const #(
          .HALF_W(HALF_W)
      ) u_const (
          .mod_i (gu_mod[g]),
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
          .unb_i (gu_unb[g]),
          .ia_i  (ia),
          .side_i(gu_side[g]),
          .gu_o  (gu),
          .side_o(side)
      );

      assign gain_lane[g] = {side, gu};
    end
  endgenerate

  // BACK-SUBSTITUTION
  reg [PAIRS*RW-1:0] r_lane;

  always @(*) begin
    for (i = 0; i < PAIRS; i = i + 1) begin
      if (vld[1]) begin
        r_lane[i*RW+:RW] = r_im_c1_reg[i*RW+:RW];
      end else begin
        r_lane[i*RW+:RW] = vec_rgrp_i[`HL_RGRP_RTIL_LSB+2*i*RW+:RW];
      end
    end
  end

  hl_lin_bsub #(
      .HALF_W(HALF_W),
      .SIDE_W(SIDE_W)
  ) u_bsub (
      .clk     (clk),
      .vld_i   (vld),
      .yt_i    (yt_lane),
      .r_i     (r_lane),
      .gain_a_i(gain_lane[0]),
      .gain_b_i(gain_lane[1]),
      .u_o     (est_u_o)
  );

  // LLR GAINS
  // Streams 3 and 2 pass the register file at cycle 0, streams 1 and 0 with
  // the permutation at cycle 1, and come out at cycles 13 and 14.
  wire [GL_LANE_W-1:0] gl_in = vld[1]
      ? {perm_c1_reg, mod_c1_reg[0+:2*`HL_MOD_W], sinr_c1_reg}
      : {scale, modp[2*`HL_MOD_W+:2*`HL_MOD_W], sinr[2*`HL_SINR_W+:2*`HL_SINR_W]};
  wire [GL_LANE_W-1:0] gl_lane;

  hl_lin_rdelay #(
      .WIDTH(GL_LANE_W),
      .DEPTH(GL_DELAY)
  ) u_gl_rdelay (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (gl_in),
      .q_o  (gl_lane)
  );

  localparam TAG_LSB = 2 * `HL_SINR_W + 2 * `HL_MOD_W;

  reg [`HL_SCALE_W-1:0] scale_c14_reg;
  reg [`HL_SCALE_W-1:0] scale_c14_next;

  always @(*) begin
    scale_c14_next = gl_lane[TAG_LSB+:`HL_SCALE_W];
  end

  always @(posedge clk) begin
    scale_c14_reg <= scale_c14_next;
  end

  wire [`HL_SCALE_W-1:0] gl_scale = vld[GL_DELAY+1] ? scale_c14_reg : gl_lane[TAG_LSB+:`HL_SCALE_W];
  wire [`HL_GL_W-1:0] gl_lane_out[0:1];

  generate
    for (g = 0; g < 2; g = g + 1) begin : g_gl
      hl_lin_gl u_gl (
          .clk    (clk),
          .sinr_i (gl_lane[g*`HL_SINR_W+:`HL_SINR_W]),
          .scale_i(gl_scale),
          .mod_i  (gl_lane[2*`HL_SINR_W+g*`HL_MOD_W+:`HL_MOD_W]),
          .gl_o   (gl_lane_out[g])
      );
    end
  endgenerate

  reg [2*`HL_GL_W-1:0] gl_hi_reg;
  reg [2*`HL_GL_W-1:0] gl_hi_next;

  always @(*) begin
    gl_hi_next = {gl_lane_out[1], gl_lane_out[0]};
  end

  always @(posedge clk) begin
    gl_hi_reg <= gl_hi_next;
  end

  assign est_gl_o = {gl_hi_reg, gl_lane_out[1], gl_lane_out[0]};

  hl_lin_delay #(
      .WIDTH(`HL_PERM_W),
      .DEPTH(LATENCY - GL_DELAY - 1)
  ) u_perm_delay (
      .clk(clk),
      .d_i(gl_lane[TAG_LSB+:`HL_PERM_W]),
      .q_o(est_perm_o)
  );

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

  assign est_valid_o = vld[LATENCY];
  assign ev_sat_rot_o = vld[LATENCY] & (est_ctx_o[`HL_CTX_SATR_BIT] | sat_c18)
      & ~est_ctx_o[`HL_CTX_ERR_BIT];

endmodule
