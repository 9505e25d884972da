`include "hl_defs.vh"

// Admission properties of hl_rot_admit as concurrent assertions, for binding
// in simulation. hl_rot_admit_props.sv proves the same properties.
module hl_rot_admit_sva (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      s_rx_tvalid,
    input logic                      s_rx_tready,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [`HL_RX_TUSER_W-1:0] s_rx_tuser,
    input logic [      `HL_MW_W-1:0] mode_next_i,
    input logic [      `HL_MW_W-1:0] mode_active_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                      sent_i,
    input logic                      adm_any_o,
    input logic                      adm_tree_o
);

  // CLASS OF THE PRESENTED BEAT
  logic       sop;
  logic [1:0] det;
  logic       tree;
  logic       hs;

  assign sop  = s_rx_tuser[`HL_RX_SOP_BIT];
  assign det  = sop ? mode_next_i[`HL_MW_DET_LSB+:2] : mode_active_i[`HL_MW_DET_LSB+:2];
  assign tree = det == `HL_DET_KBEST;
  assign hs   = s_rx_tvalid && s_rx_tready;

  // OUTSTANDING COUNT
  logic [7:0] out_cnt;

  always_ff @(posedge clk) begin
    if (!rst_n) out_cnt <= 8'd0;
    else out_cnt <= out_cnt + {7'd0, hs} - {7'd0, sent_i};
  end

  // READY AROUND RESET AND AFTER A HANDSHAKE
  ap_tready_reset :
  assert property (@(posedge clk) !rst_n |-> !s_rx_tready ##1 !s_rx_tready);
  ap_tready_after_hs :
  assert property (@(posedge clk) disable iff (!rst_n) hs |=> !s_rx_tready);

  // OUTSTANDING COUNT
  ap_out_max :
  assert property (@(posedge clk) disable iff (!rst_n) out_cnt <= 8'd64);
  ap_out_lin :
  assert property (@(posedge clk) disable iff (!rst_n) hs && !tree |-> out_cnt < 8'd32);
  ap_out_tree :
  assert property (@(posedge clk) disable iff (!rst_n) hs && tree |-> out_cnt < 8'd64);

  // TREE TO LINEAR GAP
  ap_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      hs && tree |=> !(hs && !tree) [* (`HL_GAP_TREE_LIN - 1)]);

  // ADMISSION OUTPUTS
  ap_adm_any :
  assert property (@(posedge clk) disable iff (!rst_n) adm_any_o == hs);
  ap_adm_tree :
  assert property (@(posedge clk) disable iff (!rst_n) hs |-> adm_tree_o == tree);

endmodule
