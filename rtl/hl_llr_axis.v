// Max-log LLRs of the label bits of one axis, most significant bit in slot 0.
`include "hl_defs.vh"

module hl_llr_axis #(
    parameter SLOTS = 6,
    parameter POS_W = 6
) (
    input  wire                       clk,
    input  wire [        `HL_U_W-1:0] u_i,
    input  wire [       `HL_GL_W-1:0] gl_i,
    input  wire [          POS_W-1:0] msb_i,
    input  wire [          POS_W-1:0] sign_bits_i,
    input  wire [          SLOTS-1:0] on_i,
    input  wire [     `HL_CLIP_W-1:0] clip_i,
    output wire [SLOTS*`HL_LLR_W-1:0] llr_o,
    output wire                       sat_o
);

  localparam UW = `HL_U_W;
  localparam LW = `HL_LLR_W;
  localparam LEV_SHIFT = `HL_U_F;
  localparam SLICE_W = POS_W + 1;
  localparam HALF_W = SLICE_W + 1;
  localparam LEV_W = HALF_W + 1;
  localparam W_W = UW + 2;
  localparam D_W = W_W + LEV_W;
  localparam GL_LO_W = `HL_GL_W / 2;
  localparam GL_HI_W = `HL_GL_W - GL_LO_W;
  localparam PP_W = D_W + GL_HI_W + 1;
  localparam SUM_W = PP_W + GL_LO_W + 1;
  localparam FRAC = 26;
  localparam V_W = SUM_W - FRAC;
  localparam signed [SUM_W-1:0] HALF = 1 <<< (FRAC - 1);
  localparam [HALF_W-1:0] ONE = 1;

  integer                      k;

  // NEAREST LEVELS
  // The slice t = floor(u / 2048), clamped to the constellation, gives the
  // nearest level 2t + 1 and its index m = t + P/2. msb_i marks label bit
  // nb - 1 and sign_bits_i the bits of t that copy its sign when t is inside.
  // For label bit b the nearest index of the other bit value keeps the bits
  // of m above b, flips bit b and sets the bits below to the old bit b. It
  // differs from m by delta = -(m mod 2^b) - 1 when bit b of m is 1 and by
  // 2^b - (m mod 2^b) when it is 0. Then |L0 - L1| = 2 |delta|, with L0 < L1
  // when bit b + 1 of m is 0, and L0 + L1 = 2 (2t + 1 + delta).
  reg        [    SLICE_W-1:0] slice;
  reg                          outside;
  reg signed [    SLICE_W-1:0] clamped;
  reg        [      POS_W-1:0] index_mask;
  reg        [      POS_W-1:0] m;
  reg        [      POS_W-1:0] bit_mask;
  reg        [        POS_W:0] upper_mask;
  reg        [      POS_W-1:0] lower_mask;
  reg                          m_bit;
  reg                          m_upper;
  reg        [     HALF_W-1:0] gap;
  reg        [     HALF_W-1:0] distance;
  reg signed [     HALF_W-1:0] delta;
  reg signed [     HALF_W-1:0] dl_half;
  reg signed [     HALF_W-1:0] sl_half;

  reg        [SLOTS*LEV_W-1:0] dl_s2_reg;
  reg        [SLOTS*LEV_W-1:0] dl_s2_next;
  reg        [SLOTS*LEV_W-1:0] sl_s2_reg;
  reg        [SLOTS*LEV_W-1:0] sl_s2_next;
  reg        [      SLOTS-1:0] on_s2_reg;
  reg        [      SLOTS-1:0] on_s2_next;
  reg        [         UW-1:0] u_s2_reg;
  reg        [         UW-1:0] u_s2_next;
  reg        [   `HL_GL_W-1:0] gl_s2_reg;
  reg        [   `HL_GL_W-1:0] gl_s2_next;
  reg        [ `HL_CLIP_W-1:0] clip_s2_reg;
  reg        [ `HL_CLIP_W-1:0] clip_s2_next;

  always @(*) begin
    // clamp the slice
    slice   = u_i[UW-1:LEV_SHIFT+1];
    outside = |((slice[POS_W-1:0] ^{POS_W{slice[SLICE_W-1]}}) & sign_bits_i);
    if (outside) begin
      clamped = {slice[SLICE_W-1], sign_bits_i ^ {POS_W{~slice[SLICE_W-1]}}};
    end else begin
      clamped = slice;
    end
    index_mask = ~sign_bits_i | msb_i;
    m          = (clamped[POS_W-1:0] ^ msb_i) & index_mask;
    for (k = 0; k < SLOTS; k = k + 1) begin
      // label bit b = nb - 1 - k
      bit_mask   = msb_i >> k;
      upper_mask = {msb_i, 1'b0} >> k;
      lower_mask = ~sign_bits_i >> k;
      m_bit      = |(m & bit_mask);
      m_upper    = |({1'b0, m} & upper_mask);
      // |delta| - 1 and |delta|
      gap        = {{(HALF_W - POS_W) {1'b0}}, lower_mask & (m ^ {POS_W{~m_bit}})};
      distance   = gap + ONE;
      if (m_bit) begin
        delta = ~gap;
      end else begin
        delta = distance;
      end
      if (m_upper) begin
        dl_half = distance;
      end else begin
        dl_half = ~gap;
      end
      sl_half                    = {clamped, 1'b1} + delta;
      dl_s2_next[k*LEV_W+:LEV_W] = {dl_half, 1'b0};
      sl_s2_next[k*LEV_W+:LEV_W] = {sl_half, 1'b0};
    end
    on_s2_next   = on_i;
    u_s2_next    = u_i;
    gl_s2_next   = gl_i;
    clip_s2_next = clip_i;
  end

  always @(posedge clk) begin
    dl_s2_reg <= dl_s2_next;
    sl_s2_reg <= sl_s2_next;
    on_s2_reg   <= on_s2_next;
    u_s2_reg    <= u_s2_next;
    gl_s2_reg   <= gl_s2_next;
    clip_s2_reg <= clip_s2_next;
  end

  // DISTANCE TERM
  reg [  SLOTS*W_W-1:0] w_s3_reg;
  reg [  SLOTS*W_W-1:0] w_s3_next;
  reg [SLOTS*LEV_W-1:0] dl_s3_reg;
  reg [SLOTS*LEV_W-1:0] dl_s3_next;
  reg [      SLOTS-1:0] on_s3_reg;
  reg [      SLOTS-1:0] on_s3_next;
  reg [   `HL_GL_W-1:0] gl_s3_reg;
  reg [   `HL_GL_W-1:0] gl_s3_next;
  reg [ `HL_CLIP_W-1:0] clip_s3_reg;
  reg [ `HL_CLIP_W-1:0] clip_s3_next;

  always @(*) begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      w_s3_next[k*W_W+:W_W] = {u_s2_reg[UW-1], u_s2_reg, 1'b0}
          - {sl_s2_reg[k*LEV_W+LEV_W-1], sl_s2_reg[k*LEV_W+:LEV_W], {LEV_SHIFT{1'b0}}};
      dl_s3_next[k*LEV_W+:LEV_W] = dl_s2_reg[k*LEV_W+:LEV_W];
    end
    on_s3_next   = on_s2_reg;
    gl_s3_next   = gl_s2_reg;
    clip_s3_next = clip_s2_reg;
  end

  always @(posedge clk) begin
    w_s3_reg <= w_s3_next;
    dl_s3_reg <= dl_s3_next;
    on_s3_reg <= on_s3_next;
    gl_s3_reg <= gl_s3_next;
    clip_s3_reg <= clip_s3_next;
  end

  // DISTANCE DIFFERENCE D
  reg signed [     LEV_W-1:0] dl_one;
  reg signed [       W_W-1:0] w_one;
  reg        [ SLOTS*D_W-1:0] d_s4_reg;
  reg        [ SLOTS*D_W-1:0] d_s4_next;
  reg        [     SLOTS-1:0] on_s4_reg;
  reg        [     SLOTS-1:0] on_s4_next;
  reg        [  `HL_GL_W-1:0] gl_s4_reg;
  reg        [  `HL_GL_W-1:0] gl_s4_next;
  reg        [`HL_CLIP_W-1:0] clip_s4_reg;
  reg        [`HL_CLIP_W-1:0] clip_s4_next;

  always @(*) begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      dl_one = dl_s3_reg[k*LEV_W+:LEV_W];
      w_one = w_s3_reg[k*W_W+:W_W];
      d_s4_next[k*D_W+:D_W] = dl_one * w_one;
    end
    on_s4_next   = on_s3_reg;
    gl_s4_next   = gl_s3_reg;
    clip_s4_next = clip_s3_reg;
  end

  always @(posedge clk) begin
    d_s4_reg <= d_s4_next;
    on_s4_reg <= on_s4_next;
    gl_s4_reg <= gl_s4_next;
    clip_s4_reg <= clip_s4_next;
  end

  // GAIN PARTIAL PRODUCTS
  reg signed [       D_W-1:0] d_one;
  reg        [SLOTS*PP_W-1:0] pp_lo_s5_reg;
  reg        [SLOTS*PP_W-1:0] pp_lo_s5_next;
  reg        [SLOTS*PP_W-1:0] pp_hi_s5_reg;
  reg        [SLOTS*PP_W-1:0] pp_hi_s5_next;
  reg        [     SLOTS-1:0] on_s5_reg;
  reg        [     SLOTS-1:0] on_s5_next;
  reg        [`HL_CLIP_W-1:0] clip_s5_reg;
  reg        [`HL_CLIP_W-1:0] clip_s5_next;

  always @(*) begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      d_one = d_s4_reg[k*D_W+:D_W];
      pp_lo_s5_next[k*PP_W+:PP_W] = d_one * $signed({1'b0, gl_s4_reg[GL_LO_W-1:0]});
      pp_hi_s5_next[k*PP_W+:PP_W] = d_one * $signed({1'b0, gl_s4_reg[`HL_GL_W-1:GL_LO_W]});
    end
    on_s5_next   = on_s4_reg;
    clip_s5_next = clip_s4_reg;
  end

  always @(posedge clk) begin
    pp_lo_s5_reg <= pp_lo_s5_next;
    pp_hi_s5_reg <= pp_hi_s5_next;
    on_s5_reg <= on_s5_next;
    clip_s5_reg <= clip_s5_next;
  end

  // ROUNDED LLR
  reg [SLOTS*SUM_W-1:0] round;
  reg [  SLOTS*V_W-1:0] v_s6_reg;
  reg [  SLOTS*V_W-1:0] v_s6_next;
  reg [      SLOTS-1:0] on_s6_reg;
  reg [      SLOTS-1:0] on_s6_next;
  reg [ `HL_CLIP_W-1:0] clip_s6_reg;
  reg [ `HL_CLIP_W-1:0] clip_s6_next;
  reg [         LW-1:0] clip_neg_s6_reg;
  reg [         LW-1:0] clip_neg_s6_next;

  always @(*) begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      round[k*SUM_W+:SUM_W] = ({{(SUM_W - PP_W) {pp_hi_s5_reg[k*PP_W+PP_W-1]}}, pp_hi_s5_reg[k*PP_W+:PP_W]} <<< GL_LO_W)
          + {{(SUM_W - PP_W) {pp_lo_s5_reg[k*PP_W+PP_W-1]}}, pp_lo_s5_reg[k*PP_W+:PP_W]} + HALF;
      v_s6_next[k*V_W+:V_W] = round[k*SUM_W+FRAC+:V_W];
    end
    on_s6_next       = on_s5_reg;
    clip_s6_next     = clip_s5_reg;
    clip_neg_s6_next = {LW{1'b0}} - {{(LW - `HL_CLIP_W) {1'b0}}, clip_s5_reg};
  end

  always @(posedge clk) begin
    v_s6_reg        <= v_s6_next;
    on_s6_reg       <= on_s6_next;
    clip_s6_reg     <= clip_s6_next;
    clip_neg_s6_reg <= clip_neg_s6_next;
  end

  // CLIP
  // v < -C is tested as ~v >= C, so no negation sits in front of the compare.
  wire signed [     V_W-1:0] clip_pos = {{(V_W - `HL_CLIP_W) {1'b0}}, clip_s6_reg};
  reg signed  [     V_W-1:0] v_one;
  reg signed  [     V_W-1:0] v_inv;

  reg         [SLOTS*LW-1:0] llr_s7_reg;
  reg         [SLOTS*LW-1:0] llr_s7_next;
  reg         [   SLOTS-1:0] over;
  reg                        sat_s7_reg;
  reg                        sat_s7_next;

  always @(*) begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      over[k] = 1'b1;
      v_one   = v_s6_reg[k*V_W+:V_W];
      v_inv   = ~v_one;
      if (v_one > clip_pos) begin
        llr_s7_next[k*LW+:LW] = clip_pos[LW-1:0];
      end else if (v_inv >= clip_pos) begin
        llr_s7_next[k*LW+:LW] = clip_neg_s6_reg;
      end else begin
        llr_s7_next[k*LW+:LW] = v_one[LW-1:0];
        over[k] = 1'b0;
      end
    end
    sat_s7_next = |(over & on_s6_reg);
  end

  always @(posedge clk) begin
    llr_s7_reg <= llr_s7_next;
    sat_s7_reg <= sat_s7_next;
  end

  reg [FRAC-1:0] unused_fraction;

  always @(*) begin
    unused_fraction = {FRAC{1'b0}};
    for (k = 0; k < SLOTS; k = k + 1) begin
      unused_fraction = unused_fraction ^ round[k*SUM_W+:FRAC];
    end
  end

  assign llr_o = llr_s7_reg;
  assign sat_o = sat_s7_reg;

endmodule
