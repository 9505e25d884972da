// Max-log LLRs of the label bits of one axis, most significant bit in slot 0.
`include "hl_defs.vh"

module hl_llr_axis #(
    parameter SLOTS = 6,
    parameter NB_W  = 3
) (
    input  wire                       clk,
    input  wire [        `HL_U_W-1:0] u_i,
    input  wire [       `HL_GL_W-1:0] gl_i,
    input  wire [           NB_W-1:0] nb_i,
    input  wire                       used_i,
    input  wire [     `HL_CLIP_W-1:0] clip_i,
    output wire [SLOTS*`HL_LLR_W-1:0] llr_o,
    output wire                       sat_o
);

  localparam UW = `HL_U_W;
  localparam LW = `HL_LLR_W;
  localparam IDX_W = 9;
  localparam LEV_W = IDX_W;
  localparam LEV_SHIFT = `HL_U_F;
  localparam W_W = UW + 2;
  localparam D_W = W_W + LEV_W;
  localparam GL_LO_W = `HL_GL_W / 2;
  localparam GL_HI_W = `HL_GL_W - GL_LO_W;
  localparam PP_W = D_W + GL_HI_W + 1;
  localparam SUM_W = PP_W + GL_LO_W + 1;
  localparam FRAC = 26;
  localparam V_W = SUM_W - FRAC;
  localparam signed [SUM_W-1:0] HALF = 1 <<< (FRAC - 1);
  localparam signed [IDX_W-1:0] ONE = 1;
  localparam signed [IDX_W-1:0] ZERO = 0;
  localparam [NB_W-1:0] NB_ONE = 1;

  integer                     k;

  // NEAREST LEVELS
  // The sliced index m is the nearest level. The nearest level of the other
  // bit value lies just outside the Gray run that holds m, below or above;
  // the closer one is picked by index distance, ties by the side of u.
  reg signed [     IDX_W-1:0] half;
  reg signed [     IDX_W-1:0] pam;
  reg signed [     IDX_W-1:0] m_raw;
  reg signed [     IDX_W-1:0] m;
  reg        [ (1<<NB_W)-1:0] gray;
  reg                         below;
  reg        [      NB_W-1:0] pos          [0:SLOTS-1];
  reg signed [     IDX_W-1:0] run          [0:SLOTS-1];
  reg signed [     IDX_W-1:0] q_lo         [0:SLOTS-1];
  reg signed [     IDX_W-1:0] q_hi         [0:SLOTS-1];
  reg signed [     IDX_W-1:0] d_lo         [0:SLOTS-1];
  reg signed [     IDX_W-1:0] d_hi         [0:SLOTS-1];
  reg                         take_lo      [0:SLOTS-1];
  reg signed [     IDX_W-1:0] m_other      [0:SLOTS-1];
  reg signed [     IDX_W-1:0] m0           [0:SLOTS-1];
  reg signed [     IDX_W-1:0] m1           [0:SLOTS-1];

  reg signed [     LEV_W-1:0] dl_s2_reg    [0:SLOTS-1];
  reg signed [     LEV_W-1:0] dl_s2_next   [0:SLOTS-1];
  reg signed [     LEV_W-1:0] sl_s2_reg    [0:SLOTS-1];
  reg signed [     LEV_W-1:0] sl_s2_next   [0:SLOTS-1];
  reg        [     SLOTS-1:0] on_s2_reg;
  reg        [     SLOTS-1:0] on_s2_next;
  reg        [        UW-1:0] u_s2_reg;
  reg        [        UW-1:0] u_s2_next;
  reg        [  `HL_GL_W-1:0] gl_s2_reg;
  reg        [  `HL_GL_W-1:0] gl_s2_next;
  reg        [`HL_CLIP_W-1:0] clip_s2_reg;
  reg        [`HL_CLIP_W-1:0] clip_s2_next;

  always @(*) begin
    half  = ONE <<< (nb_i - NB_ONE);
    pam   = half <<< 1;
    m_raw = {{(IDX_W - UW + LEV_SHIFT + 1) {u_i[UW-1]}}, u_i[UW-1:LEV_SHIFT+1]} + half;
    if (m_raw < ZERO) begin
      m = ZERO;
    end else if (m_raw > pam - ONE) begin
      m = pam - ONE;
    end else begin
      m = m_raw;
    end
    gray  = m[(1<<NB_W)-1:0] ^ {1'b0, m[(1<<NB_W)-1:1]};
    below = ~u_i[LEV_SHIFT];
    for (k = 0; k < SLOTS; k = k + 1) begin
      on_s2_next[k] = used_i && (k < nb_i);
      if (k < nb_i) begin
        pos[k] = nb_i - NB_ONE - k[NB_W-1:0];
      end else begin
        pos[k] = {NB_W{1'b0}};
      end
      run[k] = ONE <<< pos[k];
      q_lo[k] = ((m + run[k]) & ~((run[k] <<< 1) - ONE)) - run[k];
      q_hi[k] = q_lo[k] + (run[k] <<< 1);
      d_lo[k] = m - q_lo[k] + ONE;
      d_hi[k] = q_hi[k] - m;
      take_lo[k] = (q_hi[k] > pam - ONE)
          || ((q_lo[k] >= ONE) && ((d_lo[k] < d_hi[k]) || ((d_lo[k] == d_hi[k]) && below)));
      if (take_lo[k]) begin
        m_other[k] = q_lo[k] - ONE;
      end else begin
        m_other[k] = q_hi[k];
      end
      if (gray[pos[k]]) begin
        m0[k] = m_other[k];
        m1[k] = m;
      end else begin
        m0[k] = m;
        m1[k] = m_other[k];
      end
      dl_s2_next[k] = (m0[k] - m1[k]) <<< 1;
      sl_s2_next[k] = ((m0[k] + m1[k] - pam) <<< 1) + (ONE <<< 1);
    end
    u_s2_next    = u_i;
    gl_s2_next   = gl_i;
    clip_s2_next = clip_i;
  end

  always @(posedge clk) begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      dl_s2_reg[k] <= dl_s2_next[k];
      sl_s2_reg[k] <= sl_s2_next[k];
    end
    on_s2_reg   <= on_s2_next;
    u_s2_reg    <= u_s2_next;
    gl_s2_reg   <= gl_s2_next;
    clip_s2_reg <= clip_s2_next;
  end

  // DISTANCE TERM
  reg signed [       W_W-1:0] w_s3_reg     [0:SLOTS-1];
  reg signed [       W_W-1:0] w_s3_next    [0:SLOTS-1];
  reg signed [     LEV_W-1:0] dl_s3_reg    [0:SLOTS-1];
  reg signed [     LEV_W-1:0] dl_s3_next   [0:SLOTS-1];
  reg        [     SLOTS-1:0] on_s3_reg;
  reg        [     SLOTS-1:0] on_s3_next;
  reg        [  `HL_GL_W-1:0] gl_s3_reg;
  reg        [  `HL_GL_W-1:0] gl_s3_next;
  reg        [`HL_CLIP_W-1:0] clip_s3_reg;
  reg        [`HL_CLIP_W-1:0] clip_s3_next;

  always @(*) begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      w_s3_next[k] = {u_s2_reg[UW-1], u_s2_reg, 1'b0}
          - {sl_s2_reg[k][LEV_W-1], sl_s2_reg[k], {LEV_SHIFT{1'b0}}};
      dl_s3_next[k] = dl_s2_reg[k];
    end
    on_s3_next   = on_s2_reg;
    gl_s3_next   = gl_s2_reg;
    clip_s3_next = clip_s2_reg;
  end

  always @(posedge clk) begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      w_s3_reg[k]  <= w_s3_next[k];
      dl_s3_reg[k] <= dl_s3_next[k];
    end
    on_s3_reg   <= on_s3_next;
    gl_s3_reg   <= gl_s3_next;
    clip_s3_reg <= clip_s3_next;
  end

  // DISTANCE DIFFERENCE D
  reg signed [       D_W-1:0] d_s4_reg     [0:SLOTS-1];
  reg signed [       D_W-1:0] d_s4_next    [0:SLOTS-1];
  reg        [     SLOTS-1:0] on_s4_reg;
  reg        [     SLOTS-1:0] on_s4_next;
  reg        [  `HL_GL_W-1:0] gl_s4_reg;
  reg        [  `HL_GL_W-1:0] gl_s4_next;
  reg        [`HL_CLIP_W-1:0] clip_s4_reg;
  reg        [`HL_CLIP_W-1:0] clip_s4_next;

  always @(*) begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      d_s4_next[k] = dl_s3_reg[k] * w_s3_reg[k];
    end
    on_s4_next   = on_s3_reg;
    gl_s4_next   = gl_s3_reg;
    clip_s4_next = clip_s3_reg;
  end

  always @(posedge clk) begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      d_s4_reg[k] <= d_s4_next[k];
    end
    on_s4_reg   <= on_s4_next;
    gl_s4_reg   <= gl_s4_next;
    clip_s4_reg <= clip_s4_next;
  end

  // GAIN PARTIAL PRODUCTS
  reg signed [      PP_W-1:0] pp_lo_s5_reg [0:SLOTS-1];
  reg signed [      PP_W-1:0] pp_lo_s5_next[0:SLOTS-1];
  reg signed [      PP_W-1:0] pp_hi_s5_reg [0:SLOTS-1];
  reg signed [      PP_W-1:0] pp_hi_s5_next[0:SLOTS-1];
  reg        [     SLOTS-1:0] on_s5_reg;
  reg        [     SLOTS-1:0] on_s5_next;
  reg        [`HL_CLIP_W-1:0] clip_s5_reg;
  reg        [`HL_CLIP_W-1:0] clip_s5_next;

  always @(*) begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      pp_lo_s5_next[k] = d_s4_reg[k] * $signed({1'b0, gl_s4_reg[GL_LO_W-1:0]});
      pp_hi_s5_next[k] = d_s4_reg[k] * $signed({1'b0, gl_s4_reg[`HL_GL_W-1:GL_LO_W]});
    end
    on_s5_next   = on_s4_reg;
    clip_s5_next = clip_s4_reg;
  end

  always @(posedge clk) begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      pp_lo_s5_reg[k] <= pp_lo_s5_next[k];
      pp_hi_s5_reg[k] <= pp_hi_s5_next[k];
    end
    on_s5_reg   <= on_s5_next;
    clip_s5_reg <= clip_s5_next;
  end

  // ROUNDED LLR
  reg signed [     SUM_W-1:0] round        [0:SLOTS-1];
  reg signed [       V_W-1:0] v_s6_reg     [0:SLOTS-1];
  reg signed [       V_W-1:0] v_s6_next    [0:SLOTS-1];
  reg        [     SLOTS-1:0] on_s6_reg;
  reg        [     SLOTS-1:0] on_s6_next;
  reg        [`HL_CLIP_W-1:0] clip_s6_reg;
  reg        [`HL_CLIP_W-1:0] clip_s6_next;

  always @(*) begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      round[k] = ({{(SUM_W - PP_W) {pp_hi_s5_reg[k][PP_W-1]}}, pp_hi_s5_reg[k]} <<< GL_LO_W)
          + {{(SUM_W - PP_W) {pp_lo_s5_reg[k][PP_W-1]}}, pp_lo_s5_reg[k]} + HALF;
      v_s6_next[k] = round[k][SUM_W-1:FRAC];
    end
    on_s6_next   = on_s5_reg;
    clip_s6_next = clip_s5_reg;
  end

  always @(posedge clk) begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      v_s6_reg[k] <= v_s6_next[k];
    end
    on_s6_reg   <= on_s6_next;
    clip_s6_reg <= clip_s6_next;
  end

  // CLIP
  wire signed [  V_W-1:0] clip_pos = {{(V_W - `HL_CLIP_W) {1'b0}}, clip_s6_reg};
  wire signed [  V_W-1:0] clip_neg = -clip_pos;

  reg         [   LW-1:0] llr_s7_reg                                            [0:SLOTS-1];
  reg         [   LW-1:0] llr_s7_next                                           [0:SLOTS-1];
  reg         [SLOTS-1:0] over;
  reg                     sat_s7_reg;
  reg                     sat_s7_next;

  always @(*) begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      over[k] = 1'b1;
      if (v_s6_reg[k] > clip_pos) begin
        llr_s7_next[k] = clip_pos[LW-1:0];
      end else if (v_s6_reg[k] < clip_neg) begin
        llr_s7_next[k] = clip_neg[LW-1:0];
      end else begin
        llr_s7_next[k] = v_s6_reg[k][LW-1:0];
        over[k] = 1'b0;
      end
    end
    sat_s7_next = |(over & on_s6_reg);
  end

  always @(posedge clk) begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      llr_s7_reg[k] <= llr_s7_next[k];
    end
    sat_s7_reg <= sat_s7_next;
  end

  wire unused_fraction = ^{round[0][FRAC-1:0], round[1][FRAC-1:0], round[2][FRAC-1:0],
                           round[3][FRAC-1:0], round[4][FRAC-1:0], round[5][FRAC-1:0]};

  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_out
      assign llr_o[g*LW+:LW] = llr_s7_reg[g];
    end
  endgenerate

  assign sat_o = sat_s7_reg;

endmodule
