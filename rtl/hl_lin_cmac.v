// Two-stage complex multiply-accumulate acc + rtil * x of the MMSE substitution.
`include "hl_defs.vh"

module hl_lin_cmac #(
    parameter ACC_W = 42
) (
    input  wire                 clk,
    input  wire [  2*ACC_W-1:0] acc_i,
    input  wire [2*`HL_R_W-1:0] rtil_i,
    input  wire [2*`HL_X_W-1:0] x_i,
    output wire [  2*ACC_W-1:0] acc_o
);

  localparam RW = `HL_R_W;
  localparam XW = `HL_X_W;
  localparam MUL_W = RW + XW;

  wire signed [     RW-1:0] r_re = rtil_i[RW-1:0];
  wire signed [     RW-1:0] r_im = rtil_i[2*RW-1:RW];
  wire signed [     XW-1:0] x_re = x_i[XW-1:0];
  wire signed [     XW-1:0] x_im = x_i[2*XW-1:XW];

  // PRODUCTS
  reg signed  [  MUL_W-1:0] re_re_reg;
  reg signed  [  MUL_W-1:0] re_re_next;
  reg signed  [  MUL_W-1:0] im_im_reg;
  reg signed  [  MUL_W-1:0] im_im_next;
  reg signed  [  MUL_W-1:0] re_im_reg;
  reg signed  [  MUL_W-1:0] re_im_next;
  reg signed  [  MUL_W-1:0] im_re_reg;
  reg signed  [  MUL_W-1:0] im_re_next;
  reg         [2*ACC_W-1:0] acc_in_reg;
  reg         [2*ACC_W-1:0] acc_in_next;

  always @(*) begin
    re_re_next  = r_re * x_re;
    im_im_next  = r_im * x_im;
    re_im_next  = r_re * x_im;
    im_re_next  = r_im * x_re;
    acc_in_next = acc_i;
  end

  always @(posedge clk) begin
    re_re_reg  <= re_re_next;
    im_im_reg  <= im_im_next;
    re_im_reg  <= re_im_next;
    im_re_reg  <= im_re_next;
    acc_in_reg <= acc_in_next;
  end

  // ACCUMULATION
  wire signed [ACC_W-1:0] re_re = {{(ACC_W - MUL_W) {re_re_reg[MUL_W-1]}}, re_re_reg};
  wire signed [ACC_W-1:0] im_im = {{(ACC_W - MUL_W) {im_im_reg[MUL_W-1]}}, im_im_reg};
  wire signed [ACC_W-1:0] re_im = {{(ACC_W - MUL_W) {re_im_reg[MUL_W-1]}}, re_im_reg};
  wire signed [ACC_W-1:0] im_re = {{(ACC_W - MUL_W) {im_re_reg[MUL_W-1]}}, im_re_reg};

  reg signed  [ACC_W-1:0] acc_re_reg;
  reg signed  [ACC_W-1:0] acc_re_next;
  reg signed  [ACC_W-1:0] acc_im_reg;
  reg signed  [ACC_W-1:0] acc_im_next;

  always @(*) begin
    acc_re_next = $signed(acc_in_reg[ACC_W-1:0]) + re_re - im_im;
    acc_im_next = $signed(acc_in_reg[2*ACC_W-1:ACC_W]) + re_im + im_re;
  end

  always @(posedge clk) begin
    acc_re_reg <= acc_re_next;
    acc_im_reg <= acc_im_next;
  end

  assign acc_o = {acc_im_reg, acc_re_reg};

endmodule
