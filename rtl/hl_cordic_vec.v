// Pipelined CORDIC vectoring unit with per-iteration direction outputs.
`include "hl_defs.vh"

module hl_cordic_vec (
    input  wire                   clk,
    input  wire [   `HL_QR_W-1:0] x_i,
    input  wire [   `HL_QR_W-1:0] y_i,
    output wire [   `HL_QR_W-1:0] x_o,
    output wire                   flip_o,
    output wire [`HL_QR_ITER-1:0] dir_o
);

  localparam QW = `HL_QR_W;
  localparam ITER = `HL_QR_ITER;
  localparam PAIRS = (ITER - 2) / 2;  // stages with two iterations

  // dir_o[i] is the direction of iteration i for the operand now in the stage of that iteration
  reg  [QW-1:0] x_reg                      [0:PAIRS+1];
  reg  [QW-1:0] y_reg                      [  0:PAIRS];
  wire [QW-1:0] x_next                     [0:PAIRS+1];
  wire [QW-1:0] y_next                     [  0:PAIRS];
  wire [QW-1:0] x_mid                      [  1:PAIRS];
  wire [QW-1:0] y_mid                      [  1:PAIRS];
  wire [QW-1:0] y_last;

  // PRE-FLIP AND FIRST ITERATION
  wire          flip = x_i[QW-1];
  wire [QW-1:0] x_flip = flip ? -x_i : x_i;
  wire [QW-1:0] y_flip = flip ? -y_i : y_i;

  assign flip_o   = flip;
  assign dir_o[0] = y_flip[QW-1];

  hl_cordic_iter #(
      .SHIFT(0)
  ) u_iter_first (
      .x_i  (x_flip),
      .y_i  (y_flip),
      .dir_i(dir_o[0]),
      .x_o  (x_next[0]),
      .y_o  (y_next[0])
  );

  // ITERATION PAIRS
  genvar s;
  generate
    for (s = 1; s <= PAIRS; s = s + 1) begin : g_pair
      assign dir_o[2*s-1] = y_reg[s-1][QW-1];
      assign dir_o[2*s]   = y_mid[s][QW-1];

      hl_cordic_iter #(
          .SHIFT(2 * s - 1)
      ) u_iter_odd (
          .x_i  (x_reg[s-1]),
          .y_i  (y_reg[s-1]),
          .dir_i(dir_o[2*s-1]),
          .x_o  (x_mid[s]),
          .y_o  (y_mid[s])
      );

      hl_cordic_iter #(
          .SHIFT(2 * s)
      ) u_iter_even (
          .x_i  (x_mid[s]),
          .y_i  (y_mid[s]),
          .dir_i(dir_o[2*s]),
          .x_o  (x_next[s]),
          .y_o  (y_next[s])
      );
    end
  endgenerate

  // LAST ITERATION
  // Only x leaves the unit, so the last y is dropped.
  assign dir_o[ITER-1] = y_reg[PAIRS][QW-1];

  hl_cordic_iter #(
      .SHIFT(ITER - 1)
  ) u_iter_last (
      .x_i  (x_reg[PAIRS]),
      .y_i  (y_reg[PAIRS]),
      .dir_i(dir_o[ITER-1]),
      .x_o  (x_next[PAIRS+1]),
      .y_o  (y_last)
  );

  wire unused_y_last = ^y_last;

  integer i;
  always @(posedge clk) begin
    for (i = 0; i <= PAIRS + 1; i = i + 1) x_reg[i] <= x_next[i];
    for (i = 0; i <= PAIRS; i = i + 1) y_reg[i] <= y_next[i];
  end

  // GAIN
  hl_cordic_gain u_gain (
      .clk(clk),
      .v_i(x_reg[PAIRS+1]),
      .v_o(x_o)
  );

endmodule
