// Linear detection of one received vector: yt, gains, back-substitution and lattice estimate.
`include "hl_defs.vh"

module hl_lin (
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

  localparam LATENCY = 18;
  localparam STREAMS = 4;
  localparam PAIRS = 6;
  localparam HALF_W = 6;
  localparam CY = 2 * `HL_Y_W;
  localparam CR = 2 * `HL_R_W;
  localparam MOD_FIELD_W = STREAMS * `HL_MOD_W;

  integer i;

  // CONTEXT FIELDS
  wire [`HL_DET_W-1:0] det = vec_ctx_i[`HL_CTX_MW_LSB+`HL_MW_DET_LSB+:`HL_DET_W];
  wire [MOD_FIELD_W-1:0] mods = vec_ctx_i[`HL_CTX_MW_LSB+`HL_MW_MOD_LSB+:MOD_FIELD_W];
  wire [`HL_SCALE_W-1:0] scale = vec_ctx_i[`HL_CTX_MW_LSB+`HL_MW_SCALE_LSB+:`HL_SCALE_W];
  wire [1:0] nss_m1 = vec_ctx_i[`HL_CTX_NSS_LSB+:2];
  wire [`HL_PERM_W-1:0] perm = vec_rgrp_i[`HL_RGRP_PERM_LSB+:`HL_PERM_W];
  wire det_sic = det == `HL_DET_SIC;

  // STREAM CONSTANTS
  wire [`HL_A_W-1:0] a_dec[0:STREAMS-1];
  wire [`HL_INVA_W-1:0] ia_dec[0:STREAMS-1];
  wire [`HL_A2_W-1:0] a2_dec[0:STREAMS-1];
  wire [HALF_W-1:0] half_dec[0:STREAMS-1];
  wire bpsk_dec[0:STREAMS-1];

  genvar g;
  generate
    for (g = 0; g < STREAMS; g = g + 1) begin : g_const
      hl_lin_const #(
          .HALF_W(HALF_W)
      ) u_const (
          .mod_i (mods[perm[2*g+:2]*`HL_MOD_W+:`HL_MOD_W]),
          .a_o   (a_dec[g]),
          .ia_o  (ia_dec[g]),
          .a2_o  (a2_dec[g]),
          .half_o(half_dec[g]),
          .bpsk_o(bpsk_dec[g])
      );
    end
  endgenerate

  // FIRST STAGE
  reg [       `HL_A_W-1:0] a_reg        [0:STREAMS-1];
  reg [       `HL_A_W-1:0] a_next       [0:STREAMS-1];
  reg [    `HL_INVA_W-1:0] ia_reg       [0:STREAMS-1];
  reg [    `HL_INVA_W-1:0] ia_next      [0:STREAMS-1];
  reg [      `HL_A2_W-1:0] a2_reg       [0:STREAMS-1];
  reg [      `HL_A2_W-1:0] a2_next      [0:STREAMS-1];
  reg [     `HL_UNB_W-1:0] unb_reg      [0:STREAMS-1];
  reg [     `HL_UNB_W-1:0] unb_next     [0:STREAMS-1];
  reg [    `HL_SINR_W-1:0] sinr_reg     [0:STREAMS-1];
  reg [    `HL_SINR_W-1:0] sinr_next    [0:STREAMS-1];
  reg [STREAMS*HALF_W-1:0] half_reg;
  reg [STREAMS*HALF_W-1:0] half_next;
  reg [       STREAMS-1:0] bpsk_reg;
  reg [       STREAMS-1:0] bpsk_next;
  reg [       STREAMS-1:0] used_reg;
  reg [       STREAMS-1:0] used_next;
  reg [   `HL_SCALE_W-1:0] scale_reg;
  reg [   `HL_SCALE_W-1:0] scale_next;
  reg                      det_sic_reg;
  reg                      det_sic_next;
  reg [      PAIRS*CR-1:0] rtil_reg;
  reg [      PAIRS*CR-1:0] rtil_next;

  always @(*) begin
    for (i = 0; i < STREAMS; i = i + 1) begin
      a_next[i] = a_dec[i];
      ia_next[i] = ia_dec[i];
      a2_next[i] = a2_dec[i];
      half_next[i*HALF_W+:HALF_W] = half_dec[i];
      bpsk_next[i] = bpsk_dec[i];
      used_next[i] = i <= nss_m1;
      if (det_sic) begin
        unb_next[i]  = vec_rgrp_i[`HL_RGRP_UNBS_LSB+i*`HL_UNB_W+:`HL_UNB_W];
        sinr_next[i] = vec_rgrp_i[`HL_RGRP_SINRS_LSB+i*`HL_SINR_W+:`HL_SINR_W];
      end else begin
        unb_next[i]  = vec_rgrp_i[`HL_RGRP_UNBM_LSB+i*`HL_UNB_W+:`HL_UNB_W];
        sinr_next[i] = vec_rgrp_i[`HL_RGRP_SINRM_LSB+i*`HL_SINR_W+:`HL_SINR_W];
      end
    end
    scale_next   = scale;
    det_sic_next = det_sic;
    rtil_next    = vec_rgrp_i[`HL_RGRP_RTIL_LSB+:PAIRS*CR];
  end

  always @(posedge clk) begin
    for (i = 0; i < STREAMS; i = i + 1) begin
      a_reg[i]    <= a_next[i];
      ia_reg[i]   <= ia_next[i];
      a2_reg[i]   <= a2_next[i];
      unb_reg[i]  <= unb_next[i];
      sinr_reg[i] <= sinr_next[i];
    end
    half_reg    <= half_next;
    bpsk_reg    <= bpsk_next;
    used_reg    <= used_next;
    scale_reg   <= scale_next;
    det_sic_reg <= det_sic_next;
    rtil_reg    <= rtil_next;
  end

  // SCALED SAMPLES AND GAINS
  wire [        `HL_YR_W-1:0] yt_s3;
  wire [         STREAMS-1:0] yt_sat_s3;
  wire [STREAMS*`HL_GU_W-1:0] gu_s3;
  wire [    `HL_EST_GL_W-1:0] gl_s5;

  generate
    for (g = 0; g < STREAMS; g = g + 1) begin : g_stream
      hl_lin_yt u_yt (
          .clk   (clk),
          .yr_i  (vec_yr_i[g*CY+:CY]),
          .rinv_i(vec_rgrp_i[`HL_RGRP_RINV_LSB+g*`HL_RINV_W+:`HL_RINV_W]),
          .yt_o  (yt_s3[g*CY+:CY]),
          .sat_o (yt_sat_s3[g])
      );

      hl_lin_gain u_gain (
          .clk    (clk),
          .unb_i  (unb_reg[g]),
          .ia_i   (ia_reg[g]),
          .sinr_i (sinr_reg[g]),
          .a2_i   (a2_reg[g]),
          .scale_i(scale_reg),
          .gu_o   (gu_s3[g*`HL_GU_W+:`HL_GU_W]),
          .gl_o   (gl_s5[g*`HL_GL_W+:`HL_GL_W])
      );
    end
  endgenerate

  // COUPLING TERMS FOR SIC
  // Pair (k, j) is scaled by the constant of stream j.
  wire [PAIRS*CR-1:0] p_s4;

  hl_lin_pmul u_pmul01 (
      .clk   (clk),
      .rtil_i(rtil_reg[0*CR+:CR]),
      .a_i   (a_reg[1]),
      .p_o   (p_s4[0*CR+:CR])
  );

  hl_lin_pmul u_pmul02 (
      .clk   (clk),
      .rtil_i(rtil_reg[1*CR+:CR]),
      .a_i   (a_reg[2]),
      .p_o   (p_s4[1*CR+:CR])
  );

  hl_lin_pmul u_pmul03 (
      .clk   (clk),
      .rtil_i(rtil_reg[2*CR+:CR]),
      .a_i   (a_reg[3]),
      .p_o   (p_s4[2*CR+:CR])
  );

  hl_lin_pmul u_pmul12 (
      .clk   (clk),
      .rtil_i(rtil_reg[3*CR+:CR]),
      .a_i   (a_reg[2]),
      .p_o   (p_s4[3*CR+:CR])
  );

  hl_lin_pmul u_pmul13 (
      .clk   (clk),
      .rtil_i(rtil_reg[4*CR+:CR]),
      .a_i   (a_reg[3]),
      .p_o   (p_s4[4*CR+:CR])
  );

  hl_lin_pmul u_pmul23 (
      .clk   (clk),
      .rtil_i(rtil_reg[5*CR+:CR]),
      .a_i   (a_reg[3]),
      .p_o   (p_s4[5*CR+:CR])
  );

  // BACK-SUBSTITUTION
  wire [      PAIRS*CR-1:0] rtil_s3;
  wire [STREAMS*HALF_W-1:0] half_s3;
  wire [       STREAMS-1:0] bpsk_s3;
  wire [       STREAMS-1:0] used_s3;
  wire                      det_sic_s3;

  hl_lin_delay #(
      .WIDTH(PAIRS * CR + STREAMS * HALF_W + 2 * STREAMS + 1),
      .DEPTH(2)
  ) u_s3_delay (
      .clk(clk),
      .d_i({rtil_reg, half_reg, bpsk_reg, used_reg, det_sic_reg}),
      .q_o({rtil_s3, half_s3, bpsk_s3, used_s3, det_sic_s3})
  );

  hl_lin_bsub #(
      .HALF_W(HALF_W)
  ) u_bsub (
      .clk      (clk),
      .det_sic_i(det_sic_s3),
      .yt_i     (yt_s3),
      .gu_i     (gu_s3),
      .p_i      (p_s4),
      .rtil_i   (rtil_s3),
      .half_i   (half_s3),
      .bpsk_i   (bpsk_s3),
      .used_i   (used_s3),
      .u_o      (est_u_o)
  );

  // CONTEXT ALIGNMENT
  wire [`HL_CTX_W-1:0] ctx_s3;
  wire                 sat_rot_s3 = (ctx_s3[`HL_CTX_SATR_BIT] | (|(yt_sat_s3 & used_s3)))
      & ~ctx_s3[`HL_CTX_ERR_BIT];
  wire sat_rot_s18;

  hl_lin_delay #(
      .WIDTH(`HL_CTX_W),
      .DEPTH(3)
  ) u_ctx_s3_delay (
      .clk(clk),
      .d_i(vec_ctx_i),
      .q_o(ctx_s3)
  );

  hl_lin_delay #(
      .WIDTH(`HL_CTX_W + 1),
      .DEPTH(LATENCY - 3)
  ) u_ctx_delay (
      .clk(clk),
      .d_i({ctx_s3, sat_rot_s3}),
      .q_o({est_ctx_o, sat_rot_s18})
  );

  hl_lin_delay #(
      .WIDTH(`HL_PERM_W),
      .DEPTH(LATENCY)
  ) u_perm_delay (
      .clk(clk),
      .d_i(perm),
      .q_o(est_perm_o)
  );

  hl_lin_delay #(
      .WIDTH(`HL_EST_GL_W),
      .DEPTH(LATENCY - 5)
  ) u_gl_delay (
      .clk(clk),
      .d_i(gl_s5),
      .q_o(est_gl_o)
  );

  // VALID PIPE
  reg [LATENCY-1:0] valid_reg;
  reg [LATENCY-1:0] valid_next;

  always @(*) begin
    valid_next = {valid_reg[LATENCY-2:0], vec_valid_i};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {LATENCY{1'b0}};
    end else begin
      valid_reg <= valid_next;
    end
  end

  assign est_valid_o  = valid_reg[LATENCY-1];
  assign ev_sat_rot_o = valid_reg[LATENCY-1] & sat_rot_s18;

endmodule
