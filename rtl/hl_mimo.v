// Top level of the halite-mimo soft-output MIMO detector.
`include "hl_defs.vh"

module hl_mimo #(
    parameter K_MAX       = 16,
    parameter MAX_STREAMS = 4,
    parameter MAX_RX      = 4,
    parameter BANK_TONES  = 2048
) (
    input wire clk,
    input wire rst_n,

    input  wire                       s_csi_tvalid,
    output wire                       s_csi_tready,
    input  wire [`HL_AXIS_DATA_W-1:0] s_csi_tdata,
    input  wire [`HL_CSI_TUSER_W-1:0] s_csi_tuser,
    input  wire                       s_csi_tlast,

    input  wire                       s_rx_tvalid,
    output wire                       s_rx_tready,
    input  wire [`HL_AXIS_DATA_W-1:0] s_rx_tdata,
    input  wire [ `HL_RX_TUSER_W-1:0] s_rx_tuser,
    input  wire                       s_rx_tlast,

    output wire                       m_llr_tvalid,
    input  wire                       m_llr_tready,
    output wire [ `HL_LLR_DATA_W-1:0] m_llr_tdata,
    output wire [`HL_LLR_TUSER_W-1:0] m_llr_tuser,
    output wire                       m_llr_tlast,

    input  wire                      s_apb_psel,
    input  wire                      s_apb_penable,
    input  wire                      s_apb_pwrite,
    input  wire [`HL_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [`HL_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [               3:0] s_apb_pstrb,
    input  wire [               2:0] s_apb_pprot,
    output wire [`HL_APB_DATA_W-1:0] s_apb_prdata,
    output wire                      s_apb_pready,
    output wire                      s_apb_pslverr,

    output wire irq
);

  // BANK CLAIM
  wire                        claim_ok;
  wire                        claim_bank;
  wire                        claim;
  wire [                 1:0] claim_nss_m1;
  wire [                 1:0] claim_nrx_m1;
  wire [    `HL_SET_ID_W-1:0] claim_set;
  wire                        csi_discard;

  // CHANNEL TONES
  wire                        tone_valid;
  wire                        tone_real;
  wire                        tone_last;
  wire [      `HL_TONE_W-1:0] tone_index;
  wire                        tone_bank;
  wire [      `HL_HMAT_W-1:0] tone_h;
  wire [       `HL_EXP_W-1:0] tone_exp;
  wire [     `HL_SIGMA_W-1:0] tone_sigma;
  wire [    `HL_NSHIFT_W-1:0] tone_nshift;
  wire [     `HL_SIGMA_W-1:0] tone_sn;
  wire                        tone_clamp;
  wire [                 1:0] tone_nss_m1;
  wire [                 1:0] tone_nrx_m1;

  // RECORD WRITES
  wire                        wr_en;
  wire                        wr_bank;
  wire [      `HL_TONE_W-1:0] wr_tone;
  wire [      `HL_QGRP_W-1:0] wr_qgrp;
  wire [      `HL_RGRP_W-1:0] wr_rgrp;
  wire                        set_done;
  wire                        set_done_bank;

  // BANK STATE AND ADMISSION
  wire [ 2*`HL_BANK_ST_W-1:0] bank_state;
  wire [  2*`HL_SET_ID_W-1:0] bank_set;
  wire [     2*`HL_GEO_W-1:0] bank_nss_m1;
  wire [     2*`HL_GEO_W-1:0] bank_nrx_m1;
  wire                        swap;
  wire                        swap_bank;
  wire [                 1:0] rule_free;
  wire                        adm_tagged;
  wire                        adm_bank;
  wire                        q_rd;
  wire                        q_bank;
  wire [      `HL_TONE_W-1:0] q_tone;
  wire [      `HL_QGRP_W-1:0] q_data;
  wire                        q_written;
  wire                        r_rd;
  wire                        r_bank;
  wire [      `HL_TONE_W-1:0] r_tone;
  wire [      `HL_RGRP_W-1:0] r_data;
  wire                        adm_any;
  wire                        adm_tree;

  // MODE
  wire [        `HL_MW_W-1:0] mode_next;
  wire [        `HL_MW_W-1:0] mode_active;
  wire                        sop_admit;
  wire [ `HL_SWAP_WAIT_W-1:0] swap_wait;

  // RECEIVE PIPE
  wire                        vec_valid;
  wire [       `HL_CTX_W-1:0] vec_ctx;
  wire [        `HL_YR_W-1:0] vec_yr;
  wire [      `HL_RGRP_W-1:0] vec_rgrp;
  wire                        est_valid;
  wire [       `HL_CTX_W-1:0] est_ctx;
  wire [     `HL_EST_U_W-1:0] est_u;
  wire [    `HL_EST_GL_W-1:0] est_gl;
  wire [      `HL_PERM_W-1:0] est_perm;

  // TREE SEARCH LIST
  wire                        list_valid;
  wire [       `HL_CTX_W-1:0] list_ctx;
  wire [           K_MAX-1:0] list_live;
  wire [ K_MAX*`HL_MET_W-1:0] list_metric;
  wire [K_MAX*`HL_PATH_W-1:0] list_path;
  wire [     `HL_SIGMA_W-1:0] list_sigma;
  wire [      `HL_NINV_W-1:0] list_ninv;
  wire [      `HL_PERM_W-1:0] list_perm;
  wire [                 3:0] list_gzero;

  // LLR OUTPUT
  wire                        llr_valid;
  wire [       `HL_CTX_W-1:0] llr_ctx;
  wire [  `HL_LLR_DATA_W-1:0] llr_data;
  wire                        sent;
  wire                        sent_bank;
  wire                        sent_tagged;

  // STATUS EVENTS
  wire                        ev_csi_range;
  wire                        ev_csi_tone;
  wire                        ev_csi_frame;
  wire                        ev_csi_nrx;
  wire                        ev_csi_geom;
  wire                        ev_clamp;
  wire                        ev_rank;
  wire                        ev_err_vec;
  wire                        ev_rule_discard;
  wire                        ev_csi_discard;
  wire                        ev_rx_flag;
  wire                        ev_giveup;
  wire                        ev_sat_in;
  wire                        ev_sat_rot;
  wire                        ev_sat_llr;
  wire [    `HL_STATUS_W-1:0] events;

  assign events[`HL_ST_CSI_RANGE]   = ev_csi_range;
  assign events[`HL_ST_CSI_TONE]    = ev_csi_tone;
  assign events[`HL_ST_CSI_FRAME]   = ev_csi_frame;
  assign events[`HL_ST_CSI_NRX]     = ev_csi_nrx;
  assign events[`HL_ST_RX_ERR_VEC]  = ev_err_vec;
  assign events[`HL_ST_SET_DISCARD] = ev_rule_discard | ev_csi_discard;
  assign events[`HL_ST_RX_FLAG]     = ev_rx_flag;
  assign events[`HL_ST_SAT]         = 1'b0;
  assign events[`HL_ST_SIGMA_CLAMP] = ev_clamp;
  assign events[`HL_ST_RANK]        = ev_rank;
  assign events[`HL_ST_SWAP_GIVEUP] = ev_giveup;
  assign events[`HL_ST_CSI_GEOM]    = ev_csi_geom;

  // CHANNEL PATH
  hl_csi #(
      .BANK_TONES(BANK_TONES),
      .MAX_STREAMS(MAX_STREAMS),
      .MAX_RX(MAX_RX)
  ) u_csi (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_csi_tvalid  (s_csi_tvalid),
      .s_csi_tready  (s_csi_tready),
      .s_csi_tdata   (s_csi_tdata),
      .s_csi_tuser   (s_csi_tuser),
      .s_csi_tlast   (s_csi_tlast),
      .claim_ok_i    (claim_ok),
      .claim_bank_i  (claim_bank),
      .claim_o       (claim),
      .claim_nss_m1_o(claim_nss_m1),
      .claim_nrx_m1_o(claim_nrx_m1),
      .claim_set_o   (claim_set),
      .discard_o     (csi_discard),
      .tone_valid_o  (tone_valid),
      .tone_real_o   (tone_real),
      .tone_last_o   (tone_last),
      .tone_index_o  (tone_index),
      .tone_bank_o   (tone_bank),
      .tone_h_o      (tone_h),
      .tone_exp_o    (tone_exp),
      .tone_sigma_o  (tone_sigma),
      .tone_nshift_o (tone_nshift),
      .tone_sn_o     (tone_sn),
      .tone_clamp_o  (tone_clamp),
      .tone_nss_m1_o (tone_nss_m1),
      .tone_nrx_m1_o (tone_nrx_m1),
      .ev_range_o    (ev_csi_range),
      .ev_tone_o     (ev_csi_tone),
      .ev_frame_o    (ev_csi_frame),
      .ev_nrx_o      (ev_csi_nrx),
      .ev_clamp_o    (ev_clamp),
      .ev_geom_o     (ev_csi_geom)
  );

  hl_qrd #(
      .MAX_STREAMS(MAX_STREAMS),
      .MAX_RX(MAX_RX)
  ) u_qrd (
      .clk            (clk),
      .rst_n          (rst_n),
      .tone_valid_i   (tone_valid),
      .tone_real_i    (tone_real),
      .tone_last_i    (tone_last),
      .tone_index_i   (tone_index),
      .tone_bank_i    (tone_bank),
      .tone_h_i       (tone_h),
      .tone_exp_i     (tone_exp),
      .tone_sigma_i   (tone_sigma),
      .tone_nshift_i  (tone_nshift),
      .tone_sn_i      (tone_sn),
      .tone_clamp_i   (tone_clamp),
      .tone_nss_m1_i  (tone_nss_m1),
      .tone_nrx_m1_i  (tone_nrx_m1),
      .wr_en_o        (wr_en),
      .wr_bank_o      (wr_bank),
      .wr_tone_o      (wr_tone),
      .wr_qgrp_o      (wr_qgrp),
      .wr_rgrp_o      (wr_rgrp),
      .set_done_o     (set_done),
      .set_done_bank_o(set_done_bank),
      .ev_rank_o      (ev_rank)
  );

  hl_tbuf #(
      .BANK_TONES(BANK_TONES),
      .MAX_STREAMS(MAX_STREAMS),
      .MAX_RX(MAX_RX)
  ) u_tbuf (
      .clk            (clk),
      .rst_n          (rst_n),
      .claim_ok_o     (claim_ok),
      .claim_bank_o   (claim_bank),
      .claim_i        (claim),
      .claim_nss_m1_i (claim_nss_m1),
      .claim_nrx_m1_i (claim_nrx_m1),
      .claim_set_i    (claim_set),
      .discard_i      (csi_discard),
      .wr_en_i        (wr_en),
      .wr_bank_i      (wr_bank),
      .wr_tone_i      (wr_tone),
      .wr_qgrp_i      (wr_qgrp),
      .wr_rgrp_i      (wr_rgrp),
      .set_done_i     (set_done),
      .set_done_bank_i(set_done_bank),
      .bank_state_o   (bank_state),
      .bank_set_o     (bank_set),
      .bank_nss_m1_o  (bank_nss_m1),
      .bank_nrx_m1_o  (bank_nrx_m1),
      .swap_i         (swap),
      .swap_bank_i    (swap_bank),
      .free_i         (rule_free),
      .adm_i          (adm_tagged),
      .adm_bank_i     (adm_bank),
      .q_rd_i         (q_rd),
      .q_bank_i       (q_bank),
      .q_tone_i       (q_tone),
      .q_data_o       (q_data),
      .q_written_o    (q_written),
      .r_rd_i         (r_rd),
      .r_bank_i       (r_bank),
      .r_tone_i       (r_tone),
      .r_data_o       (r_data),
      .sent_i         (sent & sent_tagged),
      .sent_bank_i    (sent_bank),
      .ev_discard_o   (ev_csi_discard)
  );

  // RECEIVE PATH
  hl_rot #(
      .BANK_TONES(BANK_TONES),
      .MAX_STREAMS(MAX_STREAMS),
      .MAX_RX(MAX_RX)
  ) u_rot (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_rx_tvalid  (s_rx_tvalid),
      .s_rx_tready  (s_rx_tready),
      .s_rx_tdata   (s_rx_tdata),
      .s_rx_tuser   (s_rx_tuser),
      .s_rx_tlast   (s_rx_tlast),
      .mode_next_i  (mode_next),
      .mode_active_i(mode_active),
      .sop_admit_o  (sop_admit),
      .swap_wait_i  (swap_wait),
      .bank_state_i (bank_state),
      .bank_set_i   (bank_set),
      .bank_nss_m1_i(bank_nss_m1),
      .bank_nrx_m1_i(bank_nrx_m1),
      .swap_o       (swap),
      .swap_bank_o  (swap_bank),
      .free_o       (rule_free),
      .adm_tagged_o (adm_tagged),
      .adm_bank_o   (adm_bank),
      .q_rd_o       (q_rd),
      .q_bank_o     (q_bank),
      .q_tone_o     (q_tone),
      .q_data_i     (q_data),
      .q_written_i  (q_written),
      .r_rd_o       (r_rd),
      .r_bank_o     (r_bank),
      .r_tone_o     (r_tone),
      .r_data_i     (r_data),
      .sent_i       (sent),
      .adm_any_o    (adm_any),
      .adm_tree_o   (adm_tree),
      .vec_valid_o  (vec_valid),
      .vec_ctx_o    (vec_ctx),
      .vec_yr_o     (vec_yr),
      .vec_rgrp_o   (vec_rgrp),
      .ev_err_vec_o (ev_err_vec),
      .ev_discard_o (ev_rule_discard),
      .ev_flag_o    (ev_rx_flag),
      .ev_giveup_o  (ev_giveup),
      .ev_sat_in_o  (ev_sat_in)
  );

  hl_lin #(
      .MAX_STREAMS(MAX_STREAMS)
  ) u_lin (
      .clk         (clk),
      .rst_n       (rst_n),
      .vec_valid_i (vec_valid),
      .vec_ctx_i   (vec_ctx),
      .vec_yr_i    (vec_yr),
      .vec_rgrp_i  (vec_rgrp),
      .est_valid_o (est_valid),
      .est_ctx_o   (est_ctx),
      .est_u_o     (est_u),
      .est_gl_o    (est_gl),
      .est_perm_o  (est_perm),
      .ev_sat_rot_o(ev_sat_rot)
  );

  hl_kbest #(
      .K_MAX(K_MAX),
      .MAX_STREAMS(MAX_STREAMS)
  ) u_kbest (
      .clk          (clk),
      .rst_n        (rst_n),
      .vec_valid_i  (vec_valid),
      .vec_ctx_i    (vec_ctx),
      .vec_yr_i     (vec_yr),
      .vec_rgrp_i   (vec_rgrp),
      .list_valid_o (list_valid),
      .list_ctx_o   (list_ctx),
      .list_live_o  (list_live),
      .list_metric_o(list_metric),
      .list_path_o  (list_path),
      .list_sigma_o (list_sigma),
      .list_ninv_o  (list_ninv),
      .list_perm_o  (list_perm),
      .list_gzero_o (list_gzero)
  );

  hl_llr #(
      .K_MAX(K_MAX),
      .MAX_STREAMS(MAX_STREAMS)
  ) u_llr (
      .clk          (clk),
      .rst_n        (rst_n),
      .est_valid_i  (est_valid),
      .est_ctx_i    (est_ctx),
      .est_u_i      (est_u),
      .est_gl_i     (est_gl),
      .est_perm_i   (est_perm),
      .list_valid_i (list_valid),
      .list_ctx_i   (list_ctx),
      .list_live_i  (list_live),
      .list_metric_i(list_metric),
      .list_path_i  (list_path),
      .list_sigma_i (list_sigma),
      .list_ninv_i  (list_ninv),
      .list_perm_i  (list_perm),
      .list_gzero_i (list_gzero),
      .llr_valid_o  (llr_valid),
      .llr_ctx_o    (llr_ctx),
      .llr_data_o   (llr_data),
      .ev_sat_llr_o (ev_sat_llr)
  );

  hl_out #(
      .MAX_STREAMS(MAX_STREAMS)
  ) u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .adm_i        (adm_any),
      .adm_tree_i   (adm_tree),
      .llr_valid_i  (llr_valid),
      .llr_ctx_i    (llr_ctx),
      .llr_data_i   (llr_data),
      .m_llr_tvalid (m_llr_tvalid),
      .m_llr_tready (m_llr_tready),
      .m_llr_tdata  (m_llr_tdata),
      .m_llr_tuser  (m_llr_tuser),
      .m_llr_tlast  (m_llr_tlast),
      .sent_o       (sent),
      .sent_bank_o  (sent_bank),
      .sent_tagged_o(sent_tagged)
  );

  // REGISTERS
  hl_ctl #(
      .K_MAX      (K_MAX),
      .MAX_STREAMS(MAX_STREAMS),
      .MAX_RX     (MAX_RX),
      .BANK_TONES (BANK_TONES)
  ) u_ctl (
      .clk          (clk),
      .rst_n        (rst_n),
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
      .mode_next_o  (mode_next),
      .mode_active_o(mode_active),
      .sop_admit_i  (sop_admit),
      .swap_wait_o  (swap_wait),
      .event_i      (events),
      .inc_sat_in_i (ev_sat_in),
      .inc_sat_rot_i(ev_sat_rot),
      .inc_sat_llr_i(ev_sat_llr),
      .inc_clamp_i  (ev_clamp),
      .inc_rank_i   (ev_rank),
      .inc_err_vec_i(ev_err_vec),
      .bank_state_i (bank_state),
      .bank_set_i   (bank_set),
      .irq          (irq)
  );

endmodule
