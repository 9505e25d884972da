// Scaling of one rotated sample by the inverse diagonal, yt = yr * rinv.
`include "hl_defs.vh"

module hl_lin_yt (
    input  wire                  clk,
    input  wire [ 2*`HL_Y_W-1:0] yr_i,
    input  wire [`HL_RINV_W-1:0] rinv_i,
    output wire [ 2*`HL_Y_W-1:0] yt_o,
    output wire                  sat_o
);

  localparam YW = `HL_Y_W;
  localparam LO_W = `HL_RINV_W / 2;
  localparam PP_W = YW + LO_W + 1;
  localparam PROD_W = YW + `HL_RINV_W + 1;
  localparam FRAC = 16;
  localparam SUM_W = PROD_W - FRAC;
  localparam signed [PROD_W-1:0] HALF = 1 <<< (FRAC - 1);
  localparam signed [SUM_W-1:0] Y_MAX = (1 <<< (YW - 1)) - 1;
  localparam signed [SUM_W-1:0] Y_MIN = -Y_MAX;

  wire signed [YW-1:0] yr_part[0:1];
  assign yr_part[0] = yr_i[YW-1:0];
  assign yr_part[1] = yr_i[2*YW-1:YW];

  integer p;

  // PARTIAL PRODUCTS
  reg signed [PP_W-1:0] pp_lo_reg[0:1];
  reg signed [PP_W-1:0] pp_lo_next[0:1];
  reg signed [PP_W-1:0] pp_hi_reg[0:1];
  reg signed [PP_W-1:0] pp_hi_next[0:1];

  always @(*) begin
    for (p = 0; p < 2; p = p + 1) begin
      pp_lo_next[p] = yr_part[p] * $signed({1'b0, rinv_i[LO_W-1:0]});
      pp_hi_next[p] = yr_part[p] * $signed({1'b0, rinv_i[`HL_RINV_W-1:LO_W]});
    end
  end

  always @(posedge clk) begin
    pp_lo_reg[0] <= pp_lo_next[0];
    pp_lo_reg[1] <= pp_lo_next[1];
    pp_hi_reg[0] <= pp_hi_next[0];
    pp_hi_reg[1] <= pp_hi_next[1];
  end

  // ROUNDED SUM
  reg signed [PROD_W-1:0] prod    [0:1];
  reg signed [ SUM_W-1:0] sum_reg [0:1];
  reg signed [ SUM_W-1:0] sum_next[0:1];

  always @(*) begin
    for (p = 0; p < 2; p = p + 1) begin
      prod[p] = ({{(PROD_W - PP_W) {pp_hi_reg[p][PP_W-1]}}, pp_hi_reg[p]} <<< LO_W)
          + {{(PROD_W - PP_W) {pp_lo_reg[p][PP_W-1]}}, pp_lo_reg[p]} + HALF;
      sum_next[p] = prod[p][PROD_W-1:FRAC];
    end
  end

  wire unused_fraction = ^{prod[0][FRAC-1:0], prod[1][FRAC-1:0]};

  always @(posedge clk) begin
    sum_reg[0] <= sum_next[0];
    sum_reg[1] <= sum_next[1];
  end

  // SATURATION
  reg [YW-1:0] yt_reg   [0:1];
  reg [YW-1:0] yt_next  [0:1];
  reg          sat_reg;
  reg          sat_next;

  always @(*) begin
    sat_next = 1'b0;
    for (p = 0; p < 2; p = p + 1) begin
      if (sum_reg[p] > Y_MAX) begin
        yt_next[p] = Y_MAX[YW-1:0];
        sat_next   = 1'b1;
      end else if (sum_reg[p] < Y_MIN) begin
        yt_next[p] = Y_MIN[YW-1:0];
        sat_next   = 1'b1;
      end else begin
        yt_next[p] = sum_reg[p][YW-1:0];
      end
    end
  end

  always @(posedge clk) begin
    yt_reg[0] <= yt_next[0];
    yt_reg[1] <= yt_next[1];
    sat_reg   <= sat_next;
  end

  assign yt_o  = {yt_reg[1], yt_reg[0]};
  assign sat_o = sat_reg;

endmodule
