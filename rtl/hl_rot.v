// Receive vector admission, input conditioning and rotation by Q^H.
`include "hl_defs.vh"

module hl_rot #(
    parameter BANK_TONES = 2048
) (
    input wire clk,
    input wire rst_n,

    input  wire                       s_rx_tvalid,
    output wire                       s_rx_tready,
    input  wire [`HL_AXIS_DATA_W-1:0] s_rx_tdata,
    input  wire [ `HL_RX_TUSER_W-1:0] s_rx_tuser,
    input  wire                       s_rx_tlast,

    input  wire [`HL_MW_W-1:0] mode_next_i,
    input  wire [`HL_MW_W-1:0] mode_active_i,
    output wire                sop_admit_o,
    input  wire [        15:0] swap_wait_i,

    input  wire [2*`HL_BANK_ST_W-1:0] bank_state_i,
    input  wire [ 2*`HL_SET_ID_W-1:0] bank_set_i,
    input  wire [                3:0] bank_nss_m1_i,
    input  wire [                3:0] bank_nrx_m1_i,
    output wire                       swap_o,
    output wire                       swap_bank_o,
    output wire [                1:0] free_o,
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
  localparam GEO_W = 2;  // nss or nrx minus 1
  localparam SW = `HL_SAMPLE_W;
  localparam YW = `HL_Y_W;
  localparam QE_W = 2 * `HL_QH_W;  // complex qh entry
  localparam YE_W = 2 * YW;  // complex normalized sample
  localparam LANES = `HL_LANES;
  localparam HALF_Q_W = 2 * LANES * QE_W;  // qh rows of two streams
  localparam HALF_Y_W = 2 * YE_W;  // yr of two streams
  localparam PAIRS = 8;
  localparam SUMS = 4;
  localparam DEPTH = 8;  // handshake to vec_valid_o
  localparam PROD_W = 39;
  localparam PAIR_W = PROD_W + 1;
  localparam SUM_W = PROD_W + 2;
  localparam SHIFT_W = 32;
  localparam ROUND_SHIFT = 16;
  localparam V_W = SUM_W - ROUND_SHIFT;
  localparam signed [SHIFT_W-1:0] YN_MAX = (1 << (YW - 1)) - 1;
  localparam signed [V_W-1:0] YR_MAX = (1 << (YW - 1)) - 1;
  localparam signed [SUM_W-1:0] ROUND = 1 << (ROUND_SHIFT - 1);
  localparam [SW-1:0] S_MIN = {1'b1, {(SW - 1) {1'b0}}};
  localparam [SW-1:0] S_POS_FULL = {1'b0, {(SW - 1) {1'b1}}};
  localparam [SW-1:0] S_NEG_FULL = {1'b1, {(SW - 2) {1'b0}}, 1'b1};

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
  reg [DEPTH:1] valid_reg;  // bit k: a vector is k cycles past its handshake
  reg [DEPTH:1] valid_next;
  reg read_done_reg;  // the R group arrives this cycle
  reg read_done_next;

  always @(*) begin
    valid_next = {valid_reg[DEPTH-1:1], adm_any_o};
    read_done_next = r_rd_o;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {DEPTH{1'b0}};
      read_done_reg <= 1'b0;
    end else begin
      valid_reg <= valid_next;
      read_done_reg <= read_done_next;
    end
  end

  // CONTEXT PIPE
  reg [CTX_W-1:0] ctx_reg[1:DEPTH-1];
  reg [CTX_W-1:0] ctx_next[1:DEPTH-1];
  reg [`HL_AXIS_DATA_W-1:0] y_reg;
  reg [`HL_AXIS_DATA_W-1:0] y_next;
  reg sat_in_reg;
  reg sat_in_next;
  wire [`HL_EXP_W-1:0] q_exp = q_data_i[`HL_QGRP_EXP_LSB+:`HL_EXP_W];
  wire [GEO_W-1:0] nrx_m1 = ctx_reg[1][`HL_CTX_NRX_LSB+:GEO_W];
  wire err_1 = ctx_reg[1][`HL_CTX_ERR_BIT] | (ctx_reg[1][`HL_CTX_TAGGED_BIT] & ~q_written_i);
  reg [LANES*YE_W-1:0] yn;
  reg sat_norm;
  reg sat_input;
  reg [SW-1:0] sample;
  reg [SHIFT_W-1:0] wide;
  integer r;
  integer part;
  integer stage;

  // INPUT CLAMP AND NORMALIZATION
  always @(*) begin
    sat_norm = 1'b0;
    sat_input = 1'b0;
    yn = {LANES * YE_W{1'b0}};
    for (r = 0; r < LANES; r = r + 1) begin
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
        if ($signed(wide) > YN_MAX) begin
          yn[YE_W*r+YW*part+:YW] = YN_MAX[YW-1:0];
          sat_norm = 1'b1;
        end else if ($signed(wide) < -YN_MAX) begin
          yn[YE_W*r+YW*part+:YW] = -YN_MAX[YW-1:0];
          sat_norm = 1'b1;
        end else begin
          yn[YE_W*r+YW*part+:YW] = wide[YW-1:0];
        end
      end
    end
  end

  always @(*) begin
    y_next = s_rx_tdata;
    ctx_next[1] = adm_ctx;
    ctx_next[2] = ctx_reg[1];
    ctx_next[2][`HL_CTX_ERR_BIT] = err_1;
    ctx_next[2][`HL_CTX_SATR_BIT] = sat_norm & ~err_1;
    sat_in_next = sat_input & ~err_1;
    for (stage = 3; stage < DEPTH; stage = stage + 1) begin
      ctx_next[stage] = ctx_reg[stage-1];
    end
  end

  always @(posedge clk) begin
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

  assign ev_err_vec_o = valid_reg[2] & ctx_reg[2][`HL_CTX_ERR_BIT];
  assign ev_sat_in_o  = valid_reg[2] & sat_in_reg;

  // MULTIPLIER OPERANDS
  // Rows of streams 0 and 1 go through the multipliers first and rows of
  // streams 2 and 3 one cycle later, so yn and the second half are held.
  reg [LANES*YE_W-1:0] yn_reg;
  reg [LANES*YE_W-1:0] yn_next;
  reg [  HALF_Q_W-1:0] mul_q_reg;
  reg [  HALF_Q_W-1:0] mul_q_next;
  reg [  HALF_Q_W-1:0] hold_q_reg;
  reg [  HALF_Q_W-1:0] hold_q_next;

  always @(*) begin
    if (valid_reg[1]) begin
      yn_next = yn;
      mul_q_next = q_data_i[`HL_QGRP_QH_LSB+:HALF_Q_W];
      hold_q_next = q_data_i[`HL_QGRP_QH_LSB+HALF_Q_W+:HALF_Q_W];
    end else begin
      yn_next = yn_reg;
      mul_q_next = hold_q_reg;
      hold_q_next = hold_q_reg;
    end
  end

  always @(posedge clk) begin
    yn_reg <= yn_next;
    mul_q_reg <= mul_q_next;
    hold_q_reg <= hold_q_next;
  end

  // COMPLEX PRODUCTS
  wire [2*LANES*2*PROD_W-1:0] prod;

  generate
    for (g = 0; g < 2 * LANES; g = g + 1) begin : g_mul
      hl_rot_cmul #(
          .OUT_W(PROD_W)
      ) u_cmul (
          .clk(clk),
          .q_i(mul_q_reg[QE_W*g+:QE_W]),
          .y_i(yn_reg[YE_W*(g%LANES)+:YE_W]),
          .p_o(prod[2*PROD_W*g+:2*PROD_W])
      );
    end
  endgenerate

  // LANE SUMS
  // Pair index s*4 + h*2 + c: stream s of the half, lane pair h, real or imaginary part c.
  reg [PAIR_W-1:0] pair_reg[0:PAIRS-1];
  reg [PAIR_W-1:0] pair_next[0:PAIRS-1];
  reg [SUM_W-1:0] sum_reg[0:SUMS-1];
  reg [SUM_W-1:0] sum_next[0:SUMS-1];
  integer s;
  integer h;
  integer c;

  always @(*) begin
    for (s = 0; s < 2; s = s + 1) begin
      for (h = 0; h < 2; h = h + 1) begin
        for (c = 0; c < 2; c = c + 1) begin
          pair_next[s*4+h*2+c] =
              {{(PAIR_W - PROD_W) {prod[2*PROD_W*(4*s+2*h)+PROD_W*c+PROD_W-1]}},
               prod[2*PROD_W*(4*s+2*h)+PROD_W*c+:PROD_W]} +
              {{(PAIR_W - PROD_W) {prod[2*PROD_W*(4*s+2*h+1)+PROD_W*c+PROD_W-1]}},
               prod[2*PROD_W*(4*s+2*h+1)+PROD_W*c+:PROD_W]};
        end
      end
    end
    for (s = 0; s < 2; s = s + 1) begin
      for (c = 0; c < 2; c = c + 1) begin
        sum_next[s*2+c] =
            {{(SUM_W - PAIR_W) {pair_reg[s*4+c][PAIR_W-1]}}, pair_reg[s*4+c]} +
            {{(SUM_W - PAIR_W) {pair_reg[s*4+2+c][PAIR_W-1]}}, pair_reg[s*4+2+c]} +
            ROUND;
      end
    end
  end

  generate
    for (g = 0; g < PAIRS; g = g + 1) begin : g_pair
      always @(posedge clk) begin
        pair_reg[g] <= pair_next[g];
      end
    end
    for (g = 0; g < SUMS; g = g + 1) begin : g_sum
      always @(posedge clk) begin
        sum_reg[g] <= sum_next[g];
      end
    end
  endgenerate

  // ROUND AND SATURATE
  reg [HALF_Y_W-1:0] half_yr;
  reg [1:0] half_sat;  // per stream of the half
  reg signed [V_W-1:0] value;
  integer k;

  always @(*) begin
    half_sat = 2'b00;
    half_yr  = {HALF_Y_W{1'b0}};
    for (k = 0; k < SUMS; k = k + 1) begin
      value = sum_reg[k][SUM_W-1:ROUND_SHIFT];
      if (value > YR_MAX) begin
        half_yr[YW*k+:YW] = YR_MAX[YW-1:0];
        half_sat[k>>1] = 1'b1;
      end else if (value < -YR_MAX) begin
        half_yr[YW*k+:YW] = -YR_MAX[YW-1:0];
        half_sat[k>>1] = 1'b1;
      end else begin
        half_yr[YW*k+:YW] = value[YW-1:0];
      end
    end
  end

  // R GROUP READ
  assign r_rd_o = valid_reg[DEPTH-2] & ctx_reg[DEPTH-2][`HL_CTX_TAGGED_BIT] &
      ~ctx_reg[DEPTH-2][`HL_CTX_ERR_BIT];
  assign r_bank_o = ctx_reg[DEPTH-2][`HL_CTX_BANK_BIT];
  assign r_tone_o = ctx_reg[DEPTH-2][`HL_CTX_TONE_LSB+:`HL_TONE_W];

  // VECTOR OUTPUT
  reg [HALF_Y_W-1:0] first_yr_reg;  // streams 0 and 1, one cycle ahead
  reg [HALF_Y_W-1:0] first_yr_next;
  reg [1:0] first_sat_reg;
  reg [1:0] first_sat_next;
  reg [3:0] present;
  reg [CTX_W-1:0] out_ctx_reg;
  reg [CTX_W-1:0] out_ctx_next;
  reg [`HL_YR_W-1:0] out_yr_reg;
  reg [`HL_YR_W-1:0] out_yr_next;
  reg [`HL_RGRP_W-1:0] out_rgrp_reg;
  reg [`HL_RGRP_W-1:0] out_rgrp_next;
  wire err_last = ctx_reg[DEPTH-1][`HL_CTX_ERR_BIT];

  always @(*) begin
    first_yr_next = half_yr;
    first_sat_next = half_sat;
    out_ctx_next = ctx_reg[DEPTH-1];
    present[0] = 1'b1;
    present[1] = ctx_reg[DEPTH-1][`HL_CTX_NSS_LSB+:GEO_W] >= 2'd1;
    present[2] = ctx_reg[DEPTH-1][`HL_CTX_NSS_LSB+:GEO_W] >= 2'd2;
    present[3] = ctx_reg[DEPTH-1][`HL_CTX_NSS_LSB+:GEO_W] == 2'd3;
    out_ctx_next[`HL_CTX_SATR_BIT] = ~err_last &
        (ctx_reg[DEPTH-1][`HL_CTX_SATR_BIT] | |(first_sat_reg & present[1:0]) |
         |(half_sat & present[3:2]));
    out_yr_next = err_last ? {`HL_YR_W{1'b0}} : {half_yr, first_yr_reg};
    out_rgrp_next = read_done_reg ? r_data_i : {`HL_RGRP_W{1'b0}};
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
