`include "hl_defs.vh"

module hl_llr_checker (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  est_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ `HL_CTX_W-1:0] est_ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                  list_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ `HL_CTX_W-1:0] list_ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [`HL_NINV_W-1:0] list_ninv_i,
    input logic                  lin_write,
    input logic                  tree_write,
    input logic                  llr_valid_o,
    input logic                  ev_sat_llr_o
);

  localparam logic [`HL_NINV_W-1:0] NinvLow = `HL_NINV_W'(1 << 14);
  localparam logic [`HL_NINV_W-1:0] NinvHigh = `HL_NINV_W'(1 << 16);
  localparam int Meet = (`HL_T_WR_LIN - `HL_T_EST) - (`HL_T_WR_TREE - `HL_T_LIST);

  logic lin_in;

  assign lin_in = est_valid_i &&
      (est_ctx_i[`HL_CTX_MW_LSB+`HL_MW_DET_LSB+:`HL_DET_W] != `HL_DET_KBEST);

  // CLASSES APART
  // Both classes share the packer and the single write port of hl_out.
  assert property (@(posedge clk) disable iff (!rst_n) !(lin_write && tree_write))
  else $error("hl_llr_checker: linear and tree words in the same cycle");

  assert property (@(posedge clk) disable iff (!rst_n) lin_in |-> ##Meet !list_valid_i)
  else $error("hl_llr_checker: list %0d cycles after a linear estimate", Meet);

  // INPUT RATE
  // The linear axes take the Q half in the cycle after the I half.
  assert property (@(posedge clk) disable iff (!rst_n) est_valid_i |=> !est_valid_i)
  else $error("hl_llr_checker: estimates in adjacent cycles");

  // LIST GAIN
  // The gain product has no saturation, so ninv must stay in [2^14, 2^16]. The
  // low end is reached for sn of 131069 and above.
  assert property (@(posedge clk) disable iff (!rst_n)
      (list_valid_i && !list_ctx_i[`HL_CTX_ERR_BIT]) |->
      (list_ninv_i >= NinvLow && list_ninv_i <= NinvHigh))
  else $error("hl_llr_checker: ninv %0d out of range", list_ninv_i);

  // OUTPUT
  assert property (@(posedge clk) disable iff (!rst_n) ev_sat_llr_o |-> llr_valid_o)
  else $error("hl_llr_checker: ev_sat_llr_o without llr_valid_o");

  assert property (@(posedge clk) disable iff (!rst_n) (lin_write || tree_write) |-> ##2 llr_valid_o)
  else $error("hl_llr_checker: packed word lost");

endmodule
