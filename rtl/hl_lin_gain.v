// Lattice gain of one stream per cycle.
`include "hl_defs.vh"

module hl_lin_gain #(
    parameter SIDE_W = 1
) (
    input  wire                  clk,
    input  wire [ `HL_UNB_W-1:0] unb_i,
    input  wire [`HL_INVA_W-2:0] ia_i,
    input  wire [    SIDE_W-1:0] side_i,
    output reg  [  `HL_GU_W-1:0] gu_o,
    output wire [    SIDE_W-1:0] side_o
);

  // gu = usat(rnd(unb * IA, 10), 26), ready one cycle after the inputs.
  localparam IA_W = `HL_INVA_W - 1;
  localparam IA_LO_W = IA_W / 2;
  localparam IA_HI_W = IA_W - IA_LO_W;
  localparam PP_W = `HL_UNB_W + IA_HI_W;
  localparam GP_W = `HL_UNB_W + IA_W;
  localparam FRAC = 10;
  localparam [GP_W-1:0] HALF = 1 << (FRAC - 1);

  // PARTIAL PRODUCTS
  reg [  PP_W-1:0] pp_lo_reg;
  reg [  PP_W-1:0] pp_lo_next;
  reg [  PP_W-1:0] pp_hi_reg;
  reg [  PP_W-1:0] pp_hi_next;
  reg [SIDE_W-1:0] side_reg;
  reg [SIDE_W-1:0] side_next;

  always @(*) begin
    pp_lo_next = unb_i * {{(IA_HI_W - IA_LO_W) {1'b0}}, ia_i[IA_LO_W-1:0]};
    pp_hi_next = unb_i * ia_i[IA_W-1:IA_LO_W];
    side_next  = side_i;
  end

  always @(posedge clk) begin
    pp_lo_reg <= pp_lo_next;
    pp_hi_reg <= pp_hi_next;
    side_reg  <= side_next;
  end

  // ROUNDING AND SATURATION
  reg [GP_W-1:0] round;

  always @(*) begin
    round = ({{(GP_W - PP_W) {1'b0}}, pp_hi_reg} << IA_LO_W)
        + {{(GP_W - PP_W) {1'b0}}, pp_lo_reg} + HALF;
    if (|round[GP_W-1:FRAC+`HL_GU_W]) begin
      gu_o = {`HL_GU_W{1'b1}};
    end else begin
      gu_o = round[FRAC+`HL_GU_W-1:FRAC];
    end
  end

  wire unused_fraction = ^round[FRAC-1:0];

  assign side_o = side_reg;

endmodule
