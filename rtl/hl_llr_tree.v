// List LLRs of the K-best detector: best entry and counter-hypothesis per label bit.
`include "hl_defs.vh"

module hl_llr_tree #(
    parameter K_MAX = 16
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        valid_i,
    input  wire [     4*`HL_MOD_W-1:0] mod_i,     // modulation of original stream s
    input  wire [                 1:0] nss_m1_i,
    input  wire [      `HL_CLIP_W-1:0] clip_i,
    input  wire [     `HL_SCALE_W-1:0] scale_i,
    input  wire [           K_MAX-1:0] live_i,
    input  wire [K_MAX*`HL_MET_W-1:0]  metric_i,
    input  wire [K_MAX*`HL_PATH_W-1:0] path_i,
    input  wire [     `HL_SIGMA_W-1:0] sigma_i,
    input  wire [     `HL_ISIG2_W-1:0] isig2_i,
    input  wire [      `HL_PERM_W-1:0] perm_i,
    input  wire [                 3:0] gzero_i,   // g of sorted stream i is zero
    output wire [  8*6*`HL_LLR_W-1:0]  llr_o,     // twelve cycles later, original order
    output wire                        sat_o
);

  localparam STREAMS = 4;
  localparam SLOTS = 6;
  localparam BITS = 2 * STREAMS * SLOTS;  // slot (2i + a) * 6 + k of sorted stream i
  localparam LV = `HL_LVL_W;
  localparam CW = `HL_CM_W;
  localparam LW = `HL_LLR_W;
  localparam IDX_W = (K_MAX > 8) ? 4 : ((K_MAX > 4) ? 3 : 2);
  localparam KEY_W = CW + 1;
  localparam GT_LO_W = `HL_GT_W / 2;
  localparam GT_HI_W = `HL_GT_W - GT_LO_W;
  localparam PP_W = CW + GT_HI_W;
  localparam SUM_W = CW + `HL_GT_W;
  localparam FRAC = 24;
  localparam POS_W = SUM_W - FRAC;
  localparam GP_W = `HL_ISIG2_W + `HL_SCALE_W;
  localparam [SUM_W-1:0] HALF = {{(SUM_W - FRAC) {1'b0}}, 1'b1, {(FRAC - 1) {1'b0}}};

  integer e;
  integer f;
  integer i;
  integer a;
  integer k;
  integer j;

  // SORTED STREAMS, LABELS AND GAIN
  reg [`HL_MOD_W-1:0] mod_sorted[0:STREAMS-1];
  reg [4*`HL_MOD_W-1:0] mod_sorted_flat;
  reg [STREAMS-1:0] used_sorted;
  reg [2:0] nb;
  reg [LV-1:0] top;
  reg [LV-1:0] m;
  reg [LV-1:0] gray;
  reg [GP_W-1:0] gain_full;
  reg [GP_W-5:0] gain_round;
  reg [3:0] unused_gain_bits;

  reg [BITS-1:0] lab_reg[0:6][0:K_MAX-1];
  reg [BITS-1:0] lab_next[0:6][0:K_MAX-1];
  reg [K_MAX-1:0] live_reg[0:6];
  reg [K_MAX-1:0] live_next[0:6];
  reg [STREAMS*(`HL_MOD_W+2)-1:0] kind_reg[0:10];  // modulation, presence and zero g
  reg [STREAMS*(`HL_MOD_W+2)-1:0] kind_next[0:10];
  reg [`HL_CLIP_W-1:0] clip_reg[0:10];
  reg [`HL_CLIP_W-1:0] clip_next[0:10];
  reg [`HL_GT_W-1:0] gt_reg[0:7];
  reg [`HL_GT_W-1:0] gt_next[0:7];
  reg [`HL_PERM_W-1:0] perm_reg[0:11];
  reg [`HL_PERM_W-1:0] perm_next[0:11];

  always @(*) begin
    for (i = 0; i < STREAMS; i = i + 1) begin
      mod_sorted[i] = mod_i[perm_i[2*i+:2]*`HL_MOD_W+:`HL_MOD_W];
      mod_sorted_flat[i*`HL_MOD_W+:`HL_MOD_W] = mod_sorted[i];
      used_sorted[i] = i[1:0] <= nss_m1_i;
    end

    for (i = 0; i < STREAMS; i = i + 1) begin
      nb = (mod_sorted[i] == `HL_MOD_BPSK) ? 3'd1 : mod_sorted[i];
      top = (6'd1 << nb) - 6'd1;
      for (a = 0; a < 2; a = a + 1) begin
        for (e = 0; e < K_MAX; e = e + 1) begin
          m = path_i[e*`HL_PATH_W+i*`HL_SYM_W+a*LV+:LV] & top;
          // label left-aligned, so slot k is bit LV-1-k and slots past nb are zero
          gray = (m ^ (m >> 1)) << (3'd6 - nb);
          for (k = 0; k < SLOTS; k = k + 1) begin
            lab_next[0][e][(2*i+a)*SLOTS+k] = gray[LV-1-k];
          end
        end
      end
    end

    // gt = usat(rnd(isig2 * scale, 4), 24)
    gain_full = isig2_i * scale_i + 32'd8;
    gain_round = gain_full[GP_W-1:4];
    unused_gain_bits = gain_full[3:0];
    if (gain_round[GP_W-5:`HL_GT_W] != {(GP_W - 4 - `HL_GT_W) {1'b0}}) begin
      gt_next[0] = {`HL_GT_W{1'b1}};
    end else begin
      gt_next[0] = gain_round[`HL_GT_W-1:0];
    end

    live_next[0] = live_i;
    kind_next[0] = {gzero_i, used_sorted, mod_sorted_flat};
    clip_next[0] = clip_i;
    perm_next[0] = perm_i;
    for (j = 1; j < 7; j = j + 1) begin
      for (e = 0; e < K_MAX; e = e + 1) begin
        lab_next[j][e] = lab_reg[j-1][e];
      end
      live_next[j] = live_reg[j-1];
    end
    for (j = 1; j < 11; j = j + 1) begin
      kind_next[j] = kind_reg[j-1];
      clip_next[j] = clip_reg[j-1];
    end
    for (j = 1; j < 8; j = j + 1) begin
      gt_next[j] = gt_reg[j-1];
    end
    for (j = 1; j < 12; j = j + 1) begin
      perm_next[j] = perm_reg[j-1];
    end
  end

  always @(posedge clk) begin
    for (j = 0; j < 7; j = j + 1) begin
      for (e = 0; e < K_MAX; e = e + 1) begin
        lab_reg[j][e] <= lab_next[j][e];
      end
      live_reg[j] <= live_next[j];
    end
    for (j = 0; j < 11; j = j + 1) begin
      kind_reg[j] <= kind_next[j];
      clip_reg[j] <= clip_next[j];
    end
    for (j = 0; j < 8; j = j + 1) begin
      gt_reg[j] <= gt_next[j];
    end
    for (j = 0; j < 12; j = j + 1) begin
      perm_reg[j] <= perm_next[j];
    end
  end

  // CORRECTED METRICS
  wire [K_MAX*CW-1:0] cm;

  hl_llr_bias #(
      .K_MAX(K_MAX)
  ) u_bias (
      .clk     (clk),
      .rst_n   (rst_n),
      .valid_i (valid_i),
      .metric_i(metric_i),
      .path_i  (path_i),
      .sigma_i (sigma_i),
      .mod_i   (mod_sorted_flat),
      .used_i  (used_sorted),
      .cm_o    (cm)
  );

  // PAIRWISE ORDER
  // ahead[e][f], e < f, is set when entry e comes first: dead entries last, then the
  // smaller corrected metric, then the lower index.
  reg [KEY_W-1:0] key_e;
  reg [KEY_W-1:0] key_f;
  reg [K_MAX*K_MAX-1:0] ahead_reg;
  reg [K_MAX*K_MAX-1:0] ahead_next;
  reg [CW-1:0] cm_reg[0:K_MAX-1];
  reg [CW-1:0] cm_next[0:K_MAX-1];

  always @(*) begin
    ahead_next = {(K_MAX * K_MAX) {1'b0}};
    for (e = 0; e < K_MAX; e = e + 1) begin
      key_e = {~live_reg[5][e], ~cm[e*CW+CW-1], cm[e*CW+:CW-1]};
      for (f = e + 1; f < K_MAX; f = f + 1) begin
        key_f = {~live_reg[5][f], ~cm[f*CW+CW-1], cm[f*CW+:CW-1]};
        ahead_next[e*K_MAX+f] = key_e <= key_f;
      end
      cm_next[e] = cm[e*CW+:CW];
    end
  end

  always @(posedge clk) begin
    ahead_reg <= ahead_next;
    for (e = 0; e < K_MAX; e = e + 1) begin
      cm_reg[e] <= cm_next[e];
    end
  end

  // BEST ENTRY
  reg [K_MAX-1:0] best;
  reg [BITS-1:0] b0;
  reg [CW-1:0] cm_best;

  always @(*) begin
    b0 = {BITS{1'b0}};
    cm_best = {CW{1'b0}};
    for (e = 0; e < K_MAX; e = e + 1) begin
      best[e] = 1'b1;
      for (f = 0; f < K_MAX; f = f + 1) begin
        if (f > e) begin
          best[e] = best[e] & ahead_reg[e*K_MAX+f];
        end else if (f < e) begin
          best[e] = best[e] & ~ahead_reg[f*K_MAX+e];
        end
      end
      b0 = b0 | (lab_reg[6][e] & {BITS{best[e]}});
      cm_best = cm_best | (cm_reg[e] & {CW{best[e]}});
    end
  end

  // COUNTER-HYPOTHESES
  // For every bit the first entry in order whose bit differs from the best entry.
  wire [IDX_W-1:0] idx_first[0:BITS-1];
  wire [BITS-1:0] none_first;

  genvar g;
  generate
    for (g = 0; g < BITS; g = g + 1) begin : g_bit
      reg [K_MAX-1:0] other;
      reg [K_MAX-1:0] first;
      reg [IDX_W-1:0] index;
      integer x;
      integer y;

      always @(*) begin
        for (x = 0; x < K_MAX; x = x + 1) begin
          other[x] = live_reg[6][x] & (lab_reg[6][x][g] ^ b0[g]);
        end
        index = {IDX_W{1'b0}};
        for (x = 0; x < K_MAX; x = x + 1) begin
          first[x] = other[x];
          for (y = 0; y < K_MAX; y = y + 1) begin
            if (y > x) begin
              first[x] = first[x] & (~other[y] | ahead_reg[x*K_MAX+y]);
            end else if (y < x) begin
              first[x] = first[x] & (~other[y] | ~ahead_reg[y*K_MAX+x]);
            end
          end
          index = index | (x[IDX_W-1:0] & {IDX_W{first[x]}});
        end
      end

      assign idx_first[g] = index;
      assign none_first[g] = ~|other;
    end
  endgenerate

  reg [IDX_W-1:0] idx_reg[0:3][0:BITS-1];
  reg [IDX_W-1:0] idx_next[0:3][0:BITS-1];
  reg [BITS-1:0] none_reg[0:3];
  reg [BITS-1:0] none_next[0:3];
  reg [BITS-1:0] b0_reg[0:3];
  reg [BITS-1:0] b0_next[0:3];
  reg [CW-1:0] delta_reg[0:K_MAX-1];
  reg [CW-1:0] delta_next[0:K_MAX-1];

  always @(*) begin
    for (k = 0; k < BITS; k = k + 1) begin
      idx_next[0][k] = idx_first[k];
    end
    none_next[0] = none_first;
    b0_next[0] = b0;
    for (e = 0; e < K_MAX; e = e + 1) begin
      delta_next[e] = cm_reg[e] - cm_best;
    end
    for (j = 1; j < 4; j = j + 1) begin
      for (k = 0; k < BITS; k = k + 1) begin
        idx_next[j][k] = idx_reg[j-1][k];
      end
      none_next[j] = none_reg[j-1];
      b0_next[j] = b0_reg[j-1];
    end
  end

  always @(posedge clk) begin
    for (j = 0; j < 4; j = j + 1) begin
      for (k = 0; k < BITS; k = k + 1) begin
        idx_reg[j][k] <= idx_next[j][k];
      end
      none_reg[j] <= none_next[j];
      b0_reg[j] <= b0_next[j];
    end
    for (e = 0; e < K_MAX; e = e + 1) begin
      delta_reg[e] <= delta_next[e];
    end
  end

  // GAIN PRODUCTS
  // Live entries have 0 <= delta < 2^27, so delta is taken as unsigned.
  reg [PP_W-1:0] pp_lo_reg[0:K_MAX-1];
  reg [PP_W-1:0] pp_lo_next[0:K_MAX-1];
  reg [PP_W-1:0] pp_hi_reg[0:K_MAX-1];
  reg [PP_W-1:0] pp_hi_next[0:K_MAX-1];

  always @(*) begin
    for (e = 0; e < K_MAX; e = e + 1) begin
      pp_lo_next[e] = delta_reg[e] * gt_reg[7][GT_LO_W-1:0];
      pp_hi_next[e] = delta_reg[e] * gt_reg[7][`HL_GT_W-1:GT_LO_W];
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < K_MAX; e = e + 1) begin
      pp_lo_reg[e] <= pp_lo_next[e];
      pp_hi_reg[e] <= pp_hi_next[e];
    end
  end

  // ROUNDING
  // rnd(-p, 24) is -(rnd(p, 24) - tie), tie being a fraction of exactly one half.
  reg [SUM_W-1:0] sum;
  reg [POS_W-1:0] pos_reg[0:K_MAX-1];
  reg [POS_W-1:0] pos_next[0:K_MAX-1];
  reg [K_MAX-1:0] tie_reg;
  reg [K_MAX-1:0] tie_next;

  always @(*) begin
    for (e = 0; e < K_MAX; e = e + 1) begin
      sum = ({{(SUM_W - PP_W) {1'b0}}, pp_hi_reg[e]} << GT_LO_W)
          + {{(SUM_W - PP_W) {1'b0}}, pp_lo_reg[e]} + HALF;
      pos_next[e] = sum[FRAC+:POS_W];
      tie_next[e] = sum[FRAC-1:0] == {FRAC{1'b0}};
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < K_MAX; e = e + 1) begin
      pos_reg[e] <= pos_next[e];
    end
    tie_reg <= tie_next;
  end

  // CLIP
  reg [POS_W-1:0] clip_wide;
  reg [POS_W-1:0] neg_mag;
  reg [`HL_CLIP_W-1:0] mag_pos_reg[0:K_MAX-1];
  reg [`HL_CLIP_W-1:0] mag_pos_next[0:K_MAX-1];
  reg [`HL_CLIP_W-1:0] mag_neg_reg[0:K_MAX-1];
  reg [`HL_CLIP_W-1:0] mag_neg_next[0:K_MAX-1];
  reg [K_MAX-1:0] over_pos_reg;
  reg [K_MAX-1:0] over_pos_next;
  reg [K_MAX-1:0] over_neg_reg;
  reg [K_MAX-1:0] over_neg_next;

  always @(*) begin
    clip_wide = {{(POS_W - `HL_CLIP_W) {1'b0}}, clip_reg[9]};
    for (e = 0; e < K_MAX; e = e + 1) begin
      neg_mag = pos_reg[e] - {{(POS_W - 1) {1'b0}}, tie_reg[e]};
      over_pos_next[e] = pos_reg[e] > clip_wide;
      over_neg_next[e] = neg_mag > clip_wide;
      mag_pos_next[e] = over_pos_next[e] ? clip_reg[9] : pos_reg[e][`HL_CLIP_W-1:0];
      mag_neg_next[e] = over_neg_next[e] ? clip_reg[9] : neg_mag[`HL_CLIP_W-1:0];
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < K_MAX; e = e + 1) begin
      mag_pos_reg[e] <= mag_pos_next[e];
      mag_neg_reg[e] <= mag_neg_next[e];
    end
    over_pos_reg <= over_pos_next;
    over_neg_reg <= over_neg_next;
  end

  // BIT LLRS
  // A bit without a counter-hypothesis takes +C or -C and is not counted. Every
  // bit of a stream with zero g is 0 and not counted.
  reg [`HL_CLIP_W-1:0] mag;
  reg over;
  reg [BITS-1:0] over_bits;
  reg [`HL_MOD_W-1:0] code;
  reg used;
  reg [2:0] nb_out;
  reg on_i;
  reg [LW-1:0] llr_reg[0:BITS-1];
  reg [LW-1:0] llr_next[0:BITS-1];
  reg sat_reg;
  reg sat_next;

  always @(*) begin
    for (k = 0; k < BITS; k = k + 1) begin
      if (none_reg[3][k]) begin
        mag  = clip_reg[10];
        over = 1'b0;
      end else if (b0_reg[3][k]) begin
        mag  = mag_neg_reg[idx_reg[3][k]];
        over = over_neg_reg[idx_reg[3][k]];
      end else begin
        mag  = mag_pos_reg[idx_reg[3][k]];
        over = over_pos_reg[idx_reg[3][k]];
      end
      if (kind_reg[10][STREAMS*(`HL_MOD_W+1)+k/(2*SLOTS)]) begin
        llr_next[k] = {LW{1'b0}};
        over = 1'b0;
      end else if (b0_reg[3][k]) begin
        llr_next[k] = {LW{1'b0}} - {1'b0, mag};
      end else begin
        llr_next[k] = {1'b0, mag};
      end
      over_bits[k] = over;
    end

    // only bits that reach a lane count
    for (i = 0; i < STREAMS; i = i + 1) begin
      code = kind_reg[10][i*`HL_MOD_W+:`HL_MOD_W];
      used = kind_reg[10][STREAMS*`HL_MOD_W+i];
      nb_out = (code == `HL_MOD_BPSK) ? 3'd1 : code;
      for (k = 0; k < SLOTS; k = k + 1) begin
        on_i = used && (k < nb_out);
        over_bits[(2*i)*SLOTS+k] = over_bits[(2*i)*SLOTS+k] & on_i;
        over_bits[(2*i+1)*SLOTS+k] = over_bits[(2*i+1)*SLOTS+k] & on_i & (code != `HL_MOD_BPSK);
      end
    end
    sat_next = |over_bits;
  end

  always @(posedge clk) begin
    for (k = 0; k < BITS; k = k + 1) begin
      llr_reg[k] <= llr_next[k];
    end
    sat_reg <= sat_next;
  end

  // ORIGINAL ORDER
  reg [8*SLOTS*LW-1:0] llr_orig;

  always @(*) begin
    llr_orig = {(8 * SLOTS * LW) {1'b0}};
    for (i = 0; i < STREAMS; i = i + 1) begin
      for (a = 0; a < 2; a = a + 1) begin
        for (k = 0; k < SLOTS; k = k + 1) begin
          for (j = 0; j < STREAMS; j = j + 1) begin
            if (perm_reg[11][2*i+:2] == j[1:0]) begin
              llr_orig[((2*j+a)*SLOTS+k)*LW+:LW] = llr_reg[(2*i+a)*SLOTS+k];
            end
          end
        end
      end
    end
  end

  assign llr_o = llr_orig;
  assign sat_o = sat_reg;

endmodule
