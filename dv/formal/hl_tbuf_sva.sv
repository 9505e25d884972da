`include "hl_defs.vh"

// Bank ownership properties of hl_tbuf as concurrent assertions, for binding
// in simulation. hl_tbuf_props.sv proves the same properties.
module hl_tbuf_sva (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       claim_ok_o,
    input logic                       claim_bank_o,
    input logic                       claim_i,
    input logic [2*`HL_BANK_ST_W-1:0] bank_state_o,
    input logic                       adm_i,
    input logic                       adm_bank_i,
    input logic                       q_rd_i,
    input logic                       q_bank_i,
    input logic                       r_rd_i,
    input logic                       r_bank_i,
    input logic                       sent_i,
    input logic                       sent_bank_i
);

  logic [`HL_BANK_ST_W-1:0] st0;
  logic [`HL_BANK_ST_W-1:0] st1;
  logic [`HL_BANK_ST_W-1:0] q_st;
  logic [`HL_BANK_ST_W-1:0] r_st;
  logic [`HL_BANK_ST_W-1:0] claim_st;

  assign st0      = bank_state_o[0+:`HL_BANK_ST_W];
  assign st1      = bank_state_o[`HL_BANK_ST_W+:`HL_BANK_ST_W];
  assign q_st     = q_bank_i ? st1 : st0;
  assign r_st     = r_bank_i ? st1 : st0;
  assign claim_st = claim_bank_o ? st1 : st0;

  // VECTORS IN FLIGHT PER BANK
  logic [7:0] infl_0;
  logic [7:0] infl_1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      infl_0 <= 8'd0;
      infl_1 <= 8'd0;
    end else begin
      infl_0 <= infl_0 + {7'd0, adm_i && !adm_bank_i} - {7'd0, sent_i && !sent_bank_i};
      infl_1 <= infl_1 + {7'd0, adm_i && adm_bank_i} - {7'd0, sent_i && sent_bank_i};
    end
  end

  // READS ONLY FROM FILLED BANKS
  ap_q_rd_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
      q_rd_i |-> q_st != `HL_BANK_FREE && q_st != `HL_BANK_WRITING);
  ap_r_rd_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_rd_i |-> r_st != `HL_BANK_FREE && r_st != `HL_BANK_WRITING);
  ap_q_macro_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
      q_rd_i |=> (($past(q_bank_i) ? st1 : st0) != `HL_BANK_FREE &&
                  ($past(q_bank_i) ? st1 : st0) != `HL_BANK_WRITING));
  ap_r_macro_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_rd_i |=> (($past(r_bank_i) ? st1 : st0) != `HL_BANK_FREE &&
                  ($past(r_bank_i) ? st1 : st0) != `HL_BANK_WRITING));

  // ONE READING BANK
  ap_one_reading :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(st0 == `HL_BANK_READING && st1 == `HL_BANK_READING));

  // DRAIN ENDS ONLY WHEN NOTHING IS IN FLIGHT
  ap_drain0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      st0 == `HL_BANK_DRAINING ##1 st0 == `HL_BANK_FREE |-> infl_0 == 8'd0);
  ap_drain1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      st1 == `HL_BANK_DRAINING ##1 st1 == `HL_BANK_FREE |-> infl_1 == 8'd0);

  // CLAIMS TAKE FREE BANKS ONLY
  ap_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      claim_i && claim_ok_o |-> claim_st == `HL_BANK_FREE);
  ap_claim_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      claim_i && claim_ok_o |-> (claim_bank_o ? infl_1 : infl_0) == 8'd0);
  ap_claim_writing :
  assert property (@(posedge clk) disable iff (!rst_n)
      claim_i && claim_ok_o && !claim_bank_o |=> st0 == `HL_BANK_WRITING);
  ap_claim_writing1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      claim_i && claim_ok_o && claim_bank_o |=> st1 == `HL_BANK_WRITING);

endmodule
