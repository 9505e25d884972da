// LLR gain gl = usat(rnd(sinr * A2 * scale, 22), 32) of one stream per cycle, four stages.
`include "hl_defs.vh"

module hl_lin_gl (
    input  wire                   clk,
    input  wire [ `HL_SINR_W-1:0] sinr_i,
    input  wire [`HL_SCALE_W-1:0] scale_i,
    input  wire [  `HL_MOD_W-1:0] mod_i,
    output wire [   `HL_GL_W-1:0] gl_o
);

  localparam M1_W = `HL_SINR_W + `HL_SCALE_W;
  localparam A2M_W = `HL_A2M_W;
  localparam A2M_LO_W = A2M_W / 2;
  localparam A2M_HI_W = A2M_W - A2M_LO_W;
  localparam PP_W = M1_W + A2M_HI_W;
  localparam Y_W = M1_W + A2M_W + 4;
  // The product is kept halved, y = sinr * scale * A2 / 2, so gl = usat(rnd(y, 21)).
  localparam FRAC = 21;
  localparam R_W = Y_W - FRAC;
  localparam [Y_W-1:0] HALF = 1 << (FRAC - 1);
  localparam [R_W-1:0] GL_MAX = {{(R_W - `HL_GL_W) {1'b0}}, {`HL_GL_W{1'b1}}};

  wire [`HL_A_W-1:0] a_unused;
  wire [`HL_INVA_W-2:0] ia_unused;
  wire [A2M_W-1:0] a2m;
  wire [`HL_A2E_W-1:0] a2e;
  wire [`HL_HALF_W-1:0] half_unused;
  wire bpsk_unused;

  hl_lin_const u_const (
      .mod_i (mod_i),
      .a_o   (a_unused),
      .ia_o  (ia_unused),
      .a2m_o (a2m),
      .a2e_o (a2e),
      .half_o(half_unused),
      .bpsk_o(bpsk_unused)
  );

  wire                 unused_const = ^{a_unused, ia_unused, half_unused, bpsk_unused};

  // SINR TIMES SCALE
  reg  [     M1_W-1:0] m1_reg;
  reg  [     M1_W-1:0] m1_next;
  reg  [    A2M_W-1:0] a2m_reg;
  reg  [    A2M_W-1:0] a2m_next;
  reg  [`HL_A2E_W-1:0] a2e_c1_reg;
  reg  [`HL_A2E_W-1:0] a2e_c1_next;

  always @(*) begin
    m1_next     = sinr_i * scale_i;
    a2m_next    = a2m;
    a2e_c1_next = a2e;
  end

  always @(posedge clk) begin
    m1_reg     <= m1_next;
    a2m_reg    <= a2m_next;
    a2e_c1_reg <= a2e_c1_next;
  end

  // PARTIAL PRODUCTS WITH A2
  reg [PP_W-1:0] pp_lo_reg;
  reg [PP_W-1:0] pp_lo_next;
  reg [PP_W-1:0] pp_hi_reg;
  reg [PP_W-1:0] pp_hi_next;
  reg [`HL_A2E_W-1:0] a2e_c2_reg;
  reg [`HL_A2E_W-1:0] a2e_c2_next;

  always @(*) begin
    pp_lo_next  = m1_reg * {{(A2M_HI_W - A2M_LO_W) {1'b0}}, a2m_reg[A2M_LO_W-1:0]};
    pp_hi_next  = m1_reg * a2m_reg[A2M_W-1:A2M_LO_W];
    a2e_c2_next = a2e_c1_reg;
  end

  always @(posedge clk) begin
    pp_lo_reg  <= pp_lo_next;
    pp_hi_reg  <= pp_hi_next;
    a2e_c2_reg <= a2e_c2_next;
  end

  // PRODUCT
  reg [Y_W-1:0] sum;
  reg [Y_W-1:0] y_reg;
  reg [Y_W-1:0] y_next;

  always @(*) begin
    sum = ({{(Y_W - PP_W) {1'b0}}, pp_hi_reg} << A2M_LO_W) + {{(Y_W - PP_W) {1'b0}}, pp_lo_reg};
    y_next = sum << a2e_c2_reg;
  end

  always @(posedge clk) begin
    y_reg <= y_next;
  end

  // ROUNDING AND SATURATION
  reg [Y_W-1:0] round;
  reg [`HL_GL_W-1:0] gl_reg;
  reg [`HL_GL_W-1:0] gl_next;

  always @(*) begin
    round = y_reg + HALF;
    if (round[Y_W-1:FRAC] > GL_MAX) begin
      gl_next = GL_MAX[`HL_GL_W-1:0];
    end else begin
      gl_next = round[FRAC+`HL_GL_W-1:FRAC];
    end
  end

  wire unused_fraction = ^round[FRAC-1:0];

  always @(posedge clk) begin
    gl_reg <= gl_next;
  end

  assign gl_o = gl_reg;

endmodule
