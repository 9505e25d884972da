// Scaled coupling term P = sat(rnd(rtil * A, 16), 20) of one stream pair.
`include "hl_defs.vh"

module hl_lin_pmul (
    input  wire                 clk,
    input  wire [2*`HL_R_W-1:0] rtil_i,
    input  wire [  `HL_A_W-1:0] a_i,
    output wire [2*`HL_R_W-1:0] p_o
);

  localparam RW = `HL_R_W;
  localparam A_LO_W = `HL_A_W / 2;
  localparam A_HI_W = `HL_A_W - A_LO_W;
  localparam PP_W = RW + A_HI_W + 1;
  localparam PROD_W = RW + `HL_A_W + 1;
  localparam FRAC = 16;
  localparam SUM_W = PROD_W - FRAC;
  localparam signed [PROD_W-1:0] HALF = 1 <<< (FRAC - 1);
  localparam signed [SUM_W-1:0] R_MAX = (1 <<< (RW - 1)) - 1;
  localparam signed [SUM_W-1:0] R_MIN = -R_MAX;

  wire signed [RW-1:0] rtil_part[0:1];
  assign rtil_part[0] = rtil_i[RW-1:0];
  assign rtil_part[1] = rtil_i[2*RW-1:RW];

  integer p;

  // PARTIAL PRODUCTS
  reg signed [PP_W-1:0] pp_lo_reg[0:1];
  reg signed [PP_W-1:0] pp_lo_next[0:1];
  reg signed [PP_W-1:0] pp_hi_reg[0:1];
  reg signed [PP_W-1:0] pp_hi_next[0:1];

  always @(*) begin
    for (p = 0; p < 2; p = p + 1) begin
      pp_lo_next[p] = rtil_part[p] * $signed({{(A_HI_W - A_LO_W + 1) {1'b0}}, a_i[A_LO_W-1:0]});
      pp_hi_next[p] = rtil_part[p] * $signed({1'b0, a_i[`HL_A_W-1:A_LO_W]});
    end
  end

  always @(posedge clk) begin
    pp_lo_reg[0] <= pp_lo_next[0];
    pp_lo_reg[1] <= pp_lo_next[1];
    pp_hi_reg[0] <= pp_hi_next[0];
    pp_hi_reg[1] <= pp_hi_next[1];
  end

  // ROUNDED SUM
  reg signed [PROD_W-1:0] round   [0:1];
  reg signed [ SUM_W-1:0] sum_reg [0:1];
  reg signed [ SUM_W-1:0] sum_next[0:1];

  always @(*) begin
    for (p = 0; p < 2; p = p + 1) begin
      round[p] = ({{(PROD_W - PP_W) {pp_hi_reg[p][PP_W-1]}}, pp_hi_reg[p]} <<< A_LO_W)
          + {{(PROD_W - PP_W) {pp_lo_reg[p][PP_W-1]}}, pp_lo_reg[p]} + HALF;
      sum_next[p] = round[p][PROD_W-1:FRAC];
    end
  end

  wire unused_fraction = ^{round[0][FRAC-1:0], round[1][FRAC-1:0]};

  always @(posedge clk) begin
    sum_reg[0] <= sum_next[0];
    sum_reg[1] <= sum_next[1];
  end

  // SATURATION
  reg [RW-1:0] p_reg [0:1];
  reg [RW-1:0] p_next[0:1];

  always @(*) begin
    for (p = 0; p < 2; p = p + 1) begin
      if (sum_reg[p] > R_MAX) begin
        p_next[p] = R_MAX[RW-1:0];
      end else if (sum_reg[p] < R_MIN) begin
        p_next[p] = R_MIN[RW-1:0];
      end else begin
        p_next[p] = sum_reg[p][RW-1:0];
      end
    end
  end

  always @(posedge clk) begin
    p_reg[0] <= p_next[0];
    p_reg[1] <= p_next[1];
  end

  assign p_o = {p_reg[1], p_reg[0]};

endmodule
