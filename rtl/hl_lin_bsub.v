// Back-substitution of four levels for MMSE and MMSE-SIC, stream 3 first, one part per cycle.
`include "hl_defs.vh"

module hl_lin_bsub #(
    parameter HALF_W = 6,
    parameter SIDE_W = 5
) (
    input  wire                       clk,
    input  wire [               18:0] vld_i,     // vld_i[k]: a vector entered k cycles ago
    input  wire [      4*`HL_Y_W-1:0] yt_i,      // real parts at 3, imaginary parts at 4
    input  wire [      6*`HL_R_W-1:0] r_i,       // real parts at 0, imaginary parts at 1
    input  wire [`HL_GU_W+SIDE_W-1:0] gain_a_i,  // stream 3 at 2, stream 2 at 3
    input  wire [`HL_GU_W+SIDE_W-1:0] gain_b_i,  // stream 1 at 2, stream 0 at 3
    output wire [    `HL_EST_U_W-1:0] u_o        // at 18
);

  localparam XW = `HL_X_W;
  localparam RW = `HL_R_W;
  localparam UW = `HL_U_W;
  localparam T_W = XW + 9;  // yt less three P * s terms
  localparam S_W = HALF_W + 1;  // decisions up to 63
  localparam ACC_W = 2 * XW + 2;  // three rtil * x terms
  localparam MMSE_FRAC = 16;
  localparam CTL_W = `HL_GU_W + SIDE_W;
  localparam MOD_LSB = `HL_GU_W;
  localparam USED_BIT = `HL_GU_W + `HL_MOD_W;
  localparam SIC_BIT = USED_BIT + 1;

  // Level l takes the real part of t at cycle 3 + 4 * (3 - l).
  localparam C3 = 3;
  localparam C2 = 7;
  localparam C1 = 11;
  localparam C0 = 15;

  // Pair order of rtil: (0,1) (0,2) (0,3) (1,2) (1,3) (2,3)
  localparam P01 = 0;
  localparam P02 = 1;
  localparam P03 = 2;
  localparam P12 = 3;
  localparam P13 = 4;
  localparam P23 = 5;

  genvar g;

  // LEVEL CONTROL
  // Each level holds gu, modulation, use and detector for its two cycles.
  wire [CTL_W-1:0] gain_a_c6;
  wire [CTL_W-1:0] gain_b_c10;
  wire [CTL_W-1:0] gain_b_c14;

  hl_lin_delay #(
      .WIDTH(CTL_W),
      .DEPTH(3)
  ) u_gain_a_delay (
      .clk(clk),
      .d_i(gain_a_i),
      .q_o(gain_a_c6)
  );

  hl_lin_delay #(
      .WIDTH(CTL_W),
      .DEPTH(8)
  ) u_gain_b_delay (
      .clk(clk),
      .d_i(gain_b_i),
      .q_o(gain_b_c10)
  );

  hl_lin_delay #(
      .WIDTH(CTL_W),
      .DEPTH(3)
  ) u_gain_b0_delay (
      .clk(clk),
      .d_i(gain_b_c10),
      .q_o(gain_b_c14)
  );

  reg [CTL_W-1:0] ctl_reg [0:3];
  reg [CTL_W-1:0] ctl_next[0:3];

  always @(*) begin
    ctl_next[3] = vld_i[C3-1] ? gain_a_i : ctl_reg[3];
    ctl_next[2] = vld_i[C2-1] ? gain_a_c6 : ctl_reg[2];
    ctl_next[1] = vld_i[C1-1] ? gain_b_c10 : ctl_reg[1];
    ctl_next[0] = vld_i[C0-1] ? gain_b_c14 : ctl_reg[0];
  end

  always @(posedge clk) begin
    ctl_reg[0] <= ctl_next[0];
    ctl_reg[1] <= ctl_next[1];
    ctl_reg[2] <= ctl_next[2];
    ctl_reg[3] <= ctl_next[3];
  end

  wire [`HL_A_W-1:0] a_lvl[0:3];
  wire [HALF_W-1:0] half_lvl[0:3];
  wire bpsk_lvl[0:3];

  generate
    for (g = 0; g < 4; g = g + 1) begin : g_const
      wire [`HL_INVA_W-2:0] ia_unused;
      wire [19:0] a2m_unused;
      wire [2:0] a2e_unused;

      hl_lin_const #(
          .HALF_W(HALF_W)
      ) u_const (
          .mod_i (ctl_reg[g][MOD_LSB+:`HL_MOD_W]),
          .a_o   (a_lvl[g]),
          .ia_o  (ia_unused),
          .a2m_o (a2m_unused),
          .a2e_o (a2e_unused),
          .half_o(half_lvl[g]),
          .bpsk_o(bpsk_lvl[g])
      );

      wire unused_const = ^{ia_unused, a2m_unused, a2e_unused};
    end
  endgenerate

  // RTIL ALIGNMENT
  // The pairs of level l see their real part one cycle before the level starts.
  wire [3*RW-1:0] r3_lane;
  wire [2*RW-1:0] r2_lane;
  wire [  RW-1:0] r1_lane;

  hl_lin_delay #(
      .WIDTH(3 * RW),
      .DEPTH(C3 - 1)
  ) u_r3_delay (
      .clk(clk),
      .d_i({r_i[P23*RW+:RW], r_i[P13*RW+:RW], r_i[P03*RW+:RW]}),
      .q_o(r3_lane)
  );

  hl_lin_delay #(
      .WIDTH(2 * RW),
      .DEPTH(C2 - 1)
  ) u_r2_delay (
      .clk(clk),
      .d_i({r_i[P12*RW+:RW], r_i[P02*RW+:RW]}),
      .q_o(r2_lane)
  );

  hl_lin_delay #(
      .WIDTH(RW),
      .DEPTH(C1 - 1)
  ) u_r1_delay (
      .clk(clk),
      .d_i(r_i[P01*RW+:RW]),
      .q_o(r1_lane)
  );

  // LEVEL INPUTS
  // Level 3 takes yt; the later levels take t from the last pair of the level above.
  wire [ T_W-1:0] t_lvl[0:3];
  wire [   T_W*2-1:0] t_pair[0:2];
  wire [2*ACC_W-1:0] out01;
  wire [2*ACC_W-1:0] out12;
  wire [2*ACC_W-1:0] out23;

  assign t_lvl[3]  = {{(T_W - XW) {yt_i[3*XW+XW-1]}}, yt_i[3*XW+:XW]};
  assign t_pair[2] = {out23[ACC_W+:T_W], out23[0+:T_W]};
  assign t_pair[1] = {out12[ACC_W+:T_W], out12[0+:T_W]};
  assign t_pair[0] = {out01[ACC_W+:T_W], out01[0+:T_W]};
  assign t_lvl[2]  = vld_i[C2+1] ? t_pair[2][T_W+:T_W] : t_pair[2][0+:T_W];
  assign t_lvl[1]  = vld_i[C1+1] ? t_pair[1][T_W+:T_W] : t_pair[1][0+:T_W];
  assign t_lvl[0]  = vld_i[C0+1] ? t_pair[0][T_W+:T_W] : t_pair[0][0+:T_W];

  wire unused_pair_top = ^{out01[ACC_W-1:T_W], out01[2*ACC_W-1:ACC_W+T_W],
                           out12[ACC_W-1:T_W], out12[2*ACC_W-1:ACC_W+T_W],
                           out23[ACC_W-1:T_W], out23[2*ACC_W-1:ACC_W+T_W]};

  // Level 3 starts from yt of streams 0 to 2 at cycle 4, shifted for MMSE so
  // that the later shift rounds: (yt << 16) + 2^15 - 1 - sum, then >> 16.
  reg [3*XW-1:0] yt_c4_reg;
  reg [3*XW-1:0] yt_c4_next;

  always @(*) begin
    yt_c4_next = yt_i[3*XW-1:0];
  end

  always @(posedge clk) begin
    yt_c4_reg <= yt_c4_next;
  end

  wire [2*ACC_W-1:0] base3[0:2];

  generate
    for (g = 0; g < 3; g = g + 1) begin : g_base
      wire [XW-1:0] y_re = yt_c4_reg[g*XW+:XW];
      wire [XW-1:0] y_im = yt_i[g*XW+:XW];
      wire sic = ctl_reg[3][SIC_BIT];
      wire [ACC_W-1:0] b_re = sic ? {{(ACC_W - XW) {y_re[XW-1]}}, y_re}
          : {{(ACC_W - XW - MMSE_FRAC) {y_re[XW-1]}}, y_re, {1'b0, {(MMSE_FRAC - 1) {1'b1}}}};
      wire [ACC_W-1:0] b_im = sic ? {{(ACC_W - XW) {y_im[XW-1]}}, y_im}
          : {{(ACC_W - XW - MMSE_FRAC) {y_im[XW-1]}}, y_im, {1'b0, {(MMSE_FRAC - 1) {1'b1}}}};
      assign base3[g] = {b_im, b_re};
    end
  endgenerate

  // ESTIMATES
  wire [ UW-1:0] u_lane[0:3];
  wire [S_W-1:0] s_lane[0:3];
  localparam [4*5-1:0] START = {5'd3, 5'd7, 5'd11, 5'd15};

  generate
    for (g = 0; g < 4; g = g + 1) begin : g_est
      localparam C = START[g*5+:5];

      hl_lin_est #(
          .T_W   (T_W),
          .HALF_W(HALF_W),
          .S_W   (S_W)
      ) u_est (
          .clk   (clk),
          .t_i   (t_lvl[g]),
          .gu_i  (ctl_reg[g][`HL_GU_W-1:0]),
          .half_i(half_lvl[g]),
          .bpsk_i(bpsk_lvl[g]),
          .used_i(ctl_reg[g][USED_BIT]),
          .im_i  (vld_i[C+1]),
          .u_o   (u_lane[g]),
          .s_o   (s_lane[g])
      );
    end
  endgenerate

  // LEVEL 3 PAIRS
  wire [2*ACC_W-1:0] out03;
  wire [2*ACC_W-1:0] out13;

  hl_lin_pair #(
      .ACC_W(ACC_W),
      .T_W  (T_W),
      .S_W  (S_W),
      .LAST (0)
  ) u_pair03 (
      .clk   (clk),
      .ph_i  (vld_i[C3+:4]),
      .sic_i (ctl_reg[3][SIC_BIT]),
      .r_i   (r3_lane[0*RW+:RW]),
      .a_i   (a_lvl[3]),
      .x_i   (t_lvl[3][XW-1:0]),
      .base_i(base3[0]),
      .s_i   (s_lane[3]),
      .acc_o (out03)
  );

  hl_lin_pair #(
      .ACC_W(ACC_W),
      .T_W  (T_W),
      .S_W  (S_W),
      .LAST (0)
  ) u_pair13 (
      .clk   (clk),
      .ph_i  (vld_i[C3+:4]),
      .sic_i (ctl_reg[3][SIC_BIT]),
      .r_i   (r3_lane[1*RW+:RW]),
      .a_i   (a_lvl[3]),
      .x_i   (t_lvl[3][XW-1:0]),
      .base_i(base3[1]),
      .s_i   (s_lane[3]),
      .acc_o (out13)
  );

  hl_lin_pair #(
      .ACC_W(ACC_W),
      .T_W  (T_W),
      .S_W  (S_W),
      .LAST (1)
  ) u_pair23 (
      .clk   (clk),
      .ph_i  (vld_i[C3+:4]),
      .sic_i (ctl_reg[3][SIC_BIT]),
      .r_i   (r3_lane[2*RW+:RW]),
      .a_i   (a_lvl[3]),
      .x_i   (t_lvl[3][XW-1:0]),
      .base_i(base3[2]),
      .s_i   (s_lane[3]),
      .acc_o (out23)
  );

  // LEVEL 2 PAIRS
  wire [2*ACC_W-1:0] out02;

  hl_lin_pair #(
      .ACC_W(ACC_W),
      .T_W  (T_W),
      .S_W  (S_W),
      .LAST (0)
  ) u_pair02 (
      .clk   (clk),
      .ph_i  (vld_i[C2+:4]),
      .sic_i (ctl_reg[2][SIC_BIT]),
      .r_i   (r2_lane[0*RW+:RW]),
      .a_i   (a_lvl[2]),
      .x_i   (t_lvl[2][XW-1:0]),
      .base_i(out03),
      .s_i   (s_lane[2]),
      .acc_o (out02)
  );

  hl_lin_pair #(
      .ACC_W(ACC_W),
      .T_W  (T_W),
      .S_W  (S_W),
      .LAST (1)
  ) u_pair12 (
      .clk   (clk),
      .ph_i  (vld_i[C2+:4]),
      .sic_i (ctl_reg[2][SIC_BIT]),
      .r_i   (r2_lane[1*RW+:RW]),
      .a_i   (a_lvl[2]),
      .x_i   (t_lvl[2][XW-1:0]),
      .base_i(out13),
      .s_i   (s_lane[2]),
      .acc_o (out12)
  );

  // LEVEL 1 PAIR
  hl_lin_pair #(
      .ACC_W(ACC_W),
      .T_W  (T_W),
      .S_W  (S_W),
      .LAST (1)
  ) u_pair01 (
      .clk   (clk),
      .ph_i  (vld_i[C1+:4]),
      .sic_i (ctl_reg[1][SIC_BIT]),
      .r_i   (r1_lane),
      .a_i   (a_lvl[1]),
      .x_i   (t_lvl[1][XW-1:0]),
      .base_i(out02),
      .s_i   (s_lane[1]),
      .acc_o (out01)
  );

  // Level 0 feeds no later level.
  wire unused_level0 = ^{s_lane[0], a_lvl[0], ctl_reg[0][SIC_BIT]};

  // ESTIMATE ALIGNMENT
  // Each lane carries the real part, then the imaginary part one cycle later.
  wire [UW-1:0] u_im_c18[0:3];
  reg [UW-1:0] u_re_reg[0:3];
  reg [UW-1:0] u_re_next[0:3];

  assign u_im_c18[0] = u_lane[0];

  generate
    for (g = 1; g < 4; g = g + 1) begin : g_u_delay
      hl_lin_delay #(
          .WIDTH(UW),
          .DEPTH(4 * g)
      ) u_u_delay (
          .clk(clk),
          .d_i(u_lane[g]),
          .q_o(u_im_c18[g])
      );
    end
  endgenerate

  always @(*) begin
    u_re_next[0] = u_im_c18[0];
    u_re_next[1] = u_im_c18[1];
    u_re_next[2] = u_im_c18[2];
    u_re_next[3] = u_im_c18[3];
  end

  always @(posedge clk) begin
    u_re_reg[0] <= u_re_next[0];
    u_re_reg[1] <= u_re_next[1];
    u_re_reg[2] <= u_re_next[2];
    u_re_reg[3] <= u_re_next[3];
  end

  assign u_o = {
    u_im_c18[3],
    u_re_reg[3],
    u_im_c18[2],
    u_re_reg[2],
    u_im_c18[1],
    u_re_reg[1],
    u_im_c18[0],
    u_re_reg[0]
  };

endmodule
