    input logic                       clk,
    input logic                       rst_n,
    input logic                       adm_i,
    input logic                       adm_tree_i,
    input logic                       llr_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [      `HL_CTX_W-1:0] llr_ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [ `HL_LLR_DATA_W-1:0] llr_data_i,
    input logic                       m_llr_tvalid,
    input logic                       m_llr_tready,
    input logic [ `HL_LLR_DATA_W-1:0] m_llr_tdata,
    input logic [`HL_LLR_TUSER_W-1:0] m_llr_tuser,
    input logic                       m_llr_tlast,
    input logic                       sent_o,
    input logic                       sent_bank_o,
    input logic                       sent_tagged_o
