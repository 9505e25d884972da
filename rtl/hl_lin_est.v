// One back-substitution level with its decision.
`include "hl_defs.vh"

module hl_lin_est #(
    parameter T_W    = 29,
    parameter HALF_W = `HL_HALF_W,
    parameter S_W    = 7
) (
    input  wire                clk,
    input  wire [     T_W-1:0] t_i,     // real part, imaginary part one cycle later
    input  wire [`HL_GU_W-1:0] gu_i,    // held for both parts
    input  wire [  HALF_W-1:0] half_i,
    input  wire                bpsk_i,
    input  wire                used_i,
    input  wire                im_i,    // t_i is the imaginary part
    output wire [ `HL_U_W-1:0] u_o,
    output wire [     S_W-1:0] s_o
);

  // x = sat(t) and u = sat(rnd(x * gu, 22), 18), one part per cycle.
  localparam XW = `HL_X_W;
  localparam UW = `HL_U_W;
  localparam GU_LO_W = `HL_GU_W / 2;
  localparam GU_HI_W = `HL_GU_W - GU_LO_W;
  localparam PP_W = XW + GU_HI_W + 1;
  localparam GMAX_W = `HL_GU_W + XW;
  localparam SUM_W = GMAX_W + 2;
  localparam FRAC = 22;
  localparam V_W = SUM_W - FRAC;
  localparam K_SHIFT = 11;
  localparam K_W = V_W - K_SHIFT;
  localparam signed [T_W-1:0] X_MAX = (1 <<< (XW - 1)) - 1;
  localparam signed [T_W-1:0] X_MIN = -X_MAX;
  localparam signed [SUM_W-1:0] HALF = 1 <<< (FRAC - 1);
  localparam signed [V_W-1:0] U_MAX = (1 <<< (UW - 1)) - 1;
  localparam signed [V_W-1:0] U_MIN = -U_MAX;

  // SATURATION AND PARTIAL PRODUCTS
  // The products take the low bits of t before saturation; a saturated t
  // selects the precomputed product of the saturation value instead.
  reg                     pos_reg;
  reg                     pos_next;
  reg                     neg_reg;
  reg                     neg_next;
  reg signed [  PP_W-1:0] pp_lo_reg;
  reg signed [  PP_W-1:0] pp_lo_next;
  reg signed [  PP_W-1:0] pp_hi_reg;
  reg signed [  PP_W-1:0] pp_hi_next;
  reg        [GMAX_W-1:0] gmax_reg;
  reg        [GMAX_W-1:0] gmax_next;
  reg        [HALF_W-1:0] half_reg;
  reg        [HALF_W-1:0] half_next;
  reg                     zero_im_reg;
  reg                     zero_im_next;
  reg                     used_reg;
  reg                     used_next;

  always @(*) begin
    pos_next     = $signed(t_i) > X_MAX;
    neg_next     = $signed(t_i) < X_MIN;
    pp_lo_next   = $signed(t_i[XW-1:0]) * $signed({1'b0, gu_i[GU_LO_W-1:0]});
    pp_hi_next   = $signed(t_i[XW-1:0]) * $signed({1'b0, gu_i[`HL_GU_W-1:GU_LO_W]});
    gmax_next    = {gu_i, {(XW - 1) {1'b0}}} - {{(XW) {1'b0}}, gu_i};
    half_next    = half_i;
    zero_im_next = im_i & bpsk_i;
    used_next    = used_i;
  end

  always @(posedge clk) begin
    pos_reg     <= pos_next;
    neg_reg     <= neg_next;
    pp_lo_reg   <= pp_lo_next;
    pp_hi_reg   <= pp_hi_next;
    gmax_reg    <= gmax_next;
    half_reg    <= half_next;
    zero_im_reg <= zero_im_next;
    used_reg    <= used_next;
  end

  // ROUNDED PRODUCT, ESTIMATE AND DECISION
  // The decision slices the unsaturated value; the clamp to the PAM edge is
  // tighter than the 18-bit saturation, so the result is the same. With half
  // a power of two, k >= half holds when k has a bit at or above it.
  reg signed [ SUM_W-1:0] sum;
  reg signed [ SUM_W-1:0] sum_pos;
  reg signed [ SUM_W-1:0] sum_neg;
  reg signed [   V_W-1:0] v;
  reg        [   K_W-1:0] k;
  reg        [HALF_W-1:0] at_or_above;
  reg                     above;
  reg                     below;
  reg        [HALF_W-1:0] k_clamp;
  reg        [    UW-1:0] u_reg;
  reg        [    UW-1:0] u_next;
  reg        [   S_W-1:0] s_reg;
  reg        [   S_W-1:0] s_next;

  always @(*) begin
    sum = ({{(SUM_W - PP_W) {pp_hi_reg[PP_W-1]}}, pp_hi_reg} <<< GU_LO_W)
        + {{(SUM_W - PP_W) {pp_lo_reg[PP_W-1]}}, pp_lo_reg} + HALF;
    sum_pos = $signed({2'b00, gmax_reg}) + HALF;
    sum_neg = HALF - $signed({2'b00, gmax_reg});
    if (pos_reg) begin
      v = sum_pos[SUM_W-1:FRAC];
    end else if (neg_reg) begin
      v = sum_neg[SUM_W-1:FRAC];
    end else begin
      v = sum[SUM_W-1:FRAC];
    end
    if (v > U_MAX) begin
      u_next = U_MAX[UW-1:0];
    end else if (v < U_MIN) begin
      u_next = U_MIN[UW-1:0];
    end else begin
      u_next = v[UW-1:0];
    end
    k = v[V_W-1:K_SHIFT];
    at_or_above = ~(half_reg - 1'b1);
    above = ~k[K_W-1] & (|k[K_W-2:HALF_W] | |(k[HALF_W-1:0] & at_or_above));
    below = k[K_W-1] & (|(~k[K_W-2:HALF_W]) | |(~k[HALF_W-1:0] & at_or_above));
    if (above) begin
      k_clamp = half_reg - 1'b1;
    end else if (below) begin
      k_clamp = at_or_above;
    end else begin
      k_clamp = k[HALF_W-1:0];
    end
    if (!used_reg || zero_im_reg) begin
      s_next = {S_W{1'b0}};
    end else begin
      s_next = {k_clamp, 1'b1};
    end
  end

  wire unused_fraction = ^{sum[FRAC-1:0], sum_pos[FRAC-1:0], sum_neg[FRAC-1:0]};

  always @(posedge clk) begin
    u_reg <= u_next;
    s_reg <= s_next;
  end

  assign u_o = u_reg;
  assign s_o = s_reg;

endmodule
