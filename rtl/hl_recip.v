// Pipelined reciprocal rcp(P, x, W) = min(2^W - 1, floor(2^P / x)), ten cycles from x to q.
module hl_recip #(
    parameter IN_W = 19,
    parameter P    = 32,
    parameter W    = 24
) (
    input  wire            clk,
    input  wire [IN_W-1:0] x_i,
    output wire [   W-1:0] q_o
);

  // PRECISION
  // The seed table bounds, checked by its generator, hold for W from 2 to 25: the estimate
  // then falls short by at most one. From 26 to 28 bits the Newton shortfall grows past one,
  // so the remainder step corrects by up to three. Above 28 bits the shortfall reaches about
  // 2^(W - 27), so the remainder is divided once more by the seed, which leaves at most one
  // to add (REFINE).
  localparam K = 6;  // seed index bits
  localparam D = 8;  // interpolation fraction bits
  localparam S = 15;  // seed bits
  localparam GW = 9;  // seed slope bits
  localparam REFINE = (W > 28);
  localparam WIDE = (W > 25) && !REFINE;
  localparam CW = REFINE ? 8 : (WIDE ? 2 : 1);  // correction bits
  localparam MW_IN = (IN_W > K + D) ? IN_W : K + D + 1;
  localparam MW = (MW_IN > W + 3 - S) ? MW_IN : W + 4 - S;  // mantissa bits
  localparam EB = W + 2;  // kept bits of 2 - m y0
  localparam EW = (EB > 15) ? EB - 12 : 3;  // signed bits of e - 2^EB
  localparam ESH = MW + S - 1 - EB;
  localparam TSH = S + EB - W;
  localparam SMAX = IN_W + W - 1 - P;  // most leading zeros of an unclamped x
  localparam ZW = $clog2(IN_W + 1);
  localparam RW = MW + CW;  // remainder bits
  localparam integer TOP_INT = IN_W - 1;
  localparam integer ALL_INT = IN_W;
  localparam [ZW-1:0] TOP_BIT = TOP_INT[ZW-1:0];
  localparam [ZW-1:0] ALL_ZERO = ALL_INT[ZW-1:0];
  localparam [IN_W-1:0] LIMIT = {{(IN_W - 1) {1'b0}}, 1'b1} << (P - W);

  // STAGE 1: LEADING ZEROS AND CLAMP
  reg     [IN_W-1:0] x1_reg;
  reg     [IN_W-1:0] x1_next;
  reg     [  ZW-1:0] zeros1_reg;
  reg     [  ZW-1:0] zeros1_next;
  reg                clamp1_reg;
  reg                clamp1_next;
  integer            b;

  always @(*) begin
    x1_next     = x_i;
    zeros1_next = ALL_ZERO;
    for (b = 0; b < IN_W; b = b + 1) begin
      if (x_i[b]) begin
        zeros1_next = TOP_BIT - b[ZW-1:0];
      end
    end
    clamp1_next = (x_i <= LIMIT);
  end

  always @(posedge clk) begin
    x1_reg     <= x1_next;
    zeros1_reg <= zeros1_next;
    clamp1_reg <= clamp1_next;
  end

  // STAGE 2: NORMALIZE
  wire [IN_W-1:0] mant;
  wire [  MW-1:0] mant_wide;
  reg  [  MW-1:0] m2_reg;
  reg  [  MW-1:0] m2_next;
  reg  [  ZW-1:0] zeros2_reg;
  reg  [  ZW-1:0] zeros2_next;
  reg             clamp2_reg;
  reg             clamp2_next;

  assign mant = x1_reg << zeros1_reg;

  generate
    if (MW > IN_W) begin : g_pad
      assign mant_wide = {mant, {(MW - IN_W) {1'b0}}};
    end else begin : g_fit
      assign mant_wide = mant;
    end
  endgenerate

  always @(*) begin
    m2_next     = mant_wide;
    zeros2_next = zeros1_reg;
    clamp2_next = clamp1_reg;
  end

  always @(posedge clk) begin
    m2_reg     <= m2_next;
    zeros2_reg <= zeros2_next;
    clamp2_reg <= clamp2_next;
  end

  // STAGE 3: SEED LINE
  wire [S+GW-2:0] entry;
  reg  [   S-2:0] base3_reg;
  reg  [   S-2:0] base3_next;
  reg  [  GW-1:0] slope3_reg;
  reg  [  GW-1:0] slope3_next;
  reg  [  MW-1:0] m3_reg;
  reg  [  MW-1:0] m3_next;
  reg  [  ZW-1:0] zeros3_reg;
  reg  [  ZW-1:0] zeros3_next;
  reg             clamp3_reg;
  reg             clamp3_next;

  hl_recip_seed u_seed (
      .index_i(m2_reg[MW-2-:K]),
      .entry_o(entry)
  );

  always @(*) begin
    base3_next  = entry[S+GW-2:GW];
    slope3_next = entry[GW-1:0];
    m3_next     = m2_reg;
    zeros3_next = zeros2_reg;
    clamp3_next = clamp2_reg;
  end

  always @(posedge clk) begin
    base3_reg  <= base3_next;
    slope3_reg <= slope3_next;
    m3_reg     <= m3_next;
    zeros3_reg <= zeros3_next;
    clamp3_reg <= clamp3_next;
  end

  // STAGE 4: SEED
  wire [GW+D-1:0] drop;
  wire [ S+D-1:0] line;
  wire            unused_line;
  reg  [   S-1:0] y0_4_reg;
  reg  [   S-1:0] y0_4_next;
  reg  [  MW-1:0] m4_reg;
  reg  [  MW-1:0] m4_next;
  reg  [  ZW-1:0] zeros4_reg;
  reg  [  ZW-1:0] zeros4_next;
  reg             clamp4_reg;
  reg             clamp4_next;

  // y0 = base - slope d / 2^D for the fraction d of the mantissa within its interval
  assign drop        = {{D{1'b0}}, slope3_reg} * {{GW{1'b0}}, m3_reg[MW-2-K-:D]};
  assign line        = {1'b1, base3_reg, {D{1'b0}}} - {{(S - GW) {1'b0}}, drop};
  assign unused_line = ^line[D-1:0];

  always @(*) begin
    y0_4_next   = line[S+D-1:D];
    m4_next     = m3_reg;
    zeros4_next = zeros3_reg;
    clamp4_next = clamp3_reg;
  end

  always @(posedge clk) begin
    y0_4_reg   <= y0_4_next;
    m4_reg     <= m4_next;
    zeros4_reg <= zeros4_next;
    clamp4_reg <= clamp4_next;
  end

  // STAGE 5: M TIMES SEED
  reg [MW+S-1:0] p5_reg;
  reg [MW+S-1:0] p5_next;
  reg [   S-1:0] y0_5_reg;
  reg [   S-1:0] y0_5_next;
  reg [  MW-1:0] m5_reg;
  reg [  MW-1:0] m5_next;
  reg [  ZW-1:0] zeros5_reg;
  reg [  ZW-1:0] zeros5_next;
  reg            clamp5_reg;
  reg            clamp5_next;

  always @(*) begin
    p5_next     = {{S{1'b0}}, m4_reg} * {{MW{1'b0}}, y0_4_reg};
    y0_5_next   = y0_4_reg;
    m5_next     = m4_reg;
    zeros5_next = zeros4_reg;
    clamp5_next = clamp4_reg;
  end

  always @(posedge clk) begin
    p5_reg     <= p5_next;
    y0_5_reg   <= y0_5_next;
    m5_reg     <= m5_next;
    zeros5_reg <= zeros5_next;
    clamp5_reg <= clamp5_next;
  end

  // STAGE 6: NEWTON STEP
  wire [  EB:0] e;
  wire          unused_p;
  wire [S+EW:0] adjust;
  wire          unused_e;
  wire [S+EB:0] y1;
  wire          unused_y1;
  reg  [   W:0] t0_6_reg;
  reg  [   W:0] t0_6_next;
  reg  [ S-1:0] y0_6_reg;
  reg  [ S-1:0] y0_6_next;
  reg  [MW-1:0] m6_reg;
  reg  [MW-1:0] m6_next;
  reg  [ZW-1:0] zeros6_reg;
  reg  [ZW-1:0] zeros6_next;
  reg           clamp6_reg;
  reg           clamp6_next;

  // The scaled product m y0 lies strictly between 0 and 2, so the complement of its top bits is
  // (2 - m y0) 2^EB short by less than one, which the bound allows for.
  assign e = ~p5_reg[MW+S-1:ESH];
  assign unused_p = ^p5_reg[ESH-1:0];

  // y1 = y0 e = y0 2^EB + y0 (e - 2^EB), where e - 2^EB is small enough to be the low EW bits
  // of e read as a signed value.
  assign adjust = $signed({1'b0, y0_5_reg}) * $signed(e[EW-1:0]);
  assign unused_e = ^e[EB:EW];
  assign y1 = {1'b0, y0_5_reg, {EB{1'b0}}} + {{(EB - EW) {adjust[S+EW]}}, adjust};
  assign unused_y1 = ^y1[TSH-1:0];

  always @(*) begin
    t0_6_next   = y1[TSH+W:TSH];
    y0_6_next   = y0_5_reg;
    m6_next     = m5_reg;
    zeros6_next = zeros5_reg;
    clamp6_next = clamp5_reg;
  end

  always @(posedge clk) begin
    t0_6_reg   <= t0_6_next;
    y0_6_reg   <= y0_6_next;
    m6_reg     <= m6_next;
    zeros6_reg <= zeros6_next;
    clamp6_reg <= clamp6_next;
  end

  // STAGE 7: ESTIMATE TIMES M
  wire [W+MW:0] prod;
  wire          unused_prod;
  reg  [RW-1:0] prod7_reg;
  reg  [RW-1:0] prod7_next;
  reg  [   W:0] t0_7_reg;
  reg  [   W:0] t0_7_next;
  reg  [ZW-1:0] zeros7_reg;
  reg  [ZW-1:0] zeros7_next;
  reg           clamp7_reg;
  reg           clamp7_next;

  assign prod        = {{MW{1'b0}}, t0_6_reg} * {{(W + 1) {1'b0}}, m6_reg};
  assign unused_prod = ^prod[W+MW:RW];

  // The remainder 2^(W+MW-1) - t0 m lies below 2^CW m, so it is 2^RW - prod for a nonzero prod,
  // and it is zero for a zero prod.
  always @(*) begin
    prod7_next  = prod[RW-1:0];
    t0_7_next   = t0_6_reg;
    zeros7_next = zeros6_reg;
    clamp7_next = clamp6_reg;
  end

  always @(posedge clk) begin
    prod7_reg  <= prod7_next;
    t0_7_reg   <= t0_7_next;
    zeros7_reg <= zeros7_next;
    clamp7_reg <= clamp7_next;
  end

  // STAGES 8 TO 10
  // The shift of a clamped x goes negative and its result is not used.
  integer         shift;
  reg     [W-1:0] q_reg;
  reg     [W-1:0] q_next;

  generate
    if (REFINE) begin : g_refine
      // STAGE 7: SEED AND MANTISSA KEPT
      reg [ S-1:0] y0_7_reg;
      reg [ S-1:0] y0_7_next;
      reg [MW-1:0] m7_reg;
      reg [MW-1:0] m7_next;

      always @(*) begin
        y0_7_next = y0_6_reg;
        m7_next   = m6_reg;
      end

      always @(posedge clk) begin
        y0_7_reg <= y0_7_next;
        m7_reg   <= m7_next;
      end

      // STAGE 8: REMAINDER OVER THE SEED
      // The quotient of the remainder, below 2^(CW-1), is estimated from the top bits of
      // ~prod = remainder - 1 times the seed, less 2^-5. Seed error and truncation stay within
      // 2^-5 in that quotient, so the estimate is its floor or one less, never more.
      // A zero prod makes ~prod all ones, which the top bit marks.
      localparam NB = 14;  // remainder bits taken
      localparam DW = CW;  // estimate bits
      localparam PB = NB + S + 1;  // signed product bits
      localparam DSH = S + NB - CW;  // estimate position in the product
      localparam [PB-1:0] BIAS = {{(PB - 1) {1'b0}}, 1'b1} << (DSH - 5);
      wire [RW-1:0] below = ~prod7_reg;
      wire [NB-1:0] top = below[RW-2-:NB];
      wire [PB-1:0] scaled = {{(S + 1) {1'b0}}, top} * {{(NB + 1) {1'b0}}, y0_7_reg};
      wire [PB-1:0] biased = scaled - BIAS;
      wire          unused_scaled = ^{biased[DSH-1:0], below[RW-NB-2:0]};
      reg  [DW-1:0] delta8_reg;
      reg  [DW-1:0] delta8_next;
      reg  [RW-1:0] rem8_reg;
      reg  [RW-1:0] rem8_next;
      reg  [   W:0] t0_8_reg;
      reg  [   W:0] t0_8_next;
      reg  [MW-1:0] m8_reg;
      reg  [MW-1:0] m8_next;
      reg  [ZW-1:0] zeros8_reg;
      reg  [ZW-1:0] zeros8_next;
      reg           clamp8_reg;
      reg           clamp8_next;

      always @(*) begin
        if (below[RW-1] || biased[PB-1]) begin
          delta8_next = {DW{1'b0}};
        end else begin
          delta8_next = biased[DSH+:DW];
        end
        rem8_next   = -prod7_reg;
        t0_8_next   = t0_7_reg;
        m8_next     = m7_reg;
        zeros8_next = zeros7_reg;
        clamp8_next = clamp7_reg;
      end

      always @(posedge clk) begin
        delta8_reg <= delta8_next;
        rem8_reg   <= rem8_next;
        t0_8_reg   <= t0_8_next;
        m8_reg     <= m8_next;
        zeros8_reg <= zeros8_next;
        clamp8_reg <= clamp8_next;
      end

      // STAGE 9: REMAINDER AFTER THE ESTIMATE
      // The remainder left lies in [0, 2m), so the exact quotient is t1 or t1 + 1. Both are
      // shifted here.
      wire [RW-1:0] rem_left = rem8_reg - {{(RW - DW) {1'b0}}, delta8_reg} * {{CW{1'b0}}, m8_reg};
      wire          unused_left = ^rem_left[RW-1:MW+1];
      wire [   W:0] t1 = t0_8_reg + {{(W + 1 - DW) {1'b0}}, delta8_reg};
      wire [   W:0] t1_up = t1 + 1'b1;
      reg  [  MW:0] left9_reg;
      reg  [  MW:0] left9_next;
      reg  [  MW:0] m9_reg;
      reg  [  MW:0] m9_next;
      reg  [ W-1:0] low9_reg;
      reg  [ W-1:0] low9_next;
      reg  [ W-1:0] high9_reg;
      reg  [ W-1:0] high9_next;
      reg           clamp9_reg;
      reg           clamp9_next;
      reg  [   W:0] low_shifted;
      reg  [   W:0] high_shifted;
      wire          unused_shifted = low_shifted[W] ^ high_shifted[W];

      always @(*) begin
        shift        = SMAX - {{(32 - ZW) {1'b0}}, zeros8_reg};
        low_shifted  = t1 >> shift;
        high_shifted = t1_up >> shift;
        left9_next   = rem_left[MW:0];
        m9_next      = {1'b0, m8_reg};
        low9_next    = low_shifted[W-1:0];
        high9_next   = high_shifted[W-1:0];
        clamp9_next  = clamp8_reg;
      end

      always @(posedge clk) begin
        left9_reg  <= left9_next;
        m9_reg     <= m9_next;
        low9_reg   <= low9_next;
        high9_reg  <= high9_next;
        clamp9_reg <= clamp9_next;
      end

      // STAGE 10: LAST STEP AND CLAMP
      always @(*) begin
        if (clamp9_reg) begin
          q_next = {W{1'b1}};
        end else if (left9_reg >= m9_reg) begin
          q_next = high9_reg;
        end else begin
          q_next = low9_reg;
        end
      end
    end else begin : g_correct
      // STAGE 7: LIMITS OF THE REMAINDER
      // The remainder reaches k m exactly when prod <= 2^RW - k m.
      reg  [RW-1:0] limit7_reg;
      reg  [RW-1:0] limit7_next;
      wire          unused_seed = ^y0_6_reg;

      always @(*) begin
        limit7_next = -{{CW{1'b0}}, m6_reg};
      end

      always @(posedge clk) begin
        limit7_reg <= limit7_next;
      end

      // STAGE 8: REMAINDER CORRECTION
      wire [CW-1:0] short;
      reg  [CW-1:0] short8_reg;
      reg  [CW-1:0] short8_next;
      reg  [   W:0] t0_8_reg;
      reg  [   W:0] t0_8_next;
      reg  [ZW-1:0] zeros8_reg;
      reg  [ZW-1:0] zeros8_next;
      reg           clamp8_reg;
      reg           clamp8_next;

      if (WIDE) begin : g_three
        reg  [RW-1:0] limit2_7_reg;
        reg  [RW-1:0] limit2_7_next;
        reg  [RW-1:0] limit3_7_reg;
        reg  [RW-1:0] limit3_7_next;
        wire          nonzero = (prod7_reg != {RW{1'b0}});
        wire          reach1 = nonzero && (prod7_reg <= limit7_reg);
        wire          reach2 = nonzero && (prod7_reg <= limit2_7_reg);
        wire          reach3 = nonzero && (prod7_reg <= limit3_7_reg);

        always @(*) begin
          limit2_7_next = -{{(CW - 1) {1'b0}}, m6_reg, 1'b0};
          limit3_7_next = limit2_7_next - {{CW{1'b0}}, m6_reg};
        end

        always @(posedge clk) begin
          limit2_7_reg <= limit2_7_next;
          limit3_7_reg <= limit3_7_next;
        end

        assign short = {1'b0, reach1} + {1'b0, reach2} + {1'b0, reach3};
      end else begin : g_one
        assign short = (prod7_reg != {RW{1'b0}}) && (prod7_reg <= limit7_reg);
      end

      always @(*) begin
        short8_next = short;
        t0_8_next   = t0_7_reg;
        zeros8_next = zeros7_reg;
        clamp8_next = clamp7_reg;
      end

      always @(posedge clk) begin
        short8_reg <= short8_next;
        t0_8_reg   <= t0_8_next;
        zeros8_reg <= zeros8_next;
        clamp8_reg <= clamp8_next;
      end

      // STAGE 9: EXACT MANTISSA QUOTIENT
      reg [   W:0] t9_reg;
      reg [   W:0] t9_next;
      reg [ZW-1:0] zeros9_reg;
      reg [ZW-1:0] zeros9_next;
      reg          clamp9_reg;
      reg          clamp9_next;

      always @(*) begin
        t9_next     = t0_8_reg + {{(W + 1 - CW) {1'b0}}, short8_reg};
        zeros9_next = zeros8_reg;
        clamp9_next = clamp8_reg;
      end

      always @(posedge clk) begin
        t9_reg     <= t9_next;
        zeros9_reg <= zeros9_next;
        clamp9_reg <= clamp9_next;
      end

      // STAGE 10: DENORMALIZE AND CLAMP
      reg  [W:0] t_shifted;
      wire       unused_t_top = t_shifted[W];

      always @(*) begin
        shift     = SMAX - {{(32 - ZW) {1'b0}}, zeros9_reg};
        t_shifted = t9_reg >> shift;
        q_next    = clamp9_reg ? {W{1'b1}} : t_shifted[W-1:0];
      end
    end
  endgenerate

  always @(posedge clk) begin
    q_reg <= q_next;
  end

  assign q_o = q_reg;

endmodule
