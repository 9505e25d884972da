// Pipelined CORDIC rotation unit driven by direction bits of a vectoring unit.
`include "hl_defs.vh"

module hl_cordic_rot (
    input  wire                   clk,
    input  wire [   `HL_QR_W-1:0] u_i,
    input  wire [   `HL_QR_W-1:0] v_i,
    input  wire                   flip_i,
    input  wire [`HL_QR_ITER-1:0] dir_i,
    output wire [   `HL_QR_W-1:0] u_o,
    output wire [   `HL_QR_W-1:0] v_o
);

  localparam QW = `HL_QR_W;
  localparam ITER = `HL_QR_ITER;
  localparam PAIRS = (ITER - 2) / 2;

  // Operands are registered first, so the stage of iteration i runs one cycle after the
  // matching vectoring stage; dir_i[i] must be held for that cycle.
  reg  [QW-1:0] u_in_reg;
  reg  [QW-1:0] v_in_reg;
  reg  [QW-1:0] u_in_next;
  reg  [QW-1:0] v_in_next;
  reg  [QW-1:0] u_reg   [0:PAIRS+1];
  reg  [QW-1:0] v_reg   [0:PAIRS+1];
  wire [QW-1:0] u_next  [0:PAIRS+1];
  wire [QW-1:0] v_next  [0:PAIRS+1];
  wire [QW-1:0] u_mid   [1:PAIRS];
  wire [QW-1:0] v_mid   [1:PAIRS];

  // PRE-FLIP AND FIRST ITERATION
  wire [QW-1:0] u_flip = flip_i ? -u_in_reg : u_in_reg;
  wire [QW-1:0] v_flip = flip_i ? -v_in_reg : v_in_reg;

  hl_cordic_iter #(
      .SHIFT(0)
  ) u_iter_first (
      .x_i  (u_flip),
      .y_i  (v_flip),
      .dir_i(dir_i[0]),
      .x_o  (u_next[0]),
      .y_o  (v_next[0])
  );

  // ITERATION PAIRS
  genvar s;
  generate
    for (s = 1; s <= PAIRS; s = s + 1) begin : g_pair
      hl_cordic_iter #(
          .SHIFT(2 * s - 1)
      ) u_iter_odd (
          .x_i  (u_reg[s-1]),
          .y_i  (v_reg[s-1]),
          .dir_i(dir_i[2*s-1]),
          .x_o  (u_mid[s]),
          .y_o  (v_mid[s])
      );

      hl_cordic_iter #(
          .SHIFT(2 * s)
      ) u_iter_even (
          .x_i  (u_mid[s]),
          .y_i  (v_mid[s]),
          .dir_i(dir_i[2*s]),
          .x_o  (u_next[s]),
          .y_o  (v_next[s])
      );
    end
  endgenerate

  // LAST ITERATION
  hl_cordic_iter #(
      .SHIFT(ITER - 1)
  ) u_iter_last (
      .x_i  (u_reg[PAIRS]),
      .y_i  (v_reg[PAIRS]),
      .dir_i(dir_i[ITER-1]),
      .x_o  (u_next[PAIRS+1]),
      .y_o  (v_next[PAIRS+1])
  );

  always @(*) begin
    u_in_next = u_i;
    v_in_next = v_i;
  end

  integer i;
  always @(posedge clk) begin
    u_in_reg <= u_in_next;
    v_in_reg <= v_in_next;
    for (i = 0; i <= PAIRS + 1; i = i + 1) begin
      u_reg[i] <= u_next[i];
      v_reg[i] <= v_next[i];
    end
  end

  // GAIN
  hl_cordic_gain u_gain_u (
      .clk(clk),
      .v_i(u_reg[PAIRS+1]),
      .v_o(u_o)
  );

  hl_cordic_gain u_gain_v (
      .clk(clk),
      .v_i(v_reg[PAIRS+1]),
      .v_o(v_o)
  );

endmodule
