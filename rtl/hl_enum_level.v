// Per-level values shared by every enumerator of one tree level.
`include "hl_defs.vh"
`include "hl_enum.vh"

module hl_enum_level (
    input  wire                 clk,
    input  wire [  `HL_G_W-1:0] g_i,
    input  wire [`HL_MOD_W-1:0] mod_i,
    output wire [`HL_ELV_W-1:0] level_o
);

  // INPUT STAGE
  reg [  `HL_G_W-1:0] g_reg;
  reg [  `HL_G_W-1:0] g_next;
  reg [`HL_MOD_W-1:0] mod_reg;
  reg [`HL_MOD_W-1:0] mod_next;

  always @(*) begin
    g_next   = g_i;
    mod_next = mod_i;
  end

  always @(posedge clk) begin
    g_reg   <= g_next;
    mod_reg <= mod_next;
  end

  // DECODE
  reg [`HL_ELV_MASK_W-1:0] mask;
  reg [     `HL_ELV_W-1:0] level_reg;
  reg [     `HL_ELV_W-1:0] level_next;

  always @(*) begin
    case (mod_reg)
      `HL_MOD_BPSK:    mask = 6'd1;
      `HL_MOD_QPSK:    mask = 6'd1;
      `HL_MOD_QAM16:   mask = 6'd3;
      `HL_MOD_QAM64:   mask = 6'd7;
      `HL_MOD_QAM256:  mask = 6'd15;
      `HL_MOD_QAM1024: mask = 6'd31;
      default:         mask = 6'd63;
    endcase

    level_next = {`HL_ELV_W{1'b0}};
    level_next[`HL_ELV_G_LSB+:`HL_G_W] = g_reg;
    level_next[`HL_ELV_MASK_LSB+:`HL_ELV_MASK_W] = mask;
    level_next[`HL_ELV_BPSK_BIT] = (mod_reg == `HL_MOD_BPSK);
    level_next[`HL_ELV_GZERO_BIT] = (g_reg == {`HL_G_W{1'b0}});
  end

  always @(posedge clk) begin
    level_reg <= level_next;
  end

  assign level_o = level_reg;

endmodule
