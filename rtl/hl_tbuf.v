// Two channel banks: state, claim, drain count, written map and record memories.
`include "hl_defs.vh"

module hl_tbuf #(
    parameter BANK_TONES = 2048,
    parameter MAX_STREAMS = 4,
    parameter MAX_RX = 4
) (
    input  wire                       clk,
    input  wire                       rst_n,
    output wire                       claim_ok_o,
    output wire                       claim_bank_o,
    input  wire                       claim_i,
    input  wire [                1:0] claim_nss_m1_i,
    input  wire [                1:0] claim_nrx_m1_i,
    input  wire [   `HL_SET_ID_W-1:0] claim_set_i,
    input  wire                       discard_i,
    input  wire                       wr_en_i,
    input  wire                       wr_bank_i,
    input  wire [     `HL_TONE_W-1:0] wr_tone_i,
    input  wire [     `HL_QGRP_W-1:0] wr_qgrp_i,
    input  wire [     `HL_RGRP_W-1:0] wr_rgrp_i,
    input  wire                       set_done_i,
    input  wire                       set_done_bank_i,
    output wire [2*`HL_BANK_ST_W-1:0] bank_state_o,
    output wire [ 2*`HL_SET_ID_W-1:0] bank_set_o,
    output wire [    2*`HL_GEO_W-1:0] bank_nss_m1_o,
    output wire [    2*`HL_GEO_W-1:0] bank_nrx_m1_o,
    input  wire                       swap_i,
    input  wire                       swap_bank_i,
    input  wire [                1:0] free_i,
    input  wire                       adm_i,
    input  wire                       adm_bank_i,
    input  wire                       q_rd_i,
    input  wire                       q_bank_i,
    input  wire [     `HL_TONE_W-1:0] q_tone_i,
    output wire [     `HL_QGRP_W-1:0] q_data_o,
    output wire                       q_written_o,
    input  wire                       r_rd_i,
    input  wire                       r_bank_i,
    input  wire [     `HL_TONE_W-1:0] r_tone_i,
    output wire [     `HL_RGRP_W-1:0] r_data_o,
    input  wire                       sent_i,
    input  wire                       sent_bank_i,
    output wire                       ev_discard_o
);

  localparam BANKS = 2;
  localparam ADDR_W = $clog2(BANK_TONES);
  localparam ST_W = `HL_BANK_ST_W;
  localparam SET_W = `HL_SET_ID_W;
  localparam GEO_W = `HL_GEO_W;
  localparam CNT_W = `HL_CNT_W;

  // PACKED BANK WORDS
  // A bank word holds only the fields of the build's streams and lanes. Per-stream fields go
  // first, one block per field, then the pairs (i, j) with both streams present, then the tone
  // fields.
  localparam QH_W = 2 * `HL_QH_W;
  localparam CT_W = 2 * `HL_RTIL_W;
  localparam CO_W = 2 * `HL_ROFF_W;
  localparam STREAM_FIELDS = 8;
  localparam PAIRS = MAX_STREAMS * (MAX_STREAMS - 1) / 2;

  function integer stream_lsb;
    input integer field;
    begin
      case (field)
        0: stream_lsb = `HL_RGRP_RDIAG_LSB;
        1: stream_lsb = `HL_RGRP_RINV_LSB;
        2: stream_lsb = `HL_RGRP_SINRM_LSB;
        3: stream_lsb = `HL_RGRP_UNBM_LSB;
        4: stream_lsb = `HL_RGRP_SINRS_LSB;
        5: stream_lsb = `HL_RGRP_UNBS_LSB;
        6: stream_lsb = `HL_RGRP_PERM_LSB;
        default: stream_lsb = `HL_RGRP_RANK_LSB;
      endcase
    end
  endfunction

  function integer stream_width;
    input integer field;
    begin
      case (field)
        0: stream_width = `HL_RDIAG_W;
        1: stream_width = `HL_RINV_W;
        2: stream_width = `HL_SINR_W;
        3: stream_width = `HL_UNB_W;
        4: stream_width = `HL_SINR_W;
        5: stream_width = `HL_UNB_W;
        6: stream_width = `HL_PERM_W / 4;
        default: stream_width = 1;
      endcase
    end
  endfunction

  // bits of one stream in the fields before the given one
  function integer stream_offset;
    input integer field;
    integer f;
    begin
      stream_offset = 0;
      for (f = 0; f < field; f = f + 1) begin
        stream_offset = stream_offset + stream_width(f);
      end
    end
  endfunction

  // pair (i, j) in the full layout and in the packed one
  function integer full_pair;
    input integer i;
    input integer j;
    begin
      full_pair = i * (7 - i) / 2 + j - i - 1;
    end
  endfunction

  function integer packed_pair;
    input integer i;
    input integer j;
    begin
      packed_pair = i * (2 * MAX_STREAMS - 1 - i) / 2 + j - i - 1;
    end
  endfunction

  localparam PQ_EXP = MAX_STREAMS * MAX_RX * QH_W;
  localparam PQ_NSHIFT = PQ_EXP + `HL_EXP_W;
  localparam PQ_W = PQ_NSHIFT + `HL_NSHIFT_W;
  localparam PR_RTIL = MAX_STREAMS * stream_offset(STREAM_FIELDS);
  localparam PR_ROFF = PR_RTIL + PAIRS * CT_W;
  localparam PR_NINV = PR_ROFF + PAIRS * CO_W;
  localparam PR_SIGMA = PR_NINV + `HL_NINV_W;
  localparam PR_CLAMP = PR_SIGMA + `HL_SIGMA_W;
  localparam PR_W = PR_CLAMP + 1;

  // BANK STATE
  reg [BANKS*ST_W-1:0] state_reg;
  reg [BANKS*ST_W-1:0] state_next;
  reg [BANKS*SET_W-1:0] set_reg;
  reg [BANKS*SET_W-1:0] set_next;
  reg [BANKS*GEO_W-1:0] nss_m1_reg;
  reg [BANKS*GEO_W-1:0] nss_m1_next;
  reg [BANKS*GEO_W-1:0] nrx_m1_reg;
  reg [BANKS*GEO_W-1:0] nrx_m1_next;
  reg [BANKS*CNT_W-1:0] count_reg;  // vectors admitted and not yet sent
  reg [BANKS*CNT_W-1:0] count_next;
  reg discarded_reg;
  reg discarded_next;

  reg [BANKS-1:0] claimed;
  wire [BANKS-1:0] map_bit;

  // READ SIDE
  reg q_rd_reg;
  reg q_rd_next;
  reg q_rd_bank_reg;
  reg q_rd_bank_next;
  reg [ADDR_W-1:0] q_rd_addr_reg;
  reg [ADDR_W-1:0] q_rd_addr_next;
  reg r_rd_reg;
  reg r_rd_next;
  reg r_rd_bank_reg;
  reg r_rd_bank_next;
  reg [ADDR_W-1:0] r_rd_addr_reg;
  reg [ADDR_W-1:0] r_rd_addr_next;
  reg q_bank_reg;
  reg q_bank_next;
  reg r_bank_reg;
  reg r_bank_next;
  reg q_written_reg;
  reg q_written_next;

  wire [BANKS*PQ_W-1:0] q_rdata;
  wire [BANKS*PR_W-1:0] r_rdata;

  wire [ADDR_W-1:0] wr_addr = wr_tone_i[ADDR_W-1:0];
  wire [ADDR_W-1:0] q_addr = q_tone_i[ADDR_W-1:0];
  wire [ADDR_W-1:0] r_addr = r_tone_i[ADDR_W-1:0];

  // Tones at or above BANK_TONES never reach the memories, so the upper index bits go unused.
  generate
    if (ADDR_W < `HL_TONE_W) begin : g_narrow
      wire unused_tone_bits = ^{wr_tone_i[`HL_TONE_W-1:ADDR_W], q_tone_i[`HL_TONE_W-1:ADDR_W],
                                r_tone_i[`HL_TONE_W-1:ADDR_W]};
    end
  endgenerate

  wire bank0_free = state_reg[0+:ST_W] == `HL_BANK_FREE;
  wire bank1_free = state_reg[ST_W+:ST_W] == `HL_BANK_FREE;

  assign claim_ok_o = bank0_free | bank1_free;
  assign claim_bank_o = ~bank0_free;

  assign bank_state_o = state_reg;
  assign bank_set_o = set_reg;
  assign bank_nss_m1_o = nss_m1_reg;
  assign bank_nrx_m1_o = nrx_m1_reg;
  assign ev_discard_o = discarded_reg;

  wire [PQ_W-1:0] q_word = q_rdata[q_bank_reg*PQ_W+:PQ_W];
  wire [PR_W-1:0] r_word = r_rdata[r_bank_reg*PR_W+:PR_W];
  wire [PQ_W-1:0] q_write;
  wire [PR_W-1:0] r_write;
  wire [`HL_QGRP_W-1:0] q_full;
  wire [`HL_RGRP_W-1:0] r_full;

  assign q_data_o = q_full;
  assign q_written_o = q_written_reg;
  assign r_data_o = r_full;

  // PACK AND UNPACK
  // Absent fields are dropped on the write and read back as zero.
  genvar i;
  genvar j;
  genvar field;
  generate
    for (i = 0; i < 4; i = i + 1) begin : g_qrow
      for (j = 0; j < 4; j = j + 1) begin : g_qlane
        localparam FULL = (4 * i + j) * QH_W;
        if (i < MAX_STREAMS && j < MAX_RX) begin : g_kept
          localparam PACKED = (i * MAX_RX + j) * QH_W;
          assign q_write[PACKED+:QH_W] = wr_qgrp_i[FULL+:QH_W];
          assign q_full[FULL+:QH_W] = q_word[PACKED+:QH_W];
        end else begin : g_absent
          assign q_full[FULL+:QH_W] = {QH_W{1'b0}};
        end
      end
    end

    for (field = 0; field < STREAM_FIELDS; field = field + 1) begin : g_field
      localparam W = stream_width(field);
      localparam LSB = stream_lsb(field);
      localparam BASE = MAX_STREAMS * stream_offset(field);
      for (i = 0; i < 4; i = i + 1) begin : g_stream
        if (i < MAX_STREAMS) begin : g_kept
          assign r_write[BASE+i*W+:W] = wr_rgrp_i[LSB+i*W+:W];
          assign r_full[LSB+i*W+:W]   = r_word[BASE+i*W+:W];
        end else begin : g_absent
          assign r_full[LSB+i*W+:W] = {W{1'b0}};
        end
      end
    end

    for (i = 0; i < 3; i = i + 1) begin : g_prow
      for (j = i + 1; j < 4; j = j + 1) begin : g_pcol
        localparam FULL = full_pair(i, j);
        if (j < MAX_STREAMS) begin : g_kept
          localparam PACKED = packed_pair(i, j);
          assign r_write[PR_RTIL+PACKED*CT_W+:CT_W] = wr_rgrp_i[`HL_RGRP_RTIL_LSB+FULL*CT_W+:CT_W];
          assign r_write[PR_ROFF+PACKED*CO_W+:CO_W] = wr_rgrp_i[`HL_RGRP_ROFF_LSB+FULL*CO_W+:CO_W];
          assign r_full[`HL_RGRP_RTIL_LSB+FULL*CT_W+:CT_W] = r_word[PR_RTIL+PACKED*CT_W+:CT_W];
          assign r_full[`HL_RGRP_ROFF_LSB+FULL*CO_W+:CO_W] = r_word[PR_ROFF+PACKED*CO_W+:CO_W];
        end else begin : g_absent
          assign r_full[`HL_RGRP_RTIL_LSB+FULL*CT_W+:CT_W] = {CT_W{1'b0}};
          assign r_full[`HL_RGRP_ROFF_LSB+FULL*CO_W+:CO_W] = {CO_W{1'b0}};
        end
      end
    end

    if (MAX_STREAMS < 4 || MAX_RX < 4) begin : g_cut
      wire unused_fields = ^{wr_qgrp_i, wr_rgrp_i};
    end
  endgenerate

  assign q_write[PQ_EXP+:`HL_EXP_W] = wr_qgrp_i[`HL_QGRP_EXP_LSB+:`HL_EXP_W];
  assign q_write[PQ_NSHIFT+:`HL_NSHIFT_W] = wr_qgrp_i[`HL_QGRP_NSHIFT_LSB+:`HL_NSHIFT_W];
  assign q_full[`HL_QGRP_EXP_LSB+:`HL_EXP_W] = q_word[PQ_EXP+:`HL_EXP_W];
  assign q_full[`HL_QGRP_NSHIFT_LSB+:`HL_NSHIFT_W] = q_word[PQ_NSHIFT+:`HL_NSHIFT_W];
  assign r_write[PR_NINV+:`HL_NINV_W] = wr_rgrp_i[`HL_RGRP_NINV_LSB+:`HL_NINV_W];
  assign r_write[PR_SIGMA+:`HL_SIGMA_W] = wr_rgrp_i[`HL_RGRP_SIGMA_LSB+:`HL_SIGMA_W];
  assign r_write[PR_CLAMP] = wr_rgrp_i[`HL_RGRP_CLAMP_BIT];
  assign r_full[`HL_RGRP_NINV_LSB+:`HL_NINV_W] = r_word[PR_NINV+:`HL_NINV_W];
  assign r_full[`HL_RGRP_SIGMA_LSB+:`HL_SIGMA_W] = r_word[PR_SIGMA+:`HL_SIGMA_W];
  assign r_full[`HL_RGRP_CLAMP_BIT] = r_word[PR_CLAMP];

  // WRITE STAGE
  // Record writes and set completion are registered together, so a bank turns ready only
  // after its last record has reached the macros.
  reg wr_valid_reg;
  reg wr_valid_next;
  reg wr_bank_reg;
  reg wr_bank_next;
  reg [ADDR_W-1:0] wr_addr_reg;
  reg [ADDR_W-1:0] wr_addr_next;
  reg [PQ_W-1:0] wr_q_reg;
  reg [PQ_W-1:0] wr_q_next;
  reg [PR_W-1:0] wr_r_reg;
  reg [PR_W-1:0] wr_r_next;
  reg done_reg;
  reg done_next;
  reg done_bank_reg;
  reg done_bank_next;

  always @(*) begin
    wr_valid_next = wr_en_i;
    wr_bank_next = wr_bank_reg;
    wr_addr_next = wr_addr_reg;
    wr_q_next = wr_q_reg;
    wr_r_next = wr_r_reg;
    if (wr_en_i) begin
      wr_bank_next = wr_bank_i;
      wr_addr_next = wr_addr;
      wr_q_next = q_write;
      wr_r_next = r_write;
    end
    done_next = set_done_i;
    done_bank_next = set_done_bank_i;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_valid_reg <= 1'b0;
      done_reg <= 1'b0;
    end else begin
      wr_valid_reg <= wr_valid_next;
      done_reg <= done_next;
    end
  end

  always @(posedge clk) begin
    wr_bank_reg <= wr_bank_next;
    wr_addr_reg <= wr_addr_next;
    wr_q_reg <= wr_q_next;
    wr_r_reg <= wr_r_next;
    done_bank_reg <= done_bank_next;
  end

  // TRANSITIONS
  integer b;
  reg [ST_W-1:0] state;
  reg [ST_W-1:0] other;
  reg [CNT_W-1:0] count;
  reg swap_in;
  reg swap_out;

  always @(*) begin
    state_next = state_reg;
    set_next = set_reg;
    nss_m1_next = nss_m1_reg;
    nrx_m1_next = nrx_m1_reg;
    count_next = count_reg;
    discarded_next = 1'b0;
    claimed = {BANKS{1'b0}};

    for (b = 0; b < BANKS; b = b + 1) begin
      state = state_reg[b*ST_W+:ST_W];
      other = state_reg[(BANKS-1-b)*ST_W+:ST_W];

      // drain count
      count = count_reg[b*CNT_W+:CNT_W];
      if (adm_i && adm_bank_i == b[0]) begin
        count = count + 1'b1;
      end
      if (sent_i && sent_bank_i == b[0]) begin
        count = count - 1'b1;
      end
      count_next[b*CNT_W+:CNT_W] = count;

      swap_in = swap_i && swap_bank_i == b[0] && state == `HL_BANK_READY;
      swap_out = swap_i && swap_bank_i != b[0] && other == `HL_BANK_READY;

      case (state)
        `HL_BANK_FREE: begin
          if (claim_i && claim_bank_o == b[0]) begin
            state_next[b*ST_W+:ST_W] = `HL_BANK_WRITING;
            set_next[b*SET_W+:SET_W] = claim_set_i;
            nss_m1_next[b*GEO_W+:GEO_W] = claim_nss_m1_i;
            nrx_m1_next[b*GEO_W+:GEO_W] = claim_nrx_m1_i;
            claimed[b] = 1'b1;
          end
        end
        `HL_BANK_WRITING: begin
          if (done_reg && done_bank_reg == b[0]) begin
            state_next[b*ST_W+:ST_W] = `HL_BANK_READY;
          end
        end
        `HL_BANK_READY: begin
          if (swap_in) begin
            state_next[b*ST_W+:ST_W] = `HL_BANK_READING;
          end else if (discard_i || free_i[b]) begin
            state_next[b*ST_W+:ST_W] = `HL_BANK_FREE;
            discarded_next = discarded_next | discard_i;
          end
        end
        `HL_BANK_READING: begin
          if (swap_out) begin
            state_next[b*ST_W+:ST_W] = count == {CNT_W{1'b0}} ? `HL_BANK_FREE : `HL_BANK_DRAINING;
          end
        end
        `HL_BANK_DRAINING: begin
          if (count == {CNT_W{1'b0}}) begin
            state_next[b*ST_W+:ST_W] = `HL_BANK_FREE;
          end
        end
        default: begin
          state_next[b*ST_W+:ST_W] = `HL_BANK_FREE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= {BANKS * ST_W{1'b0}};
      set_reg <= {BANKS * SET_W{1'b0}};
      nss_m1_reg <= {BANKS * GEO_W{1'b0}};
      nrx_m1_reg <= {BANKS * GEO_W{1'b0}};
      count_reg <= {BANKS * CNT_W{1'b0}};
      discarded_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      set_reg <= set_next;
      nss_m1_reg <= nss_m1_next;
      nrx_m1_reg <= nrx_m1_next;
      count_reg <= count_next;
      discarded_reg <= discarded_next;
    end
  end

  // READ REQUESTS
  // Requests are registered before they reach the macros, so a group arrives two
  // cycles after its request.
  always @(*) begin
    q_rd_next = q_rd_i;
    q_rd_bank_next = q_bank_i;
    q_rd_addr_next = q_addr;
    r_rd_next = r_rd_i;
    r_rd_bank_next = r_bank_i;
    r_rd_addr_next = r_addr;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      q_rd_reg <= 1'b0;
      r_rd_reg <= 1'b0;
    end else begin
      q_rd_reg <= q_rd_next;
      r_rd_reg <= r_rd_next;
    end
  end

  always @(posedge clk) begin
    q_rd_bank_reg <= q_rd_bank_next;
    q_rd_addr_reg <= q_rd_addr_next;
    r_rd_bank_reg <= r_rd_bank_next;
    r_rd_addr_reg <= r_rd_addr_next;
  end

  // READ SELECT
  always @(*) begin
    q_bank_next = q_bank_reg;
    r_bank_next = r_bank_reg;
    q_written_next = q_written_reg;
    if (q_rd_reg) begin
      q_bank_next = q_rd_bank_reg;
      q_written_next = map_bit[q_rd_bank_reg];
    end
    if (r_rd_reg) begin
      r_bank_next = r_rd_bank_reg;
    end
  end

  always @(posedge clk) begin
    q_bank_reg <= q_bank_next;
    r_bank_reg <= r_bank_next;
    q_written_reg <= q_written_next;
  end

  // RECORD MEMORIES
  // A write wins over a read of the same bank; the read then returns the held word.
  genvar g;
  generate
    for (g = 0; g < BANKS; g = g + 1) begin : g_bank
      wire write = wr_valid_reg && wr_bank_reg == g;
      wire q_read = q_rd_reg && q_rd_bank_reg == g;
      wire r_read = r_rd_reg && r_rd_bank_reg == g;

      // written map, cleared by the claim and set by every record write
      reg [BANK_TONES-1:0] map_reg;
      reg [BANK_TONES-1:0] map_next;

      always @(*) begin
        map_next = map_reg;
        if (claimed[g]) begin
          map_next = {BANK_TONES{1'b0}};
        end
        if (write) begin
          map_next[wr_addr_reg] = 1'b1;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          map_reg <= {BANK_TONES{1'b0}};
        end else begin
          map_reg <= map_next;
        end
      end

      assign map_bit[g] = map_reg[q_rd_addr_reg];

      hl_ram_sp #(
          .WIDTH(PQ_W),
          .DEPTH(BANK_TONES)
      ) u_qram (
          .clk    (clk),
          .ce_i   (write | q_read),
          .we_i   (write),
          .addr_i (write ? wr_addr_reg : q_rd_addr_reg),
          .wdata_i(wr_q_reg),
          .rdata_o(q_rdata[g*PQ_W+:PQ_W])
      );

      hl_ram_sp #(
          .WIDTH(PR_W),
          .DEPTH(BANK_TONES)
      ) u_rram (
          .clk    (clk),
          .ce_i   (write | r_read),
          .we_i   (write),
          .addr_i (write ? wr_addr_reg : r_rd_addr_reg),
          .wdata_i(wr_r_reg),
          .rdata_o(r_rdata[g*PR_W+:PR_W])
      );
    end
  endgenerate

endmodule
