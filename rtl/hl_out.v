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
  localparam PTR_W = ADDR_W + 1;
  localparam SLOTS = 3;  // head and two entries fetched ahead
  localparam FILL_W = $clog2(SLOTS + 1);  // entries held, 0 to SLOTS
  localparam [FILL_W:0] SLOTS_N = SLOTS;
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

  // DUE COUNT
  reg  [`HL_CNT_W-1:0] due_count_reg;
  reg  [`HL_CNT_W-1:0] due_count_next;
  reg                  valid_reg;
  reg                  valid_next;
  reg  [   FILL_W-1:0] fill_reg;  // entries held in the slots
  reg  [   FILL_W-1:0] fill_next;

  wire                 beat_valid;
  wire                 sent;

  // The beat is masked during reset because the synchronous clear of valid_reg only
  // shows in the cycle after the first reset cycle.
  assign beat_valid = valid_reg & (fill_reg != 2'd0) & rst_n;
  assign sent = beat_valid & m_llr_tready;

  always @(*) begin
    due_count_next = due_count_reg
                   + {{(`HL_CNT_W - 1) {1'b0}}, lin_due}
                   + {{(`HL_CNT_W - 1) {1'b0}}, tree_due}
                   - {{(`HL_CNT_W - 1) {1'b0}}, sent};
    valid_next = (due_count_next != {`HL_CNT_W{1'b0}});
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      due_count_reg <= {`HL_CNT_W{1'b0}};
      valid_reg     <= 1'b0;
    end else begin
      due_count_reg <= due_count_next;
      valid_reg     <= valid_next;
    end
  end

  // WRITE STAGE
  reg                wr_valid_reg;
  reg                wr_valid_next;
  reg  [ ADDR_W-1:0] wr_addr_reg;
  reg  [ ADDR_W-1:0] wr_addr_next;
  reg  [ENTRY_W-1:0] wr_entry_reg;  // always the last entry written
  reg  [ENTRY_W-1:0] wr_entry_next;
  reg  [  PTR_W-1:0] wr_ptr_reg;
  reg  [  PTR_W-1:0] wr_ptr_next;

  wire [ENTRY_W-1:0] port_entry = {llr_ctx_i[KEEP_W-1:0], llr_data_i[DATA_W-1:0]};

  always @(*) begin
    wr_valid_next = llr_valid_i;
    wr_addr_next  = wr_addr_reg;
    wr_entry_next = wr_entry_reg;
    wr_ptr_next   = wr_ptr_reg + {{(PTR_W - 1) {1'b0}}, llr_valid_i};
    if (llr_valid_i) begin
      wr_addr_next  = wr_ptr_reg[ADDR_W-1:0];
      wr_entry_next = port_entry;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_valid_reg <= 1'b0;
      wr_ptr_reg   <= {PTR_W{1'b0}};
    end else begin
      wr_valid_reg <= wr_valid_next;
      wr_ptr_reg   <= wr_ptr_next;
    end
  end

  always @(posedge clk) begin
    wr_addr_reg  <= wr_addr_next;
    wr_entry_reg <= wr_entry_next;
  end

  // FETCH
  // The memory read is decided from flops alone, so it cannot count on a beat leaving
  // and waits until the slots can take its word in any case. The newest entry is taken
  // from the write stage or the write port instead, so that a vector written in the
  // cycle before its beat still leaves on time.
  reg  [PTR_W-1:0] fetch_ptr_reg;
  reg  [PTR_W-1:0] fetch_ptr_next;
  reg              arrive_reg;  // the memory word of the last read arrives now
  reg              arrive_next;

  wire [PTR_W-1:0] unfetched = wr_ptr_reg - fetch_ptr_reg;
  wire             in_stage = unfetched == {{(PTR_W - 1) {1'b0}}, 1'b1};
  wire             on_port = (unfetched == {PTR_W{1'b0}}) & llr_valid_i;
  wire             in_memory = ~in_stage & (unfetched != {PTR_W{1'b0}});
  wire [ FILL_W:0] claimed = {1'b0, fill_reg} + {{FILL_W{1'b0}}, arrive_reg};

  wire             fetch = in_memory & (claimed < SLOTS_N);
  wire             capture = (in_stage | on_port) & (claimed - {{FILL_W{1'b0}}, sent} < SLOTS_N);

  always @(*) begin
    fetch_ptr_next = fetch_ptr_reg + {{(PTR_W - 1) {1'b0}}, fetch | capture};
    arrive_next = fetch;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_ptr_reg <= {PTR_W{1'b0}};
      arrive_reg    <= 1'b0;
    end else begin
      fetch_ptr_reg <= fetch_ptr_next;
      arrive_reg    <= arrive_next;
    end
  end

  // BUFFER
  wire [ENTRY_W-1:0] stored;

  hl_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_buffer (
      .clk    (clk),
      .we_i   (wr_valid_reg),
      .waddr_i(wr_addr_reg),
      .wdata_i(wr_entry_reg),
      .re_i   (fetch),
      .raddr_i(fetch_ptr_reg[ADDR_W-1:0]),
      .rdata_o(stored)
  );

  // SLOTS
  // Slot 0 is the head and drives the beat. An arriving word and a captured entry
  // can both land in one cycle, the word first because it is the older entry.
  reg     [ENTRY_W-1:0] slot_reg                                        [0:SLOTS-1];
  reg     [ENTRY_W-1:0] slot_next                                       [0:SLOTS-1];

  wire    [ENTRY_W-1:0] captured = in_stage ? wr_entry_reg : port_entry;
  wire    [ FILL_W-1:0] kept = fill_reg - {1'b0, sent};
  wire    [ FILL_W-1:0] capture_at = kept + {1'b0, arrive_reg};
  integer               k;

  always @(*) begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      slot_next[k] = slot_reg[k];
      if (sent && k < SLOTS - 1) begin
        slot_next[k] = slot_reg[k+1];
      end
      if (arrive_reg && kept == k[1:0]) begin
        slot_next[k] = stored;
      end
      if (capture && capture_at == k[1:0]) begin
        slot_next[k] = captured;
      end
    end
    fill_next = capture_at + {1'b0, capture};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_reg <= {FILL_W{1'b0}};
    end else begin
      fill_reg <= fill_next;
    end
  end

  genvar s;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
      always @(posedge clk) begin
        slot_reg[s] <= slot_next[s];
      end
    end
  endgenerate

  // OUTPUT BEAT
  // The payload is forced to zero while no beat is presented so that no port shows
  // buffer words that were never written.
  wire [ENTRY_W-1:0] beat;

  assign beat = slot_reg[0] & {ENTRY_W{beat_valid}};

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
