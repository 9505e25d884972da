// Gate-level netlist of the block under its RTL name, with the nets the testbenches probe.
`include "hl_defs.vh"

module hl_mimo #(
    parameter K_MAX       = 16,
    parameter MAX_STREAMS = 4,
    parameter MAX_RX      = 4,
    parameter BANK_TONES  = 2048
) (
    input  wire                          clk,
    input  wire                          rst_n,

    input  wire                          s_csi_tvalid,
    output wire                          s_csi_tready,
    input  wire [`HL_AXIS_DATA_W-1:0]    s_csi_tdata,
    input  wire [`HL_CSI_TUSER_W-1:0]    s_csi_tuser,
    input  wire                          s_csi_tlast,

    input  wire                          s_rx_tvalid,
    output wire                          s_rx_tready,
    input  wire [`HL_AXIS_DATA_W-1:0]    s_rx_tdata,
    input  wire [`HL_RX_TUSER_W-1:0]     s_rx_tuser,
    input  wire                          s_rx_tlast,

    output wire                          m_llr_tvalid,
    input  wire                          m_llr_tready,
    output wire [`HL_LLR_DATA_W-1:0]     m_llr_tdata,
    output wire [`HL_LLR_TUSER_W-1:0]    m_llr_tuser,
    output wire                          m_llr_tlast,

    input  wire                          s_apb_psel,
    input  wire                          s_apb_penable,
    input  wire                          s_apb_pwrite,
    input  wire [`HL_APB_ADDR_W-1:0]     s_apb_paddr,
    input  wire [`HL_APB_DATA_W-1:0]     s_apb_pwdata,
    input  wire [3:0]                    s_apb_pstrb,
    input  wire [2:0]                    s_apb_pprot,
    output wire [`HL_APB_DATA_W-1:0]     s_apb_prdata,
    output wire                          s_apb_pready,
    output wire                          s_apb_pslverr,

    output wire                          irq
);

  // NETLIST
  // The parameters only name the size the netlist was synthesized at; the
  // gate-level run passes the same size to the testbench.
  hl_mimo_gate u_gate (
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

  // PROBES
  // Nets of the RTL top that the testbenches read. Yosys splits the vectors
  // between the blocks into one net per bit; hl_gls_probes.vh is written by
  // the gate-level runner and assigns every bit from its net in the netlist.
  wire [2*`HL_BANK_ST_W-1:0] bank_state;
  wire [2*`HL_SET_ID_W-1:0]  bank_set;
  wire                       vec_valid;
  wire [`HL_CTX_W-1:0]       vec_ctx;
  wire                       llr_valid;
  wire [`HL_CTX_W-1:0]       llr_ctx;
  wire                       q_rd;
  wire                       q_bank;
  wire                       r_rd;
  wire                       r_bank;

  `include "hl_gls_probes.vh"

endmodule
