`include "hl_defs.vh"

module hl_tbuf_checker #(
    parameter int BANK_TONES = 2048
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       claim_ok_o,
    input logic                       claim_bank_o,
    input logic                       claim_i,
    input logic [                1:0] claim_nss_m1_i,
    input logic [                1:0] claim_nrx_m1_i,
    input logic [   `HL_SET_ID_W-1:0] claim_set_i,
    input logic                       discard_i,
    input logic                       wr_en_i,
    input logic                       wr_bank_i,
    input logic [     `HL_TONE_W-1:0] wr_tone_i,
    input logic [     `HL_QGRP_W-1:0] wr_qgrp_i,
    input logic [     `HL_RGRP_W-1:0] wr_rgrp_i,
    input logic                       set_done_i,
    input logic                       set_done_bank_i,
    input logic [2*`HL_BANK_ST_W-1:0] bank_state_o,
    input logic [ 2*`HL_SET_ID_W-1:0] bank_set_o,
    input logic [                3:0] bank_nss_m1_o,
    input logic [                3:0] bank_nrx_m1_o,
    input logic                       swap_i,
    input logic                       swap_bank_i,
    input logic [                1:0] free_i,
    input logic                       adm_i,
    input logic                       adm_bank_i,
    input logic                       q_rd_i,
    input logic                       q_bank_i,
    input logic [     `HL_TONE_W-1:0] q_tone_i,
    input logic [     `HL_QGRP_W-1:0] q_data_o,
    input logic                       q_written_o,
    input logic                       r_rd_i,
    input logic                       r_bank_i,
    input logic [     `HL_TONE_W-1:0] r_tone_i,
    input logic [     `HL_RGRP_W-1:0] r_data_o,
    input logic                       sent_i,
    input logic                       sent_bank_i,
    input logic                       ev_discard_o,
    input logic                       wr_valid_reg,
    input logic                       wr_bank_reg,
    input logic                       q_rd_reg,
    input logic                       q_rd_bank_reg,
    input logic                       r_rd_reg,
    input logic                       r_rd_bank_reg
);

  logic [`HL_BANK_ST_W-1:0] state0;
  logic [`HL_BANK_ST_W-1:0] state1;
  logic [`HL_BANK_ST_W-1:0] q_state;
  logic [`HL_BANK_ST_W-1:0] r_state;
  logic [`HL_BANK_ST_W-1:0] q_macro_state;
  logic [`HL_BANK_ST_W-1:0] r_macro_state;
  logic [`HL_BANK_ST_W-1:0] swap_state;
  logic [`HL_BANK_ST_W-1:0] wr_state;
  logic [`HL_BANK_ST_W-1:0] done_state;

  assign state0 = bank_state_o[0+:`HL_BANK_ST_W];
  assign state1 = bank_state_o[`HL_BANK_ST_W+:`HL_BANK_ST_W];
  assign q_state = q_bank_i ? state1 : state0;
  assign r_state = r_bank_i ? state1 : state0;
  assign q_macro_state = q_rd_bank_reg ? state1 : state0;
  assign r_macro_state = r_rd_bank_reg ? state1 : state0;
  assign swap_state = swap_bank_i ? state1 : state0;
  assign wr_state = wr_bank_i ? state1 : state0;
  assign done_state = set_done_bank_i ? state1 : state0;

  // READS ONLY FROM FILLED BANKS
  q_read_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
      q_rd_i |-> q_state != `HL_BANK_WRITING && q_state != `HL_BANK_FREE)
  else $error("Q group read from bank %0d in state %0d", q_bank_i, q_state);

  r_read_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_rd_i |-> r_state != `HL_BANK_WRITING && r_state != `HL_BANK_FREE)
  else $error("R group read from bank %0d in state %0d", r_bank_i, r_state);

  // The macros see a request one cycle after the port, and the bank must still be filled then.
  q_macro_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
      q_rd_reg |-> q_macro_state != `HL_BANK_WRITING && q_macro_state != `HL_BANK_FREE)
  else $error("Q macro read of bank %0d in state %0d", q_rd_bank_reg, q_macro_state);

  r_macro_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_rd_reg |-> r_macro_state != `HL_BANK_WRITING && r_macro_state != `HL_BANK_FREE)
  else $error("R macro read of bank %0d in state %0d", r_rd_bank_reg, r_macro_state);

  // ONE READING BANK
  one_reading :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(state0 == `HL_BANK_READING && state1 == `HL_BANK_READING))
  else $error("both banks reading");

  // REQUESTS ON READY BANKS
  swap_ready :
  assert property (@(posedge clk) disable iff (!rst_n) swap_i |-> swap_state == `HL_BANK_READY)
  else $error("swap to bank %0d in state %0d", swap_bank_i, swap_state);

  free0_ready :
  assert property (@(posedge clk) disable iff (!rst_n) free_i[0] |-> state0 == `HL_BANK_READY)
  else $error("rule-3 free of bank 0 in state %0d", state0);

  free1_ready :
  assert property (@(posedge clk) disable iff (!rst_n) free_i[1] |-> state1 == `HL_BANK_READY)
  else $error("rule-3 free of bank 1 in state %0d", state1);

  // RECORD WRITES INTO OPEN SETS ONLY
  wr_writing :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en_i |-> wr_state == `HL_BANK_WRITING)
  else $error("record write to bank %0d in state %0d", wr_bank_i, wr_state);

  done_writing :
  assert property (@(posedge clk) disable iff (!rst_n)
      set_done_i |-> done_state == `HL_BANK_WRITING)
  else $error("set completion of bank %0d in state %0d", set_done_bank_i, done_state);

  // The write stage lands a record one cycle after the port, so a write right after the
  // completion of its set would reach a bank that can already be read.
  wr_after_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      set_done_i |=> !(wr_en_i && wr_bank_i == $past(set_done_bank_i)))
  else $error("record write to bank %0d after its set completed", wr_bank_i);

  // NO READ AND WRITE OF A BANK IN ONE CYCLE
  read_write_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid_reg |-> !(q_rd_reg && q_rd_bank_reg == wr_bank_reg) &&
          !(r_rd_reg && r_rd_bank_reg == wr_bank_reg))
  else $error("bank %0d read while its record write lands", wr_bank_reg);

endmodule
