module tb_tbuf_small;

  localparam int WATCHDOG = 200000;

  logic clk = 0;
  logic done_large;
  logic done_small;
  int   errors_large;
  int   errors_small;
  int   cycles = 0;

  always #5 clk = ~clk;

  bind hl_tbuf hl_tbuf_checker #(
      .BANK_TONES(BANK_TONES)
  ) u_checker (
      .clk            (clk),
      .rst_n          (rst_n),
      .claim_ok_o     (claim_ok_o),
      .claim_bank_o   (claim_bank_o),
      .claim_i        (claim_i),
      .claim_nss_m1_i (claim_nss_m1_i),
      .claim_nrx_m1_i (claim_nrx_m1_i),
      .claim_set_i    (claim_set_i),
      .discard_i      (discard_i),
      .wr_en_i        (wr_en_i),
      .wr_bank_i      (wr_bank_i),
      .wr_tone_i      (wr_tone_i),
      .wr_qgrp_i      (wr_qgrp_i),
      .wr_rgrp_i      (wr_rgrp_i),
      .set_done_i     (set_done_i),
      .set_done_bank_i(set_done_bank_i),
      .bank_state_o   (bank_state_o),
      .bank_set_o     (bank_set_o),
      .bank_nss_m1_o  (bank_nss_m1_o),
      .bank_nrx_m1_o  (bank_nrx_m1_o),
      .swap_i         (swap_i),
      .swap_bank_i    (swap_bank_i),
      .free_i         (free_i),
      .adm_i          (adm_i),
      .adm_bank_i     (adm_bank_i),
      .q_rd_i         (q_rd_i),
      .q_bank_i       (q_bank_i),
      .q_tone_i       (q_tone_i),
      .q_data_o       (q_data_o),
      .q_written_o    (q_written_o),
      .r_rd_i         (r_rd_i),
      .r_bank_i       (r_bank_i),
      .r_tone_i       (r_tone_i),
      .r_data_o       (r_data_o),
      .sent_i         (sent_i),
      .sent_bank_i    (sent_bank_i),
      .ev_discard_o   (ev_discard_o)
  );

  tb_tbuf_lane #(
      .BANK_TONES (256),
      .MAX_STREAMS(2),
      .MAX_RX     (2),
      .SEED       (29)
  ) u_small (
      .clk   (clk),
      .done  (done_small),
      .errors(errors_small)
  );

  tb_tbuf_lane #(
      .BANK_TONES (2048),
      .MAX_STREAMS(3),
      .MAX_RX     (4),
      .SEED       (41)
  ) u_large (
      .clk   (clk),
      .done  (done_large),
      .errors(errors_large)
  );

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("RESULT: FAIL watchdog after %0d cycles", cycles);
      $finish;
    end
  end

  initial begin
    repeat (2) @(posedge clk);
    wait (done_large === 1'b1 && done_small === 1'b1);
    if (errors_large + errors_small == 0) $display("RESULT: PASS");
    else $display("RESULT: FAIL %0d errors", errors_large + errors_small);
    $finish;
  end

endmodule
