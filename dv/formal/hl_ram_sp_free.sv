// Formal stand-in for the record memories: the read port returns a free value
// in every cycle, so control proofs hold for any stored record.
module hl_ram_sp #(
    parameter WIDTH = 39,
    parameter DEPTH = 2048
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                     clk,
    input  wire                     ce_i,
    input  wire                     we_i,
    input  wire [$clog2(DEPTH)-1:0] addr_i,
    input  wire [        WIDTH-1:0] wdata_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [        WIDTH-1:0] rdata_o
);

  (* anyseq *) wire [WIDTH-1:0] free_data;

  assign rdata_o = free_data;

endmodule
