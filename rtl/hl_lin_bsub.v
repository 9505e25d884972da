// Back-substitution of four levels for MMSE and MMSE-SIC, stream 3 first.
`include "hl_defs.vh"

module hl_lin_bsub #(
    parameter HALF_W = 6
) (
    input  wire                   clk,
    input  wire                   det_sic_i,
    input  wire [   `HL_YR_W-1:0] yt_i,
    input  wire [ 4*`HL_GU_W-1:0] gu_i,
    input  wire [6*2*`HL_R_W-1:0] p_i,        // one cycle after yt_i
    input  wire [6*2*`HL_R_W-1:0] rtil_i,
    input  wire [   4*HALF_W-1:0] half_i,
    input  wire [            3:0] bpsk_i,
    input  wire [            3:0] used_i,
    output wire [`HL_EST_U_W-1:0] u_o
);

  localparam XW = `HL_X_W;
  localparam CX = 2 * XW;
  localparam CR = 2 * `HL_R_W;
  localparam CU = 2 * `HL_U_W;
  localparam T_W = XW + 9;  // yt less three P * s terms
  localparam CT = 2 * T_W;
  localparam S_W = 7;  // decisions up to 63
  localparam CS = 2 * S_W;
  localparam ACC_W = 2 * XW + 2;  // three rtil * x terms
  localparam CA = 2 * ACC_W;
  localparam MMSE_FRAC = 16;
  localparam Q_W = ACC_W - MMSE_FRAC;
  localparam CTL_W = `HL_GU_W + HALF_W + 2;

  // Pair order of rtil and P: (0,1) (0,2) (0,3) (1,2) (1,3) (2,3)
  localparam P01 = 0;
  localparam P02 = 1;
  localparam P03 = 2;
  localparam P12 = 3;
  localparam P13 = 4;
  localparam P23 = 5;

  // The MMSE sums start at one half so that the later shift rounds.
  localparam [ACC_W-1:0] ACC_HALF = 1 << (MMSE_FRAC - 1);
  localparam [CA-1:0] ACC_INIT = {ACC_HALF, ACC_HALF};

  function [CT-1:0] widen;
    input [CX-1:0] y;
    begin
      widen = {{(T_W - XW) {y[CX-1]}}, y[CX-1:XW], {(T_W - XW) {y[XW-1]}}, y[XW-1:0]};
    end
  endfunction

  function [CT-1:0] mmse_t;
    input [CX-1:0] y;
    input [2*Q_W-1:0] q;
    reg [CT-1:0] yw;
    begin
      yw = widen(y);
      mmse_t[T_W-1:0] = yw[T_W-1:0] - {{(T_W - Q_W) {q[Q_W-1]}}, q[Q_W-1:0]};
      mmse_t[CT-1:T_W] = yw[CT-1:T_W] - {{(T_W - Q_W) {q[2*Q_W-1]}}, q[2*Q_W-1:Q_W]};
    end
  endfunction

  wire [CTL_W-1:0] ctl[0:3];

  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_ctl
      assign ctl[g] = {used_i[g], bpsk_i[g], half_i[g*HALF_W+:HALF_W], gu_i[g*`HL_GU_W+:`HL_GU_W]};
    end
  endgenerate

  // LEVEL 3
  // A level spends four stages on t, x with partial products, the rounded
  // product, and u with the decision. Inputs are at stage 3, level 3 starts
  // at its second stage, and u of stream 0 is ready at stage 18.
  wire [CX-1:0] x3;
  wire [CU-1:0] u3;
  wire [CS-1:0] s3;

  hl_lin_est #(
      .T_W   (T_W),
      .HALF_W(HALF_W),
      .S_W   (S_W)
  ) u_est3 (
      .clk   (clk),
      .t_i   (widen(yt_i[3*CX+:CX])),
      .gu_i  (ctl[3][`HL_GU_W-1:0]),
      .half_i(ctl[3][`HL_GU_W+:HALF_W]),
      .bpsk_i(ctl[3][CTL_W-2]),
      .used_i(ctl[3][CTL_W-1]),
      .x_o   (x3),
      .u_o   (u3),
      .s_o   (s3)
  );

  wire [3*CR-1:0] r3_s4;

  hl_lin_delay #(
      .WIDTH(3 * CR),
      .DEPTH(1)
  ) u_r3_delay (
      .clk(clk),
      .d_i({rtil_i[P23*CR+:CR], rtil_i[P13*CR+:CR], rtil_i[P03*CR+:CR]}),
      .q_o(r3_s4)
  );

  wire [CA-1:0] m3[0:2];

  generate
    for (g = 0; g < 3; g = g + 1) begin : g_cmac3
      hl_lin_cmac #(
          .ACC_W(ACC_W)
      ) u_cmac (
          .clk   (clk),
          .acc_i (ACC_INIT),
          .rtil_i(r3_s4[g*CR+:CR]),
          .x_i   (x3),
          .acc_o (m3[g])
      );
    end
  endgenerate

  wire [   3*CX-1:0] yt_s6;
  wire               det_s6;
  wire [   3*CR-1:0] p3_s6;
  wire [3*CTL_W-1:0] ctl_s7;

  hl_lin_delay #(
      .WIDTH(3 * CX + 1),
      .DEPTH(3)
  ) u_s6_delay (
      .clk(clk),
      .d_i({yt_i[3*CX-1:0], det_sic_i}),
      .q_o({yt_s6, det_s6})
  );

  hl_lin_delay #(
      .WIDTH(3 * CR),
      .DEPTH(2)
  ) u_p3_delay (
      .clk(clk),
      .d_i({p_i[P23*CR+:CR], p_i[P13*CR+:CR], p_i[P03*CR+:CR]}),
      .q_o(p3_s6)
  );

  hl_lin_delay #(
      .WIDTH(3 * CTL_W),
      .DEPTH(4)
  ) u_ctl_s7_delay (
      .clk(clk),
      .d_i({ctl[2], ctl[1], ctl[0]}),
      .q_o(ctl_s7)
  );

  // LEVEL 2
  wire [CT-1:0] sm3[0:2];

  generate
    for (g = 0; g < 3; g = g + 1) begin : g_smac3
      hl_lin_smac #(
          .T_W(T_W),
          .S_W(S_W)
      ) u_smac (
          .acc_i(widen(yt_s6[g*CX+:CX])),
          .p_i  (p3_s6[g*CR+:CR]),
          .s_i  (s3),
          .acc_o(sm3[g])
      );
    end
  endgenerate

  wire [2*Q_W-1:0] q2 = {m3[2][CA-1:ACC_W+MMSE_FRAC], m3[2][ACC_W-1:MMSE_FRAC]};

  reg [CT-1:0] t2_reg;
  reg [CT-1:0] t2_next;
  reg [CT-1:0] as0_s7_reg;
  reg [CT-1:0] as0_s7_next;
  reg [CT-1:0] as1_s7_reg;
  reg [CT-1:0] as1_s7_next;

  always @(*) begin
    if (det_s6) begin
      t2_next = sm3[2];
    end else begin
      t2_next = mmse_t(yt_s6[2*CX+:CX], q2);
    end
    as0_s7_next = sm3[0];
    as1_s7_next = sm3[1];
  end

  always @(posedge clk) begin
    t2_reg     <= t2_next;
    as0_s7_reg <= as0_s7_next;
    as1_s7_reg <= as1_s7_next;
  end

  wire [CX-1:0] x2;
  wire [CU-1:0] u2;
  wire [CS-1:0] s2;

  hl_lin_est #(
      .T_W   (T_W),
      .HALF_W(HALF_W),
      .S_W   (S_W)
  ) u_est2 (
      .clk   (clk),
      .t_i   (t2_reg),
      .gu_i  (ctl_s7[2*CTL_W+:`HL_GU_W]),
      .half_i(ctl_s7[2*CTL_W+`HL_GU_W+:HALF_W]),
      .bpsk_i(ctl_s7[3*CTL_W-2]),
      .used_i(ctl_s7[3*CTL_W-1]),
      .x_o   (x2),
      .u_o   (u2),
      .s_o   (s2)
  );

  wire [2*CR-1:0] r2_s8;
  wire [2*CA-1:0] m3_s8;

  hl_lin_delay #(
      .WIDTH(2 * CR),
      .DEPTH(5)
  ) u_r2_delay (
      .clk(clk),
      .d_i({rtil_i[P12*CR+:CR], rtil_i[P02*CR+:CR]}),
      .q_o(r2_s8)
  );

  hl_lin_delay #(
      .WIDTH(2 * CA),
      .DEPTH(2)
  ) u_m3_delay (
      .clk(clk),
      .d_i({m3[1], m3[0]}),
      .q_o(m3_s8)
  );

  wire [CA-1:0] m2[0:1];

  generate
    for (g = 0; g < 2; g = g + 1) begin : g_cmac2
      hl_lin_cmac #(
          .ACC_W(ACC_W)
      ) u_cmac (
          .clk   (clk),
          .acc_i (m3_s8[g*CA+:CA]),
          .rtil_i(r2_s8[g*CR+:CR]),
          .x_i   (x2),
          .acc_o (m2[g])
      );
    end
  endgenerate

  wire [   2*CT-1:0] as_s10;
  wire [   2*CX-1:0] yt_s10;
  wire               det_s10;
  wire [   2*CR-1:0] p2_s10;
  wire [2*CTL_W-1:0] ctl_s11;

  hl_lin_delay #(
      .WIDTH(2 * CT),
      .DEPTH(3)
  ) u_as_s10_delay (
      .clk(clk),
      .d_i({as1_s7_reg, as0_s7_reg}),
      .q_o(as_s10)
  );

  hl_lin_delay #(
      .WIDTH(2 * CX + 1),
      .DEPTH(4)
  ) u_s10_delay (
      .clk(clk),
      .d_i({yt_s6[2*CX-1:0], det_s6}),
      .q_o({yt_s10, det_s10})
  );

  hl_lin_delay #(
      .WIDTH(2 * CR),
      .DEPTH(6)
  ) u_p2_delay (
      .clk(clk),
      .d_i({p_i[P12*CR+:CR], p_i[P02*CR+:CR]}),
      .q_o(p2_s10)
  );

  hl_lin_delay #(
      .WIDTH(2 * CTL_W),
      .DEPTH(4)
  ) u_ctl_s11_delay (
      .clk(clk),
      .d_i(ctl_s7[2*CTL_W-1:0]),
      .q_o(ctl_s11)
  );

  // LEVEL 1
  wire [CT-1:0] sm2[0:1];

  generate
    for (g = 0; g < 2; g = g + 1) begin : g_smac2
      hl_lin_smac #(
          .T_W(T_W),
          .S_W(S_W)
      ) u_smac (
          .acc_i(as_s10[g*CT+:CT]),
          .p_i  (p2_s10[g*CR+:CR]),
          .s_i  (s2),
          .acc_o(sm2[g])
      );
    end
  endgenerate

  wire [2*Q_W-1:0] q1 = {m2[1][CA-1:ACC_W+MMSE_FRAC], m2[1][ACC_W-1:MMSE_FRAC]};

  reg [CT-1:0] t1_reg;
  reg [CT-1:0] t1_next;
  reg [CT-1:0] as0_s11_reg;
  reg [CT-1:0] as0_s11_next;

  always @(*) begin
    if (det_s10) begin
      t1_next = sm2[1];
    end else begin
      t1_next = mmse_t(yt_s10[CX+:CX], q1);
    end
    as0_s11_next = sm2[0];
  end

  always @(posedge clk) begin
    t1_reg      <= t1_next;
    as0_s11_reg <= as0_s11_next;
  end

  wire [CX-1:0] x1;
  wire [CU-1:0] u1;
  wire [CS-1:0] s1;

  hl_lin_est #(
      .T_W   (T_W),
      .HALF_W(HALF_W),
      .S_W   (S_W)
  ) u_est1 (
      .clk   (clk),
      .t_i   (t1_reg),
      .gu_i  (ctl_s11[CTL_W+:`HL_GU_W]),
      .half_i(ctl_s11[CTL_W+`HL_GU_W+:HALF_W]),
      .bpsk_i(ctl_s11[2*CTL_W-2]),
      .used_i(ctl_s11[2*CTL_W-1]),
      .x_o   (x1),
      .u_o   (u1),
      .s_o   (s1)
  );

  wire [CR-1:0] r1_s12;
  wire [CA-1:0] m2_s12;
  wire [CA-1:0] m1;

  hl_lin_delay #(
      .WIDTH(CR),
      .DEPTH(9)
  ) u_r1_delay (
      .clk(clk),
      .d_i(rtil_i[P01*CR+:CR]),
      .q_o(r1_s12)
  );

  hl_lin_delay #(
      .WIDTH(CA),
      .DEPTH(2)
  ) u_m2_delay (
      .clk(clk),
      .d_i(m2[0]),
      .q_o(m2_s12)
  );

  hl_lin_cmac #(
      .ACC_W(ACC_W)
  ) u_cmac1 (
      .clk   (clk),
      .acc_i (m2_s12),
      .rtil_i(r1_s12),
      .x_i   (x1),
      .acc_o (m1)
  );

  wire [   CT-1:0] as0_s14;
  wire [   CX-1:0] yt0_s14;
  wire             det_s14;
  wire [   CR-1:0] p1_s14;
  wire [CTL_W-1:0] ctl_s15;

  hl_lin_delay #(
      .WIDTH(CT),
      .DEPTH(3)
  ) u_as_s14_delay (
      .clk(clk),
      .d_i(as0_s11_reg),
      .q_o(as0_s14)
  );

  hl_lin_delay #(
      .WIDTH(CX + 1),
      .DEPTH(4)
  ) u_s14_delay (
      .clk(clk),
      .d_i({yt_s10[CX-1:0], det_s10}),
      .q_o({yt0_s14, det_s14})
  );

  hl_lin_delay #(
      .WIDTH(CR),
      .DEPTH(10)
  ) u_p1_delay (
      .clk(clk),
      .d_i(p_i[P01*CR+:CR]),
      .q_o(p1_s14)
  );

  hl_lin_delay #(
      .WIDTH(CTL_W),
      .DEPTH(4)
  ) u_ctl_s15_delay (
      .clk(clk),
      .d_i(ctl_s11[CTL_W-1:0]),
      .q_o(ctl_s15)
  );

  // LEVEL 0
  wire [CT-1:0] sm1;

  hl_lin_smac #(
      .T_W(T_W),
      .S_W(S_W)
  ) u_smac1 (
      .acc_i(as0_s14),
      .p_i  (p1_s14),
      .s_i  (s1),
      .acc_o(sm1)
  );

  wire [2*Q_W-1:0] q0 = {m1[CA-1:ACC_W+MMSE_FRAC], m1[ACC_W-1:MMSE_FRAC]};

  reg [CT-1:0] t0_reg;
  reg [CT-1:0] t0_next;

  always @(*) begin
    if (det_s14) begin
      t0_next = sm1;
    end else begin
      t0_next = mmse_t(yt0_s14, q0);
    end
  end

  always @(posedge clk) begin
    t0_reg <= t0_next;
  end

  wire [CX-1:0] x0;
  wire [CU-1:0] u0;
  wire [CS-1:0] s0;

  hl_lin_est #(
      .T_W   (T_W),
      .HALF_W(HALF_W),
      .S_W   (S_W)
  ) u_est0 (
      .clk   (clk),
      .t_i   (t0_reg),
      .gu_i  (ctl_s15[`HL_GU_W-1:0]),
      .half_i(ctl_s15[`HL_GU_W+:HALF_W]),
      .bpsk_i(ctl_s15[CTL_W-2]),
      .used_i(ctl_s15[CTL_W-1]),
      .x_o   (x0),
      .u_o   (u0),
      .s_o   (s0)
  );

  // Level 0 feeds no later level, and the last MMSE sums of each level are
  // only read above the rounding point.
  wire unused_level0 = ^{x0, s0, m3[2][ACC_W+MMSE_FRAC-1:ACC_W], m3[2][MMSE_FRAC-1:0],
                         m2[1][ACC_W+MMSE_FRAC-1:ACC_W], m2[1][MMSE_FRAC-1:0],
                         m1[ACC_W+MMSE_FRAC-1:ACC_W], m1[MMSE_FRAC-1:0]};

  // ESTIMATE ALIGNMENT
  wire [CU-1:0] u3_s18;
  wire [CU-1:0] u2_s18;
  wire [CU-1:0] u1_s18;

  hl_lin_delay #(
      .WIDTH(CU),
      .DEPTH(12)
  ) u_u3_delay (
      .clk(clk),
      .d_i(u3),
      .q_o(u3_s18)
  );

  hl_lin_delay #(
      .WIDTH(CU),
      .DEPTH(8)
  ) u_u2_delay (
      .clk(clk),
      .d_i(u2),
      .q_o(u2_s18)
  );

  hl_lin_delay #(
      .WIDTH(CU),
      .DEPTH(4)
  ) u_u1_delay (
      .clk(clk),
      .d_i(u1),
      .q_o(u1_s18)
  );

  assign u_o = {u3_s18, u2_s18, u1_s18, u0};

endmodule
