// Nearest level of one axis by successive sign decisions, two per cycle.
`include "hl_defs.vh"
`include "hl_enum.vh"

module hl_enum_slice (
    input  wire                      clk,
    input  wire [       `HL_B_W-1:0] bp_i,
    input  wire [       `HL_G_W-1:0] g_i,
    input  wire [`HL_ELV_MASK_W-1:0] mask_i,   // P - 1, zero for a single level
    output wire [  `HL_ENUM_R_W-1:0] r_o,      // (bp << 6) - g L, three cycles later
    output wire [     `HL_LVL_W-1:0] m_o,
    output wire                      tie_o,    // r = -g, midway to the level below
    output wire [ `HL_ENUM_GC_W-1:0] g_lim_o,  // g limited to 2^21
    output wire [ `HL_ENUM_G3_W-1:0] g3_o      // three times the limited g
);

  localparam RW = `HL_ENUM_R_W;
  localparam BW = `HL_B_W;
  localparam GW = `HL_G_W;
  localparam CW = `HL_ENUM_GC_W;
  localparam LIM = `HL_ENUM_LIM_W;
  localparam MW = `HL_LVL_W;
  localparam UP = 6;  // Q16.8 residual to Q.14
  localparam MASK1_W = `HL_ELV_MASK_W - 2;  // levels left after the first stage
  localparam MASK2_W = MASK1_W - 2;

  // One decision of level k: the sign of the remainder picks the upper or
  // lower half, and the remainder moves by g 2^k toward that half's mean.
  function automatic [RW+MW-1:0] step;
    input [RW-1:0] r;
    input [MW-1:0] m;
    input [`HL_G_W-1:0] half;
    input active;
    input integer k;
    reg [RW-1:0] offset;
    reg [RW-1:0] r_out;
    reg [MW-1:0] m_out;
    begin
      offset = {{(RW - `HL_G_W) {1'b0}}, half} << k;
      r_out  = r;
      m_out  = m;
      if (active) begin
        if (!r[RW-1]) begin
          r_out = r - offset;
          m_out[k] = 1'b1;
        end else begin
          r_out = r + offset;
        end
      end
      step = {r_out, m_out};
    end
  endfunction

  // LEVELS 5 AND 4
  reg [RW-1:0] r1_reg;
  reg [RW-1:0] r1_next;
  reg [MW-1:0] m1_reg;
  reg [MW-1:0] m1_next;
  reg [`HL_G_W-1:0] g1_reg;
  reg [`HL_G_W-1:0] g1_next;
  reg [MASK1_W-1:0] mask1_reg;
  reg [MASK1_W-1:0] mask1_next;
  reg [RW+MW-1:0] s1a;
  reg [RW+MW-1:0] s1b;

  always @(*) begin
    s1a = step({{(RW - BW - UP) {bp_i[BW-1]}}, bp_i, {UP{1'b0}}}, {MW{1'b0}}, g_i, mask_i[5], 5);
    s1b = step(s1a[MW+:RW], s1a[0+:MW], g_i, mask_i[4], 4);
    r1_next = s1b[MW+:RW];
    m1_next = s1b[0+:MW];
    g1_next = g_i;
    mask1_next = mask_i[MASK1_W-1:0];
  end

  always @(posedge clk) begin
    r1_reg    <= r1_next;
    m1_reg    <= m1_next;
    g1_reg    <= g1_next;
    mask1_reg <= mask1_next;
  end

  // LEVELS 3 AND 2
  reg [RW-1:0] r2_reg;
  reg [RW-1:0] r2_next;
  reg [MW-1:0] m2_reg;
  reg [MW-1:0] m2_next;
  reg [`HL_G_W-1:0] g2_reg;
  reg [`HL_G_W-1:0] g2_next;
  reg [MASK2_W-1:0] mask2_reg;
  reg [MASK2_W-1:0] mask2_next;
  reg [RW+MW-1:0] s2a;
  reg [RW+MW-1:0] s2b;

  always @(*) begin
    s2a = step(r1_reg, m1_reg, g1_reg, mask1_reg[3], 3);
    s2b = step(s2a[MW+:RW], s2a[0+:MW], g1_reg, mask1_reg[2], 2);
    r2_next = s2b[MW+:RW];
    m2_next = s2b[0+:MW];
    g2_next = g1_reg;
    mask2_next = mask1_reg[MASK2_W-1:0];
  end

  always @(posedge clk) begin
    r2_reg    <= r2_next;
    m2_reg    <= m2_next;
    g2_reg    <= g2_next;
    mask2_reg <= mask2_next;
  end

  // LEVELS 1 AND 0
  // The last step moves r by g, so r ends at -g exactly when it was 0 or
  // -2g before that step. The sum test r + 2g = 0 needs no carry chain.
  reg [RW-1:0] r3_reg;
  reg [RW-1:0] r3_next;
  reg [MW-1:0] m3_reg;
  reg [MW-1:0] m3_next;
  reg tie3_reg;
  reg tie3_next;
  reg [CW-1:0] g_lim3_reg;
  reg [CW-1:0] g_lim3_next;
  reg [`HL_ENUM_G3_W-1:0] g3_3_reg;
  reg [`HL_ENUM_G3_W-1:0] g3_3_next;
  reg [RW+MW-1:0] s3a;
  reg [RW+MW-1:0] s3b;
  reg [RW-1:0] r_mid;
  reg [RW-1:0] g_two;

  always @(*) begin
    s3a = step(r2_reg, m2_reg, g2_reg, mask2_reg[1], 1);
    s3b = step(s3a[MW+:RW], s3a[0+:MW], g2_reg, mask2_reg[0], 0);
    r3_next = s3b[MW+:RW];
    m3_next = s3b[0+:MW];

    r_mid = s3a[MW+:RW];
    g_two = {{(RW - GW - 1) {1'b0}}, g2_reg, 1'b0};
    tie3_next = mask2_reg[0] && (r_mid[RW-1] ? ((r_mid ^ g_two) == ((r_mid | g_two) << 1))
        : (r_mid == {RW{1'b0}}));

    g_lim3_next = (|g2_reg[GW-1:LIM]) ? ({{(CW - 1) {1'b0}}, 1'b1} << LIM)
        : {{(CW - LIM) {1'b0}}, g2_reg[LIM-1:0]};
    g3_3_next = {1'b0, g_lim3_next} + {g_lim3_next, 1'b0};
  end

  always @(posedge clk) begin
    r3_reg     <= r3_next;
    m3_reg     <= m3_next;
    tie3_reg   <= tie3_next;
    g_lim3_reg <= g_lim3_next;
    g3_3_reg   <= g3_3_next;
  end

  assign r_o = r3_reg;
  assign m_o = m3_reg;
  assign tie_o = tie3_reg;
  assign g_lim_o = g_lim3_reg;
  assign g3_o = g3_3_reg;

endmodule
