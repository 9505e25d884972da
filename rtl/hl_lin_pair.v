// Coupling of stream j into stream i < j.
`include "hl_defs.vh"

module hl_lin_pair #(
    parameter ACC_W = 50,
    parameter T_W   = 36,
    parameter S_W   = 7,
    parameter LAST  = 0    // the result is t of stream i rather than a partial sum
) (
    input  wire                  clk,
    input  wire [           3:0] ph_i,    // cycles c to c + 3 of a vector, c of the real part of x
    input  wire                  sic_i,   // held at c and c + 1
    input  wire [`HL_RTIL_W-1:0] r_i,     // real part at c - 1, imaginary part at c
    input  wire [   `HL_A_W-1:0] a_i,     // at c
    input  wire [   `HL_X_W-1:0] x_i,     // real part at c, imaginary part at c + 1
    input  wire [   2*ACC_W-1:0] base_i,  // at c + 1
    input  wire [       S_W-1:0] s_i,     // real part at c + 2, imaginary part at c + 3
    output wire [   2*ACC_W-1:0] acc_o    // at c + 4 and c + 5
);

  // MMSE takes acc - rtil * x, and SIC takes acc - P * s with P = sat(rnd(rtil * A, 16), 27).
  localparam RW = `HL_RTIL_W;
  localparam XW = `HL_X_W;
  localparam PW = `HL_SICP_W;
  localparam MUL_W = RW + XW;
  localparam MMSE_FRAC = 16;
  localparam P_FRAC = 16;
  localparam P_W = MUL_W - P_FRAC;
  localparam SM_W = PW + S_W;
  localparam signed [MUL_W-1:0] P_HALF = 1 <<< (P_FRAC - 1);
  localparam signed [P_W-1:0] P_MAX = (1 <<< (PW - 1)) - 1;
  localparam signed [P_W-1:0] P_MIN = -P_MAX;
  localparam Q_W = ACC_W - MMSE_FRAC;
  localparam signed [Q_W-1:0] X_MAX = (1 <<< (XW - 1)) - 1;
  localparam signed [Q_W-1:0] X_MIN = -X_MAX;

  // PRODUCTS
  // Product a is rtil_re * x_re then rtil_im * x_im, product b is
  // rtil_im * x_re then rtil_re * x_im; for SIC both take A at cycle c, and
  // the rounding half of P is added in the multiplier.
  reg [RW-1:0] r_c1_reg;
  reg [RW-1:0] r_c1_next;
  reg [RW-1:0] r_c2_reg;
  reg [RW-1:0] r_c2_next;

  always @(*) begin
    r_c1_next = r_i;
    r_c2_next = r_c1_reg;
  end

  always @(posedge clk) begin
    r_c1_reg <= r_c1_next;
    r_c2_reg <= r_c2_next;
  end

  wire signed [   XW-1:0] mul_x = sic_i ? {{(XW - `HL_A_W) {1'b0}}, a_i} : x_i;
  wire signed [   RW-1:0] mul_rb = ph_i[1] ? r_c2_reg : r_i;
  wire signed [MUL_W-1:0] mul_half = sic_i ? P_HALF : {MUL_W{1'b0}};

  reg signed  [MUL_W-1:0] prod_a_reg;
  reg signed  [MUL_W-1:0] prod_a_next;
  reg signed  [MUL_W-1:0] prod_b_reg;
  reg signed  [MUL_W-1:0] prod_b_next;
  reg                     sic_c1_reg;
  reg                     sic_c1_next;
  reg                     sic_c2_reg;
  reg                     sic_c2_next;
  reg                     sic_c3_reg;
  reg                     sic_c3_next;

  always @(*) begin
    prod_a_next = $signed(r_c1_reg) * mul_x + mul_half;
    prod_b_next = mul_rb * mul_x + mul_half;
    sic_c1_next = sic_i;
    sic_c2_next = sic_c1_reg;
    sic_c3_next = sic_c2_reg;
  end

  always @(posedge clk) begin
    prod_a_reg <= prod_a_next;
    prod_b_reg <= prod_b_next;
    sic_c1_reg <= sic_c1_next;
    sic_c2_reg <= sic_c2_next;
    sic_c3_reg <= sic_c3_next;
  end

  // SCALED COUPLING FOR SIC
  reg signed [PW-1:0] p_re_reg;
  reg signed [PW-1:0] p_re_next;
  reg signed [PW-1:0] p_im_reg;
  reg signed [PW-1:0] p_im_next;

  function [PW-1:0] sat_p;
    input signed [P_W-1:0] value;
    begin
      if (value > P_MAX) begin
        sat_p = P_MAX[PW-1:0];
      end else if (value < P_MIN) begin
        sat_p = P_MIN[PW-1:0];
      end else begin
        sat_p = value[PW-1:0];
      end
    end
  endfunction

  always @(*) begin
    p_re_next = p_re_reg;
    p_im_next = p_im_reg;
    if (ph_i[1]) begin
      p_re_next = sat_p(prod_a_reg[MUL_W-1:P_FRAC]);
      p_im_next = sat_p(prod_b_reg[MUL_W-1:P_FRAC]);
    end
  end

  always @(posedge clk) begin
    p_re_reg <= p_re_next;
    p_im_reg <= p_im_next;
  end

  wire signed [ SM_W-1:0] sm_re = p_re_reg * $signed(s_i);
  wire signed [ SM_W-1:0] sm_im = p_im_reg * $signed(s_i);

  // ACCUMULATION
  // At c + 1 the sum starts from the base, at c + 2 it takes the second
  // products; SIC only loads the base at c + 1 and waits for s.
  reg signed  [ACC_W-1:0] acc_re_reg;
  reg signed  [ACC_W-1:0] acc_re_next;
  reg signed  [ACC_W-1:0] acc_im_reg;
  reg signed  [ACC_W-1:0] acc_im_next;
  reg signed  [ACC_W-1:0] start_re;
  reg signed  [ACC_W-1:0] start_im;
  reg signed  [ACC_W-1:0] term_re;
  reg signed  [ACC_W-1:0] term_im;
  reg                     sub_re;

  always @(*) begin
    start_re = ph_i[1] ? $signed(base_i[ACC_W-1:0]) : acc_re_reg;
    start_im = ph_i[1] ? $signed(base_i[2*ACC_W-1:ACC_W]) : acc_im_reg;
    if (sic_c1_reg) begin
      term_re = ph_i[1] ? {ACC_W{1'b0}} : {{(ACC_W - SM_W) {sm_re[SM_W-1]}}, sm_re};
      term_im = ph_i[1] ? {ACC_W{1'b0}} : {{(ACC_W - SM_W) {sm_im[SM_W-1]}}, sm_im};
      sub_re  = 1'b1;
    end else begin
      term_re = {{(ACC_W - MUL_W) {prod_a_reg[MUL_W-1]}}, prod_a_reg};
      term_im = {{(ACC_W - MUL_W) {prod_b_reg[MUL_W-1]}}, prod_b_reg};
      sub_re  = ph_i[1];
    end
    acc_re_next = start_re + (term_re ^ {ACC_W{sub_re}}) + {{(ACC_W - 1) {1'b0}}, sub_re};
    acc_im_next = start_im - term_im;
  end

  always @(posedge clk) begin
    acc_re_reg <= acc_re_next;
    acc_im_reg <= acc_im_next;
  end

  // RESULT
  reg signed [T_W-1:0] sic_re;
  reg signed [T_W-1:0] sic_im;
  reg signed [2*ACC_W-1:0] out_reg;
  reg signed [2*ACC_W-1:0] out_next;

  function [ACC_W-1:0] mmse_t;
    input signed [Q_W-1:0] q;
    begin
      if (q > X_MAX) begin
        mmse_t = {{(ACC_W - Q_W) {1'b0}}, X_MAX};
      end else if (q < X_MIN) begin
        mmse_t = {{(ACC_W - Q_W) {1'b1}}, X_MIN};
      end else begin
        mmse_t = {{(ACC_W - Q_W) {q[Q_W-1]}}, q};
      end
    end
  endfunction

  always @(*) begin
    sic_re   = acc_re_reg[T_W-1:0] + {{(T_W - SM_W) {sm_im[SM_W-1]}}, sm_im};
    sic_im   = acc_im_reg[T_W-1:0] - {{(T_W - SM_W) {sm_re[SM_W-1]}}, sm_re};
    out_next = out_reg;
    if (ph_i[3]) begin
      if (sic_c3_reg) begin
        out_next = {
          {(ACC_W - T_W) {sic_im[T_W-1]}}, sic_im, {(ACC_W - T_W) {sic_re[T_W-1]}}, sic_re
        };
      end else if (LAST != 0) begin
        out_next = {mmse_t(acc_im_reg[ACC_W-1:MMSE_FRAC]), mmse_t(acc_re_reg[ACC_W-1:MMSE_FRAC])};
      end else begin
        out_next = {acc_im_reg, acc_re_reg};
      end
    end
  end

  always @(posedge clk) begin
    out_reg <= out_next;
  end

  wire unused_phase = ph_i[0] ^ ph_i[2];

  assign acc_o = out_reg;

endmodule
