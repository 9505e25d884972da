// Lane packing of the LLRs of up to four streams in original order.
`include "hl_defs.vh"

module hl_llr_pack #(
    parameter SLOTS = 6,
    parameter NB_W = 3,
    parameter OFF_W = 6,
    parameter MAX_STREAMS = 4
) (
    input  wire                                     clk,
    input  wire [2*MAX_STREAMS*SLOTS*`HL_LLR_W-1:0] llr_i,
    input  wire [             MAX_STREAMS*NB_W-1:0] nb_i,
    input  wire [                  MAX_STREAMS-1:0] bpsk_i,
    input  wire [                  MAX_STREAMS-1:0] used_i,
    input  wire [            MAX_STREAMS*OFF_W-1:0] off_i,
    input  wire                                     err_i,
    output wire [               `HL_LLR_DATA_W-1:0] data_o
);

  localparam LW = `HL_LLR_W;
  localparam AXIS_W = SLOTS * LW;
  localparam CHUNK = 2 * SLOTS;
  localparam CHUNK_W = CHUNK * LW;
  localparam MS = MAX_STREAMS;
  localparam BUILT_W = MS * CHUNK_W;  // lanes a build can fill

  integer                  s;
  integer                  k;

  // STREAM CHUNKS
  // A stream's chunk holds its I bits and then its Q bits from lane 0.
  reg     [      NB_W-1:0] nb;
  reg     [        NB_W:0] lane;
  reg     [MS*CHUNK_W-1:0] chunk_reg;
  reg     [MS*CHUNK_W-1:0] chunk_next;
  reg     [  MS*OFF_W-1:0] off_reg;
  reg     [  MS*OFF_W-1:0] off_next;
  reg                      err_reg;
  reg                      err_next;

  always @(*) begin
    lane = {(NB_W + 1) {1'b0}};
    for (s = 0; s < MS; s = s + 1) begin
      nb = nb_i[s*NB_W+:NB_W];
      chunk_next[s*CHUNK_W+:CHUNK_W] = {CHUNK_W{1'b0}};
      for (k = 0; k < SLOTS; k = k + 1) begin
        if (used_i[s] && (k < nb)) begin
          chunk_next[s*CHUNK_W+k*LW+:LW] = llr_i[(2*s)*AXIS_W+k*LW+:LW];
        end
      end
      for (k = 0; k < SLOTS; k = k + 1) begin
        if (used_i[s] && !bpsk_i[s] && (k < nb)) begin
          lane = {1'b0, nb} + k[NB_W:0];
          chunk_next[s*CHUNK_W+lane*LW+:LW] = llr_i[(2*s+1)*AXIS_W+k*LW+:LW];
        end
      end
    end
    off_next = off_i;
    err_next = err_i;
  end

  always @(posedge clk) begin
    chunk_reg <= chunk_next;
    off_reg   <= off_next;
    err_reg   <= err_next;
  end

  // PLACEMENT
  reg [CHUNK_W-1:0] chunk_flat;
  reg [BUILT_W-1:0] data_reg;
  reg [BUILT_W-1:0] data_next;

  always @(*) begin
    data_next = {BUILT_W{1'b0}};
    for (s = 0; s < MS; s = s + 1) begin
      chunk_flat = chunk_reg[s*CHUNK_W+:CHUNK_W];
      data_next = data_next | ({{(BUILT_W - CHUNK_W) {1'b0}}, chunk_flat}
          << (off_reg[s*OFF_W+:OFF_W] * LW));
    end
    if (err_reg) begin
      data_next = {BUILT_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    data_reg <= data_next;
  end

  generate
    if (BUILT_W < `HL_LLR_DATA_W) begin : g_lanes_zero
      assign data_o = {{(`HL_LLR_DATA_W - BUILT_W) {1'b0}}, data_reg};
    end else begin : g_lanes_all
      assign data_o = data_reg;
    end
  endgenerate

endmodule
