// Per-level values shared by every enumerator of one tree level.
`include "hl_defs.vh"
`include "hl_enum.vh"

module hl_enum_level (
    input  wire                 clk,
    input  wire [  `HL_G_W-1:0] g_i,
    input  wire [`HL_MOD_W-1:0] mod_i,
    output wire [`HL_ELV_W-1:0] level_o
);

  localparam GW = `HL_G_W;
  localparam CW = `HL_ENUM_GC_W;
  localparam LIM = `HL_ENUM_LIM_W;

  // INPUT STAGE
  reg [       GW-1:0] g_reg;
  reg [       GW-1:0] g_next;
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
  reg [            CW-1:0] g_lim;
  reg [ `HL_ENUM_G3_W-1:0] g3;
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

    g_lim = (|g_reg[GW-1:LIM]) ? ({{(CW - 1) {1'b0}}, 1'b1} << LIM)
        : {{(CW - LIM) {1'b0}}, g_reg[LIM-1:0]};
    g3 = {1'b0, g_lim} + {g_lim, 1'b0};

    level_next = {`HL_ELV_W{1'b0}};
    level_next[`HL_ELV_G_LSB+:GW] = g_reg;
    level_next[`HL_ELV_G3_LSB+:`HL_ENUM_G3_W] = g3;
    level_next[`HL_ELV_MASK_LSB+:`HL_ELV_MASK_W] = mask;
    level_next[`HL_ELV_BPSK_BIT] = (mod_reg == `HL_MOD_BPSK);
    level_next[`HL_ELV_GZERO_BIT] = (g_reg == {GW{1'b0}});
  end

  always @(posedge clk) begin
    level_reg <= level_next;
  end

  assign level_o = level_reg;

endmodule
