`include "hl_defs.vh"
`include "hl_enum.vh"

module hl_enum_checker #(
    parameter int CHILDREN = 4
) (
    input logic                              clk,
    input logic [              CHILDREN-1:0] live_o,
    input logic [CHILDREN*`HL_PART_W-1:0] part_o,
    input logic [ CHILDREN*`HL_SYM_W-1:0] sym_o
);

  // The enumerator has no reset, so its outputs mean nothing until the
  // first parent has passed the whole pipeline.
  localparam int Settle = `HL_ENUM_ROOT_LAT + 2;

  // Two terms of the largest dq, rnd((2^15 - 1)^2, 8) each
  localparam longint DqMax = (longint'(1) << `HL_DQ_W) - 1;
  localparam longint PartMax = 2 * ((DqMax * DqMax + 128) >> 8);

  int  cycles;
  wire settled = (cycles >= Settle);

  initial cycles = 0;

  always @(posedge clk) begin
    if (cycles < Settle) cycles <= cycles + 1;
  end

  for (genvar n = 0; n < CHILDREN; n++) begin : g_child
    wire [`HL_PART_W-1:0] part = part_o[n*`HL_PART_W+:`HL_PART_W];
    wire [ `HL_SYM_W-1:0] sym = sym_o[n*`HL_SYM_W+:`HL_SYM_W];

    // PARTIAL METRIC RANGE
    assert property (@(posedge clk) disable iff (!settled)
      live_o[n] |-> longint'(part) <= PartMax)
    else $error("enum child %0d part %0d above two largest terms", n, part);

    // FIELDS OF ABSENT CHILDREN
    assert property (@(posedge clk) disable iff (!settled)
      !live_o[n] |-> (part == '0) && (sym == '0))
    else $error("enum child %0d not live but has part %0d sym %0h", n, part, sym);

    if (n + 1 < CHILDREN) begin : g_next
      wire [`HL_PART_W-1:0] part_next = part_o[(n+1)*`HL_PART_W+:`HL_PART_W];

      // LIVE PREFIX
      assert property (@(posedge clk) disable iff (!settled)
        live_o[n+1] |-> live_o[n])
      else $error("enum child %0d live after an absent child", n + 1);

      // ORDER
      assert property (@(posedge clk) disable iff (!settled)
        live_o[n+1] |-> part <= part_next)
      else $error("enum child %0d part %0d above child %0d part %0d", n, part, n + 1, part_next);
    end
  end

endmodule
