`include "hl_defs.vh"

module hl_out_checker #(
    parameter bit STOP_ON_ERROR = 1'b1
) (
`include "dv/checkers/hl_out_ports.svh"
);

  localparam int Depth = `HL_CREDITS;
  localparam longint LinDeadline = `HL_T_WR_LIN;  // last cycle after admission for the LLR write
  localparam longint TreeDeadline = `HL_T_WR_TREE;

  typedef struct {
    logic [`HL_SEQ_W-1:0]      seq;
    logic [`HL_CTX_W-1:0]      ctx;
    logic [`HL_LLR_DATA_W-1:0] data;
  } entry_t;

  int unsigned errors = 0;
  longint cycle = 0;
  longint last_write = -2;
  bit have_seq = 0;
  logic [`HL_SEQ_W-1:0] last_seq;
  bit have_sent_seq = 0;
  logic [`HL_SEQ_W-1:0] last_sent_seq;

  longint due_q[$];  // cycle each admitted, unsent vector must be presented
  longint deadline_q[$];  // latest write cycle of each admitted, unwritten vector
  entry_t store_q[$];  // written and not yet sent

  function automatic void fail(string text);
    errors++;
    if (STOP_ON_ERROR) $error("hl_out_checker: %s", text);
    else $display("hl_out_checker: cycle %0d: %s", cycle, text);
  endfunction

  // BUFFER MODEL
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      due_q.delete();
      deadline_q.delete();
      store_q.delete();
      have_seq <= 1'b0;
      have_sent_seq <= 1'b0;
      last_write <= -2;
      if (m_llr_tvalid) fail("tvalid high during reset");
    end else begin
      entry_t head;
      int held;
      held = store_q.size();

      // OUTPUT BEAT
      if (sent_o !== (m_llr_tvalid & m_llr_tready)) fail("sent_o differs from the m_llr handshake");
      if (m_llr_tvalid) begin
        if (held == 0) begin
          fail("beat presented without a stored vector");
        end else begin
          head = store_q[0];
          if (m_llr_tdata !== head.data) fail($sformatf("tdata differs for seq %0d", head.seq));
          if (m_llr_tuser[`HL_OUT_TONE_LSB+:`HL_TONE_W] !== head.ctx[`HL_CTX_TONE_LSB+:`HL_TONE_W] ||
              m_llr_tuser[`HL_OUT_SOP_BIT] !== head.ctx[`HL_CTX_SOP_BIT] ||
              m_llr_tuser[`HL_OUT_ERR_BIT] !== head.ctx[`HL_CTX_ERR_BIT] ||
              m_llr_tlast !== head.ctx[`HL_CTX_TLAST_BIT])
            fail($sformatf("tuser or tlast differs for seq %0d", head.seq));
        end
      end
      if (due_q.size() != 0 && cycle >= due_q[0] && !m_llr_tvalid)
        fail($sformatf("beat due since cycle %0d not presented", due_q[0]));
      if (m_llr_tvalid && (due_q.size() == 0 || cycle < due_q[0]))
        fail("beat presented before it is due");

      if (sent_o && held != 0) begin
        head = store_q.pop_front();
        if (sent_bank_o !== head.ctx[`HL_CTX_BANK_BIT] ||
            sent_tagged_o !== head.ctx[`HL_CTX_TAGGED_BIT])
          fail($sformatf("sent bank or tag differs for seq %0d", head.seq));
        if (have_sent_seq && head.seq != last_sent_seq + 1'b1)
          fail($sformatf("seq %0d left after seq %0d", head.seq, last_sent_seq));
        last_sent_seq <= head.seq;
        have_sent_seq <= 1'b1;
      end
      if (sent_o && due_q.size() != 0) void'(due_q.pop_front());

      // LLR WRITE
      if (llr_valid_i) begin
        entry_t incoming;
        incoming.seq  = llr_ctx_i[`HL_CTX_SEQ_LSB+:`HL_SEQ_W];
        incoming.ctx  = llr_ctx_i;
        incoming.data = llr_data_i;
        if (last_write == cycle - 1) fail("LLR writes in adjacent cycles");
        if (held >= Depth) fail("LLR write while 64 vectors are held");
        if (deadline_q.size() == 0) fail("LLR write without an admitted vector");
        else void'(deadline_q.pop_front());
        if (have_seq && incoming.seq != last_seq + 1'b1)
          fail($sformatf("seq %0d written after seq %0d", incoming.seq, last_seq));
        last_seq   <= incoming.seq;
        have_seq   <= 1'b1;
        last_write <= cycle;
        store_q.push_back(incoming);
      end
      if (deadline_q.size() != 0 && deadline_q[0] < cycle) begin
        fail($sformatf("LLR write missing, deadline was cycle %0d", deadline_q[0]));
        void'(deadline_q.pop_front());
      end

      // ADMISSION
      if (adm_i) begin
        due_q.push_back(cycle + (adm_tree_i ? `HL_LAT_TREE : `HL_LAT_LIN));
        deadline_q.push_back(cycle + (adm_tree_i ? TreeDeadline : LinDeadline));
      end
    end
  end

  // AXI4-STREAM HOLD
  property hold_beat;
    @(posedge clk) disable iff (!rst_n) m_llr_tvalid && !m_llr_tready |=> m_llr_tvalid && $stable(
        m_llr_tdata
    ) && $stable(
        m_llr_tuser
    ) && $stable(
        m_llr_tlast
    );
  endproperty

  assert property (hold_beat)
  else fail("m_llr beat changed before its handshake");

  // FIRST CYCLE AFTER RESET
  logic rst_n_q;

  always @(posedge clk) begin
    rst_n_q <= rst_n;
    if (rst_n && rst_n_q === 1'b0 && m_llr_tvalid)
      fail("tvalid high in the first cycle after reset");
  end

endmodule

bind hl_out hl_out_checker u_out_checker (.*);
