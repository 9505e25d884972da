// Output buffer that releases each vector on m_llr a fixed time after its admission.
`include "hl_defs.vh"

module hl_out #(
    parameter MAX_STREAMS = 4
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       adm_i,
    input  wire                       adm_tree_i,
    input  wire                       llr_valid_i,
    // Only the beat and credit fields of the context are kept; the mode, geometry
    // and sequence fields end here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [      `HL_CTX_W-1:0] llr_ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ `HL_LLR_DATA_W-1:0] llr_data_i,
    output wire                       m_llr_tvalid,
    input  wire                       m_llr_tready,
    output wire [ `HL_LLR_DATA_W-1:0] m_llr_tdata,
    output wire [`HL_LLR_TUSER_W-1:0] m_llr_tuser,
    output wire                       m_llr_tlast,
    output wire                       sent_o,
    output wire                       sent_bank_o,
    output wire                       sent_tagged_o
);

  localparam DEPTH = `HL_CREDITS;
  localparam ADDR_W = $clog2(DEPTH);
  localparam KEEP_W = `HL_CTX_TAGGED_BIT + 1;  // ctx bits kept with the LLRs
  localparam DATA_W = MAX_STREAMS * (`HL_LLR_LANES / 4) * `HL_LLR_W;  // lanes a build can fill
  localparam ENTRY_W = DATA_W + KEEP_W;
  localparam KEEP_LSB = DATA_W;

  // The delay lines are one cycle shorter than the latency because tvalid is registered.
  localparam LIN_DELAY = `HL_LAT_LIN - 1;
  localparam TREE_DELAY = `HL_LAT_TREE - 1;

  // DUE DELAY LINES
  reg  [ LIN_DELAY-1:0] lin_line_reg;
  reg  [ LIN_DELAY-1:0] lin_line_next;
  reg  [TREE_DELAY-1:0] tree_line_reg;
  reg  [TREE_DELAY-1:0] tree_line_next;

  wire                  lin_due;
  wire                  tree_due;

  assign lin_due  = lin_line_reg[LIN_DELAY-1];
  assign tree_due = tree_line_reg[TREE_DELAY-1];

  always @(*) begin
    lin_line_next  = {lin_line_reg[LIN_DELAY-2:0], adm_i & ~adm_tree_i};
    tree_line_next = {tree_line_reg[TREE_DELAY-2:0], adm_i & adm_tree_i};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lin_line_reg  <= {LIN_DELAY{1'b0}};
      tree_line_reg <= {TREE_DELAY{1'b0}};
    end else begin
      lin_line_reg  <= lin_line_next;
      tree_line_reg <= tree_line_next;
    end
  end

  // BUFFER POINTERS AND DUE COUNT
  reg  [   ADDR_W-1:0] wr_ptr_reg;
  reg  [   ADDR_W-1:0] wr_ptr_next;
  reg  [   ADDR_W-1:0] rd_ptr_reg;
  reg  [   ADDR_W-1:0] rd_ptr_next;
  reg  [`HL_CNT_W-1:0] due_count_reg;
  reg  [`HL_CNT_W-1:0] due_count_next;
  reg                  valid_reg;
  reg                  valid_next;

  wire                 beat_valid;
  wire                 sent;

  // The beat is masked during reset because the synchronous clear of valid_reg only
  // shows in the cycle after the first reset cycle.
  assign beat_valid = valid_reg & rst_n;
  assign sent = beat_valid & m_llr_tready;

  always @(*) begin
    wr_ptr_next = wr_ptr_reg + {{(ADDR_W - 1) {1'b0}}, llr_valid_i};
    rd_ptr_next = rd_ptr_reg + {{(ADDR_W - 1) {1'b0}}, sent};
    due_count_next = due_count_reg
                   + {{(`HL_CNT_W - 1) {1'b0}}, lin_due}
                   + {{(`HL_CNT_W - 1) {1'b0}}, tree_due}
                   - {{(`HL_CNT_W - 1) {1'b0}}, sent};
    valid_next = (due_count_next != {`HL_CNT_W{1'b0}});
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg    <= {ADDR_W{1'b0}};
      rd_ptr_reg    <= {ADDR_W{1'b0}};
      due_count_reg <= {`HL_CNT_W{1'b0}};
      valid_reg     <= 1'b0;
    end else begin
      wr_ptr_reg    <= wr_ptr_next;
      rd_ptr_reg    <= rd_ptr_next;
      due_count_reg <= due_count_next;
      valid_reg     <= valid_next;
    end
  end

  // WRITE STAGE
  reg                wr_valid_reg;
  reg                wr_valid_next;
  reg [ ADDR_W-1:0]  wr_addr_reg;
  reg [ ADDR_W-1:0]  wr_addr_next;
  reg [ENTRY_W-1:0]  wr_entry_reg;
  reg [ENTRY_W-1:0]  wr_entry_next;
  reg                bypass_reg;
  reg                bypass_next;

  // A read of the entry that is in the write stage returns the old word, which the
  // staged entry then replaces. LLR writes are never in adjacent cycles, so the stage
  // still holds that entry in the cycle of the beat.
  always @(*) begin
    wr_valid_next = llr_valid_i;
    wr_addr_next  = wr_addr_reg;
    wr_entry_next = wr_entry_reg;
    if (llr_valid_i) begin
      wr_addr_next  = wr_ptr_reg;
      wr_entry_next = {llr_ctx_i[KEEP_W-1:0], llr_data_i[DATA_W-1:0]};
    end
    bypass_next = wr_valid_reg & (wr_addr_reg == rd_ptr_next);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_valid_reg <= 1'b0;
      bypass_reg   <= 1'b0;
    end else begin
      wr_valid_reg <= wr_valid_next;
      bypass_reg   <= bypass_next;
    end
  end

  always @(posedge clk) begin
    wr_addr_reg  <= wr_addr_next;
    wr_entry_reg <= wr_entry_next;
  end

  // BUFFER
  // The head is read again in every cycle in which a beat is due, so a held beat
  // stays stable without relying on the read port keeping its last word.
  wire [ENTRY_W-1:0] stored;
  wire [ENTRY_W-1:0] entry;

  hl_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_buffer (
      .clk    (clk),
      .we_i   (wr_valid_reg),
      .waddr_i(wr_addr_reg),
      .wdata_i(wr_entry_reg),
      .re_i   (valid_next),
      .raddr_i(rd_ptr_next),
      .rdata_o(stored)
  );

  assign entry = bypass_reg ? wr_entry_reg : stored;

  // OUTPUT BEAT
  // The payload is forced to zero while no beat is presented so that no port shows
  // buffer words that were never written.
  wire [ENTRY_W-1:0] beat;

  assign beat = entry & {ENTRY_W{beat_valid}};

  assign m_llr_tvalid = beat_valid;
  generate
    if (DATA_W < `HL_LLR_DATA_W) begin : g_lanes_zero
      assign m_llr_tdata = {{(`HL_LLR_DATA_W - DATA_W) {1'b0}}, beat[DATA_W-1:0]};

      wire unused_lanes = ^llr_data_i[`HL_LLR_DATA_W-1:DATA_W];
    end else begin : g_lanes_all
      assign m_llr_tdata = beat[DATA_W-1:0];
    end
  endgenerate
  assign m_llr_tuser[`HL_OUT_TONE_LSB+:`HL_TONE_W] = beat[KEEP_LSB+`HL_CTX_TONE_LSB+:`HL_TONE_W];
  assign m_llr_tuser[`HL_OUT_SOP_BIT] = beat[KEEP_LSB+`HL_CTX_SOP_BIT];
  assign m_llr_tuser[`HL_OUT_ERR_BIT] = beat[KEEP_LSB+`HL_CTX_ERR_BIT];
  assign m_llr_tlast = beat[KEEP_LSB+`HL_CTX_TLAST_BIT];

  // CREDIT RETURN
  assign sent_o = sent;
  assign sent_bank_o = beat[KEEP_LSB+`HL_CTX_BANK_BIT];
  assign sent_tagged_o = beat[KEEP_LSB+`HL_CTX_TAGGED_BIT];

endmodule
