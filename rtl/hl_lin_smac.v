// Removal of one decided stream, acc - P * s, for the MMSE-SIC substitution.
`include "hl_defs.vh"

module hl_lin_smac #(
    parameter T_W = 29,
    parameter S_W = 7
) (
    input  wire [    2*T_W-1:0] acc_i,
    input  wire [2*`HL_R_W-1:0] p_i,
    input  wire [    2*S_W-1:0] s_i,
    output wire [    2*T_W-1:0] acc_o
);

  localparam RW = `HL_R_W;
  localparam MUL_W = RW + S_W;

  wire signed [RW-1:0] p_re = p_i[RW-1:0];
  wire signed [RW-1:0] p_im = p_i[2*RW-1:RW];
  wire signed [S_W-1:0] s_re = s_i[S_W-1:0];
  wire signed [S_W-1:0] s_im = s_i[2*S_W-1:S_W];
  wire signed [MUL_W-1:0] re_re = p_re * s_re;
  wire signed [MUL_W-1:0] im_im = p_im * s_im;
  wire signed [MUL_W-1:0] re_im = p_re * s_im;
  wire signed [MUL_W-1:0] im_re = p_im * s_re;

  wire signed [T_W-1:0] acc_re = acc_i[T_W-1:0];
  wire signed [T_W-1:0] acc_im = acc_i[2*T_W-1:T_W];
  wire signed [T_W-1:0] out_re = acc_re
      - {{(T_W - MUL_W) {re_re[MUL_W-1]}}, re_re}
      + {{(T_W - MUL_W) {im_im[MUL_W-1]}}, im_im};
  wire signed [T_W-1:0] out_im = acc_im
      - {{(T_W - MUL_W) {re_im[MUL_W-1]}}, re_im}
      - {{(T_W - MUL_W) {im_re[MUL_W-1]}}, im_re};

  assign acc_o = {out_im, out_re};

endmodule
