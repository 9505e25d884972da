// Scaling of rotated samples by the inverse diagonal.
`include "hl_defs.vh"

module hl_lin_yt #(
    parameter YT_W = `HL_Y_W + `HL_RINV_W - 15
) (
    input  wire                  clk,
    input  wire [   `HL_Y_W-1:0] y_i,
    input  wire [`HL_RINV_W-1:0] rinv_i,
    input  wire                  used_i,
    output wire [      YT_W-1:0] yt_o,
    output wire [   `HL_X_W-1:0] x_o      // yt saturated to 20 bits
);

  // yt = rnd(yr * rinv, 16) in Q17.16, one part per cycle.
  localparam YW = `HL_Y_W;
  localparam LO_W = `HL_RINV_W / 2;
  localparam HI_W = `HL_RINV_W - LO_W;
  localparam PP_W = YW + HI_W + 1;
  localparam PROD_W = YW + `HL_RINV_W + 1;
  localparam FRAC = 16;
  localparam SUM_W = YT_W;
  localparam signed [PROD_W-1:0] HALF = 1 <<< (FRAC - 1);
  localparam XW = `HL_X_W;
  localparam signed [SUM_W-1:0] X_MAX = (1 <<< (XW - 1)) - 1;
  localparam signed [SUM_W-1:0] X_MIN = -X_MAX;

  // PARTIAL PRODUCTS
  reg signed [PP_W-1:0] pp_lo_reg;
  reg signed [PP_W-1:0] pp_lo_next;
  reg signed [PP_W-1:0] pp_hi_reg;
  reg signed [PP_W-1:0] pp_hi_next;
  reg                   used_pp_reg;
  reg                   used_pp_next;

  always @(*) begin
    pp_lo_next   = $signed(y_i) * $signed({{(HI_W - LO_W + 1) {1'b0}}, rinv_i[LO_W-1:0]});
    pp_hi_next   = $signed(y_i) * $signed({1'b0, rinv_i[`HL_RINV_W-1:LO_W]});
    used_pp_next = used_i;
  end

  always @(posedge clk) begin
    pp_lo_reg   <= pp_lo_next;
    pp_hi_reg   <= pp_hi_next;
    used_pp_reg <= used_pp_next;
  end

  // ROUNDED SUM
  reg signed [PROD_W-1:0] prod;
  reg signed [ SUM_W-1:0] sum_reg;
  reg signed [ SUM_W-1:0] sum_next;
  reg                     used_sum_reg;
  reg                     used_sum_next;

  always @(*) begin
    prod = ({{(PROD_W - PP_W) {pp_hi_reg[PP_W-1]}}, pp_hi_reg} <<< LO_W)
        + {{(PROD_W - PP_W) {pp_lo_reg[PP_W-1]}}, pp_lo_reg} + HALF;
    sum_next = prod[FRAC+:SUM_W];
    used_sum_next = used_pp_reg;
  end

  wire unused_fraction = ^prod[FRAC-1:0];

  always @(posedge clk) begin
    sum_reg      <= sum_next;
    used_sum_reg <= used_sum_next;
  end

  // WIDE VALUE AND SATURATED COPY
  // An unused stream leaves zero, so that it adds nothing to the substitution.
  reg [SUM_W-1:0] yt_reg;
  reg [SUM_W-1:0] yt_next;
  reg [   XW-1:0] x_reg;
  reg [   XW-1:0] x_next;

  always @(*) begin
    yt_next = sum_reg;
    if (!used_sum_reg) begin
      yt_next = {SUM_W{1'b0}};
      x_next  = {XW{1'b0}};
    end else if (sum_reg > X_MAX) begin
      x_next = X_MAX[XW-1:0];
    end else if (sum_reg < X_MIN) begin
      x_next = X_MIN[XW-1:0];
    end else begin
      x_next = sum_reg[XW-1:0];
    end
  end

  always @(posedge clk) begin
    yt_reg <= yt_next;
    x_reg  <= x_next;
  end

  assign yt_o = yt_reg;
  assign x_o  = x_reg;

endmodule
