`timescale 1ns / 1ps
`include "hl_defs.vh"

module tb_gls_reset;

  reg                          clk;
  reg                          rst_n;
  reg                          m_llr_tready;

  wire                         s_csi_tready;
  wire                         s_rx_tready;
  wire                         m_llr_tvalid;
  wire [`HL_LLR_DATA_W-1:0]    m_llr_tdata;
  wire [`HL_LLR_TUSER_W-1:0]   m_llr_tuser;
  wire                         m_llr_tlast;
  wire [`HL_APB_DATA_W-1:0]    s_apb_prdata;
  wire                         s_apb_pready;
  wire                         s_apb_pslverr;
  wire                         irq;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Inputs idle: no valid, no select, data zero.
  hl_mimo dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_csi_tvalid (1'b0),
      .s_csi_tready (s_csi_tready),
      .s_csi_tdata  ({`HL_AXIS_DATA_W{1'b0}}),
      .s_csi_tuser  ({`HL_CSI_TUSER_W{1'b0}}),
      .s_csi_tlast  (1'b0),
      .s_rx_tvalid  (1'b0),
      .s_rx_tready  (s_rx_tready),
      .s_rx_tdata   ({`HL_AXIS_DATA_W{1'b0}}),
      .s_rx_tuser   ({`HL_RX_TUSER_W{1'b0}}),
      .s_rx_tlast   (1'b0),
      .m_llr_tvalid (m_llr_tvalid),
      .m_llr_tready (m_llr_tready),
      .m_llr_tdata  (m_llr_tdata),
      .m_llr_tuser  (m_llr_tuser),
      .m_llr_tlast  (m_llr_tlast),
      .s_apb_psel   (1'b0),
      .s_apb_penable(1'b0),
      .s_apb_pwrite (1'b0),
      .s_apb_paddr  ({`HL_APB_ADDR_W{1'b0}}),
      .s_apb_pwdata ({`HL_APB_DATA_W{1'b0}}),
      .s_apb_pstrb  (4'd0),
      .s_apb_pprot  (3'd0),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq          (irq)
  );

  // NET CHECKS
  // reset_nets.vh is written by the gate-level runner from dv/gls/reset_nets.txt.
  // It defines HL_GLS_NETS, HL_GLS_NAME_W and the task check_nets, which calls
  // check_net once per bit.
  `include "reset_nets.vh"

  integer                  cycle;
  integer                  bad_nets;
  integer                  errors;
  integer                  reset_cycles;
  integer                  check_cycles;
  reg [`HL_GLS_NETS-1:0]   seen;
  reg [`HL_GLS_NAME_W-1:0] first_bad;

  task check_net;
    input integer              index;
    input [`HL_GLS_NAME_W-1:0] name;
    input                      value;
    begin
      if (value !== 1'b0 && value !== 1'b1) begin
        if (!seen[index]) begin
          $display("ERROR cycle %0d after reset: %0s is %b", cycle, name, value);
          if (bad_nets == 0) first_bad = name;
          bad_nets = bad_nets + 1;
        end
        seen[index] = 1'b1;
      end
    end
  endtask

  // The outputs of flow control are low while rst_n is low and in the first cycle after it rises.
  task check_low;
    input [8*32-1:0] when;
    begin
      if (s_csi_tready !== 1'b0 || s_rx_tready !== 1'b0 || m_llr_tvalid !== 1'b0 || s_apb_pready !== 1'b0) begin
        $display("ERROR %0s: s_csi_tready %b s_rx_tready %b m_llr_tvalid %b s_apb_pready %b", when, s_csi_tready,
                 s_rx_tready, m_llr_tvalid, s_apb_pready);
        errors = errors + 1;
      end
    end
  endtask

  // SEQUENCE
  initial begin
    reset_cycles = 4;
    check_cycles = 300;
    if ($value$plusargs("RESET_CYCLES=%d", reset_cycles)) begin
    end
    if ($value$plusargs("CHECK_CYCLES=%d", check_cycles)) begin
    end
    bad_nets     = 0;
    errors       = 0;
    seen         = {`HL_GLS_NETS{1'b0}};
    first_bad    = "";
    rst_n        = 1'b0;
    m_llr_tready = 1'b1;

    repeat (reset_cycles) @(posedge clk);
    #1;
    check_low("in reset");
    rst_n = 1'b1;

    for (cycle = 0; cycle < check_cycles; cycle = cycle + 1) begin
      @(negedge clk);
      check_nets;
      if (cycle == 0) check_low("first cycle after reset");
      @(posedge clk);
      #1;
    end

    $display("INFO reset %0d cycles, %0d cycles checked after it, %0d net bits", reset_cycles, check_cycles,
             `HL_GLS_NETS);
    if (bad_nets != 0) $display("RESULT: FAIL %0d net bits X or Z after reset, first %0s", bad_nets, first_bad);
    else if (errors != 0) $display("RESULT: FAIL %0d flow-control outputs high in or just after reset", errors);
    else $display("RESULT: PASS");
    $finish;
  end

endmodule
