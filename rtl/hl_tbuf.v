// Two channel banks: state, claim, drain count, written map and record memories.
`include "hl_defs.vh"

module hl_tbuf #(
    parameter BANK_TONES = 2048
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
    output wire [                3:0] bank_nss_m1_o,
    output wire [                3:0] bank_nrx_m1_o,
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
  localparam GEO_W = 2;
  localparam CNT_W = `HL_CNT_W;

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
  reg q_bank_reg;
  reg q_bank_next;
  reg r_bank_reg;
  reg r_bank_next;
  reg q_written_reg;
  reg q_written_next;

  wire [BANKS*`HL_QGRP_W-1:0] q_rdata;
  wire [BANKS*`HL_RGRP_W-1:0] r_rdata;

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

  assign q_data_o = q_rdata[q_bank_reg*`HL_QGRP_W+:`HL_QGRP_W];
  assign q_written_o = q_written_reg;
  assign r_data_o = r_rdata[r_bank_reg*`HL_RGRP_W+:`HL_RGRP_W];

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
          if (set_done_i && set_done_bank_i == b[0]) begin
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

  // READ SELECT
  always @(*) begin
    q_bank_next = q_bank_reg;
    r_bank_next = r_bank_reg;
    q_written_next = q_written_reg;
    if (q_rd_i) begin
      q_bank_next = q_bank_i;
      q_written_next = map_bit[q_bank_i];
    end
    if (r_rd_i) begin
      r_bank_next = r_bank_i;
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
      wire write = wr_en_i && wr_bank_i == g;
      wire q_read = q_rd_i && q_bank_i == g;
      wire r_read = r_rd_i && r_bank_i == g;

      // written map, cleared by the claim and set by every record write
      reg [BANK_TONES-1:0] map_reg;
      reg [BANK_TONES-1:0] map_next;

      always @(*) begin
        map_next = map_reg;
        if (claimed[g]) begin
          map_next = {BANK_TONES{1'b0}};
        end
        if (write) begin
          map_next[wr_addr] = 1'b1;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          map_reg <= {BANK_TONES{1'b0}};
        end else begin
          map_reg <= map_next;
        end
      end

      assign map_bit[g] = map_reg[q_addr];

      hl_ram_sp #(
          .WIDTH(`HL_QGRP_W),
          .DEPTH(BANK_TONES)
      ) u_qram (
          .clk    (clk),
          .ce_i   (write | q_read),
          .we_i   (write),
          .addr_i (write ? wr_addr : q_addr),
          .wdata_i(wr_qgrp_i),
          .rdata_o(q_rdata[g*`HL_QGRP_W+:`HL_QGRP_W])
      );

      hl_ram_sp #(
          .WIDTH(`HL_RGRP_W),
          .DEPTH(BANK_TONES)
      ) u_rram (
          .clk    (clk),
          .ce_i   (write | r_read),
          .we_i   (write),
          .addr_i (write ? wr_addr : r_addr),
          .wdata_i(wr_rgrp_i),
          .rdata_o(r_rdata[g*`HL_RGRP_W+:`HL_RGRP_W])
      );
    end
  endgenerate

endmodule
