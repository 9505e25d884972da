`include "hl_defs.vh"

bind hl_mimo hl_axis_checker #(
    .DATA_W    (`HL_AXIS_DATA_W),
    .USER_W    (`HL_CSI_TUSER_W),
    .DUT_MASTER(1'b0),
    .NAME      ("s_csi")
) u_csi_axis_checker (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(s_csi_tvalid),
    .tready(s_csi_tready),
    .tdata (s_csi_tdata),
    .tuser (s_csi_tuser),
    .tlast (s_csi_tlast)
);

bind hl_mimo hl_axis_checker #(
    .DATA_W    (`HL_AXIS_DATA_W),
    .USER_W    (`HL_RX_TUSER_W),
    .DUT_MASTER(1'b0),
    .NAME      ("s_rx")
) u_rx_axis_checker (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(s_rx_tvalid),
    .tready(s_rx_tready),
    .tdata (s_rx_tdata),
    .tuser (s_rx_tuser),
    .tlast (s_rx_tlast)
);

bind hl_mimo hl_axis_checker #(
    .DATA_W    (`HL_LLR_DATA_W),
    .USER_W    (`HL_LLR_TUSER_W),
    .DUT_MASTER(1'b1),
    .NAME      ("m_llr")
) u_llr_axis_checker (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(m_llr_tvalid),
    .tready(m_llr_tready),
    .tdata (m_llr_tdata),
    .tuser (m_llr_tuser),
    .tlast (m_llr_tlast)
);

bind hl_mimo hl_mimo_checker u_mimo_checker (.*);
