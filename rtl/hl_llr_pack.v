// Lane packing of the LLRs of four streams in original order.
`include "hl_defs.vh"

module hl_llr_pack #(
    parameter SLOTS = 6,
    parameter NB_W  = 3,
    parameter OFF_W = 6
) (
    input  wire                         clk,
    input  wire [8*SLOTS*`HL_LLR_W-1:0] llr_i,
    input  wire [           4*NB_W-1:0] nb_i,
    input  wire [                  3:0] bpsk_i,
    input  wire [                  3:0] used_i,
    input  wire [          4*OFF_W-1:0] off_i,
    input  wire                         err_i,
    output wire [   `HL_LLR_DATA_W-1:0] data_o
);

  localparam LW = `HL_LLR_W;
  localparam AXIS_W = SLOTS * LW;
  localparam CHUNK = 2 * SLOTS;
  localparam CHUNK_W = CHUNK * LW;

  integer               s;
  integer               j;
  integer               k;

  // STREAM CHUNKS
  // A stream's chunk holds its I bits and then its Q bits from lane 0.
  reg     [   NB_W-1:0] nb;
  reg     [     NB_W:0] lane;
  reg     [     LW-1:0] chunk_reg [0:3][0:CHUNK-1];
  reg     [     LW-1:0] chunk_next[0:3][0:CHUNK-1];
  reg     [4*OFF_W-1:0] off_reg;
  reg     [4*OFF_W-1:0] off_next;
  reg                   err_reg;
  reg                   err_next;

  always @(*) begin
    lane = {(NB_W + 1) {1'b0}};
    for (s = 0; s < 4; s = s + 1) begin
      nb = nb_i[s*NB_W+:NB_W];
      for (j = 0; j < CHUNK; j = j + 1) begin
        chunk_next[s][j] = {LW{1'b0}};
      end
      for (k = 0; k < SLOTS; k = k + 1) begin
        if (used_i[s] && (k < nb)) begin
          chunk_next[s][k] = llr_i[(2*s)*AXIS_W+k*LW+:LW];
        end
      end
      for (k = 0; k < SLOTS; k = k + 1) begin
        if (used_i[s] && !bpsk_i[s] && (k < nb)) begin
          lane = {1'b0, nb} + k[NB_W:0];
          chunk_next[s][lane] = llr_i[(2*s+1)*AXIS_W+k*LW+:LW];
        end
      end
    end
    off_next = off_i;
    err_next = err_i;
  end

  always @(posedge clk) begin
    for (s = 0; s < 4; s = s + 1) begin
      for (j = 0; j < CHUNK; j = j + 1) begin
        chunk_reg[s][j] <= chunk_next[s][j];
      end
    end
    off_reg <= off_next;
    err_reg <= err_next;
  end

  // PLACEMENT
  reg [       CHUNK_W-1:0] chunk_flat;
  reg [`HL_LLR_DATA_W-1:0] data_reg;
  reg [`HL_LLR_DATA_W-1:0] data_next;

  always @(*) begin
    data_next = {`HL_LLR_DATA_W{1'b0}};
    for (s = 0; s < 4; s = s + 1) begin
      for (j = 0; j < CHUNK; j = j + 1) begin
        chunk_flat[j*LW+:LW] = chunk_reg[s][j];
      end
      data_next = data_next | ({{(`HL_LLR_DATA_W - CHUNK_W) {1'b0}}, chunk_flat}
          << (off_reg[s*OFF_W+:OFF_W] * LW));
    end
    if (err_reg) begin
      data_next = {`HL_LLR_DATA_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    data_reg <= data_next;
  end

  assign data_o = data_reg;

endmodule
