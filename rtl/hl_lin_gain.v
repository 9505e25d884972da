// Lattice gain gu and LLR gain gl of one stream.
`include "hl_defs.vh"

module hl_lin_gain (
    input  wire                   clk,
    input  wire [  `HL_UNB_W-1:0] unb_i,
    input  wire [ `HL_INVA_W-1:0] ia_i,
    input  wire [ `HL_SINR_W-1:0] sinr_i,
    input  wire [   `HL_A2_W-1:0] a2_i,
    input  wire [`HL_SCALE_W-1:0] scale_i,
    output wire [   `HL_GU_W-1:0] gu_o,
    output wire [   `HL_GL_W-1:0] gl_o
);

  localparam IA_LO_W = `HL_INVA_W / 2;
  localparam IA_HI_W = `HL_INVA_W - IA_LO_W;
  localparam GU_PP_W = `HL_UNB_W + IA_HI_W;
  localparam GP_W = `HL_UNB_W + `HL_INVA_W;
  localparam GU_FRAC = 10;
  localparam [GP_W-1:0] GU_HALF = 1 << (GU_FRAC - 1);

  localparam A2S_W = `HL_A2_W + `HL_SCALE_W;
  localparam A2S_PART_W = A2S_W / 3;
  localparam GL_PP_W = `HL_SINR_W + A2S_PART_W;
  localparam GL_PROD_W = `HL_SINR_W + A2S_W;
  localparam GL_FRAC = 22;
  localparam GL_SUM_W = GL_PROD_W - GL_FRAC;
  localparam [GL_PROD_W-1:0] GL_HALF = 1 << (GL_FRAC - 1);
  localparam [GL_SUM_W-1:0] GL_MAX = (1 << `HL_GL_W) - 1;

  // FIRST PRODUCTS
  reg [   GU_PP_W-1:0] gu_lo_reg;
  reg [   GU_PP_W-1:0] gu_lo_next;
  reg [   GU_PP_W-1:0] gu_hi_reg;
  reg [   GU_PP_W-1:0] gu_hi_next;
  reg [     A2S_W-1:0] a2s_reg;
  reg [     A2S_W-1:0] a2s_next;
  reg [`HL_SINR_W-1:0] sinr_reg;
  reg [`HL_SINR_W-1:0] sinr_next;

  always @(*) begin
    gu_lo_next = unb_i * {{(IA_HI_W - IA_LO_W) {1'b0}}, ia_i[IA_LO_W-1:0]};
    gu_hi_next = unb_i * ia_i[`HL_INVA_W-1:IA_LO_W];
    a2s_next   = a2_i * scale_i;
    sinr_next  = sinr_i;
  end

  always @(posedge clk) begin
    gu_lo_reg <= gu_lo_next;
    gu_hi_reg <= gu_hi_next;
    a2s_reg   <= a2s_next;
    sinr_reg  <= sinr_next;
  end

  // GU ROUNDING, GL PARTIAL PRODUCTS
  reg [    GP_W-1:0] gu_round;
  reg [`HL_GU_W-1:0] gu_reg;
  reg [`HL_GU_W-1:0] gu_next;
  reg [ GL_PP_W-1:0] glp_reg  [0:2];
  reg [ GL_PP_W-1:0] glp_next [0:2];

  always @(*) begin
    gu_round = ({{(GP_W - GU_PP_W) {1'b0}}, gu_hi_reg} << IA_LO_W)
        + {{(GP_W - GU_PP_W) {1'b0}}, gu_lo_reg} + GU_HALF;
    if (|gu_round[GP_W-1:GU_FRAC+`HL_GU_W]) begin
      gu_next = {`HL_GU_W{1'b1}};
    end else begin
      gu_next = gu_round[GU_FRAC+`HL_GU_W-1:GU_FRAC];
    end
    glp_next[0] = sinr_reg * a2s_reg[0+:A2S_PART_W];
    glp_next[1] = sinr_reg * a2s_reg[A2S_PART_W+:A2S_PART_W];
    glp_next[2] = sinr_reg * a2s_reg[2*A2S_PART_W+:A2S_PART_W];
  end

  always @(posedge clk) begin
    gu_reg     <= gu_next;
    glp_reg[0] <= glp_next[0];
    glp_reg[1] <= glp_next[1];
    glp_reg[2] <= glp_next[2];
  end

  // GL SUM
  reg [GL_PROD_W-1:0] gl_round;
  reg [ GL_SUM_W-1:0] gl_sum_reg;
  reg [ GL_SUM_W-1:0] gl_sum_next;

  always @(*) begin
    gl_round = ({{(GL_PROD_W - GL_PP_W) {1'b0}}, glp_reg[2]} << (2 * A2S_PART_W))
        + ({{(GL_PROD_W - GL_PP_W) {1'b0}}, glp_reg[1]} << A2S_PART_W)
        + {{(GL_PROD_W - GL_PP_W) {1'b0}}, glp_reg[0]} + GL_HALF;
    gl_sum_next = gl_round[GL_PROD_W-1:GL_FRAC];
  end

  always @(posedge clk) begin
    gl_sum_reg <= gl_sum_next;
  end

  // GL SATURATION
  reg [`HL_GL_W-1:0] gl_reg;
  reg [`HL_GL_W-1:0] gl_next;

  always @(*) begin
    if (gl_sum_reg > GL_MAX) begin
      gl_next = GL_MAX[`HL_GL_W-1:0];
    end else begin
      gl_next = gl_sum_reg[`HL_GL_W-1:0];
    end
  end

  always @(posedge clk) begin
    gl_reg <= gl_next;
  end

  wire unused_fraction = ^{gu_round[GU_FRAC-1:0], gl_round[GL_FRAC-1:0]};

  assign gu_o = gu_reg;
  assign gl_o = gl_reg;

endmodule
