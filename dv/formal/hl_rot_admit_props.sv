`include "hl_defs.vh"

module hl_rot_admit_props #(
    parameter BANK_TONES = 256
) (
    input wire clk,
    input wire rst_n,

    input wire                      s_rx_tvalid,
    input wire [`HL_RX_TUSER_W-1:0] s_rx_tuser,
    input wire                      s_rx_tlast,

    input wire [`HL_MW_W-1:0] mode_next_i,
    input wire [`HL_MW_W-1:0] mode_active_i,
    input wire [        15:0] swap_wait_i,

    input wire [2*`HL_BANK_ST_W-1:0] bank_state_i,
    input wire [ 2*`HL_SET_ID_W-1:0] bank_set_i,
    input wire [                3:0] bank_nss_m1_i,
    input wire [                3:0] bank_nrx_m1_i,

    input wire sent_i
);

  wire                      s_rx_tready;
  wire                      sop_admit;
  wire                      swap;
  wire                      swap_bank;
  wire [               1:0] free;
  wire                      adm_tagged;
  wire                      adm_bank;
  wire                      q_rd;
  wire                      q_bank;
  wire [    `HL_TONE_W-1:0] q_tone;
  wire                      adm_any;
  wire                      adm_tree;
  wire [     `HL_CTX_W-1:0] adm_ctx;
  wire                      ev_discard;
  wire                      ev_flag;
  wire                      ev_giveup;

  hl_rot_admit #(
      .BANK_TONES(BANK_TONES)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_rx_tvalid  (s_rx_tvalid),
      .s_rx_tready  (s_rx_tready),
      .s_rx_tuser   (s_rx_tuser),
      .s_rx_tlast   (s_rx_tlast),
      .mode_next_i  (mode_next_i),
      .mode_active_i(mode_active_i),
      .sop_admit_o  (sop_admit),
      .swap_wait_i  (swap_wait_i),
      .bank_state_i (bank_state_i),
      .bank_set_i   (bank_set_i),
      .bank_nss_m1_i(bank_nss_m1_i),
      .bank_nrx_m1_i(bank_nrx_m1_i),
      .swap_o       (swap),
      .swap_bank_o  (swap_bank),
      .free_o       (free),
      .adm_tagged_o (adm_tagged),
      .adm_bank_o   (adm_bank),
      .q_rd_o       (q_rd),
      .q_bank_o     (q_bank),
      .q_tone_o     (q_tone),
      .sent_i       (sent_i),
      .adm_any_o    (adm_any),
      .adm_tree_o   (adm_tree),
      .adm_ctx_o    (adm_ctx),
      .ev_discard_o (ev_discard),
      .ev_flag_o    (ev_flag),
      .ev_giveup_o  (ev_giveup)
  );

  // CLASS OF THE PRESENTED BEAT
  wire       sop = s_rx_tuser[`HL_RX_SOP_BIT];
  wire [1:0] det = sop ? mode_next_i[`HL_MW_DET_LSB+:2] : mode_active_i[`HL_MW_DET_LSB+:2];
  wire       tree = det == `HL_DET_KBEST;
  wire       hs = s_rx_tvalid && s_rx_tready;

  // REFERENCE STATE
  reg       first = 1'b1;
  reg       rst_n_q = 1'b0;
  reg       hs_q = 1'b0;
  reg [7:0] out_cnt = 8'd0;
  reg       tree_seen = 1'b0;
  reg [6:0] since_tree = 7'd0;

  always @(posedge clk) begin
    first   <= 1'b0;
    rst_n_q <= rst_n;
    hs_q    <= hs;
    if (!rst_n) begin
      out_cnt    <= 8'd0;
      tree_seen  <= 1'b0;
      since_tree <= 7'd0;
    end else begin
      out_cnt <= out_cnt + {7'd0, hs} - {7'd0, sent_i};
      if (hs && tree) begin
        tree_seen  <= 1'b1;
        since_tree <= 7'd1;
      end else if (since_tree != 7'd127) begin
        since_tree <= since_tree + 7'd1;
      end
    end
  end

  // ASSUMPTIONS
  // the run starts in reset
  assume property (@(posedge clk) !first || !rst_n);
  // hl_out sends only vectors that were admitted and have not left yet
  assume property (@(posedge clk) !sent_i || out_cnt != 8'd0);
  // hl_ctl refuses DET = 3, so neither mode word carries it
  assume property (@(posedge clk) mode_next_i[`HL_MW_DET_LSB+:2] != 2'd3);
  assume property (@(posedge clk) mode_active_i[`HL_MW_DET_LSB+:2] != 2'd3);

  // READY AROUND RESET AND AFTER A HANDSHAKE
  ap_tready_reset : assert property (@(posedge clk) !s_rx_tready || (rst_n && rst_n_q));
  ap_tready_after_hs : assert property (@(posedge clk) !(s_rx_tready && hs_q));

  // OUTSTANDING COUNT
  ap_out_max : assert property (@(posedge clk) out_cnt <= 8'd64);
  ap_out_lin : assert property (@(posedge clk) !(hs && !tree && out_cnt >= 8'd32));
  ap_out_tree : assert property (@(posedge clk) !(hs && tree && out_cnt >= 8'd64));

  // TREE TO LINEAR GAP
  ap_gap : assert property (@(posedge clk) !(hs && !tree && tree_seen && since_tree < 7'(`HL_GAP_TREE_LIN)));

  // ADMISSION OUTPUTS
  ap_adm_any : assert property (@(posedge clk) !rst_n || adm_any == hs);
  ap_adm_tree : assert property (@(posedge clk) !hs || adm_tree == tree);

  // REACHABILITY
  cp_tree : cover property (@(posedge clk) hs && tree);
  cp_gap_end : cover property (@(posedge clk) hs && !tree && tree_seen && since_tree == 7'(`HL_GAP_TREE_LIN));

endmodule
