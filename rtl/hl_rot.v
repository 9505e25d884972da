// Receive vector admission, input conditioning and rotation by Q^H.
`include "hl_defs.vh"

module hl_rot #(
    parameter BANK_TONES = 2048,
    parameter MAX_STREAMS = 4,
    parameter MAX_RX = 4
) (
    input wire clk,
    input wire rst_n,

    input  wire                       s_rx_tvalid,
    output wire                       s_rx_tready,
    input  wire [`HL_AXIS_DATA_W-1:0] s_rx_tdata,
    input  wire [ `HL_RX_TUSER_W-1:0] s_rx_tuser,
    input  wire                       s_rx_tlast,

    input  wire [       `HL_MW_W-1:0] mode_next_i,
    input  wire [       `HL_MW_W-1:0] mode_active_i,
    output wire                       sop_admit_o,
    input  wire [`HL_SWAP_WAIT_W-1:0] swap_wait_i,

    input  wire [2*`HL_BANK_ST_W-1:0] bank_state_i,
    input  wire [ 2*`HL_SET_ID_W-1:0] bank_set_i,
    input  wire [    2*`HL_GEO_W-1:0] bank_nss_m1_i,
    input  wire [    2*`HL_GEO_W-1:0] bank_nrx_m1_i,
    output wire                       swap_o,
    output wire                       swap_bank_o,
    output wire [      `HL_BANKS-1:0] free_o,
    output wire                       adm_tagged_o,
    output wire                       adm_bank_o,
    output wire                       q_rd_o,
    output wire                       q_bank_o,
    output wire [     `HL_TONE_W-1:0] q_tone_o,
    input  wire [     `HL_QGRP_W-1:0] q_data_i,
    input  wire                       q_written_i,
    output wire                       r_rd_o,
    output wire                       r_bank_o,
    output wire [     `HL_TONE_W-1:0] r_tone_o,
    input  wire [     `HL_RGRP_W-1:0] r_data_i,

    input  wire                  sent_i,
    output wire                  adm_any_o,
    output wire                  adm_tree_o,
    output wire                  vec_valid_o,
    output wire [ `HL_CTX_W-1:0] vec_ctx_o,
    output wire [  `HL_YR_W-1:0] vec_yr_o,
    output wire [`HL_RGRP_W-1:0] vec_rgrp_o,

    output wire ev_err_vec_o,
    output wire ev_discard_o,
    output wire ev_flag_o,
    output wire ev_giveup_o,
    output wire ev_sat_in_o
);

  localparam CTX_W = `HL_CTX_W;
  localparam GEO_W = `HL_GEO_W;  // nss or nrx minus 1
  localparam SW = `HL_SAMPLE_W;
  localparam YW = `HL_Y_W;
  localparam TW = `HL_YN_W;  // yr field, also the tree format
  localparam NW = `HL_NSHIFT_W;
  localparam QE_W = 2 * `HL_QH_W;  // complex qh entry
  localparam MS = MAX_STREAMS;
  localparam MR = MAX_RX;
  localparam SLOTS = (MS + 1) / 2;  // streams per cycle
  localparam UNITS = SLOTS * MR;
  localparam DEPTH = `HL_T_VEC;  // handshake to vec_valid_o
  localparam M_W = SW;  // scaled sample before the common shift
  localparam LANE_W = 3 * M_W + 2 + 4;  // m_re, m_im - m_re, m_re + m_im, two correction signs
  localparam K_W = 35;
  localparam S_W = 37;
  localparam C_W = 22;
  localparam A_W = C_W + 3;  // correction less the rounding half
  localparam SH_W = S_W + 16;
  localparam SHIFT_W = 32;
  localparam signed [SHIFT_W-1:0] YN_MAX = (1 << (YW - 1)) - 1;

  // Rounding position of p (Q.32): 16 for the linear class, 24 - nshift for
  // the tree class. Bits below the lowest position are dropped after the add.
  localparam [NW-1:0] N_MAX = `HL_NSHIFT_MAX;
  localparam ROUND_LOW = 24 - N_MAX;
  localparam DROP_LIN = 16 - ROUND_LOW;
  localparam FMT_W = NW + 1;  // {tree, drop}
  localparam V_W = SH_W - ROUND_LOW;
  localparam signed [V_W-1:0] YR_MAX = (1 << (YW - 1)) - 1;
  localparam signed [V_W-1:0] YT_MAX = (1 << (TW - 1)) - 1;
  localparam [SW-1:0] S_MIN = {1'b1, {(SW - 1) {1'b0}}};
  localparam [SW-1:0] S_POS_FULL = {1'b0, {(SW - 1) {1'b1}}};
  localparam [SW-1:0] S_NEG_FULL = {1'b1, {(SW - 2) {1'b0}}, 1'b1};

  // Record fields of streams at or above MAX_STREAMS are not carried.
  function [`HL_RGRP_W-1:0] rgrp_mask;
    input integer streams;
    integer i;
    integer j;
    integer p;
    begin
      rgrp_mask = {`HL_RGRP_W{1'b1}};
      p = 0;
      for (i = 0; i < 4; i = i + 1) begin
        if (i >= streams) begin
          rgrp_mask[`HL_RGRP_RDIAG_LSB+i*`HL_RDIAG_W+:`HL_RDIAG_W] = {`HL_RDIAG_W{1'b0}};
          rgrp_mask[`HL_RGRP_RINV_LSB+i*`HL_RINV_W+:`HL_RINV_W] = {`HL_RINV_W{1'b0}};
          rgrp_mask[`HL_RGRP_SINRM_LSB+i*`HL_SINR_W+:`HL_SINR_W] = {`HL_SINR_W{1'b0}};
          rgrp_mask[`HL_RGRP_UNBM_LSB+i*`HL_UNB_W+:`HL_UNB_W] = {`HL_UNB_W{1'b0}};
          rgrp_mask[`HL_RGRP_SINRS_LSB+i*`HL_SINR_W+:`HL_SINR_W] = {`HL_SINR_W{1'b0}};
          rgrp_mask[`HL_RGRP_UNBS_LSB+i*`HL_UNB_W+:`HL_UNB_W] = {`HL_UNB_W{1'b0}};
          rgrp_mask[`HL_RGRP_PERM_LSB+i*2+:2] = 2'd0;
          rgrp_mask[`HL_RGRP_RANK_LSB+i] = 1'b0;
        end
        for (j = i + 1; j < 4; j = j + 1) begin
          if (j >= streams) begin
            rgrp_mask[`HL_RGRP_RTIL_LSB+p*2*`HL_RTIL_W+:2*`HL_RTIL_W] = {2 * `HL_RTIL_W{1'b0}};
            rgrp_mask[`HL_RGRP_ROFF_LSB+p*2*`HL_ROFF_W+:2*`HL_ROFF_W] = {2 * `HL_ROFF_W{1'b0}};
          end
          p = p + 1;
        end
      end
    end
  endfunction

  localparam [`HL_RGRP_W-1:0] RGRP_MASK = rgrp_mask(MS);

  // ADMISSION
  wire [CTX_W-1:0] adm_ctx;

  hl_rot_admit #(
      .BANK_TONES(BANK_TONES)
  ) u_admit (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_rx_tvalid  (s_rx_tvalid),
      .s_rx_tready  (s_rx_tready),
      .s_rx_tuser   (s_rx_tuser),
      .s_rx_tlast   (s_rx_tlast),
      .mode_next_i  (mode_next_i),
      .mode_active_i(mode_active_i),
      .sop_admit_o  (sop_admit_o),
      .swap_wait_i  (swap_wait_i),
      .bank_state_i (bank_state_i),
      .bank_set_i   (bank_set_i),
      .bank_nss_m1_i(bank_nss_m1_i),
      .bank_nrx_m1_i(bank_nrx_m1_i),
      .swap_o       (swap_o),
      .swap_bank_o  (swap_bank_o),
      .free_o       (free_o),
      .adm_tagged_o (adm_tagged_o),
      .adm_bank_o   (adm_bank_o),
      .q_rd_o       (q_rd_o),
      .q_bank_o     (q_bank_o),
      .q_tone_o     (q_tone_o),
      .sent_i       (sent_i),
      .adm_any_o    (adm_any_o),
      .adm_tree_o   (adm_tree_o),
      .adm_ctx_o    (adm_ctx),
      .ev_discard_o (ev_discard_o),
      .ev_flag_o    (ev_flag_o),
      .ev_giveup_o  (ev_giveup_o)
  );

  // PIPE CONTROL
  // The bank groups arrive two cycles after their request, so the Q group of a
  // vector arrives at stage 2.
  reg [DEPTH:1] valid_reg;  // bit k: a vector is k cycles past its handshake
  reg [DEPTH:1] valid_next;
  reg read_wait_reg;  // the R group is read this cycle
  reg read_wait_next;
  reg read_done_reg;  // the R group arrives this cycle
  reg read_done_next;

  always @(*) begin
    valid_next = {valid_reg[DEPTH-1:1], adm_any_o};
    read_wait_next = r_rd_o;
    read_done_next = read_wait_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {DEPTH{1'b0}};
      read_wait_reg <= 1'b0;
      read_done_reg <= 1'b0;
    end else begin
      valid_reg <= valid_next;
      read_wait_reg <= read_wait_next;
      read_done_reg <= read_done_next;
    end
  end

  // CONTEXT PIPE
  reg [CTX_W-1:0] ctx_reg[1:DEPTH-1];
  reg [CTX_W-1:0] ctx_next[1:DEPTH-1];
  reg [2*SW*MR-1:0] y_wait_reg;  // sample while its Q group is read
  reg [2*SW*MR-1:0] y_wait_next;
  reg [2*SW*MR-1:0] y_reg;
  reg [2*SW*MR-1:0] y_next;
  reg sat_in_reg;
  reg sat_in_next;
  wire [`HL_EXP_W-1:0] q_exp = q_data_i[`HL_QGRP_EXP_LSB+:`HL_EXP_W];
  wire [NW-1:0] q_nshift = q_data_i[`HL_QGRP_NSHIFT_LSB+:NW];
  wire tree_2 = ctx_reg[2][`HL_CTX_MW_LSB+`HL_MW_DET_LSB+:`HL_DET_W] == `HL_DET_KBEST;
  wire [GEO_W-1:0] nrx_m1 = ctx_reg[2][`HL_CTX_NRX_LSB+:GEO_W];
  wire err_2 = ctx_reg[2][`HL_CTX_ERR_BIT] | (ctx_reg[2][`HL_CTX_TAGGED_BIT] & ~q_written_i);
  integer r;
  integer part;
  integer stage;

  // INPUT CLAMP AND NORMALIZATION
  // yn = sat(y << (exp + 1), 20) is kept as m << (exp + 1) - c, with m = y or,
  // where yn saturates, m = +-2^(18 - exp) and c = +-1. The shift is common to
  // every lane, so it is applied once to the lane sum.
  reg [MR*LANE_W-1:0] lane;
  reg [M_W-1:0] m_part[0:1];
  reg [1:0] c_part[0:1];
  reg sat_norm;
  reg sat_input;
  reg [SW-1:0] sample;
  reg [SHIFT_W-1:0] wide;
  reg over;
  reg under;
  wire [YW-2:0] sat_m = 19'h40000 >> q_exp;  // used only for exp of 4 and above
  wire unused_sat_m = ^sat_m[YW-2:M_W];

  always @(*) begin
    sat_norm = 1'b0;
    sat_input = 1'b0;
    lane = {MR * LANE_W{1'b0}};
    for (r = 0; r < MR; r = r + 1) begin
      for (part = 0; part < 2; part = part + 1) begin
        sample = y_reg[2*SW*r+SW*part+:SW];
        if (sample == S_MIN) begin
          sample = S_NEG_FULL;
        end
        if (r > nrx_m1) begin
          sample = {SW{1'b0}};
        end
        if ((sample == S_POS_FULL) | (sample == S_NEG_FULL)) begin
          sat_input = 1'b1;
        end
        wide = {{(SHIFT_W - SW - 1) {sample[SW-1]}}, sample, 1'b0} << q_exp;
        over = $signed(wide) > YN_MAX;
        under = $signed(wide) < -YN_MAX;
        sat_norm = sat_norm | over | under;
        if (over) begin
          m_part[part] = sat_m[M_W-1:0];
        end else if (under) begin
          m_part[part] = -sat_m[M_W-1:0];
        end else begin
          m_part[part] = sample;
        end
        c_part[part] = {under, over | under};
      end
      lane[LANE_W*r+:LANE_W] = {
        c_part[1],
        c_part[0],
        {m_part[0][M_W-1], m_part[0]} + {m_part[1][M_W-1], m_part[1]},
        {m_part[1][M_W-1], m_part[1]} - {m_part[0][M_W-1], m_part[0]},
        m_part[0]
      };
    end
  end

  always @(*) begin
    y_wait_next = s_rx_tdata[2*SW*MR-1:0];
    y_next = y_wait_reg;
    ctx_next[1] = adm_ctx;
    ctx_next[2] = ctx_reg[1];
    ctx_next[3] = ctx_reg[2];
    ctx_next[3][`HL_CTX_ERR_BIT] = err_2;
    ctx_next[3][`HL_CTX_SATR_BIT] = sat_norm & ~err_2;
    sat_in_next = sat_input & ~err_2;
    for (stage = 4; stage < DEPTH; stage = stage + 1) begin
      ctx_next[stage] = ctx_reg[stage-1];
    end
  end

  always @(posedge clk) begin
    y_wait_reg <= y_wait_next;
    y_reg <= y_next;
    sat_in_reg <= sat_in_next;
  end

  genvar g;
  generate
    for (g = 1; g < DEPTH; g = g + 1) begin : g_ctx
      always @(posedge clk) begin
        ctx_reg[g] <= ctx_next[g];
      end
    end
  endgenerate

  wire unused_tdata = ^s_rx_tdata;

  assign ev_err_vec_o = valid_reg[3] & ctx_reg[3][`HL_CTX_ERR_BIT];
  assign ev_sat_in_o  = valid_reg[3] & sat_in_reg;

  // MULTIPLIER OPERANDS
  // The first SLOTS streams go through the multipliers first and the others
  // one cycle later, so the lanes and the second rows are held.
  reg [MR*LANE_W-1:0] lane_reg;
  reg [MR*LANE_W-1:0] lane_next;
  reg [UNITS*QE_W-1:0] mul_q_reg;
  reg [UNITS*QE_W-1:0] mul_q_next;
  reg [UNITS*QE_W-1:0] hold_q_reg;
  reg [UNITS*QE_W-1:0] hold_q_next;
  reg [`HL_EXP_W-1:0] exp_m_reg;
  reg [`HL_EXP_W-1:0] exp_m_next;
  reg [FMT_W-1:0] fmt_m_reg;
  reg [FMT_W-1:0] fmt_m_next;
  integer j;

  always @(*) begin
    if (valid_reg[2]) begin
      lane_next   = lane;
      exp_m_next  = q_exp;
      fmt_m_next  = {tree_2, tree_2 ? N_MAX - q_nshift : DROP_LIN[NW-1:0]};
      hold_q_next = {UNITS * QE_W{1'b0}};
      for (j = 0; j < SLOTS; j = j + 1) begin
        for (r = 0; r < MR; r = r + 1) begin
          mul_q_next[QE_W*(j*MR+r)+:QE_W] = q_data_i[`HL_QGRP_QH_LSB+QE_W*(4*j+r)+:QE_W];
          if (SLOTS + j < MS) begin
            hold_q_next[QE_W*(j*MR+r)+:QE_W] = q_data_i[`HL_QGRP_QH_LSB+QE_W*(4*(SLOTS+j)+r)+:QE_W];
          end
        end
      end
    end else begin
      lane_next   = lane_reg;
      exp_m_next  = exp_m_reg;
      fmt_m_next  = fmt_m_reg;
      mul_q_next  = hold_q_reg;
      hold_q_next = hold_q_reg;
    end
  end

  always @(posedge clk) begin
    lane_reg   <= lane_next;
    exp_m_reg  <= exp_m_next;
    fmt_m_reg  <= fmt_m_next;
    mul_q_reg  <= mul_q_next;
    hold_q_reg <= hold_q_next;
  end

  // COMPLEX PRODUCTS
  wire [UNITS*3*K_W-1:0] prod;

  generate
    for (g = 0; g < UNITS; g = g + 1) begin : g_mul
      hl_rot_cmul #(
          .M_W(M_W),
          .K_W(K_W)
      ) u_cmul (
          .clk    (clk),
          .q_i    (mul_q_reg[QE_W*g+:QE_W]),
          .m_re_i (lane_reg[LANE_W*(g%MR)+:M_W]),
          .m_dif_i(lane_reg[LANE_W*(g%MR)+M_W+:M_W+1]),
          .m_sum_i(lane_reg[LANE_W*(g%MR)+2*M_W+1+:M_W+1]),
          .k_o    (prod[3*K_W*g+:3*K_W])
      );
    end
  endgenerate

  // SATURATION CORRECTION
  // corr = sum over the lanes of q * c, with c in {-1, 0, 1} per part.
  reg signed [C_W-1:0] corr_re;
  reg signed [C_W-1:0] corr_im;
  reg signed [C_W-1:0] q_re;
  reg signed [C_W-1:0] q_im;
  reg [1:0] c_re;
  reg [1:0] c_im;
  reg [SLOTS*2*C_W-1:0] corr_k_reg;
  reg [SLOTS*2*C_W-1:0] corr_k_next;
  reg [`HL_EXP_W-1:0] exp_k_reg;
  reg [`HL_EXP_W-1:0] exp_k_next;
  reg [FMT_W-1:0] fmt_k_reg;
  reg [FMT_W-1:0] fmt_k_next;

  always @(*) begin
    for (j = 0; j < SLOTS; j = j + 1) begin
      corr_re = {C_W{1'b0}};
      corr_im = {C_W{1'b0}};
      for (r = 0; r < MR; r = r + 1) begin
        q_re = {
          {(C_W - `HL_QH_W) {mul_q_reg[QE_W*(j*MR+r)+`HL_QH_W-1]}},
          mul_q_reg[QE_W*(j*MR+r)+:`HL_QH_W]
        };
        q_im = {
          {(C_W - `HL_QH_W) {mul_q_reg[QE_W*(j*MR+r)+QE_W-1]}},
          mul_q_reg[QE_W*(j*MR+r)+`HL_QH_W+:`HL_QH_W]
        };
        c_re = lane_reg[LANE_W*r+3*M_W+2+:2];
        c_im = lane_reg[LANE_W*r+3*M_W+4+:2];
        if (c_re[0]) begin
          corr_re = c_re[1] ? corr_re - q_re : corr_re + q_re;
          corr_im = c_re[1] ? corr_im - q_im : corr_im + q_im;
        end
        if (c_im[0]) begin
          corr_re = c_im[1] ? corr_re + q_im : corr_re - q_im;
          corr_im = c_im[1] ? corr_im - q_re : corr_im + q_re;
        end
      end
      corr_k_next[2*C_W*j+:2*C_W] = {corr_im, corr_re};
    end
    exp_k_next = exp_m_reg;
    fmt_k_next = fmt_m_reg;
  end

  always @(posedge clk) begin
    corr_k_reg <= corr_k_next;
    exp_k_reg  <= exp_k_next;
    fmt_k_reg  <= fmt_k_next;
  end

  // LANE SUMS
  reg signed [S_W-1:0] sum_re;
  reg signed [S_W-1:0] sum_im;
  reg signed [S_W-1:0] k1;
  reg signed [S_W-1:0] k2;
  reg signed [S_W-1:0] k3;
  reg [SLOTS*2*S_W-1:0] sum_reg;
  reg [SLOTS*2*S_W-1:0] sum_next;
  reg [SLOTS*2*A_W-1:0] adj_s_reg;
  reg [SLOTS*2*A_W-1:0] adj_s_next;
  reg [`HL_EXP_W-1:0] exp_s_reg;
  reg [`HL_EXP_W-1:0] exp_s_next;
  reg [FMT_W-1:0] fmt_s_reg;
  reg [FMT_W-1:0] fmt_s_next;
  reg [A_W-1:0] round;
  integer k;

  always @(*) begin
    for (j = 0; j < SLOTS; j = j + 1) begin
      sum_re = {S_W{1'b0}};
      sum_im = {S_W{1'b0}};
      for (r = 0; r < MR; r = r + 1) begin
        k1 = {{(S_W - K_W) {prod[3*K_W*(j*MR+r)+K_W-1]}}, prod[3*K_W*(j*MR+r)+:K_W]};
        k2 = {{(S_W - K_W) {prod[3*K_W*(j*MR+r)+2*K_W-1]}}, prod[3*K_W*(j*MR+r)+K_W+:K_W]};
        k3 = {{(S_W - K_W) {prod[3*K_W*(j*MR+r)+3*K_W-1]}}, prod[3*K_W*(j*MR+r)+2*K_W+:K_W]};
        sum_re = sum_re + k1 - k3;
        sum_im = sum_im + k1 + k2;
      end
      sum_next[2*S_W*j+:2*S_W] = {sum_im, sum_re};
    end
    round = {{(A_W - 1) {1'b0}}, 1'b1} << (ROUND_LOW - 1 + fmt_k_reg[NW-1:0]);
    for (k = 0; k < 2 * SLOTS; k = k + 1) begin
      adj_s_next[A_W*k+:A_W] = {{(A_W - C_W) {corr_k_reg[C_W*k+C_W-1]}}, corr_k_reg[C_W*k+:C_W]}
          - round;
    end
    exp_s_next = exp_k_reg;
    fmt_s_next = fmt_k_reg;
  end

  always @(posedge clk) begin
    sum_reg   <= sum_next;
    adj_s_reg <= adj_s_next;
    exp_s_reg <= exp_s_next;
    fmt_s_reg <= fmt_s_next;
  end

  // SHIFT AND ROUND
  // The rounding half of the vector's class is already in adj. The sum is cut
  // at the lowest rounding position here, and the next stage shifts it down
  // to the position of the class.
  reg signed [SH_W-1:0] shifted;
  reg [SLOTS*2*V_W-1:0] v_reg;
  reg [SLOTS*2*V_W-1:0] v_next;
  reg [FMT_W-1:0] fmt_v_reg;
  reg [FMT_W-1:0] fmt_v_next;

  always @(*) begin
    for (k = 0; k < 2 * SLOTS; k = k + 1) begin
      shifted = {{(SH_W - S_W) {sum_reg[S_W*k+S_W-1]}}, sum_reg[S_W*k+:S_W]} << exp_s_reg;
      shifted = (shifted <<< 1) - {{(SH_W - A_W) {adj_s_reg[A_W*k+A_W-1]}}, adj_s_reg[A_W*k+:A_W]};
      v_next[V_W*k+:V_W] = shifted[SH_W-1:ROUND_LOW];
    end
    fmt_v_next = fmt_s_reg;
  end

  wire unused_fraction = ^shifted[ROUND_LOW-1:0];

  always @(posedge clk) begin
    v_reg <= v_next;
    fmt_v_reg <= fmt_v_next;
  end

  // SATURATE
  // A linear value saturates at 20 bits and fills its field sign-extended.
  reg [SLOTS*2*TW-1:0] yr_reg;
  reg [SLOTS*2*TW-1:0] yr_next;
  reg [SLOTS-1:0] yr_sat_reg;  // per stream of the half
  reg [SLOTS-1:0] yr_sat_next;
  reg signed [V_W-1:0] value;
  wire signed [V_W-1:0] limit = fmt_v_reg[NW] ? YT_MAX : YR_MAX;

  always @(*) begin
    yr_sat_next = {SLOTS{1'b0}};
    yr_next = {SLOTS * 2 * TW{1'b0}};
    for (k = 0; k < 2 * SLOTS; k = k + 1) begin
      value = $signed(v_reg[V_W*k+:V_W]) >>> fmt_v_reg[NW-1:0];
      if (value > limit) begin
        yr_next[TW*k+:TW] = limit[TW-1:0];
        yr_sat_next[k>>1] = 1'b1;
      end else if (value < -limit) begin
        yr_next[TW*k+:TW] = -limit[TW-1:0];
        yr_sat_next[k>>1] = 1'b1;
      end else begin
        yr_next[TW*k+:TW] = value[TW-1:0];
      end
    end
  end

  always @(posedge clk) begin
    yr_reg <= yr_next;
    yr_sat_reg <= yr_sat_next;
  end

  // R GROUP READ
  assign r_rd_o = valid_reg[DEPTH-3] & ctx_reg[DEPTH-3][`HL_CTX_TAGGED_BIT] &
      ~ctx_reg[DEPTH-3][`HL_CTX_ERR_BIT];
  assign r_bank_o = ctx_reg[DEPTH-3][`HL_CTX_BANK_BIT];
  assign r_tone_o = ctx_reg[DEPTH-3][`HL_CTX_TONE_LSB+:`HL_TONE_W];

  // VECTOR OUTPUT
  localparam STREAMS = 1 << GEO_W;

  reg [SLOTS*2*TW-1:0] first_yr_reg;  // first streams, one cycle ahead
  reg [SLOTS*2*TW-1:0] first_yr_next;
  reg [SLOTS-1:0] first_sat_reg;
  reg [SLOTS-1:0] first_sat_next;
  reg [STREAMS-1:0] present;
  reg [STREAMS-1:0] stream_sat;
  reg [CTX_W-1:0] out_ctx_reg;
  reg [CTX_W-1:0] out_ctx_next;
  reg [`HL_YR_W-1:0] out_yr_reg;
  reg [`HL_YR_W-1:0] out_yr_next;
  reg [`HL_YR_W-1:0] yr_all;
  reg [`HL_RGRP_W-1:0] out_rgrp_reg;
  reg [`HL_RGRP_W-1:0] out_rgrp_next;
  wire err_last = ctx_reg[DEPTH-1][`HL_CTX_ERR_BIT];

  always @(*) begin
    first_yr_next = yr_reg;
    first_sat_next = yr_sat_reg;
    yr_all = {`HL_YR_W{1'b0}};
    stream_sat = {STREAMS{1'b0}};
    for (j = 0; j < SLOTS; j = j + 1) begin
      yr_all[2*TW*j+:2*TW] = first_yr_reg[2*TW*j+:2*TW];
      stream_sat[j] = first_sat_reg[j];
      if (SLOTS + j < MS) begin
        yr_all[2*TW*(SLOTS+j)+:2*TW] = yr_reg[2*TW*j+:2*TW];
        stream_sat[SLOTS+j] = yr_sat_reg[j];
      end
    end
    out_ctx_next = ctx_reg[DEPTH-1];
    present[0] = 1'b1;
    present[1] = ctx_reg[DEPTH-1][`HL_CTX_NSS_LSB+:GEO_W] >= 2'd1;
    present[2] = ctx_reg[DEPTH-1][`HL_CTX_NSS_LSB+:GEO_W] >= 2'd2;
    present[3] = ctx_reg[DEPTH-1][`HL_CTX_NSS_LSB+:GEO_W] == 2'd3;
    out_ctx_next[`HL_CTX_SATR_BIT] = ~err_last &
        (ctx_reg[DEPTH-1][`HL_CTX_SATR_BIT] | |(stream_sat & present));
    out_yr_next = err_last ? {`HL_YR_W{1'b0}} : yr_all;
    out_rgrp_next = read_done_reg ? (r_data_i & RGRP_MASK) : {`HL_RGRP_W{1'b0}};
  end

  always @(posedge clk) begin
    first_yr_reg <= first_yr_next;
    first_sat_reg <= first_sat_next;
    out_ctx_reg <= out_ctx_next;
    out_yr_reg <= out_yr_next;
    out_rgrp_reg <= out_rgrp_next;
  end

  assign vec_valid_o = valid_reg[DEPTH];
  assign vec_ctx_o = out_ctx_reg;
  assign vec_yr_o = out_yr_reg;
  assign vec_rgrp_o = out_rgrp_reg;

endmodule
