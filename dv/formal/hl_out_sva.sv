`include "hl_defs.vh"

// Ordering and timing properties of hl_out as concurrent assertions, for
// binding in simulation. hl_out_props.sv proves the same properties.
module hl_out_sva (
`include "dv/checkers/hl_out_ports.svh"
);

  typedef struct packed {
    logic [`HL_LLR_DATA_W-1:0]  data;
    logic [`HL_LLR_TUSER_W-1:0] tuser;
    logic                       tlast;
    logic                       bank;
    logic                       tag;
  } entry_t;

  logic hs;

  assign hs = m_llr_tvalid && m_llr_tready;

  // REFERENCE QUEUES
  // due_q: due cycle of every admitted vector that has not left
  // held_q: every written vector that has not left, in write order
  longint unsigned cycle;
  longint unsigned due_q[$];
  entry_t          held_q[$];
  logic [     7:0] wr_seq;
  logic            wr_seq_known;
  logic [     7:0] out_cnt;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle        <= 0;
      due_q.delete();
      held_q.delete();
      wr_seq_known <= 1'b0;
      out_cnt      <= 8'd0;
    end else begin
      cycle   <= cycle + 1;
      out_cnt <= out_cnt + {7'd0, adm_i} - {7'd0, hs};
      if (hs) begin
        if (held_q.size() != 0) held_q.pop_front();
        if (due_q.size() != 0) due_q.pop_front();
      end
      if (llr_valid_i) begin
        held_q.push_back({llr_data_i,
                          llr_ctx_i[`HL_CTX_ERR_BIT],
                          llr_ctx_i[`HL_CTX_SOP_BIT],
                          llr_ctx_i[`HL_CTX_TONE_LSB+:`HL_TONE_W],
                          llr_ctx_i[`HL_CTX_TLAST_BIT],
                          llr_ctx_i[`HL_CTX_BANK_BIT],
                          llr_ctx_i[`HL_CTX_TAGGED_BIT]});
        wr_seq       <= llr_ctx_i[`HL_CTX_SEQ_LSB+:`HL_SEQ_W] + 8'd1;
        wr_seq_known <= 1'b1;
      end
      if (adm_i) due_q.push_back(cycle + (adm_tree_i ? `HL_LAT_TREE : `HL_LAT_LIN));
    end
  end

  entry_t head;
  logic   head_known;
  logic   head_due;

  always_comb begin
    head_known = held_q.size() != 0;
    head       = head_known ? held_q[0] : '0;
    head_due   = due_q.size() != 0 && cycle >= due_q[0];
  end

  // WRITES IN ADMISSION ORDER
  ap_wr_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_valid_i && wr_seq_known |-> llr_ctx_i[`HL_CTX_SEQ_LSB+:`HL_SEQ_W] == wr_seq);

  // ORDER, NOTHING LOST OR DUPLICATED
  ap_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_llr_tvalid |-> head_known && m_llr_tdata == head.data && m_llr_tuser == head.tuser &&
          m_llr_tlast == head.tlast);

  // TIMING
  ap_not_early :
  assert property (@(posedge clk) disable iff (!rst_n) m_llr_tvalid |-> head_due);
  ap_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      adm_i && !adm_tree_i && out_cnt == 8'd0 |-> ##(`HL_LAT_LIN) m_llr_tvalid);
  ap_stays_due :
  assert property (@(posedge clk) disable iff (!rst_n) head_due |-> m_llr_tvalid);

  // CREDIT RETURN
  ap_sent :
  assert property (@(posedge clk) disable iff (!rst_n) sent_o == hs);
  ap_sent_ctx :
  assert property (@(posedge clk) disable iff (!rst_n)
      hs && head_known |-> sent_bank_o == head.bank && sent_tagged_o == head.tag);

  // AXI4-STREAM HOLD AND RESET
  ap_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_llr_tvalid && !m_llr_tready |=> m_llr_tvalid && $stable(m_llr_tdata) &&
          $stable(m_llr_tuser) && $stable(m_llr_tlast));
  ap_reset :
  assert property (@(posedge clk) !rst_n |-> !m_llr_tvalid ##1 !m_llr_tvalid);

endmodule
