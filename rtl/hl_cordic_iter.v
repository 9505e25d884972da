// One CORDIC iteration with a given direction, shared by vectoring and rotation.
`include "hl_defs.vh"

module hl_cordic_iter #(
    parameter SHIFT = 0
) (
    input  wire [`HL_QR_W-1:0] x_i,
    input  wire [`HL_QR_W-1:0] y_i,
    input  wire                dir_i,
    output wire [`HL_QR_W-1:0] x_o,
    output wire [`HL_QR_W-1:0] y_o
);

  wire signed [`HL_QR_W-1:0] x_shift = $signed(x_i) >>> SHIFT;
  wire signed [`HL_QR_W-1:0] y_shift = $signed(y_i) >>> SHIFT;

  assign x_o = dir_i ? x_i - y_shift : x_i + y_shift;
  assign y_o = dir_i ? y_i + x_shift : y_i - x_shift;

endmodule
