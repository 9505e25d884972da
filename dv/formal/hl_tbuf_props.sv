`include "hl_defs.vh"

// hl_tbuf together with hl_rot, which issues every bank read, so that the
// admission discipline comes from the RTL and not from an assumption.
module hl_tbuf_props #(
    parameter BANK_TONES = 256,
    parameter SEND_DELAY = `HL_LAT_LIN,
    // 1: bank state properties, 2: properties that count vectors in flight,
    // 0: both
    parameter GROUP = 0
) (
    input wire clk,
    input wire rst_n,

    // channel path side
    input wire                     claim_i,
    input wire [              1:0] claim_nss_m1_i,
    input wire [              1:0] claim_nrx_m1_i,
    input wire [ `HL_SET_ID_W-1:0] claim_set_i,
    input wire                     discard_i,
    input wire                     wr_en_i,
    input wire                     wr_bank_i,
    input wire [   `HL_TONE_W-1:0] wr_tone_i,
    input wire                     set_done_i,
    input wire                     set_done_bank_i,

    // receive side
    input wire                       s_rx_tvalid,
    input wire [`HL_AXIS_DATA_W-1:0] s_rx_tdata,
    input wire [ `HL_RX_TUSER_W-1:0] s_rx_tuser,
    input wire                       s_rx_tlast,
    input wire [       `HL_MW_W-1:0] mode_next,
    input wire [       `HL_MW_W-1:0] mode_active,
    input wire [               15:0] swap_wait,

    // output buffer side: which eligible vector class leaves
    input wire       send_i,
    input wire [1:0] send_cls_i
);

  wire                        claim_ok;
  wire                        claim_bank;
  wire [2*`HL_BANK_ST_W-1:0]  bank_state;
  wire [ 2*`HL_SET_ID_W-1:0]  bank_set;
  wire [                3:0]  bank_nss_m1;
  wire [                3:0]  bank_nrx_m1;
  wire                        swap;
  wire                        swap_bank;
  wire [                1:0]  rule_free;
  wire                        adm_tagged;
  wire                        adm_bank;
  wire                        q_rd;
  wire                        q_bank;
  wire [     `HL_TONE_W-1:0]  q_tone;
  wire [     `HL_QGRP_W-1:0]  q_data;
  wire                        q_written;
  wire                        r_rd;
  wire                        r_bank;
  wire [     `HL_TONE_W-1:0]  r_tone;
  wire [     `HL_RGRP_W-1:0]  r_data;
  wire                        ev_csi_discard;
  wire                        s_rx_tready;
  wire                        sop_admit;
  wire                        adm_any;
  wire                        adm_tree;
  wire                        vec_valid;
  wire [      `HL_CTX_W-1:0]  vec_ctx;
  wire [       `HL_YR_W-1:0]  vec_yr;
  wire [     `HL_RGRP_W-1:0]  vec_rgrp;
  wire                        ev_err_vec;
  wire                        ev_discard;
  wire                        ev_flag;
  wire                        ev_giveup;
  wire                        ev_sat_in;

  // record contents do not matter for bank control
  (* anyseq *) wire [`HL_QGRP_W-1:0] wr_qgrp;
  (* anyseq *) wire [`HL_RGRP_W-1:0] wr_rgrp;

  // CREDIT RETURN MODEL
  wire sent;
  wire sent_tagged;
  wire sent_bank;

  hl_tbuf #(
      .BANK_TONES(BANK_TONES)
  ) u_tbuf (
      .clk            (clk),
      .rst_n          (rst_n),
      .claim_ok_o     (claim_ok),
      .claim_bank_o   (claim_bank),
      .claim_i        (claim_i),
      .claim_nss_m1_i (claim_nss_m1_i),
      .claim_nrx_m1_i (claim_nrx_m1_i),
      .claim_set_i    (claim_set_i),
      .discard_i      (discard_i),
      .wr_en_i        (wr_en_i),
      .wr_bank_i      (wr_bank_i),
      .wr_tone_i      (wr_tone_i),
      .wr_qgrp_i      (wr_qgrp),
      .wr_rgrp_i      (wr_rgrp),
      .set_done_i     (set_done_i),
      .set_done_bank_i(set_done_bank_i),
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

  hl_rot #(
      .BANK_TONES(BANK_TONES)
  ) u_rot (
`include "dv/formal/hl_rot_map.svh"
  );

  // BANK STATES
  wire [`HL_BANK_ST_W-1:0] st0 = bank_state[0+:`HL_BANK_ST_W];
  wire [`HL_BANK_ST_W-1:0] st1 = bank_state[`HL_BANK_ST_W+:`HL_BANK_ST_W];
  wire [`HL_BANK_ST_W-1:0] q_st = q_bank ? st1 : st0;
  wire [`HL_BANK_ST_W-1:0] r_st = r_bank ? st1 : st0;
  wire [`HL_BANK_ST_W-1:0] claim_st = claim_bank ? st1 : st0;
  wire [`HL_BANK_ST_W-1:0] done_st = set_done_bank_i ? st1 : st0;

  // HL_OUT STAND-IN
  // A vector can leave SEND_DELAY cycles after its admission at the earliest.
  // Eligible vectors are counted per class (0: untagged, 2: tagged bank 0,
  // 3: tagged bank 1) and may leave in any order, which covers the in-order
  // hl_out.
  reg  [SEND_DELAY-1:0] dl_v = {SEND_DELAY{1'b0}};
  reg  [SEND_DELAY-1:0] dl_t = {SEND_DELAY{1'b0}};
  reg  [SEND_DELAY-1:0] dl_b = {SEND_DELAY{1'b0}};
  reg  [           6:0] elig_u = 7'd0;
  reg  [           6:0] elig_0 = 7'd0;
  reg  [           6:0] elig_1 = 7'd0;
  wire                  arrive = dl_v[SEND_DELAY-1];
  wire                  arrive_t = dl_t[SEND_DELAY-1];
  wire                  arrive_b = dl_b[SEND_DELAY-1];

  assign sent        = send_i;
  assign sent_tagged = send_cls_i[1];
  assign sent_bank   = send_cls_i[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      dl_v   <= {SEND_DELAY{1'b0}};
      dl_t   <= {SEND_DELAY{1'b0}};
      dl_b   <= {SEND_DELAY{1'b0}};
      elig_u <= 7'd0;
      elig_0 <= 7'd0;
      elig_1 <= 7'd0;
    end else begin
      dl_v   <= {dl_v[SEND_DELAY-2:0], adm_any};
      dl_t   <= {dl_t[SEND_DELAY-2:0], adm_tagged};
      dl_b   <= {dl_b[SEND_DELAY-2:0], adm_bank};
      elig_u <= elig_u + {6'd0, arrive && !arrive_t}
              - {6'd0, send_i && send_cls_i == 2'd0};
      elig_0 <= elig_0 + {6'd0, arrive && arrive_t && !arrive_b}
              - {6'd0, send_i && send_cls_i == 2'd2};
      elig_1 <= elig_1 + {6'd0, arrive && arrive_t && arrive_b}
              - {6'd0, send_i && send_cls_i == 2'd3};
    end
  end

  // REFERENCE STATE
  reg                     first = 1'b1;
  reg                     rst_n_q = 1'b0;
  reg [`HL_BANK_ST_W-1:0] st0_q = `HL_BANK_FREE;
  reg [`HL_BANK_ST_W-1:0] st1_q = `HL_BANK_FREE;
  reg                     claimed_q = 1'b0;
  reg                     claim_bank_q = 1'b0;
  reg [              7:0] infl_0 = 8'd0;
  reg [              7:0] infl_1 = 8'd0;
  reg                     q_rd_q = 1'b0;  // requests as the macros see them
  reg                     q_bank_q = 1'b0;
  reg                     r_rd_q = 1'b0;
  reg                     r_bank_q = 1'b0;

  always @(posedge clk) begin
    first        <= 1'b0;
    rst_n_q      <= rst_n;
    st0_q        <= st0;
    st1_q        <= st1;
    claimed_q    <= claim_i && claim_ok;
    claim_bank_q <= claim_bank;
    q_rd_q       <= rst_n && q_rd;
    q_bank_q     <= q_bank;
    r_rd_q       <= rst_n && r_rd;
    r_bank_q     <= r_bank;
    if (!rst_n) begin
      infl_0 <= 8'd0;
      infl_1 <= 8'd0;
    end else begin
      infl_0 <= infl_0 + {7'd0, adm_tagged && !adm_bank} - {7'd0, sent && sent_tagged && !sent_bank};
      infl_1 <= infl_1 + {7'd0, adm_tagged && adm_bank} - {7'd0, sent && sent_tagged && sent_bank};
    end
  end

  // ASSUMPTIONS
  // the run starts in reset; bank state is unknown until that reset acts
  // and the checks start in the cycle after it
  assume property (@(posedge clk) !first || !rst_n);
  // hl_out sends only admitted vectors, never before SEND_DELAY cycles
  assume property (@(posedge clk) !(send_i && send_cls_i == 2'd0) || elig_u != 7'd0);
  assume property (@(posedge clk) !(send_i && send_cls_i == 2'd2) || elig_0 != 7'd0);
  assume property (@(posedge clk) !(send_i && send_cls_i == 2'd3) || elig_1 != 7'd0);
  assume property (@(posedge clk) !(send_i && send_cls_i == 2'd1));
  // hl_csi claims only while hl_tbuf offers a free bank
  assume property (@(posedge clk) !claim_i || claim_ok);
  // hl_qrd completes only the set of a bank that its claim made writing
  assume property (@(posedge clk) !set_done_i || done_st == `HL_BANK_WRITING);
  // hl_ctl refuses DET = 3
  assume property (@(posedge clk) mode_next[`HL_MW_DET_LSB+:2] != 2'd3);
  assume property (@(posedge clk) mode_active[`HL_MW_DET_LSB+:2] != 2'd3);

  localparam STATE = GROUP != 2;
  localparam COUNT = GROUP != 1;

  generate
    if (STATE) begin : g_state
      // READS ONLY FROM FILLED BANKS
      ap_q_rd_filled : assert property (@(posedge clk)
          !(rst_n && q_rd && (q_st == `HL_BANK_FREE || q_st == `HL_BANK_WRITING)));
      ap_q_macro_filled : assert property (@(posedge clk)
          !(rst_n && q_rd_q && ((q_bank_q ? st1 : st0) == `HL_BANK_FREE ||
                                (q_bank_q ? st1 : st0) == `HL_BANK_WRITING)));

      // ONE READING BANK
      ap_one_reading : assert property (@(posedge clk)
          first || !(st0 == `HL_BANK_READING && st1 == `HL_BANK_READING));

      // CLAIMS TAKE FREE BANKS ONLY
      ap_claim_free : assert property (@(posedge clk)
          !(rst_n && claim_i && claim_ok && claim_st != `HL_BANK_FREE));
      ap_claim_writing : assert property (@(posedge clk)
          !(rst_n && rst_n_q && claimed_q && (claim_bank_q ? st1 : st0) != `HL_BANK_WRITING));
    end
    if (COUNT) begin : g_count
      // R group reads trail the admission, so they depend on the drain count
      ap_r_rd_filled : assert property (@(posedge clk)
          !(rst_n && r_rd && (r_st == `HL_BANK_FREE || r_st == `HL_BANK_WRITING)));
      ap_r_macro_filled : assert property (@(posedge clk)
          !(rst_n && r_rd_q && ((r_bank_q ? st1 : st0) == `HL_BANK_FREE ||
                                (r_bank_q ? st1 : st0) == `HL_BANK_WRITING)));

      // DRAIN ENDS ONLY WHEN NOTHING IS IN FLIGHT
      ap_drain0 : assert property (@(posedge clk)
          !(rst_n_q && st0_q == `HL_BANK_DRAINING && st0 == `HL_BANK_FREE && infl_0 != 8'd0));
      ap_drain1 : assert property (@(posedge clk)
          !(rst_n_q && st1_q == `HL_BANK_DRAINING && st1 == `HL_BANK_FREE && infl_1 != 8'd0));

      // A SET NEVER STARTS ON A BANK THAT A VECTOR CAN STILL READ
      ap_claim_idle : assert property (@(posedge clk)
          !(rst_n && claim_i && claim_ok && (claim_bank ? infl_1 : infl_0) != 8'd0));
    end
  endgenerate

  // REACHABILITY
  // Drain ends of each bank, counted up to two.
  reg [1:0] drains_0 = 2'd0;
  reg [1:0] drains_1 = 2'd0;

  always @(posedge clk) begin
    if (rst_n_q && st0_q == `HL_BANK_DRAINING && st0 == `HL_BANK_FREE && drains_0 != 2'd2) begin
      drains_0 <= drains_0 + 2'd1;
    end
    if (rst_n_q && st1_q == `HL_BANK_DRAINING && st1 == `HL_BANK_FREE && drains_1 != 2'd2) begin
      drains_1 <= drains_1 + 2'd1;
    end
  end

  cp_two_drains : cover property (@(posedge clk) drains_0 == 2'd2 && drains_1 == 2'd2);
  cp_drain_end : cover property (@(posedge clk)
      rst_n_q && st0_q == `HL_BANK_DRAINING && st0 == `HL_BANK_FREE);
  cp_r_rd_draining : cover property (@(posedge clk)
      rst_n && r_rd && r_st == `HL_BANK_DRAINING);
  cp_claim_while_reading : cover property (@(posedge clk)
      rst_n && claim_i && claim_ok && claim_bank && st1_q == `HL_BANK_FREE && st0 == `HL_BANK_READING);

endmodule
