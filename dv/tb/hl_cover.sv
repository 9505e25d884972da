`include "hl_defs.vh"

module hl_cover #(
    parameter int BANK_TONES = 2048
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         s_csi_tvalid,
    input wire                         s_csi_tready,
    input wire [`HL_CSI_TUSER_W-1:0]   s_csi_tuser,
    input wire                         s_csi_tlast,
    input wire                         s_rx_tvalid,
    input wire                         s_rx_tready,
    input wire [`HL_RX_TUSER_W-1:0]    s_rx_tuser,
    input wire                         s_rx_tlast,
    input wire                         m_llr_tvalid,
    input wire                         m_llr_tready,
    input wire [`HL_LLR_DATA_W-1:0]    m_llr_tdata,
    input wire [`HL_LLR_TUSER_W-1:0]   m_llr_tuser,
    input wire                         s_apb_psel,
    input wire                         s_apb_penable,
    input wire                         s_apb_pwrite,
    input wire [`HL_APB_ADDR_W-1:0]    s_apb_paddr,
    input wire [`HL_APB_DATA_W-1:0]    s_apb_pwdata,
    input wire [3:0]                   s_apb_pstrb,
    input wire [`HL_APB_DATA_W-1:0]    s_apb_prdata,
    input wire                         s_apb_pready,
    input wire                         s_apb_pslverr,
    input wire                         irq,
    input wire                         vec_valid,
    input wire [`HL_CTX_W-1:0]         vec_ctx,
    input wire [2*`HL_BANK_ST_W-1:0]   bank_state,
    input wire [2*`HL_SET_ID_W-1:0]    bank_set
);

  localparam int ST = `HL_BANK_ST_W;
  localparam int ID = `HL_SET_ID_W;

  // RULE CODES OF AN ADMITTED BEAT
  localparam int R1 = 1, R2 = 2, R3_NEWER = 3, R3_LIMIT = 4, R4 = 5;

  wire          rx_x  = s_rx_tvalid && s_rx_tready;
  wire          llr_x = m_llr_tvalid && m_llr_tready;
  wire          csi_x = s_csi_tvalid && s_csi_tready;
  wire          apb_x = s_apb_psel && s_apb_penable && s_apb_pready;

  wire [ST-1:0] state [0:1];
  wire [ID-1:0] set   [0:1];
  assign state[0] = bank_state[0+:ST];
  assign state[1] = bank_state[ST+:ST];
  assign set[0]   = bank_set[0+:ID];
  assign set[1]   = bank_set[ID+:ID];

  // BEAT FIELDS
  wire [ID-1:0]         x_id   = s_rx_tuser[`HL_RX_SET_LSB+:ID];
  wire                  x_sop  = s_rx_tuser[`HL_RX_SOP_BIT];
  wire                  x_swap = s_rx_tuser[`HL_RX_SWAP_BIT];
  wire [`HL_TONE_W-1:0] x_tone = s_rx_tuser[`HL_RX_TONE_LSB+:`HL_TONE_W];

  // FRAMING STATE
  reg rx_after_last;
  reg csi_first;
  always @(posedge clk) begin
    if (!rst_n) begin
      rx_after_last <= 1'b1;
      csi_first     <= 1'b1;
    end else begin
      if (rx_x) rx_after_last <= s_rx_tlast;
      if (csi_x) csi_first <= s_csi_tlast;
    end
  end
  wire x_first = rx_after_last || x_sop;

  // BANK RULES ON THE PRESENTED BEAT
  reg   x_reading;
  reg   x_ready;
  reg   newer_ready;
  reg   older_ready;
  reg   any_ready;
  reg   any_draining;
  integer b;
  always @* begin
    x_reading    = 1'b0;
    x_ready      = 1'b0;
    newer_ready  = 1'b0;
    older_ready  = 1'b0;
    any_ready    = 1'b0;
    any_draining = 1'b0;
    for (b = 0; b < 2; b = b + 1) begin
      if (state[b] == `HL_BANK_READING && set[b] == x_id) x_reading = 1'b1;
      if (state[b] == `HL_BANK_READY && set[b] == x_id) x_ready = 1'b1;
      if (state[b] == `HL_BANK_READY && 4'(set[b] - x_id) inside {[4'd1 : 4'd7]}) newer_ready = 1'b1;
      if (state[b] == `HL_BANK_READY && 4'(x_id - set[b]) inside {[4'd1 : 4'd8]}) older_ready = 1'b1;
      if (state[b] == `HL_BANK_READY) any_ready = 1'b1;
      if (state[b] == `HL_BANK_DRAINING) any_draining = 1'b1;
    end
  end

  wire r1      = x_reading;
  wire r2      = !r1 && x_first && x_ready;
  wire r3      = !r1 && !r2 && x_first && x_swap;
  wire r4      = !r1 && !r2 && !r3;
  wire [2:0] rule = r1 ? R1 : r2 ? R2 : r3 ? (newer_ready ? R3_NEWER : R3_LIMIT) : R4;

  // a rule-3 beat that has been held at least one cycle
  reg r3_waited;
  always @(posedge clk)
    if (!rst_n || !s_rx_tvalid || rx_x) r3_waited <= 1'b0;
    else if (r3) r3_waited <= 1'b1;

  // OUTSTANDING VECTORS
  reg [7:0] outstanding;
  always @(posedge clk)
    if (!rst_n) outstanding <= 8'd0;
    else outstanding <= outstanding + (rx_x ? 8'd1 : 8'd0) - (llr_x ? 8'd1 : 8'd0);

  // ADMISSION CLASS PER VECTOR, IN ORDER, FOR THE ERROR CAUSE AT THE PIPE ENTRY
  reg [2:0] adm_rule  [0:127];
  reg       adm_range [0:127];
  reg [6:0] adm_wr;
  reg [6:0] adm_rd;
  always @(posedge clk) begin
    if (!rst_n) begin
      adm_wr <= 7'd0;
      adm_rd <= 7'd0;
    end else begin
      if (rx_x) begin
        adm_rule[adm_wr]  <= rule;
        adm_range[adm_wr] <= int'(x_tone) >= BANK_TONES;
        adm_wr            <= adm_wr + 7'd1;
      end
      if (vec_valid) adm_rd <= adm_rd + 7'd1;
    end
  end

  wire [2:0] v_rule  = adm_rule[adm_rd];
  wire       v_range = adm_range[adm_rd];
  wire       v_err   = vec_ctx[`HL_CTX_ERR_BIT];
  wire [1:0] v_nss   = vec_ctx[`HL_CTX_NSS_LSB+:2];
  wire [1:0] v_nrx   = vec_ctx[`HL_CTX_NRX_LSB+:2];
  wire [1:0] v_det   = vec_ctx[`HL_CTX_MW_LSB+`HL_MW_DET_LSB+:2];
  wire [11:0] v_mod  = vec_ctx[`HL_CTX_MW_LSB+`HL_MW_MOD_LSB+:12];
  wire [1:0] v_ksel  = vec_ctx[`HL_CTX_MW_LSB+`HL_MW_KSEL_LSB+:2];
  wire       v_presel = vec_ctx[`HL_CTX_MW_LSB+`HL_MW_PRESEL_BIT];
  wire       v_good  = vec_valid && !v_err;
  wire       v_tree  = v_good && v_det == `HL_DET_KBEST;

  // DISCARD ON THE FIRST BEAT OF A SET
  wire csi_discard = s_csi_tvalid && csi_first && s_csi_tuser[`HL_CSI_DISCARD_BIT];
  reg  [1:0] discard_ready;
  always @(posedge clk)
    if (!rst_n) discard_ready <= 2'b00;
    else discard_ready <= {csi_discard && state[1] == `HL_BANK_READY, csi_discard && state[0] == `HL_BANK_READY};
  wire discard_freed = (discard_ready[0] && state[0] == `HL_BANK_FREE) ||
                       (discard_ready[1] && state[1] == `HL_BANK_FREE);

  // MODE SET ARMED, FOLLOWED FROM THE PORTS
  wire ctrl_wr = apb_x && s_apb_pwrite && s_apb_paddr == `HL_REG_CTRL && s_apb_pstrb[0] && !s_apb_pslverr;
  reg  armed;
  always @(posedge clk)
    if (!rst_n) armed <= 1'b0;
    else if (ctrl_wr) armed <= s_apb_pwdata[0] && !s_apb_pwdata[1];
    else if (rx_x && x_sop) armed <= 1'b0;

  // PSLVERR CAUSES
  wire       apb_err    = apb_x && s_apb_pslverr;
  wire [11:0] a         = s_apb_paddr;
  wire       a_aligned  = a[1:0] == 2'b00;
  wire       a_mapped   = a inside {`HL_REG_ID, `HL_REG_CONFIG, `HL_REG_CTRL, `HL_REG_MODE, `HL_REG_MODULATION,
                                    `HL_REG_LLR, `HL_REG_ACT_MODE, `HL_REG_ACT_MODUL, `HL_REG_ACT_LLR,
                                    `HL_REG_STATUS, `HL_REG_IRQ_ENABLE, `HL_REG_BANK, `HL_REG_SWAP_WAIT,
                                    `HL_REG_CNT_SAT_IN, `HL_REG_CNT_SAT_ROT, `HL_REG_CNT_SAT_LLR,
                                    `HL_REG_CNT_CLAMP, `HL_REG_CNT_RANK, `HL_REG_CNT_ERR_VEC};
  wire       a_ro       = a inside {`HL_REG_ID, `HL_REG_CONFIG, `HL_REG_ACT_MODE, `HL_REG_ACT_MODUL,
                                    `HL_REG_ACT_LLR, `HL_REG_BANK};
  wire       a_pending  = a inside {`HL_REG_MODE, `HL_REG_MODULATION, `HL_REG_LLR};
  wire       a_counter  = a inside {[`HL_REG_CNT_SAT_IN : `HL_REG_CNT_ERR_VEC]} && a_aligned;

  // COUNTER READS
  wire       cnt_read   = apb_x && !s_apb_pwrite && !s_apb_pslverr && a_counter && s_apb_prdata != 0;

  reg irq_q;
  always @(posedge clk) irq_q <= rst_n && irq;

  // DETECTOR CLASS OF THE PRESENTED BEAT, FOLLOWED FROM THE PORTS
  wire       mode_wr = apb_x && s_apb_pwrite && a == `HL_REG_MODE && s_apb_pstrb[0] && !s_apb_pslverr;
  reg  [4:0] pend_mode;
  reg  [4:0] act_mode;
  always @(posedge clk)
    if (!rst_n) begin
      pend_mode <= 5'd0;
      act_mode  <= 5'd0;
    end else begin
      if (mode_wr) pend_mode <= s_apb_pwdata[4:0];
      if (rx_x && x_sop && armed) act_mode <= pend_mode;
    end
  wire [4:0] x_mode = (x_sop && armed) ? pend_mode : act_mode;
  wire       x_tree = x_mode[1:0] == `HL_DET_KBEST;

  // cycles since the last tree admission and class of the last admission
  reg [7:0] since_tree;
  reg [1:0] since_adm;
  reg       last_tree;
  always @(posedge clk)
    if (!rst_n) begin
      since_tree <= 8'hFF;
      since_adm  <= 2'd3;
      last_tree  <= 1'b0;
    end else begin
      if (rx_x && x_tree) since_tree <= 8'd1;
      else if (since_tree != 8'hFF) since_tree <= since_tree + 8'd1;
      if (rx_x) since_adm <= 2'd1;
      else if (since_adm != 2'd3) since_adm <= since_adm + 2'd1;
      if (rx_x) last_tree <= x_tree;
    end

  // MODE WORD OF EVERY VECTOR FROM THE PIPE ENTRY TO M_LLR
  reg [`HL_MW_W-1:0] out_mw [0:127];
  reg [6:0]          out_wr;
  reg [6:0]          out_rd;
  always @(posedge clk)
    if (!rst_n) begin
      out_wr <= 7'd0;
      out_rd <= 7'd0;
    end else begin
      if (vec_valid) begin
        out_mw[out_wr] <= vec_ctx[`HL_CTX_MW_LSB+:`HL_MW_W];
        out_wr         <= out_wr + 7'd1;
      end
      if (llr_x) out_rd <= out_rd + 7'd1;
    end
  wire [`HL_MW_W-1:0] o_mw    = out_mw[out_rd];
  wire                o_tree  = o_mw[`HL_MW_DET_LSB+:2] == `HL_DET_KBEST;
  wire [7:0]          o_scale = o_mw[`HL_MW_SCALE_LSB+:8];
  wire [6:0]          o_clip  = o_mw[`HL_MW_CLIP_LSB+:7];

  // With SCALE 0 a lane of a tree vector is nonzero only for a bit without counter-hypothesis.
  reg o_clip_lane;
  integer l;
  always @* begin
    o_clip_lane = 1'b0;
    for (l = 0; l < `HL_LLR_LANES; l = l + 1)
      if (m_llr_tdata[8*l+:8] == {1'b0, o_clip} || m_llr_tdata[8*l+:8] == -{1'b0, o_clip}) o_clip_lane = 1'b1;
  end

  // BANK RULES
  c_rule1 : cover property (@(posedge clk) disable iff (!rst_n) rx_x && r1);
  c_rule2 : cover property (@(posedge clk) disable iff (!rst_n) rx_x && r2);
  c_rule3 : cover property (@(posedge clk) disable iff (!rst_n) s_rx_tvalid && r3 && !s_rx_tready);
  c_rule4 : cover property (@(posedge clk) disable iff (!rst_n) rx_x && r4);

  // END OF A RULE-3 WAIT
  c_wait_end_newer : cover property (@(posedge clk) disable iff (!rst_n) rx_x && r3 && newer_ready && r3_waited);
  c_wait_end_swap_wait : cover property (@(posedge clk) disable iff (!rst_n) rx_x && r3 && !newer_ready);
  c_wait_end_set_ready : cover property (@(posedge clk) disable iff (!rst_n) rx_x && r2 && r3_waited);
  c_wait_frees_older : cover property (@(posedge clk) disable iff (!rst_n) s_rx_tvalid && r3 && older_ready);

  // BANKS
  c_discard_frees_ready : cover property (@(posedge clk) disable iff (!rst_n) discard_freed);
  c_swap_while_draining : cover property (@(posedge clk) disable iff (!rst_n)
      (state[0] == `HL_BANK_DRAINING && state[1] == `HL_BANK_READING) ||
      (state[1] == `HL_BANK_DRAINING && state[0] == `HL_BANK_READING));
  c_claim_blocked : cover property (@(posedge clk) disable iff (!rst_n)
      s_csi_tvalid && csi_first && !s_csi_tready && any_draining);

  // FLOW CONTROL
  c_limit_linear : cover property (@(posedge clk) disable iff (!rst_n)
      s_rx_tvalid && !s_rx_tready && outstanding >= `HL_LIMIT_LIN);
  c_llr_stall_32 : cover property (@(posedge clk) disable iff (!rst_n)
      m_llr_tvalid && !m_llr_tready && outstanding == `HL_LIMIT_LIN);
  c_limit_tree : cover property (@(posedge clk) disable iff (!rst_n)
      s_rx_tvalid && !s_rx_tready && x_tree && outstanding >= `HL_LIMIT_TREE);
  c_tree_gap_hold : cover property (@(posedge clk) disable iff (!rst_n)
      s_rx_tvalid && !s_rx_tready && !x_tree && since_tree < `HL_GAP_TREE_LIN && outstanding < `HL_LIMIT_LIN);
  c_tree_gap_end : cover property (@(posedge clk) disable iff (!rst_n)
      rx_x && !x_tree && since_tree == `HL_GAP_TREE_LIN);
  c_linear_to_tree_b2b : cover property (@(posedge clk) disable iff (!rst_n)
      rx_x && x_tree && x_sop && !last_tree && since_adm == 2'd2);
  c_tree_to_tree_b2b : cover property (@(posedge clk) disable iff (!rst_n)
      rx_x && x_tree && x_sop && armed && last_tree && since_adm == 2'd2);

  // VECTOR MODES
  // Cover points in generate loops are merged into one by the tool, so each is written out.
`define HL_COVER_MOD(S, M) \
  c_mod_s``S``_m``M : cover property (@(posedge clk) disable iff (!rst_n) \
      v_good && S <= v_nss && v_mod[3*S+:3] == M);
  `HL_COVER_MOD(0, 0) `HL_COVER_MOD(0, 1) `HL_COVER_MOD(0, 2) `HL_COVER_MOD(0, 3)
  `HL_COVER_MOD(0, 4) `HL_COVER_MOD(0, 5) `HL_COVER_MOD(0, 6)
  `HL_COVER_MOD(1, 0) `HL_COVER_MOD(1, 1) `HL_COVER_MOD(1, 2) `HL_COVER_MOD(1, 3)
  `HL_COVER_MOD(1, 4) `HL_COVER_MOD(1, 5) `HL_COVER_MOD(1, 6)
  `HL_COVER_MOD(2, 0) `HL_COVER_MOD(2, 1) `HL_COVER_MOD(2, 2) `HL_COVER_MOD(2, 3)
  `HL_COVER_MOD(2, 4) `HL_COVER_MOD(2, 5) `HL_COVER_MOD(2, 6)
  `HL_COVER_MOD(3, 0) `HL_COVER_MOD(3, 1) `HL_COVER_MOD(3, 2) `HL_COVER_MOD(3, 3)
  `HL_COVER_MOD(3, 4) `HL_COVER_MOD(3, 5) `HL_COVER_MOD(3, 6)
`undef HL_COVER_MOD
  c_nss1 : cover property (@(posedge clk) disable iff (!rst_n) v_good && v_nss == 2'd0);
  c_nss2 : cover property (@(posedge clk) disable iff (!rst_n) v_good && v_nss == 2'd1);
  c_nss3 : cover property (@(posedge clk) disable iff (!rst_n) v_good && v_nss == 2'd2);
  c_nss4 : cover property (@(posedge clk) disable iff (!rst_n) v_good && v_nss == 2'd3);
  c_nrx1 : cover property (@(posedge clk) disable iff (!rst_n) v_good && v_nrx == 2'd0);
  c_nrx2 : cover property (@(posedge clk) disable iff (!rst_n) v_good && v_nrx == 2'd1);
  c_nrx3 : cover property (@(posedge clk) disable iff (!rst_n) v_good && v_nrx == 2'd2);
  c_nrx4 : cover property (@(posedge clk) disable iff (!rst_n) v_good && v_nrx == 2'd3);
  c_det_mmse : cover property (@(posedge clk) disable iff (!rst_n) v_good && v_det == `HL_DET_MMSE);
  c_det_sic : cover property (@(posedge clk) disable iff (!rst_n) v_good && v_det == `HL_DET_SIC);
  c_det_kbest : cover property (@(posedge clk) disable iff (!rst_n) v_tree);

  // TREE MODES
  c_kbest_k4 : cover property (@(posedge clk) disable iff (!rst_n) v_tree && v_ksel == 2'd0);
  c_kbest_k8 : cover property (@(posedge clk) disable iff (!rst_n) v_tree && v_ksel == 2'd1);
  c_kbest_k12 : cover property (@(posedge clk) disable iff (!rst_n) v_tree && v_ksel == 2'd2);
  c_kbest_k16 : cover property (@(posedge clk) disable iff (!rst_n) v_tree && v_ksel == 2'd3);
  c_kbest_presel_off : cover property (@(posedge clk) disable iff (!rst_n) v_tree && !v_presel);
  c_kbest_presel_on : cover property (@(posedge clk) disable iff (!rst_n) v_tree && v_presel);
  c_kbest_nss1 : cover property (@(posedge clk) disable iff (!rst_n) v_tree && v_nss == 2'd0);
  c_kbest_nss2 : cover property (@(posedge clk) disable iff (!rst_n) v_tree && v_nss == 2'd1);
  c_kbest_nss3 : cover property (@(posedge clk) disable iff (!rst_n) v_tree && v_nss == 2'd2);
  c_kbest_nss4 : cover property (@(posedge clk) disable iff (!rst_n) v_tree && v_nss == 2'd3);
  c_kbest_k16_nss4_4096 : cover property (@(posedge clk) disable iff (!rst_n)
      v_tree && v_ksel == 2'd3 && v_nss == 2'd3 && v_mod == 12'o6666);
  c_kbest_err : cover property (@(posedge clk) disable iff (!rst_n)
      vec_valid && v_err && v_det == `HL_DET_KBEST);
  c_kbest_no_counter : cover property (@(posedge clk) disable iff (!rst_n)
      llr_x && o_tree && o_scale == 8'd0 && !m_llr_tuser[`HL_OUT_ERR_BIT] && o_clip_lane);

  // ERROR VECTORS BY CAUSE
  c_err_rule4 : cover property (@(posedge clk) disable iff (!rst_n) vec_valid && v_err && v_rule == R4);
  c_err_giveup_newer : cover property (@(posedge clk) disable iff (!rst_n) vec_valid && v_err && v_rule == R3_NEWER);
  c_err_giveup_swap_wait : cover property (@(posedge clk) disable iff (!rst_n)
      vec_valid && v_err && v_rule == R3_LIMIT);
  c_err_tone_range : cover property (@(posedge clk) disable iff (!rst_n)
      vec_valid && v_err && (v_rule == R1 || v_rule == R2) && v_range);
  c_err_unwritten : cover property (@(posedge clk) disable iff (!rst_n)
      vec_valid && v_err && (v_rule == R1 || v_rule == R2) && !v_range);

  // FRAMING FLAGS
  c_sop_not_after_tlast : cover property (@(posedge clk) disable iff (!rst_n) rx_x && x_sop && !rx_after_last);
  c_swap_not_first : cover property (@(posedge clk) disable iff (!rst_n) rx_x && x_swap && !x_first);

  // COUNTERS, READ NON-ZERO
  c_count_sat_in : cover property (@(posedge clk) disable iff (!rst_n) cnt_read && a == `HL_REG_CNT_SAT_IN);
  c_count_sat_rot : cover property (@(posedge clk) disable iff (!rst_n) cnt_read && a == `HL_REG_CNT_SAT_ROT);
  c_count_sat_llr : cover property (@(posedge clk) disable iff (!rst_n) cnt_read && a == `HL_REG_CNT_SAT_LLR);
  c_count_csi_clamp : cover property (@(posedge clk) disable iff (!rst_n) cnt_read && a == `HL_REG_CNT_CLAMP);
  c_count_rank : cover property (@(posedge clk) disable iff (!rst_n) cnt_read && a == `HL_REG_CNT_RANK);
  c_count_err_vec : cover property (@(posedge clk) disable iff (!rst_n) cnt_read && a == `HL_REG_CNT_ERR_VEC);

  // INTERRUPT
  c_irq_rise : cover property (@(posedge clk) disable iff (!rst_n) irq && !irq_q);

  // PSLVERR BY CAUSE
  c_slverr_unaligned : cover property (@(posedge clk) disable iff (!rst_n) apb_err && !a_aligned);
  c_slverr_unmapped : cover property (@(posedge clk) disable iff (!rst_n) apb_err && a_aligned && !a_mapped);
  c_slverr_read_only : cover property (@(posedge clk) disable iff (!rst_n) apb_err && s_apb_pwrite && a_ro);
  c_slverr_armed : cover property (@(posedge clk) disable iff (!rst_n)
      apb_err && s_apb_pwrite && a_pending && armed);
  c_slverr_field : cover property (@(posedge clk) disable iff (!rst_n)
      apb_err && s_apb_pwrite && a_pending && !armed);

endmodule

bind hl_mimo hl_cover #(.BANK_TONES(BANK_TONES)) u_cover (.*);
