// List LLRs of the K-best detector: best entry and counter-hypothesis per label bit.
`include "hl_defs.vh"

module hl_llr_tree #(
    parameter K_MAX = 16,
    parameter MAX_STREAMS = 4
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        valid_i,
    input  wire [     4*`HL_MOD_W-1:0] mod_i,     // modulation of original stream s
    input  wire [                 1:0] nss_m1_i,
    input  wire [      `HL_CLIP_W-1:0] clip_i,
    input  wire [     `HL_SCALE_W-1:0] scale_i,
    input  wire [           K_MAX-1:0] live_i,
    input  wire [ K_MAX*`HL_MET_W-1:0] metric_i,
    input  wire [K_MAX*`HL_PATH_W-1:0] path_i,
    input  wire [     `HL_SIGMA_W-1:0] sigma_i,
    input  wire [      `HL_NINV_W-1:0] ninv_i,
    input  wire [      `HL_PERM_W-1:0] perm_i,
    input  wire [                 3:0] gzero_i,   // g of sorted stream i is zero
    output wire [   8*6*`HL_LLR_W-1:0] llr_o,     // twelve cycles later, original order
    output wire                        sat_o
);

  localparam STREAMS = 4;
  localparam MS = MAX_STREAMS;
  localparam SLOTS = 6;
  localparam BITS = 2 * MS * SLOTS;  // slot (2i + a) * 6 + k of sorted stream i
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
  localparam GP_W = `HL_GT_W + 4;  // ninv * scale + 8 stays below 2^24
  localparam LAB_W = K_MAX * BITS;
  localparam KIND_W = MS * (`HL_MOD_W + 2);
  localparam PERM_W = 2 * MS;
  localparam [SUM_W-1:0] HALF = {{(SUM_W - FRAC) {1'b0}}, 1'b1, {(FRAC - 1) {1'b0}}};
  localparam [GP_W-1:0] GAIN_HALF = 8;

  integer e;
  integer f;
  integer i;
  integer a;
  integer k;
  integer j;

  // SORTED STREAMS, LABELS AND GAIN
  reg [`HL_MOD_W-1:0] mod_one;
  reg [MS*`HL_MOD_W-1:0] mod_sorted_flat;
  reg [MS-1:0] used_sorted;
  reg [2:0] nb;
  reg [LV-1:0] top;
  reg [LV-1:0] m;
  reg [LV-1:0] gray;
  reg [GP_W-1:0] gain_full;
  reg [3:0] unused_gain_bits;

  // Delay lines are flat vectors, stage j at j times the stage width.
  reg [LAB_W-1:0] lab_first;
  reg [`HL_GT_W-1:0] gt_first;
  reg [7*LAB_W-1:0] lab_reg;
  reg [7*LAB_W-1:0] lab_next;
  reg [7*K_MAX-1:0] live_reg;
  reg [7*K_MAX-1:0] live_next;
  reg [11*KIND_W-1:0] kind_reg;  // modulation, presence and zero g
  reg [11*KIND_W-1:0] kind_next;
  reg [11*`HL_CLIP_W-1:0] clip_reg;
  reg [11*`HL_CLIP_W-1:0] clip_next;
  reg [8*`HL_GT_W-1:0] gt_reg;
  reg [8*`HL_GT_W-1:0] gt_next;
  reg [12*PERM_W-1:0] perm_reg;
  reg [12*PERM_W-1:0] perm_next;

  wire [LAB_W-1:0] lab_last = lab_reg[6*LAB_W+:LAB_W];
  wire [K_MAX-1:0] live_sort = live_reg[5*K_MAX+:K_MAX];
  wire [K_MAX-1:0] live_last = live_reg[6*K_MAX+:K_MAX];
  wire [KIND_W-1:0] kind_last = kind_reg[10*KIND_W+:KIND_W];
  wire [`HL_CLIP_W-1:0] clip_at_clip = clip_reg[9*`HL_CLIP_W+:`HL_CLIP_W];
  wire [`HL_CLIP_W-1:0] clip_last = clip_reg[10*`HL_CLIP_W+:`HL_CLIP_W];
  wire [`HL_GT_W-1:0] gt_last = gt_reg[7*`HL_GT_W+:`HL_GT_W];
  wire [PERM_W-1:0] perm_last = perm_reg[11*PERM_W+:PERM_W];

  always @(*) begin
    for (i = 0; i < MS; i = i + 1) begin
      mod_sorted_flat[i*`HL_MOD_W+:`HL_MOD_W] = mod_i[perm_i[2*i+:2]*`HL_MOD_W+:`HL_MOD_W];
      used_sorted[i] = i[1:0] <= nss_m1_i;
    end

    for (i = 0; i < MS; i = i + 1) begin
      mod_one = mod_sorted_flat[i*`HL_MOD_W+:`HL_MOD_W];
      nb = (mod_one == `HL_MOD_BPSK) ? 3'd1 : mod_one;
      top = (6'd1 << nb) - 6'd1;
      for (a = 0; a < 2; a = a + 1) begin
        for (e = 0; e < K_MAX; e = e + 1) begin
          m = path_i[e*`HL_PATH_W+i*`HL_SYM_W+a*LV+:LV] & top;
          // label left-aligned, so slot k is bit LV-1-k and slots past nb are zero
          gray = (m ^ (m >> 1)) << (3'd6 - nb);
          for (k = 0; k < SLOTS; k = k + 1) begin
            lab_first[e*BITS+(2*i+a)*SLOTS+k] = gray[LV-1-k];
          end
        end
      end
    end

    // gt = rnd(ninv * scale, 4)
    gain_full = ninv_i * scale_i + GAIN_HALF;
    gt_first = gain_full[GP_W-1:4];
    unused_gain_bits = gain_full[3:0];

    lab_next = {lab_reg[0+:6*LAB_W], lab_first};
    live_next = {live_reg[0+:6*K_MAX], live_i};
    kind_next = {kind_reg[0+:10*KIND_W], gzero_i[0+:MS], used_sorted, mod_sorted_flat};
    clip_next = {clip_reg[0+:10*`HL_CLIP_W], clip_i};
    gt_next = {gt_reg[0+:7*`HL_GT_W], gt_first};
    perm_next = {perm_reg[0+:11*PERM_W], perm_i[0+:PERM_W]};
  end

  always @(posedge clk) begin
    lab_reg  <= lab_next;
    live_reg <= live_next;
    kind_reg <= kind_next;
    clip_reg <= clip_next;
    gt_reg   <= gt_next;
    perm_reg <= perm_next;
  end

  // CORRECTED METRICS
  wire [K_MAX*CW-1:0] cm;

  hl_llr_bias #(
      .K_MAX      (K_MAX),
      .MAX_STREAMS(MAX_STREAMS)
  ) u_bias (
      .clk     (clk),
      .rst_n   (rst_n),
      .valid_i (valid_i),
      .metric_i(metric_i),
      .path_i  (path_i),
      .sigma_i (sigma_i),
      .mod_i   (mod_sorted_flat[0+:MS*`HL_MOD_W]),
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
  reg [K_MAX*CW-1:0] cm_reg;
  reg [K_MAX*CW-1:0] cm_next;

  always @(*) begin
    ahead_next = {(K_MAX * K_MAX) {1'b0}};
    for (e = 0; e < K_MAX; e = e + 1) begin
      key_e = {~live_sort[e], ~cm[e*CW+CW-1], cm[e*CW+:CW-1]};
      for (f = e + 1; f < K_MAX; f = f + 1) begin
        key_f = {~live_sort[f], ~cm[f*CW+CW-1], cm[f*CW+:CW-1]};
        ahead_next[e*K_MAX+f] = key_e <= key_f;
      end
    end
    cm_next = cm;
  end

  always @(posedge clk) begin
    ahead_reg <= ahead_next;
    cm_reg <= cm_next;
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
      b0 = b0 | (lab_last[e*BITS+:BITS] & {BITS{best[e]}});
      cm_best = cm_best | (cm_reg[e*CW+:CW] & {CW{best[e]}});
    end
  end

  // COUNTER-HYPOTHESES
  // For every bit the first entry in order whose bit differs from the best entry.
  wire [BITS*IDX_W-1:0] idx_first;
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
          other[x] = live_last[x] & (lab_last[x*BITS+g] ^ b0[g]);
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

      assign idx_first[g*IDX_W+:IDX_W] = index;
      assign none_first[g] = ~|other;
    end
  endgenerate

  localparam IDX_LINE_W = BITS * IDX_W;

  reg [4*IDX_LINE_W-1:0] idx_reg;
  reg [4*IDX_LINE_W-1:0] idx_next;
  reg [4*BITS-1:0] none_reg;
  reg [4*BITS-1:0] none_next;
  reg [4*BITS-1:0] b0_reg;
  reg [4*BITS-1:0] b0_next;
  reg [K_MAX*CW-1:0] delta_reg;
  reg [K_MAX*CW-1:0] delta_next;

  wire [IDX_LINE_W-1:0] idx_last = idx_reg[3*IDX_LINE_W+:IDX_LINE_W];
  wire [BITS-1:0] none_last = none_reg[3*BITS+:BITS];
  wire [BITS-1:0] b0_last = b0_reg[3*BITS+:BITS];

  always @(*) begin
    idx_next  = {idx_reg[0+:3*IDX_LINE_W], idx_first};
    none_next = {none_reg[0+:3*BITS], none_first};
    b0_next   = {b0_reg[0+:3*BITS], b0};
    for (e = 0; e < K_MAX; e = e + 1) begin
      delta_next[e*CW+:CW] = cm_reg[e*CW+:CW] - cm_best;
    end
  end

  always @(posedge clk) begin
    idx_reg <= idx_next;
    none_reg <= none_next;
    b0_reg <= b0_next;
    delta_reg <= delta_next;
  end

  // GAIN PRODUCTS
  // Lists come every other cycle at most, so the multipliers take entries
  // below H in the cycle after delta and the others in the next. Live entries
  // have 0 <= delta < 2^22 + 2^14, so delta is taken as unsigned.
  localparam H = K_MAX / 2;
  localparam [SUM_W-1:0] HALF_LOW = HALF - 1'b1;

  reg [9:1] valid_reg;
  reg [9:1] valid_next;
  reg [H*CW-1:0] delta_hold_reg;
  reg [H*CW-1:0] delta_hold_next;
  reg [`HL_GT_W-1:0] gt_hold_reg;
  reg [`HL_GT_W-1:0] gt_hold_next;
  reg [H*CW-1:0] operand;
  reg [`HL_GT_W-1:0] gain;
  reg [H*PP_W-1:0] pp_lo_reg;
  reg [H*PP_W-1:0] pp_lo_next;
  reg [H*PP_W-1:0] pp_hi_reg;
  reg [H*PP_W-1:0] pp_hi_next;

  wire first_half = valid_reg[8];

  always @(*) begin
    valid_next = {valid_reg[8:1], valid_i};
    delta_hold_next = delta_reg[H*CW+:H*CW];
    gt_hold_next = gt_last;
    operand = first_half ? delta_reg[0+:H*CW] : delta_hold_reg;
    gain = first_half ? gt_last : gt_hold_reg;
    for (e = 0; e < H; e = e + 1) begin
      pp_lo_next[e*PP_W+:PP_W] = operand[e*CW+:CW] * gain[GT_LO_W-1:0];
      pp_hi_next[e*PP_W+:PP_W] = operand[e*CW+:CW] * gain[`HL_GT_W-1:GT_LO_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 9'd0;
    end else begin
      valid_reg <= valid_next;
    end
  end

  always @(posedge clk) begin
    delta_hold_reg <= delta_hold_next;
    gt_hold_reg <= gt_hold_next;
    pp_lo_reg <= pp_lo_next;
    pp_hi_reg <= pp_hi_next;
  end

  // ROUNDING AND CLIP
  // rnd(p, 24) is (p + 2^23) >> 24 and the magnitude of rnd(-p, 24) is
  // (p + 2^23 - 1) >> 24. The first half is held for a cycle to meet the second.
  wire pp_first = valid_reg[9];
  reg [SUM_W-1:0] base;
  reg [SUM_W-1:0] sum;
  reg [SUM_W-1:0] sum_low;
  reg [POS_W-1:0] pos;
  reg [POS_W-1:0] neg_mag;
  reg [POS_W-1:0] clip_wide;
  reg [`HL_CLIP_W-1:0] clip_now;
  reg [H*`HL_CLIP_W-1:0] mag_pos_next;
  reg [H*`HL_CLIP_W-1:0] mag_pos_reg;
  reg [H*`HL_CLIP_W-1:0] mag_neg_next;
  reg [H*`HL_CLIP_W-1:0] mag_neg_reg;
  reg [H-1:0] over_pos_next;
  reg [H-1:0] over_pos_reg;
  reg [H-1:0] over_neg_next;
  reg [H-1:0] over_neg_reg;
  reg [H*(2*`HL_CLIP_W+2)-1:0] first_hold_reg;
  reg [H*(2*`HL_CLIP_W+2)-1:0] first_hold_next;
  reg [K_MAX*`HL_CLIP_W-1:0] mag_pos_all;
  reg [K_MAX*`HL_CLIP_W-1:0] mag_neg_all;
  reg [K_MAX-1:0] over_pos_all;
  reg [K_MAX-1:0] over_neg_all;
  reg [FRAC-1:0] unused_sum_bits;

  always @(*) begin
    clip_now = pp_first ? clip_reg[8*`HL_CLIP_W+:`HL_CLIP_W] : clip_at_clip;
    clip_wide = {{(POS_W - `HL_CLIP_W) {1'b0}}, clip_now};
    unused_sum_bits = {FRAC{1'b0}};
    for (e = 0; e < H; e = e + 1) begin
      base = ({{(SUM_W - PP_W) {1'b0}}, pp_hi_reg[e*PP_W+:PP_W]} << GT_LO_W)
           + {{(SUM_W - PP_W) {1'b0}}, pp_lo_reg[e*PP_W+:PP_W]};
      sum = base + HALF;
      sum_low = base + HALF_LOW;
      pos = sum[FRAC+:POS_W];
      neg_mag = sum_low[FRAC+:POS_W];
      unused_sum_bits = unused_sum_bits ^ sum[FRAC-1:0] ^ sum_low[FRAC-1:0];
      over_pos_next[e] = pos > clip_wide;
      over_neg_next[e] = neg_mag > clip_wide;
      mag_pos_next[e*`HL_CLIP_W+:`HL_CLIP_W] = over_pos_next[e] ? clip_now : pos[`HL_CLIP_W-1:0];
      mag_neg_next[e*`HL_CLIP_W+:`HL_CLIP_W] = over_neg_next[e] ? clip_now
          : neg_mag[`HL_CLIP_W-1:0];
    end
    first_hold_next = {over_neg_reg, over_pos_reg, mag_neg_reg, mag_pos_reg};
    {over_neg_all, over_pos_all, mag_neg_all, mag_pos_all} = {
      over_neg_reg,
      first_hold_reg[H*2*`HL_CLIP_W+H+:H],
      over_pos_reg,
      first_hold_reg[H*2*`HL_CLIP_W+:H],
      mag_neg_reg,
      first_hold_reg[H*`HL_CLIP_W+:H*`HL_CLIP_W],
      mag_pos_reg,
      first_hold_reg[0+:H*`HL_CLIP_W]
    };
  end

  always @(posedge clk) begin
    mag_pos_reg <= mag_pos_next;
    mag_neg_reg <= mag_neg_next;
    over_pos_reg <= over_pos_next;
    over_neg_reg <= over_neg_next;
    first_hold_reg <= first_hold_next;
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
  reg [IDX_W-1:0] index;
  reg [BITS*LW-1:0] llr_reg;
  reg [BITS*LW-1:0] llr_next;
  reg sat_reg;
  reg sat_next;

  always @(*) begin
    for (k = 0; k < BITS; k = k + 1) begin
      index = idx_last[k*IDX_W+:IDX_W];
      if (none_last[k]) begin
        mag  = clip_last;
        over = 1'b0;
      end else if (b0_last[k]) begin
        mag  = mag_neg_all[index*`HL_CLIP_W+:`HL_CLIP_W];
        over = over_neg_all[index];
      end else begin
        mag  = mag_pos_all[index*`HL_CLIP_W+:`HL_CLIP_W];
        over = over_pos_all[index];
      end
      if (kind_last[MS*(`HL_MOD_W+1)+k/(2*SLOTS)]) begin
        llr_next[k*LW+:LW] = {LW{1'b0}};
        over = 1'b0;
      end else if (b0_last[k]) begin
        llr_next[k*LW+:LW] = {LW{1'b0}} - {1'b0, mag};
      end else begin
        llr_next[k*LW+:LW] = {1'b0, mag};
      end
      over_bits[k] = over;
    end

    // only bits that reach a lane count
    for (i = 0; i < MS; i = i + 1) begin
      code   = kind_last[i*`HL_MOD_W+:`HL_MOD_W];
      used   = kind_last[MS*`HL_MOD_W+i];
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
    llr_reg <= llr_next;
    sat_reg <= sat_next;
  end

  // ORIGINAL ORDER
  reg [8*SLOTS*LW-1:0] llr_orig;

  always @(*) begin
    llr_orig = {(8 * SLOTS * LW) {1'b0}};
    for (i = 0; i < MS; i = i + 1) begin
      for (a = 0; a < 2; a = a + 1) begin
        for (k = 0; k < SLOTS; k = k + 1) begin
          for (j = 0; j < MS; j = j + 1) begin
            if (perm_last[2*i+:2] == j[1:0]) begin
              llr_orig[((2*j+a)*SLOTS+k)*LW+:LW] = llr_reg[((2*i+a)*SLOTS+k)*LW+:LW];
            end
          end
        end
      end
    end
  end

  assign llr_o = llr_orig;

  // STREAMS A SMALLER BUILD LACKS
  generate
    if (MS < STREAMS) begin : g_streams_unused
      reg unused_path;

      always @(*) begin
        unused_path = 1'b0;
        for (e = 0; e < K_MAX; e = e + 1) begin
          unused_path = unused_path ^ (^path_i[e*`HL_PATH_W+MS*`HL_SYM_W+:(STREAMS-MS)*`HL_SYM_W]);
        end
      end

      wire unused_streams = ^{unused_path, gzero_i[STREAMS-1:MS], perm_i[`HL_PERM_W-1:PERM_W]};
    end
  endgenerate
  assign sat_o = sat_reg;

endmodule
