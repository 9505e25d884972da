// Two-stage complex multiplier of one qh entry by one normalized sample.
`include "hl_defs.vh"

module hl_rot_cmul #(
    parameter OUT_W = 39
) (
    input  wire                  clk,
    input  wire [2*`HL_QH_W-1:0] q_i,
    input  wire [ 2*`HL_Y_W-1:0] y_i,
    output wire [   2*OUT_W-1:0] p_o
);

  localparam QW = `HL_QH_W;
  localparam YW = `HL_Y_W;
  localparam MUL_W = QW + YW;

  wire signed [QW-1:0] q_re = q_i[QW-1:0];
  wire signed [QW-1:0] q_im = q_i[2*QW-1:QW];
  wire signed [YW-1:0] y_re = y_i[YW-1:0];
  wire signed [YW-1:0] y_im = y_i[2*YW-1:YW];

  // PARTIAL PRODUCTS
  reg signed [MUL_W-1:0] re_re_reg;
  reg signed [MUL_W-1:0] re_re_next;
  reg signed [MUL_W-1:0] im_im_reg;
  reg signed [MUL_W-1:0] im_im_next;
  reg signed [MUL_W-1:0] re_im_reg;
  reg signed [MUL_W-1:0] re_im_next;
  reg signed [MUL_W-1:0] im_re_reg;
  reg signed [MUL_W-1:0] im_re_next;

  always @(*) begin
    re_re_next = q_re * y_re;
    im_im_next = q_im * y_im;
    re_im_next = q_re * y_im;
    im_re_next = q_im * y_re;
  end

  always @(posedge clk) begin
    re_re_reg <= re_re_next;
    im_im_reg <= im_im_next;
    re_im_reg <= re_im_next;
    im_re_reg <= im_re_next;
  end

  // COMPLEX SUMS
  reg signed [OUT_W-1:0] p_re_reg;
  reg signed [OUT_W-1:0] p_re_next;
  reg signed [OUT_W-1:0] p_im_reg;
  reg signed [OUT_W-1:0] p_im_next;

  always @(*) begin
    p_re_next = re_re_reg - im_im_reg;
    p_im_next = re_im_reg + im_re_reg;
  end

  always @(posedge clk) begin
    p_re_reg <= p_re_next;
    p_im_reg <= p_im_next;
  end

  assign p_o = {p_im_reg, p_re_reg};

endmodule
