// Per-stream constants of one modulation.
`include "hl_defs.vh"

module hl_lin_const #(
    parameter HALF_W = `HL_HALF_W
) (
    input  wire [ `HL_MOD_W-1:0] mod_i,
    output reg  [   `HL_A_W-1:0] a_o,
    output reg  [`HL_INVA_W-2:0] ia_o,
    output reg  [ `HL_A2M_W-1:0] a2m_o,
    output reg  [ `HL_A2E_W-1:0] a2e_o,
    output reg  [    HALF_W-1:0] half_o,
    output reg                   bpsk_o
);

  // A2 is a2m * 2 << a2e, with a2m of at most 20 bits; IA fits in 16 bits.
  // Code 7 is refused by the register block and never arrives; it takes the
  // 4096-QAM row so that the table has no undefined entry.
  always @(*) begin
    bpsk_o = 1'b0;
    a2e_o  = 3'd0;
    case (mod_i)
      `HL_MOD_BPSK: begin
        a_o    = 17'd65536;
        ia_o   = 16'd1024;
        a2m_o  = 20'd524288;
        a2e_o  = 3'd4;
        half_o = 6'd1;
        bpsk_o = 1'b1;
      end
      `HL_MOD_QPSK: begin
        a_o    = 17'd46341;
        ia_o   = 16'd1448;
        a2m_o  = 20'd524288;
        a2e_o  = 3'd3;
        half_o = 6'd1;
      end
      `HL_MOD_QAM16: begin
        a_o    = 17'd20724;
        ia_o   = 16'd3238;
        a2m_o  = 20'd838861;
        half_o = 6'd2;
      end
      `HL_MOD_QAM64: begin
        a_o    = 17'd10112;
        ia_o   = 16'd6636;
        a2m_o  = 20'd199729;
        half_o = 6'd4;
      end
      `HL_MOD_QAM256: begin
        a_o    = 17'd5026;
        ia_o   = 16'd13351;
        a2m_o  = 20'd49345;
        half_o = 6'd8;
      end
      `HL_MOD_QAM1024: begin
        a_o    = 17'd2510;
        ia_o   = 16'd26742;
        a2m_o  = 20'd12300;
        half_o = 6'd16;
      end
      default: begin
        a_o    = 17'd1254;
        ia_o   = 16'd53503;
        a2m_o  = 20'd3073;
        half_o = 6'd32;
      end
    endcase
  end

endmodule
