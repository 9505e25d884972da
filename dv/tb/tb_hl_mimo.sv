`include "hl_defs.vh"

// BUILD SIZES
`ifndef HL_TB_MAX_STREAMS
`define HL_TB_MAX_STREAMS 4
`endif
`ifndef HL_TB_MAX_RX
`define HL_TB_MAX_RX 4
`endif
`ifndef HL_TB_K_MAX
`define HL_TB_K_MAX 16
`endif
`ifndef HL_TB_BANK_TONES
`define HL_TB_BANK_TONES 2048
`endif

module tb_hl_mimo;

  import hl_check_pkg::*;
  import hl_tb_pkg::*;
  import hl_test_pkg::*;

  localparam int MAX_STREAMS = `HL_TB_MAX_STREAMS;
  localparam int MAX_RX      = `HL_TB_MAX_RX;
  localparam int K_MAX       = `HL_TB_K_MAX;
  localparam int BANK_TONES  = `HL_TB_BANK_TONES;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  hl_csi_if csi (clk);
  hl_rx_if  rx (clk);
  hl_llr_if llr (clk);
  hl_apb_if apb (clk);
  hl_sys_if sys (clk);

  hl_mimo #(
      .K_MAX      (K_MAX),
      .MAX_STREAMS(MAX_STREAMS),
      .MAX_RX     (MAX_RX),
      .BANK_TONES (BANK_TONES)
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

  // a test line that names a size must run on a build of that size
  function automatic void check_size(string key, int build_value);
    int value;
    if ($value$plusargs({key, "=%d"}, value) && value != build_value) begin
      fail($sformatf("test asks for %s %0d, build has %0d", key, value, build_value));
      env.finish_now();
    end
  endfunction

  initial begin
    string name;
    int    seed;
    seed = 1;
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("PRINT_LIMIT=%d", print_limit));
    void'($urandom(seed));
    env   = new(csi, rx, llr, apb, sys, BANK_TONES, MAX_STREAMS, MAX_RX, K_MAX);
    tests = new(env);
    if (!$value$plusargs("TEST=%s", name)) begin
      fail("no +TEST given");
      env.finish_now();
    end
    check_size("MAX_STREAMS", MAX_STREAMS);
    check_size("MAX_RX", MAX_RX);
    check_size("K_MAX", K_MAX);
    check_size("BANK_TONES", BANK_TONES);
    $display("INFO test %s seed %0d MAX_STREAMS %0d MAX_RX %0d K_MAX %0d BANK_TONES %0d", name, seed, MAX_STREAMS,
             MAX_RX, K_MAX, BANK_TONES);
    @(posedge clk);
    while (!sys.rst_n) @(posedge clk);
    repeat (2) @(posedge clk);
    tests.run(name);
  end

endmodule
