`timescale 1ns / 1ps
`include "hl_defs.vh"

module tb_gls_replay #(
    parameter K_MAX       = 16,
    parameter MAX_STREAMS = 4,
    parameter MAX_RX      = 4,
    parameter BANK_TONES  = 2048
);

  localparam IN_W  = 3 + 2 * `HL_AXIS_DATA_W + `HL_CSI_TUSER_W + 3 + `HL_RX_TUSER_W + 4 + `HL_APB_ADDR_W +
                     `HL_APB_DATA_W + 4 + 3;
  localparam OUT_W = 4 + `HL_LLR_DATA_W + `HL_LLR_TUSER_W + `HL_APB_DATA_W + 3;

  reg clk;

  reg                          rst_n;
  reg                          s_csi_tvalid;
  reg  [`HL_AXIS_DATA_W-1:0]   s_csi_tdata;
  reg  [`HL_CSI_TUSER_W-1:0]   s_csi_tuser;
  reg                          s_csi_tlast;
  reg                          s_rx_tvalid;
  reg  [`HL_AXIS_DATA_W-1:0]   s_rx_tdata;
  reg  [`HL_RX_TUSER_W-1:0]    s_rx_tuser;
  reg                          s_rx_tlast;
  reg                          m_llr_tready;
  reg                          s_apb_psel;
  reg                          s_apb_penable;
  reg                          s_apb_pwrite;
  reg  [`HL_APB_ADDR_W-1:0]    s_apb_paddr;
  reg  [`HL_APB_DATA_W-1:0]    s_apb_pwdata;
  reg  [3:0]                   s_apb_pstrb;
  reg  [2:0]                   s_apb_pprot;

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

  hl_mimo #(
      .K_MAX      (K_MAX),
      .MAX_STREAMS(MAX_STREAMS),
      .MAX_RX     (MAX_RX),
      .BANK_TONES (BANK_TONES)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_csi_tvalid (s_csi_tvalid),
      .s_csi_tready (s_csi_tready),
      .s_csi_tdata  (s_csi_tdata),
      .s_csi_tuser  (s_csi_tuser),
      .s_csi_tlast  (s_csi_tlast),
      .s_rx_tvalid  (s_rx_tvalid),
      .s_rx_tready  (s_rx_tready),
      .s_rx_tdata   (s_rx_tdata),
      .s_rx_tuser   (s_rx_tuser),
      .s_rx_tlast   (s_rx_tlast),
      .m_llr_tvalid (m_llr_tvalid),
      .m_llr_tready (m_llr_tready),
      .m_llr_tdata  (m_llr_tdata),
      .m_llr_tuser  (m_llr_tuser),
      .m_llr_tlast  (m_llr_tlast),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_pprot  (s_apb_pprot),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq          (irq)
  );

  // DETECTOR CLASSES
  // Vectors that leave hl_llr, by the detector of their packet, as the recorder counts them. The
  // netlist wrapper of dv/gls/hl_mimo.v probes the same two nets as the RTL has them.
  integer vectors_mmse = 0;
  integer vectors_sic = 0;
  integer vectors_kbest = 0;

  always @(posedge clk) begin
    if (rst_n && dut.llr_valid && !dut.llr_ctx[`HL_CTX_ERR_BIT]) begin
      case (dut.llr_ctx[`HL_CTX_MW_LSB+`HL_MW_DET_LSB+:`HL_DET_W])
        `HL_DET_MMSE:  vectors_mmse = vectors_mmse + 1;
        `HL_DET_SIC:   vectors_sic = vectors_sic + 1;
        `HL_DET_KBEST: vectors_kbest = vectors_kbest + 1;
        default: ;
      endcase
    end
  end

  // RECORD
  integer           file;
  integer           fields;
  integer           cycle;
  integer           compared;
  integer           beats;
  integer           errors;
  integer           end_cycles;
  integer           end_mmse;
  integer           end_sic;
  integer           end_kbest;
  reg               done;
  reg               in_reset;
  reg               after_reset;
  reg  [8*8-1:0]    tag;
  reg  [IN_W-1:0]   in_word;
  reg  [OUT_W-1:0]  out_word;
  reg  [8*512-1:0]  path;

  reg [8*16-1:0] bad_port;

  // the low width bits of value in hex, x or z where any bit of a digit is
  function [8*96-1:0] hex;
    input [`HL_LLR_DATA_W-1:0] value;
    input integer              width;
    integer                    i;
    reg [3:0]                  digit;
    begin
      hex = 0;
      for (i = 0; i < (width + 3) / 4; i = i + 1) begin
        digit = value[4*i+:4];
        if (4 * i + 4 > width) digit = digit & ({4{1'b1}} >> (4 * i + 4 - width));
        hex[8*i+:8] = ^digit === 1'bx ? (digit === 4'bzzzz ? "z" : "x") : digit < 10 ? "0" + digit : "a" + digit - 10;
      end
    end
  endfunction

  task check_port;
    input [8*16-1:0]           name;
    input integer              width;
    input [`HL_LLR_DATA_W-1:0] expected;
    input [`HL_LLR_DATA_W-1:0] seen;
    begin
      if (errors == 0 && seen !== expected) begin
        $display("ERROR cycle %0d: %0s expected %0s seen %0s", cycle, name, hex(expected, width), hex(seen, width));
        bad_port = name;
        errors   = errors + 1;
      end
    end
  endtask

  task check_outputs;
    begin
      check_port("s_csi_tready", 1, out_word[OUT_W-1], s_csi_tready);
      check_port("s_rx_tready", 1, out_word[OUT_W-2], s_rx_tready);
      check_port("m_llr_tvalid", 1, out_word[OUT_W-3], m_llr_tvalid);
      check_port("m_llr_tdata", `HL_LLR_DATA_W, out_word[OUT_W-4-:`HL_LLR_DATA_W], m_llr_tdata);
      check_port("m_llr_tuser", `HL_LLR_TUSER_W, out_word[`HL_APB_DATA_W+4+:`HL_LLR_TUSER_W], m_llr_tuser);
      check_port("m_llr_tlast", 1, out_word[`HL_APB_DATA_W+3], m_llr_tlast);
      check_port("s_apb_prdata", `HL_APB_DATA_W, out_word[3+:`HL_APB_DATA_W], s_apb_prdata);
      check_port("s_apb_pready", 1, out_word[2], s_apb_pready);
      check_port("s_apb_pslverr", 1, out_word[1], s_apb_pslverr);
      check_port("irq", 1, out_word[0], irq);
    end
  endtask

  // SEQUENCE
  // Each line holds the inputs the next rising edge samples and the outputs
  // before that edge. The inputs are applied at the falling edge and the
  // outputs compared one step later, away from the rising edge.
  initial begin
    if (!$value$plusargs("RECORD=%s", path)) begin
      $display("RESULT: FAIL no +RECORD file");
      $finish;
    end
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("RESULT: FAIL cannot open %0s", path);
      $finish;
    end
    cycle       = 0;
    compared    = 0;
    beats       = 0;
    errors      = 0;
    end_cycles  = -1;
    done        = 1'b0;
    in_reset    = 1'b0;
    after_reset = 1'b0;

    while (!done && errors == 0) begin
      @(negedge clk);
      tag = 0;
      fields = $fscanf(file, "%s", tag);
      if (fields != 1) done = 1'b1;
      else if (tag == "end") begin
        fields = $fscanf(file, "%d %d %d %d", end_cycles, end_mmse, end_sic, end_kbest);
        if (fields != 4) end_cycles = -1;
        done = 1'b1;
      end else if (tag != "c" || $fscanf(file, "%h %h", in_word, out_word) != 2) begin
        $display("RESULT: FAIL record line %0d unreadable", cycle + 1);
        $finish;
      end else begin
        {rst_n, s_csi_tvalid, s_csi_tdata, s_csi_tuser, s_csi_tlast, s_rx_tvalid, s_rx_tdata, s_rx_tuser,
         s_rx_tlast, m_llr_tready, s_apb_psel, s_apb_penable, s_apb_pwrite, s_apb_paddr, s_apb_pwdata,
         s_apb_pstrb, s_apb_pprot} = in_word;
        #1;
        if (!rst_n) in_reset = 1'b1;
        else if (in_reset) after_reset = 1'b1;
        if (after_reset) begin
          check_outputs;
          compared = compared + 1;
          if (m_llr_tvalid === 1'b1 && m_llr_tready === 1'b1) beats = beats + 1;
        end
        if (errors == 0) cycle = cycle + 1;
        if (cycle % 100 == 0) begin
          $display("INFO cycle %0d, %0d compared, %0d m_llr beats", cycle, compared, beats);
          $fflush;
        end
      end
    end

    $display("INFO record %0d cycles replayed, %0d compared after reset, %0d m_llr beats", cycle, compared, beats);
    $display("INFO vectors mmse %0d mmse-sic %0d kbest %0d", vectors_mmse, vectors_sic, vectors_kbest);
    if (errors != 0) $display("RESULT: FAIL %0s differs from the record in cycle %0d", bad_port, cycle);
    else if (end_cycles < 0) $display("RESULT: FAIL record ends after %0d cycles without its end line", cycle);
    else if (end_cycles != cycle) $display("RESULT: FAIL record has %0d cycles, end line says %0d", cycle, end_cycles);
    else if (compared == 0) $display("RESULT: FAIL no cycle after reset in the record");
    else if (end_mmse == 0 || end_sic == 0 || end_kbest == 0)
      $display("RESULT: FAIL record lacks a detector (mmse %0d mmse-sic %0d kbest %0d)", end_mmse, end_sic,
               end_kbest);
    else if (vectors_mmse != end_mmse || vectors_sic != end_sic || vectors_kbest != end_kbest)
      $display("RESULT: FAIL replay vectors mmse %0d mmse-sic %0d kbest %0d, record %0d %0d %0d", vectors_mmse,
               vectors_sic, vectors_kbest, end_mmse, end_sic, end_kbest);
    else $display("RESULT: PASS");
    $finish;
  end

endmodule
