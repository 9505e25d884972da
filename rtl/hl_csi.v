// Channel set framing, tone normalization and noise scaling in front of the QR.
`include "hl_defs.vh"

module hl_csi #(
    parameter BANK_TONES = 2048,
    parameter MAX_STREAMS = 4,
    parameter MAX_RX = 4
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       s_csi_tvalid,
    output wire                       s_csi_tready,
    input  wire [`HL_AXIS_DATA_W-1:0] s_csi_tdata,
    input  wire [`HL_CSI_TUSER_W-1:0] s_csi_tuser,
    input  wire                       s_csi_tlast,
    input  wire                       claim_ok_i,
    input  wire                       claim_bank_i,
    output wire                       claim_o,
    output wire [                1:0] claim_nss_m1_o,
    output wire [                1:0] claim_nrx_m1_o,
    output wire [   `HL_SET_ID_W-1:0] claim_set_o,
    output wire                       discard_o,
    output wire                       tone_valid_o,
    output wire                       tone_real_o,
    output wire                       tone_last_o,
    output wire [     `HL_TONE_W-1:0] tone_index_o,
    output wire                       tone_bank_o,
    output wire [     `HL_HMAT_W-1:0] tone_h_o,
    output wire [      `HL_EXP_W-1:0] tone_exp_o,
    output wire [    `HL_SIGMA_W-1:0] tone_sigma_o,
    output wire [   `HL_NSHIFT_W-1:0] tone_nshift_o,
    output wire [    `HL_SIGMA_W-1:0] tone_sn_o,
    output wire                       tone_clamp_o,
    output wire [                1:0] tone_nss_m1_o,
    output wire [                1:0] tone_nrx_m1_o,
    output wire                       ev_range_o,
    output wire                       ev_tone_o,
    output wire                       ev_frame_o,
    output wire                       ev_nrx_o,
    output wire                       ev_clamp_o,
    output wire                       ev_geom_o
);

  // GEOMETRY AND WIDTHS
  localparam COLS = 4;
  localparam LANES = `HL_LANES;
  localparam BEAT_W = `HL_AXIS_DATA_W;
  localparam PART_W = `HL_SAMPLE_W;
  localparam PARTS = 2 * LANES;
  localparam MAG_W = `HL_SAMPLE_W - 1;
  localparam TONE_W = `HL_TONE_W;
  localparam ADDR_W = $clog2(BANK_TONES);
  localparam SET_W = `HL_SET_ID_W;
  localparam GEO_W = 2;
  localparam EXP_W = `HL_EXP_W;
  localparam MANT_W = `HL_NVAR_MANT_W;
  localparam NEXP_W = `HL_NVAR_EXP_W;
  localparam NVAR_W = `HL_CSI_NVAR_W;
  localparam SIGMA_W = `HL_SIGMA_W;
  localparam RAD_W = 2 * SIGMA_W;
  localparam SHIFT_W = 6;
  localparam SHIFT_BASE = 20;
  localparam NSHIFT_W = `HL_NSHIFT_W;
  localparam LENGTH_W = 4;  // bit length of the mantissa
  localparam ROOM_W = SHIFT_W + 1;
  localparam ROOM_BASE = RAD_W - SHIFT_BASE;
  localparam ROOT_STEPS = 2;
  localparam ROOT_STAGES = (SIGMA_W + ROOT_STEPS - 1) / ROOT_STEPS;

  // Tone buffer slots. A bundle framed in cycle t reads its slot in cycle t + 13, and the first beat
  // that can reuse the slot is taken in cycle t + 13 and writes it in cycle t + 14.
  localparam SLOTS = 4;
  localparam SLOT_W = 2;
  localparam ENTRY_W = 2 * PART_W;
  localparam SLOT_BITS = MAX_STREAMS * MAX_RX * ENTRY_W;
  localparam PRESENT_W = MAX_RX * ENTRY_W;  // beat bits of the present lanes
  localparam PRESENT_PARTS = 2 * MAX_RX;
  localparam integer STREAMS_INT = MAX_STREAMS;
  localparam integer RX_INT = MAX_RX;
  localparam integer LAST_STREAM_INT = MAX_STREAMS - 1;
  localparam integer LAST_RX_INT = MAX_RX - 1;
  localparam [GEO_W:0] STREAM_LIMIT = STREAMS_INT[GEO_W:0];
  localparam [GEO_W:0] RX_LIMIT = RX_INT[GEO_W:0];
  localparam [GEO_W-1:0] LAST_STREAM = LAST_STREAM_INT[GEO_W-1:0];
  localparam [GEO_W-1:0] LAST_RX = LAST_RX_INT[GEO_W-1:0];

  localparam GAP = 3'd4;
  localparam GAP_W = 3;
  localparam [PART_W-1:0] MOST_NEGATIVE = {1'b1, {(PART_W - 1) {1'b0}}};
  localparam [PART_W-1:0] CLAMPED = {1'b1, {(PART_W - 2) {1'b0}}, 1'b1};

  // META CARRIED WITH A BUNDLE
  localparam META_REAL = 0;
  localparam META_LAST = 1;
  localparam META_BANK = 2;
  localparam META_NSS = 3;
  localparam META_NRX = META_NSS + GEO_W;
  localparam META_SLOT = META_NRX + GEO_W;
  localparam META_TONE = META_SLOT + SLOT_W;
  localparam META_W = META_TONE + TONE_W;
  localparam LATE_EXP = META_W;
  localparam LATE_CLAMP = LATE_EXP + EXP_W;
  localparam LATE_NSHIFT = LATE_CLAMP + 1;
  localparam LATE_W = LATE_NSHIFT + NSHIFT_W;

  // INPUT FIELDS
  wire [TONE_W-1:0] in_tone = s_csi_tuser[`HL_CSI_TONE_LSB+:TONE_W];
  wire [NVAR_W-1:0] in_nvar = s_csi_tuser[`HL_CSI_NVAR_LSB+:NVAR_W];
  wire [GEO_W-1:0] in_nss_m1 = s_csi_tuser[`HL_CSI_NSS_LSB+:GEO_W];
  wire [GEO_W-1:0] in_nrx_m1 = s_csi_tuser[`HL_CSI_NRX_LSB+:GEO_W];
  wire [SET_W-1:0] in_set = s_csi_tuser[`HL_CSI_SET_LSB+:SET_W];
  wire in_discard = s_csi_tuser[`HL_CSI_DISCARD_BIT];

  wire in_range;
  generate
    if (ADDR_W < TONE_W) begin : g_range
      assign in_range = ~|in_tone[TONE_W-1:ADDR_W];
    end else begin : g_full
      assign in_range = 1'b1;
    end
  endgenerate

  // FRAMING STATE
  reg live_reg;  // low in reset and the cycle after
  reg live_next;
  reg open_reg;  // a set is open
  reg open_next;
  reg tone_open_reg;
  reg tone_open_next;
  reg [GEO_W-1:0] col_reg;
  reg [GEO_W-1:0] col_next;
  reg [GAP_W-1:0] gap_first_reg;  // cycles since the first beat of the last tone
  reg [GAP_W-1:0] gap_first_next;
  reg [GAP_W-1:0] gap_emit_reg;  // cycles since the last beat that framed a bundle
  reg [GAP_W-1:0] gap_emit_next;
  reg [SLOT_W-1:0] slot_ptr_reg;
  reg [SLOT_W-1:0] slot_ptr_next;

  // SET AND TONE FIELDS
  reg [GEO_W-1:0] set_nss_m1_reg;
  reg [GEO_W-1:0] set_nss_m1_next;
  reg [GEO_W-1:0] set_nrx_m1_reg;
  reg [GEO_W-1:0] set_nrx_m1_next;
  reg [SET_W-1:0] set_id_reg;
  reg [SET_W-1:0] set_id_next;
  reg set_fits_reg;  // the set geometry is within the build limits
  reg set_fits_next;
  reg set_bank_reg;
  reg set_bank_next;
  reg [TONE_W-1:0] tone_reg;
  reg [TONE_W-1:0] tone_next;
  reg [NVAR_W-1:0] nvar_reg;
  reg [NVAR_W-1:0] nvar_next;

  // EVENTS
  reg ev_range_reg;
  reg ev_range_next;
  reg ev_tone_reg;
  reg ev_tone_next;
  reg ev_frame_reg;
  reg ev_frame_next;
  reg ev_nrx_reg;
  reg ev_nrx_next;
  reg ev_geom_reg;
  reg ev_geom_next;

  // BEAT CLASSIFICATION
  wire set_first = ~open_reg;
  wire [GEO_W-1:0] nss_m1 = set_first ? in_nss_m1 : set_nss_m1_reg;
  wire [GEO_W-1:0] nrx_m1 = set_first ? in_nrx_m1 : set_nrx_m1_reg;
  wire in_fits = ({1'b0, in_nss_m1} < STREAM_LIMIT) && ({1'b0, in_nrx_m1} < RX_LIMIT);
  wire fits = set_first ? in_fits : set_fits_reg;
  wire bank = set_first ? claim_bank_i : set_bank_reg;
  wire tone_change = tone_open_reg && in_tone != tone_reg;
  wire tone_first = set_first || !tone_open_reg || tone_change;
  wire [GEO_W-1:0] col = tone_first ? {GEO_W{1'b0}} : col_reg;
  wire completes = col == nss_m1;
  wire real_tone = completes && in_range && fits;
  wire emit = real_tone || s_csi_tlast;
  wire geometry_change = in_nss_m1 != set_nss_m1_reg || in_nrx_m1 != set_nrx_m1_reg ||
      in_set != set_id_reg;

  wire gap_first_ok = gap_first_reg == GAP;
  wire gap_emit_ok = gap_emit_reg == GAP;
  wire ready = rst_n && live_reg && (!set_first || claim_ok_i) && (!tone_first || gap_first_ok) &&
      (!emit || gap_emit_ok);
  wire accept = s_csi_tvalid && ready;

  assign s_csi_tready = ready;
  assign discard_o = rst_n && live_reg && s_csi_tvalid && set_first && in_discard;
  assign claim_o = accept && set_first;
  assign claim_nss_m1_o = in_nss_m1;
  assign claim_nrx_m1_o = in_nrx_m1;
  assign claim_set_o = in_set;

  always @(*) begin
    live_next = 1'b1;
    open_next = open_reg;
    tone_open_next = tone_open_reg;
    col_next = col_reg;
    gap_first_next = gap_first_ok ? gap_first_reg : gap_first_reg + 1'b1;
    gap_emit_next = gap_emit_ok ? gap_emit_reg : gap_emit_reg + 1'b1;
    slot_ptr_next = slot_ptr_reg;
    ev_range_next = 1'b0;
    ev_tone_next = 1'b0;
    ev_frame_next = 1'b0;
    ev_nrx_next = 1'b0;
    ev_geom_next = 1'b0;

    if (accept) begin
      open_next = !s_csi_tlast;
      tone_open_next = !(s_csi_tlast || completes);
      col_next = col + 1'b1;
      if (tone_first) begin
        gap_first_next = 3'd1;
      end
      if (emit) begin
        gap_emit_next = 3'd1;
        slot_ptr_next = slot_ptr_reg + 1'b1;
      end

      ev_range_next = !in_range;
      ev_tone_next  = !set_first && tone_change;
      ev_frame_next = (s_csi_tlast && !completes) || (!set_first && geometry_change);
      ev_nrx_next   = set_first && in_nrx_m1 < in_nss_m1;
      ev_geom_next  = set_first && !in_fits;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg <= 1'b0;
      open_reg <= 1'b0;
      tone_open_reg <= 1'b0;
      col_reg <= {GEO_W{1'b0}};
      gap_first_reg <= GAP;
      gap_emit_reg <= GAP;
      slot_ptr_reg <= {SLOT_W{1'b0}};
      ev_range_reg <= 1'b0;
      ev_tone_reg <= 1'b0;
      ev_frame_reg <= 1'b0;
      ev_nrx_reg <= 1'b0;
      ev_geom_reg <= 1'b0;
    end else begin
      live_reg <= live_next;
      open_reg <= open_next;
      tone_open_reg <= tone_open_next;
      col_reg <= col_next;
      gap_first_reg <= gap_first_next;
      gap_emit_reg <= gap_emit_next;
      slot_ptr_reg <= slot_ptr_next;
      ev_range_reg <= ev_range_next;
      ev_tone_reg <= ev_tone_next;
      ev_frame_reg <= ev_frame_next;
      ev_nrx_reg <= ev_nrx_next;
      ev_geom_reg <= ev_geom_next;
    end
  end

  assign ev_range_o = ev_range_reg;
  assign ev_tone_o  = ev_tone_reg;
  assign ev_frame_o = ev_frame_reg;
  assign ev_nrx_o   = ev_nrx_reg;
  assign ev_geom_o  = ev_geom_reg;

  // SET AND TONE CAPTURE
  always @(*) begin
    set_nss_m1_next = set_nss_m1_reg;
    set_nrx_m1_next = set_nrx_m1_reg;
    set_id_next = set_id_reg;
    set_fits_next = set_fits_reg;
    set_bank_next = set_bank_reg;
    tone_next = tone_reg;
    nvar_next = nvar_reg;
    if (accept && set_first) begin
      set_nss_m1_next = in_nss_m1;
      set_nrx_m1_next = in_nrx_m1;
      set_id_next = in_set;
      set_fits_next = in_fits;
      set_bank_next = claim_bank_i;
    end
    if (accept && tone_first) begin
      tone_next = in_tone;
      nvar_next = in_nvar;
    end
  end

  always @(posedge clk) begin
    set_nss_m1_reg <= set_nss_m1_next;
    set_nrx_m1_reg <= set_nrx_m1_next;
    set_id_reg <= set_id_next;
    set_fits_reg <= set_fits_next;
    set_bank_reg <= set_bank_next;
    tone_reg <= tone_next;
    nvar_reg <= nvar_next;
  end

  // BEAT STAGE
  // A set beyond the build limits is framed as usual but writes no tone, so its bundles carry
  // a geometry cut to the limits.
  wire [GEO_W-1:0] kept_nss_m1 = ({1'b0, nss_m1} < STREAM_LIMIT) ? nss_m1 : LAST_STREAM;
  wire [GEO_W-1:0] kept_nrx_m1 = ({1'b0, nrx_m1} < RX_LIMIT) ? nrx_m1 : LAST_RX;

  reg beat_valid_reg;
  reg beat_valid_next;
  reg beat_emit_reg;
  reg beat_emit_next;
  reg [PRESENT_W-1:0] beat_data_reg;
  reg [PRESENT_W-1:0] beat_data_next;
  reg [META_W-1:0] beat_meta_reg;
  reg [META_W-1:0] beat_meta_next;
  reg [GEO_W-1:0] beat_col_reg;
  reg [GEO_W-1:0] beat_col_next;
  reg beat_first_reg;
  reg beat_first_next;
  reg [NVAR_W-1:0] beat_nvar_reg;
  reg [NVAR_W-1:0] beat_nvar_next;

  generate
    if (MAX_RX < LANES) begin : g_lanes_cut
      wire unused_lanes = ^s_csi_tdata[BEAT_W-1:PRESENT_W];
    end
  endgenerate

  always @(*) begin
    beat_valid_next = accept;
    beat_emit_next = emit;
    beat_data_next = s_csi_tdata[PRESENT_W-1:0];
    beat_col_next = col;
    beat_first_next = tone_first;
    beat_nvar_next = tone_first ? in_nvar : nvar_reg;
    beat_meta_next = {META_W{1'b0}};
    beat_meta_next[META_REAL] = real_tone;
    beat_meta_next[META_LAST] = s_csi_tlast;
    beat_meta_next[META_BANK] = bank;
    beat_meta_next[META_NSS+:GEO_W] = kept_nss_m1;
    beat_meta_next[META_NRX+:GEO_W] = kept_nrx_m1;
    beat_meta_next[META_SLOT+:SLOT_W] = slot_ptr_reg;
    beat_meta_next[META_TONE+:TONE_W] = in_tone;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg <= 1'b0;
    end else begin
      beat_valid_reg <= beat_valid_next;
    end
  end

  always @(posedge clk) begin
    beat_emit_reg  <= beat_emit_next;
    beat_data_reg  <= beat_data_next;
    beat_meta_reg  <= beat_meta_next;
    beat_col_reg   <= beat_col_next;
    beat_first_reg <= beat_first_next;
    beat_nvar_reg  <= beat_nvar_next;
  end

  // CLAMP, LANE MASK AND PEAK MAGNITUDE
  // The leading one of the largest magnitude is the leading one of the OR of all magnitudes.
  integer p;
  reg [PRESENT_W-1:0] beat_clean;
  reg [PART_W-1:0] part;
  reg [MAG_W-1:0] magnitude;
  reg [MAG_W-1:0] beat_peak;
  reg [MAG_W-1:0] peak_reg;
  reg [MAG_W-1:0] peak_next;
  wire [GEO_W-1:0] beat_nrx_m1 = beat_meta_reg[META_NRX+:GEO_W];

  always @(*) begin
    beat_peak = {MAG_W{1'b0}};
    for (p = 0; p < PRESENT_PARTS; p = p + 1) begin
      part = beat_data_reg[p*PART_W+:PART_W];
      if ((p >> 1) > beat_nrx_m1) begin
        part = {PART_W{1'b0}};
      end
      if (part == MOST_NEGATIVE) begin
        part = CLAMPED;
      end
      beat_clean[p*PART_W+:PART_W] = part;
      magnitude = part[PART_W-1] ? ~part[MAG_W-1:0] + 1'b1 : part[MAG_W-1:0];
      beat_peak = beat_peak | magnitude;
    end
  end

  wire [MAG_W-1:0] tone_peak = (beat_first_reg ? {MAG_W{1'b0}} : peak_reg) | beat_peak;

  always @(*) begin
    peak_next = beat_valid_reg ? tone_peak : peak_reg;
  end

  always @(posedge clk) begin
    peak_reg <= peak_next;
  end

  // TONE SLOTS
  // Only present columns and lanes are kept; a column beyond the limits is not stored.
  reg [SLOTS*SLOT_BITS-1:0] slot_reg;
  reg [SLOTS*SLOT_BITS-1:0] slot_next;
  wire [SLOT_W-1:0] beat_slot = beat_meta_reg[META_SLOT+:SLOT_W];
  integer column;

  always @(*) begin
    slot_next = slot_reg;
    if (beat_valid_reg) begin
      for (column = 0; column < MAX_STREAMS; column = column + 1) begin
        if (beat_col_reg == column[GEO_W-1:0]) begin
          slot_next[(beat_slot*MAX_STREAMS+column)*PRESENT_W+:PRESENT_W] = beat_clean;
        end
      end
    end
  end

  always @(posedge clk) begin
    slot_reg <= slot_next;
  end

  // EXPONENT STAGE
  reg head_valid_reg;
  reg head_valid_next;
  reg [META_W-1:0] head_meta_reg;
  reg [META_W-1:0] head_meta_next;
  reg [MAG_W-1:0] head_peak_reg;
  reg [MAG_W-1:0] head_peak_next;
  reg [NVAR_W-1:0] head_nvar_reg;
  reg [NVAR_W-1:0] head_nvar_next;

  always @(*) begin
    head_valid_next = beat_valid_reg && beat_emit_reg;
    head_meta_next  = beat_meta_reg;
    head_peak_next  = tone_peak;
    head_nvar_next  = beat_nvar_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_reg <= 1'b0;
    end else begin
      head_valid_reg <= head_valid_next;
    end
  end

  always @(posedge clk) begin
    head_meta_reg <= head_meta_next;
    head_peak_reg <= head_peak_next;
    head_nvar_reg <= head_nvar_next;
  end

  integer i;
  reg [EXP_W-1:0] exponent;

  always @(*) begin
    exponent = {EXP_W{1'b1}};
    for (i = 0; i < MAG_W; i = i + 1) begin
      if (head_peak_reg[i]) begin
        exponent = MAG_W[EXP_W-1:0] - 1'b1 - i[EXP_W-1:0];
      end
    end
  end

  wire [NEXP_W-1:0] noise_exp = head_nvar_reg[MANT_W+:NEXP_W];
  wire [SHIFT_W-1:0] noise_shift = SHIFT_BASE[SHIFT_W-1:0] + {1'b0, exponent, 1'b0} -
      {2'b00, noise_exp};

  // NOISE SHIFT
  // With L the bit length of the mantissa, N * 4^n stays below 2^34 while 2n is at most the room
  // 34 - L - noise_shift. The room is formed as (14 + E - L) - 2e, so that only its last
  // subtraction waits for the exponent. A negative room is a clamped sigma.
  wire [MANT_W-1:0] mantissa = head_nvar_reg[MANT_W-1:0];
  integer j;
  reg [LENGTH_W-1:0] mant_length;

  always @(*) begin
    mant_length = {LENGTH_W{1'b0}};
    for (j = 0; j < MANT_W; j = j + 1) begin
      if (mantissa[j]) begin
        mant_length = j[LENGTH_W-1:0] + 1'b1;
      end
    end
  end

  wire [ROOM_W-1:0] room_base = ROOM_BASE[ROOM_W-1:0] + {3'b000, noise_exp} - {3'b000, mant_length};
  wire [ROOM_W-1:0] room = room_base - {2'b00, exponent, 1'b0};
  wire mant_zero = ~|mantissa;
  wire over = !mant_zero && room[ROOM_W-1];
  reg [NSHIFT_W-1:0] nshift;

  always @(*) begin
    if (mant_zero) begin
      nshift = `HL_NSHIFT_MAX;
    end else if (room[ROOM_W-1]) begin
      nshift = {NSHIFT_W{1'b0}};
    end else if (room[ROOM_W-2:1] >= {1'b0, `HL_NSHIFT_MAX}) begin
      nshift = `HL_NSHIFT_MAX;
    end else begin
      nshift = room[NSHIFT_W:1];
    end
  end

  // RADICAND STAGE
  reg shift_valid_reg;
  reg shift_valid_next;
  reg [META_W-1:0] shift_meta_reg;
  reg [META_W-1:0] shift_meta_next;
  reg [EXP_W-1:0] shift_exp_reg;
  reg [EXP_W-1:0] shift_exp_next;
  reg [SHIFT_W-1:0] shift_amount_reg;
  reg [SHIFT_W-1:0] shift_amount_next;
  reg [MANT_W-1:0] shift_mant_reg;
  reg [MANT_W-1:0] shift_mant_next;
  reg [NSHIFT_W-1:0] shift_nshift_reg;
  reg [NSHIFT_W-1:0] shift_nshift_next;
  reg shift_clamp_reg;
  reg shift_clamp_next;

  always @(*) begin
    shift_valid_next = head_valid_reg;
    shift_meta_next = head_meta_reg;
    shift_exp_next = exponent;
    shift_amount_next = noise_shift;
    shift_mant_next = mantissa;
    shift_nshift_next = nshift;
    shift_clamp_next = over;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      shift_valid_reg <= 1'b0;
    end else begin
      shift_valid_reg <= shift_valid_next;
    end
  end

  always @(posedge clk) begin
    shift_meta_reg <= shift_meta_next;
    shift_exp_reg <= shift_exp_next;
    shift_amount_reg <= shift_amount_next;
    shift_mant_reg <= shift_mant_next;
    shift_nshift_reg <= shift_nshift_next;
    shift_clamp_reg <= shift_clamp_next;
  end

  // One root serves sigma and sn, because sigma = sn >> n exactly. The radicand M << (s + 2n)
  // fits 34 bits unless the tone is clamped, and a zero mantissa gives zero for any shift.
  wire [SHIFT_W:0] total_shift = {1'b0, shift_amount_reg} + {2'b00, shift_nshift_reg, 1'b0};
  wire [RAD_W-1:0] radicand_shifted = {{(RAD_W - MANT_W) {1'b0}}, shift_mant_reg} << total_shift;

  // ROOT STAGES
  reg root_valid_reg;
  reg root_valid_next;
  reg [LATE_W-1:0] root_meta_reg;
  reg [LATE_W-1:0] root_meta_next;
  reg [RAD_W-1:0] radicand_reg;
  reg [RAD_W-1:0] radicand_next;

  always @(*) begin
    root_valid_next = shift_valid_reg;
    root_meta_next  = {shift_nshift_reg, shift_clamp_reg, shift_exp_reg, shift_meta_reg};
    radicand_next   = radicand_shifted;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      root_valid_reg <= 1'b0;
    end else begin
      root_valid_reg <= root_valid_next;
    end
  end

  always @(posedge clk) begin
    root_meta_reg <= root_meta_next;
    radicand_reg  <= radicand_next;
  end

  wire [SIGMA_W-1:0] root;

  hl_isqrt #(
      .RAD_W          (RAD_W),
      .STEPS_PER_STAGE(ROOT_STEPS)
  ) u_isqrt (
      .clk   (clk),
      .rad_i (radicand_reg),
      .root_o(root)
  );

  reg [ROOT_STAGES-1:0] delay_valid_reg;
  reg [ROOT_STAGES-1:0] delay_valid_next;
  reg [ROOT_STAGES*LATE_W-1:0] delay_meta_reg;
  reg [ROOT_STAGES*LATE_W-1:0] delay_meta_next;

  always @(*) begin
    delay_valid_next = {delay_valid_reg[ROOT_STAGES-2:0], root_valid_reg};
    delay_meta_next  = {delay_meta_reg[(ROOT_STAGES-1)*LATE_W-1:0], root_meta_reg};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      delay_valid_reg <= {ROOT_STAGES{1'b0}};
    end else begin
      delay_valid_reg <= delay_valid_next;
    end
  end

  always @(posedge clk) begin
    delay_meta_reg <= delay_meta_next;
  end

  // OUTPUT STAGE
  wire out_valid = delay_valid_reg[ROOT_STAGES-1];
  wire [LATE_W-1:0] out_meta = delay_meta_reg[(ROOT_STAGES-1)*LATE_W+:LATE_W];
  wire [SLOT_W-1:0] out_slot = out_meta[META_SLOT+:SLOT_W];
  wire [GEO_W-1:0] out_nss_m1 = out_meta[META_NSS+:GEO_W];
  wire [EXP_W-1:0] out_exp = out_meta[LATE_EXP+:EXP_W];
  wire out_clamp = out_meta[LATE_CLAMP];
  wire [NSHIFT_W-1:0] out_nshift = out_meta[LATE_NSHIFT+:NSHIFT_W];
  wire [SLOT_BITS-1:0] out_slot_data = slot_reg[out_slot*SLOT_BITS+:SLOT_BITS];

  // Entries of absent columns and lanes stay zero in the bundle.
  wire [`HL_HMAT_W-1:0] shifted;
  reg [COLS-1:0] col_used;

  always @(*) begin
    case (out_nss_m1)
      2'd0: col_used = 4'b0001;
      2'd1: col_used = 4'b0011;
      2'd2: col_used = 4'b0111;
      default: col_used = 4'b1111;
    endcase
  end

  generate
    if (MAX_STREAMS < COLS) begin : g_cols_cut
      wire unused_cols = ^col_used[COLS-1:MAX_STREAMS];
    end
  endgenerate

  genvar c;
  genvar q;
  generate
    for (c = 0; c < COLS; c = c + 1) begin : g_col
      for (q = 0; q < PARTS; q = q + 1) begin : g_part
        if (c < MAX_STREAMS && q < PRESENT_PARTS) begin : g_kept
          assign shifted[(c*PARTS+q)*PART_W+:PART_W] = col_used[c] ?
              out_slot_data[(c*PRESENT_PARTS+q)*PART_W+:PART_W] << out_exp : {PART_W{1'b0}};
        end else begin : g_absent
          assign shifted[(c*PARTS+q)*PART_W+:PART_W] = {PART_W{1'b0}};
        end
      end
    end
  endgenerate

  reg tone_valid_reg;
  reg tone_valid_next;
  reg ev_clamp_reg;
  reg ev_clamp_next;
  reg [META_W-1:0] tone_meta_reg;
  reg [META_W-1:0] tone_meta_next;
  reg [`HL_HMAT_W-1:0] tone_h_reg;
  reg [`HL_HMAT_W-1:0] tone_h_next;
  reg [EXP_W-1:0] tone_exp_reg;
  reg [EXP_W-1:0] tone_exp_next;
  reg [SIGMA_W-1:0] tone_sigma_reg;
  reg [SIGMA_W-1:0] tone_sigma_next;
  reg tone_clamp_reg;
  reg tone_clamp_next;
  reg [NSHIFT_W-1:0] tone_nshift_reg;
  reg [NSHIFT_W-1:0] tone_nshift_next;
  reg [SIGMA_W-1:0] tone_sn_reg;
  reg [SIGMA_W-1:0] tone_sn_next;

  always @(*) begin
    tone_valid_next = out_valid;
    ev_clamp_next = out_valid && out_meta[META_REAL] && out_clamp;
    tone_meta_next = out_meta[META_W-1:0];
    tone_h_next = shifted;
    tone_exp_next = out_exp;
    tone_sigma_next = out_clamp ? `HL_SIGMA_MAX : root >> out_nshift;
    tone_clamp_next = out_clamp;
    tone_nshift_next = out_nshift;
    tone_sn_next = out_clamp ? `HL_SIGMA_MAX : root;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tone_valid_reg <= 1'b0;
      ev_clamp_reg   <= 1'b0;
    end else begin
      tone_valid_reg <= tone_valid_next;
      ev_clamp_reg   <= ev_clamp_next;
    end
  end

  always @(posedge clk) begin
    tone_meta_reg <= tone_meta_next;
    tone_h_reg <= tone_h_next;
    tone_exp_reg <= tone_exp_next;
    tone_sigma_reg <= tone_sigma_next;
    tone_clamp_reg <= tone_clamp_next;
    tone_nshift_reg <= tone_nshift_next;
    tone_sn_reg <= tone_sn_next;
  end

  assign tone_valid_o = tone_valid_reg;
  assign tone_real_o = tone_meta_reg[META_REAL];
  assign tone_last_o = tone_meta_reg[META_LAST];
  assign tone_index_o = tone_meta_reg[META_TONE+:TONE_W];
  assign tone_bank_o = tone_meta_reg[META_BANK];
  assign tone_h_o = tone_h_reg;
  assign tone_exp_o = tone_exp_reg;
  assign tone_sigma_o = tone_sigma_reg;
  assign tone_clamp_o = tone_clamp_reg;
  assign tone_nshift_o = tone_nshift_reg;
  assign tone_sn_o = tone_sn_reg;
  assign tone_nss_m1_o = tone_meta_reg[META_NSS+:GEO_W];
  assign tone_nrx_m1_o = tone_meta_reg[META_NRX+:GEO_W];
  assign ev_clamp_o = ev_clamp_reg;

endmodule
