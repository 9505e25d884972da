`include "hl_defs.vh"

`ifndef HL_TB_BANK_TONES
`define HL_TB_BANK_TONES 2048
`endif

module tb_hl_mimo;

  import hl_check_pkg::*;
  import hl_tb_pkg::*;
  import hl_test_pkg::*;

  localparam int BANK_TONES = `HL_TB_BANK_TONES;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  hl_csi_if csi (clk);
  hl_rx_if  rx (clk);
  hl_llr_if llr (clk);
  hl_apb_if apb (clk);
  hl_sys_if sys (clk);

  hl_mimo #(
      .BANK_TONES(BANK_TONES)
  ) dut (
      .clk          (clk),
      .rst_n        (sys.rst_n),
      .s_csi_tvalid (csi.tvalid),
      .s_csi_tready (csi.tready),
      .s_csi_tdata  (csi.tdata),
      .s_csi_tuser  (csi.tuser),
      .s_csi_tlast  (csi.tlast),
      .s_rx_tvalid  (rx.tvalid),
      .s_rx_tready  (rx.tready),
      .s_rx_tdata   (rx.tdata),
      .s_rx_tuser   (rx.tuser),
      .s_rx_tlast   (rx.tlast),
      .m_llr_tvalid (llr.tvalid),
      .m_llr_tready (llr.tready),
      .m_llr_tdata  (llr.tdata),
      .m_llr_tuser  (llr.tuser),
      .m_llr_tlast  (llr.tlast),
      .s_apb_psel   (apb.psel),
      .s_apb_penable(apb.penable),
      .s_apb_pwrite (apb.pwrite),
      .s_apb_paddr  (apb.paddr),
      .s_apb_pwdata (apb.pwdata),
      .s_apb_pstrb  (apb.pstrb),
      .s_apb_pprot  (apb.pprot),
      .s_apb_prdata (apb.prdata),
      .s_apb_pready (apb.pready),
      .s_apb_pslverr(apb.pslverr),
      .irq          (sys.irq)
  );

  // BANK REGISTER PROBE
  assign sys.bank_state = dut.bank_state;
  assign sys.bank_set   = dut.bank_set;

  hl_env   env;
  hl_tests tests;

  always @(negedge clk) if (env != null) env.tick();

  always @(posedge clk) begin
    #1;
    if (env != null) env.drive();
  end

  initial begin
    string name;
    int    seed;
    int    tones;
    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("PRINT_LIMIT=%d", print_limit));
    void'($urandom(seed));
    env   = new(csi, rx, llr, apb, sys, BANK_TONES);
    tests = new(env);
    if (!$value$plusargs("TEST=%s", name)) begin
      fail("no +TEST given");
      env.finish_now();
    end
    if ($value$plusargs("BANK_TONES=%d", tones) && tones != BANK_TONES) begin
      fail($sformatf("test asks for BANK_TONES %0d, build has %0d", tones, BANK_TONES));
      env.finish_now();
    end
    $display("INFO test %s seed %0d BANK_TONES %0d", name, seed, BANK_TONES);
    @(posedge clk);
    while (!sys.rst_n) @(posedge clk);
    repeat (2) @(posedge clk);
    tests.run(name);
  end

endmodule
