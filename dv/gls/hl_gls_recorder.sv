// Record of the ports of hl_mimo, one line per cycle, for the gate-level replay.
`include "hl_defs.vh"

module hl_gls_recorder (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         s_csi_tvalid,
    input logic                         s_csi_tready,
    input logic [`HL_AXIS_DATA_W-1:0]   s_csi_tdata,
    input logic [`HL_CSI_TUSER_W-1:0]   s_csi_tuser,
    input logic                         s_csi_tlast,
    input logic                         s_rx_tvalid,
    input logic                         s_rx_tready,
    input logic [`HL_AXIS_DATA_W-1:0]   s_rx_tdata,
    input logic [`HL_RX_TUSER_W-1:0]    s_rx_tuser,
    input logic                         s_rx_tlast,
    input logic                         m_llr_tvalid,
    input logic                         m_llr_tready,
    input logic [`HL_LLR_DATA_W-1:0]    m_llr_tdata,
    input logic [`HL_LLR_TUSER_W-1:0]   m_llr_tuser,
    input logic                         m_llr_tlast,
    input logic                         s_apb_psel,
    input logic                         s_apb_penable,
    input logic                         s_apb_pwrite,
    input logic [`HL_APB_ADDR_W-1:0]    s_apb_paddr,
    input logic [`HL_APB_DATA_W-1:0]    s_apb_pwdata,
    input logic [3:0]                   s_apb_pstrb,
    input logic [2:0]                   s_apb_pprot,
    input logic [`HL_APB_DATA_W-1:0]    s_apb_prdata,
    input logic                         s_apb_pready,
    input logic                         s_apb_pslverr,
    input logic                         irq,
    input logic                         llr_valid,
    input logic [`HL_CTX_W-1:0]         llr_ctx
);

  integer file = 0;
  integer cycles = 0;
  integer vectors_mmse = 0;
  integer vectors_sic = 0;
  integer vectors_kbest = 0;
  string  path;

  // +RECORD=<file>, or +RECORD alone for record.txt in the folder of +BUILD. Without either the
  // recorder writes nothing, so every top-level build can carry it.
  initial begin
    path = "";
    if (!$value$plusargs("RECORD=%s", path) && $test$plusargs("RECORD") && $value$plusargs("BUILD=%s", path))
      path = {path, "/record.txt"};
    if (path != "") begin
      file = $fopen(path, "w");
      if (file == 0) $fatal(1, "hl_gls_recorder: cannot open %s", path);
    end
  end

  // PORTS
  // The testbench drives just after the rising edge and reads at the falling
  // edge, so the ports are recorded at the falling edge, where they hold the
  // values the next rising edge samples.
  always @(negedge clk) begin
    if (file != 0) begin
      $fwrite(file, "c %h %h\n",
              {rst_n, s_csi_tvalid, s_csi_tdata, s_csi_tuser, s_csi_tlast, s_rx_tvalid, s_rx_tdata, s_rx_tuser,
               s_rx_tlast, m_llr_tready, s_apb_psel, s_apb_penable, s_apb_pwrite, s_apb_paddr, s_apb_pwdata,
               s_apb_pstrb, s_apb_pprot},
              {s_csi_tready, s_rx_tready, m_llr_tvalid, m_llr_tdata, m_llr_tuser, m_llr_tlast, s_apb_prdata,
               s_apb_pready, s_apb_pslverr, irq});
      cycles = cycles + 1;
    end
  end

  // DETECTOR CLASSES
  // Counted as tb_gls_replay.v counts them in the replay.
  always @(posedge clk) begin
    if (rst_n && llr_valid && !llr_ctx[`HL_CTX_ERR_BIT]) begin
      case (llr_ctx[`HL_CTX_MW_LSB+`HL_MW_DET_LSB+:`HL_DET_W])
        `HL_DET_MMSE:  vectors_mmse = vectors_mmse + 1;
        `HL_DET_SIC:   vectors_sic = vectors_sic + 1;
        `HL_DET_KBEST: vectors_kbest = vectors_kbest + 1;
        default: ;
      endcase
    end
  end

  final begin
    if (file != 0) begin
      $fwrite(file, "end %0d %0d %0d %0d\n", cycles, vectors_mmse, vectors_sic, vectors_kbest);
      $fclose(file);
      $display("INFO record %0d cycles, vectors mmse %0d mmse-sic %0d kbest %0d", cycles, vectors_mmse, vectors_sic,
               vectors_kbest);
    end
  end

endmodule

bind hl_mimo hl_gls_recorder u_gls_recorder (.*);
