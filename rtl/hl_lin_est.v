// One back-substitution level: x = sat(t), u = sat(rnd(x * gu, 22), 18) and the decision.
`include "hl_defs.vh"

module hl_lin_est #(
    parameter T_W    = 29,
    parameter HALF_W = 6,
    parameter S_W    = 7
) (
    input  wire                 clk,
    input  wire [    2*T_W-1:0] t_i,
    input  wire [ `HL_GU_W-1:0] gu_i,
    input  wire [   HALF_W-1:0] half_i,
    input  wire                 bpsk_i,
    input  wire                 used_i,
    output wire [2*`HL_X_W-1:0] x_o,
    output wire [2*`HL_U_W-1:0] u_o,
    output wire [    2*S_W-1:0] s_o
);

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
  localparam signed [K_W-1:0] K_ONE = 1;

  wire signed [T_W-1:0] t_part[0:1];
  assign t_part[0] = t_i[T_W-1:0];
  assign t_part[1] = t_i[2*T_W-1:T_W];

  integer                 p;

  // SATURATION AND PARTIAL PRODUCTS
  // The products take the low bits of t before saturation; a saturated t
  // selects the precomputed product of the saturation value instead.
  reg        [    XW-1:0] x_reg        [0:1];
  reg        [    XW-1:0] x_next       [0:1];
  reg                     pos_reg      [0:1];
  reg                     pos_next     [0:1];
  reg                     neg_reg      [0:1];
  reg                     neg_next     [0:1];
  reg signed [  PP_W-1:0] pp_lo_reg    [0:1];
  reg signed [  PP_W-1:0] pp_lo_next   [0:1];
  reg signed [  PP_W-1:0] pp_hi_reg    [0:1];
  reg signed [  PP_W-1:0] pp_hi_next   [0:1];
  reg        [GMAX_W-1:0] gmax_reg;
  reg        [GMAX_W-1:0] gmax_next;
  reg        [HALF_W-1:0] half_c2_reg;
  reg        [HALF_W-1:0] half_c2_next;
  reg                     bpsk_c2_reg;
  reg                     bpsk_c2_next;
  reg                     used_c2_reg;
  reg                     used_c2_next;

  always @(*) begin
    for (p = 0; p < 2; p = p + 1) begin
      pos_next[p] = t_part[p] > X_MAX;
      neg_next[p] = t_part[p] < X_MIN;
      if (!used_i) begin
        x_next[p] = {XW{1'b0}};
      end else if (pos_next[p]) begin
        x_next[p] = X_MAX[XW-1:0];
      end else if (neg_next[p]) begin
        x_next[p] = X_MIN[XW-1:0];
      end else begin
        x_next[p] = t_part[p][XW-1:0];
      end
      pp_lo_next[p] = $signed(t_part[p][XW-1:0]) * $signed({1'b0, gu_i[GU_LO_W-1:0]});
      pp_hi_next[p] = $signed(t_part[p][XW-1:0]) * $signed({1'b0, gu_i[`HL_GU_W-1:GU_LO_W]});
    end
    gmax_next    = {gu_i, {(XW - 1) {1'b0}}} - {{(XW) {1'b0}}, gu_i};
    half_c2_next = half_i;
    bpsk_c2_next = bpsk_i;
    used_c2_next = used_i;
  end

  always @(posedge clk) begin
    for (p = 0; p < 2; p = p + 1) begin
      x_reg[p]     <= x_next[p];
      pos_reg[p]   <= pos_next[p];
      neg_reg[p]   <= neg_next[p];
      pp_lo_reg[p] <= pp_lo_next[p];
      pp_hi_reg[p] <= pp_hi_next[p];
    end
    gmax_reg    <= gmax_next;
    half_c2_reg <= half_c2_next;
    bpsk_c2_reg <= bpsk_c2_next;
    used_c2_reg <= used_c2_next;
  end

  // ROUNDED PRODUCT
  reg signed [ SUM_W-1:0] sum          [0:1];
  reg signed [ SUM_W-1:0] sum_pos;
  reg signed [ SUM_W-1:0] sum_neg;
  reg        [   V_W-1:0] v_reg        [0:1];
  reg        [   V_W-1:0] v_next       [0:1];
  reg        [HALF_W-1:0] half_c3_reg;
  reg        [HALF_W-1:0] half_c3_next;
  reg                     bpsk_c3_reg;
  reg                     bpsk_c3_next;
  reg                     used_c3_reg;
  reg                     used_c3_next;

  always @(*) begin
    sum_pos = $signed({2'b00, gmax_reg}) + HALF;
    sum_neg = HALF - $signed({2'b00, gmax_reg});
    for (p = 0; p < 2; p = p + 1) begin
      sum[p] = ({{(SUM_W - PP_W) {pp_hi_reg[p][PP_W-1]}}, pp_hi_reg[p]} <<< GU_LO_W)
          + {{(SUM_W - PP_W) {pp_lo_reg[p][PP_W-1]}}, pp_lo_reg[p]} + HALF;
      if (pos_reg[p]) begin
        v_next[p] = sum_pos[SUM_W-1:FRAC];
      end else if (neg_reg[p]) begin
        v_next[p] = sum_neg[SUM_W-1:FRAC];
      end else begin
        v_next[p] = sum[p][SUM_W-1:FRAC];
      end
    end
    half_c3_next = half_c2_reg;
    bpsk_c3_next = bpsk_c2_reg;
    used_c3_next = used_c2_reg;
  end

  wire unused_fraction = ^{sum[0][FRAC-1:0], sum[1][FRAC-1:0], sum_pos[FRAC-1:0],
                           sum_neg[FRAC-1:0]};

  always @(posedge clk) begin
    v_reg[0]    <= v_next[0];
    v_reg[1]    <= v_next[1];
    half_c3_reg <= half_c3_next;
    bpsk_c3_reg <= bpsk_c3_next;
    used_c3_reg <= used_c3_next;
  end

  // ESTIMATE AND DECISION
  // The decision slices the unsaturated value; the clamp to the PAM edge is
  // tighter than the 18-bit saturation, so the result is the same.
  reg signed [K_W-1:0] k_raw  [0:1];
  reg signed [K_W-1:0] k_hi;
  reg signed [K_W-1:0] k_lo;
  reg signed [K_W-1:0] k_clamp[0:1];
  reg        [ UW-1:0] u_reg  [0:1];
  reg        [ UW-1:0] u_next [0:1];
  reg        [S_W-1:0] s_reg  [0:1];
  reg        [S_W-1:0] s_next [0:1];

  always @(*) begin
    k_hi = $signed({{(K_W - HALF_W) {1'b0}}, half_c3_reg}) - K_ONE;
    k_lo = -$signed({{(K_W - HALF_W) {1'b0}}, half_c3_reg});
    for (p = 0; p < 2; p = p + 1) begin
      if ($signed(v_reg[p]) > U_MAX) begin
        u_next[p] = U_MAX[UW-1:0];
      end else if ($signed(v_reg[p]) < U_MIN) begin
        u_next[p] = U_MIN[UW-1:0];
      end else begin
        u_next[p] = v_reg[p][UW-1:0];
      end
      k_raw[p] = $signed(v_reg[p][V_W-1:K_SHIFT]);
      if (k_raw[p] > k_hi) begin
        k_clamp[p] = k_hi;
      end else if (k_raw[p] < k_lo) begin
        k_clamp[p] = k_lo;
      end else begin
        k_clamp[p] = k_raw[p];
      end
      s_next[p] = {k_clamp[p][S_W-2:0], 1'b1};
    end
    if (!used_c3_reg) begin
      s_next[0] = {S_W{1'b0}};
    end
    if (!used_c3_reg || bpsk_c3_reg) begin
      s_next[1] = {S_W{1'b0}};
    end
  end

  wire unused_decision = ^{k_clamp[0][K_W-1:S_W-1], k_clamp[1][K_W-1:S_W-1]};

  always @(posedge clk) begin
    u_reg[0] <= u_next[0];
    u_reg[1] <= u_next[1];
    s_reg[0] <= s_next[0];
    s_reg[1] <= s_next[1];
  end

  assign x_o = {x_reg[1], x_reg[0]};
  assign u_o = {u_reg[1], u_reg[0]};
  assign s_o = {s_reg[1], s_reg[0]};

endmodule
