`include "hl_defs.vh"

module hl_mimo_checker (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         s_rx_tvalid,
    input wire                         s_rx_tready,
    input wire                         m_llr_tvalid,
    input wire                         m_llr_tready,
    input wire [`HL_LLR_TUSER_W-1:0]   m_llr_tuser,
    input wire                         m_llr_tlast,
    input wire                         vec_valid,
    input wire [`HL_CTX_W-1:0]         vec_ctx,
    input wire                         llr_valid,
    input wire [`HL_CTX_W-1:0]         llr_ctx,
    input wire [2*`HL_BANK_ST_W-1:0]   bank_state,
    input wire                         q_rd,
    input wire                         q_bank,
    input wire                         r_rd,
    input wire                         r_bank
);

  import hl_check_pkg::*;

  localparam int SEQ_W = `HL_SEQ_W;

  wire             rx_x    = s_rx_tvalid && s_rx_tready;
  wire             llr_x   = m_llr_tvalid && m_llr_tready;
  wire [SEQ_W-1:0] vec_seq = vec_ctx[`HL_CTX_SEQ_LSB+:SEQ_W];
  wire [SEQ_W-1:0] llr_seq = llr_ctx[`HL_CTX_SEQ_LSB+:SEQ_W];

  wire [`HL_BANK_ST_W-1:0] state0 = bank_state[0+:`HL_BANK_ST_W];
  wire [`HL_BANK_ST_W-1:0] state1 = bank_state[`HL_BANK_ST_W+:`HL_BANK_ST_W];
  wire [`HL_BANK_ST_W-1:0] q_state = q_bank ? state1 : state0;
  wire [`HL_BANK_ST_W-1:0] r_state = r_bank ? state1 : state0;

  // COUNTS SINCE RESET
  reg [31:0] cycle;
  reg [31:0] n_adm;
  reg [31:0] n_vec;
  reg [31:0] n_llr;
  reg [31:0] n_sent;

  // admission cycles of vectors not yet at the LLR stage
  reg [31:0] adm_cycle [0:255];

  // sequence numbers between the pipe stages
  reg [SEQ_W-1:0] vec_fifo [0:255];
  reg [SEQ_W-1:0] vec_expect;
  reg             vec_known;

  // vectors between the LLR stage and m_llr
  reg [SEQ_W-1:0]          out_seq  [0:255];
  reg [`HL_TONE_W+1:0]     out_tag  [0:255];  // tlast, sop, tone
  reg [SEQ_W-1:0]          sent_expect;
  reg                      sent_known;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle      <= 0;
      n_adm      <= 0;
      n_vec      <= 0;
      n_llr      <= 0;
      n_sent     <= 0;
      vec_known  <= 1'b0;
      sent_known <= 1'b0;
    end else begin
      cycle <= cycle + 1;
      if (rx_x) begin
        adm_cycle[n_adm[7:0]] <= cycle;
        n_adm <= n_adm + 1;
      end
      if (vec_valid) begin
        vec_fifo[n_vec[7:0]] <= vec_seq;
        vec_expect           <= vec_seq + 1'b1;
        vec_known            <= 1'b1;
        n_vec                <= n_vec + 1;
      end
      if (llr_valid) begin
        out_seq[n_llr[7:0]] <= llr_seq;
        out_tag[n_llr[7:0]] <= {llr_ctx[`HL_CTX_TLAST_BIT], llr_ctx[`HL_CTX_SOP_BIT],
                                llr_ctx[`HL_CTX_TONE_LSB+:`HL_TONE_W]};
        n_llr               <= n_llr + 1;
      end
      if (llr_x) begin
        sent_expect <= out_seq[n_sent[7:0]] + 1'b1;
        sent_known  <= 1'b1;
        n_sent      <= n_sent + 1;
      end
    end
  end

  wire [31:0] outstanding = n_adm - n_sent;
  wire        llr_pending = n_adm != n_llr;
  wire [31:0] oldest_age  = cycle - adm_cycle[n_llr[7:0]];
  wire [`HL_TONE_W+1:0] out_head = out_tag[n_sent[7:0]];
  wire [`HL_TONE_W+1:0] llr_tag = {m_llr_tlast, m_llr_tuser[`HL_OUT_SOP_BIT],
                                   m_llr_tuser[`HL_OUT_TONE_LSB+:`HL_TONE_W]};

  // ADMISSION RATE AND CREDITS
  a_one_in_two :
  assert property (@(posedge clk) disable iff (!rst_n) rx_x |=> !rx_x)
  else fail("MIMO s_rx transfers in adjacent cycles");

  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) rx_x |-> outstanding < `HL_CREDITS)
  else fail($sformatf("MIMO admission with %0d vectors outstanding", outstanding));

  a_outstanding_max :
  assert property (@(posedge clk) disable iff (!rst_n) llr_valid |-> outstanding <= `HL_CREDITS)
  else fail($sformatf("MIMO %0d vectors outstanding", outstanding));

  // ORDER, LOSS AND DUPLICATION
  a_vec_after_admission :
  assert property (@(posedge clk) disable iff (!rst_n) vec_valid |-> n_vec < n_adm + (rx_x ? 1 : 0))
  else fail("MIMO vector entered the pipe without an admission");

  a_vec_sequence :
  assert property (@(posedge clk) disable iff (!rst_n) vec_valid && vec_known |-> vec_seq == vec_expect)
  else fail($sformatf("MIMO vector sequence %0d, expected %0d", vec_seq, vec_expect));

  a_llr_after_vec :
  assert property (@(posedge clk) disable iff (!rst_n) llr_valid |-> n_llr < n_vec)
  else fail("MIMO LLR stage produced a vector that never entered the pipe");

  a_llr_order :
  assert property (@(posedge clk) disable iff (!rst_n) llr_valid |-> llr_seq == vec_fifo[n_llr[7:0]])
  else fail($sformatf("MIMO LLR stage sequence %0d, expected %0d", llr_seq, vec_fifo[n_llr[7:0]]));

  a_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n) llr_pending |-> oldest_age <= `HL_LAT_TREE)
  else fail($sformatf("MIMO vector admitted %0d cycles ago never reached the LLR stage", oldest_age));

  a_sent_after_llr :
  assert property (@(posedge clk) disable iff (!rst_n) llr_x |-> n_sent < n_llr)
  else fail("MIMO m_llr beat without a vector from the LLR stage");

  a_sent_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
                   llr_x && sent_known |-> out_seq[n_sent[7:0]] == sent_expect)
  else fail($sformatf("MIMO m_llr beat carries sequence %0d, expected %0d", out_seq[n_sent[7:0]], sent_expect));

  a_sent_tag :
  assert property (@(posedge clk) disable iff (!rst_n) llr_x |-> llr_tag == out_head)
  else fail($sformatf("MIMO m_llr tone/sop/tlast %h, LLR stage had %h", llr_tag, out_head));

  // BANK ACCESS
  a_q_read_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
                   q_rd |-> q_state != `HL_BANK_FREE && q_state != `HL_BANK_WRITING)
  else fail($sformatf("MIMO Q read of bank %0d in state %0d", q_bank, q_state));

  a_r_read_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
                   r_rd |-> r_state != `HL_BANK_FREE && r_state != `HL_BANK_WRITING)
  else fail($sformatf("MIMO R read of bank %0d in state %0d", r_bank, r_state));

  a_one_reading :
  assert property (@(posedge clk) disable iff (!rst_n)
                   state0 == `HL_BANK_READING |-> state1 != `HL_BANK_READING)
  else fail("MIMO both banks reading");

endmodule
