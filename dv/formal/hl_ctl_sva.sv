`include "hl_defs.vh"

// Register properties of hl_ctl as concurrent assertions, for binding in
// simulation. hl_ctl_props.sv proves them with two copies of the unit; a
// single copy in simulation can only see that a PSLVERR access leaves the
// register outputs as they were.
module hl_ctl_sva (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      s_apb_psel,
    input logic                      s_apb_penable,
    input logic                      s_apb_pwrite,
    input logic [`HL_APB_ADDR_W-1:0] s_apb_paddr,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [`HL_APB_DATA_W-1:0] s_apb_pwdata,
    input logic [               3:0] s_apb_pstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [`HL_APB_DATA_W-1:0] s_apb_prdata,
    input logic                      s_apb_pready,
    input logic                      s_apb_pslverr,
    input logic [      `HL_MW_W-1:0] mode_next_o,
    input logic [      `HL_MW_W-1:0] mode_active_o,
    input logic                      sop_admit_i,
    input logic [              15:0] swap_wait_o
);

  logic done;
  logic wr_done;
  logic rd_done;
  logic pend_addr;

  assign done      = s_apb_psel && s_apb_penable && s_apb_pready;
  assign wr_done   = done && s_apb_pwrite;
  assign rd_done   = done && !s_apb_pwrite;
  assign pend_addr = s_apb_paddr == `HL_REG_MODE || s_apb_paddr == `HL_REG_MODULATION ||
                     s_apb_paddr == `HL_REG_LLR;

  // ARMED FLAG AS THE SPECIFICATION DEFINES IT
  logic ctrl_wr;
  logic commit;
  logic cancel;
  logic armed;

  assign ctrl_wr = wr_done && s_apb_paddr == `HL_REG_CTRL && s_apb_pstrb[0];
  assign commit  = ctrl_wr && s_apb_pwdata[0] && !s_apb_pwdata[1];
  assign cancel  = ctrl_wr && s_apb_pwdata[1];

  always_ff @(posedge clk) begin
    if (!rst_n) armed <= 1'b0;
    else if (commit) armed <= 1'b1;
    else if (cancel) armed <= 1'b0;
    else if (sop_admit_i) armed <= 1'b0;
  end

  // PSLVERR ACCESSES CHANGE NO REGISTER
  ap_err_no_change :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && s_apb_pslverr && !sop_admit_i |=>
          $stable(mode_next_o) && $stable(mode_active_o) && $stable(swap_wait_o));

  // PENDING SET WHILE ARMED
  ap_pending_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed ##1 armed |-> $stable(mode_next_o));
  ap_pending_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed && wr_done && pend_addr |-> s_apb_pslverr);
  ap_next_active :
  assert property (@(posedge clk) disable iff (!rst_n) !armed |-> mode_next_o == mode_active_o);
  ap_ctrl_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_done && s_apb_paddr == `HL_REG_CTRL |-> s_apb_prdata == {31'd0, armed});
  ap_mode_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_done && armed && s_apb_paddr == `HL_REG_MODE |->
          s_apb_prdata == {27'd0, mode_next_o[`HL_MW_PRESEL_BIT], mode_next_o[`HL_MW_KSEL_LSB+:2],
                           mode_next_o[`HL_MW_DET_LSB+:2]});
  ap_modul_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_done && armed && s_apb_paddr == `HL_REG_MODULATION |->
          s_apb_prdata == {20'd0, mode_next_o[`HL_MW_MOD_LSB+:12]});
  ap_llr_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_done && armed && s_apb_paddr == `HL_REG_LLR |->
          s_apb_prdata == {17'd0, mode_next_o[`HL_MW_CLIP_LSB+:`HL_CLIP_W],
                           mode_next_o[`HL_MW_SCALE_LSB+:`HL_SCALE_W]});

endmodule
