// Constellation constant AT of the tree search for one modulation.
`include "hl_defs.vh"

module hl_kbest_at (
    input  wire [`HL_MOD_W-1:0] mod_i,
    output reg  [ `HL_AT_W-1:0] at_o
);

  // Code 7 never arrives and takes the 4096-QAM row.
  always @(*) begin
    case (mod_i)
      `HL_MOD_BPSK:    at_o = 25'd16777216;
      `HL_MOD_QPSK:    at_o = 25'd11863283;
      `HL_MOD_QAM16:   at_o = 25'd5305422;
      `HL_MOD_QAM64:   at_o = 25'd2588781;
      `HL_MOD_QAM256:  at_o = 25'd1286754;
      `HL_MOD_QAM1024: at_o = 25'd642433;
      default:         at_o = 25'd321099;
    endcase
  end

endmodule
