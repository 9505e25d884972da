`timescale 1ns / 1ps
`include "hl_defs.vh"

module tb_qrd #(
    parameter MAX_STREAMS = 4,
    parameter MAX_RX = 4
);
  import hl_model_pkg::*;

  localparam MAX_TONES = 4096;
  localparam WORD_W = 573;
  localparam SPACING = 4;
  localparam IDLE_LIMIT = 4000;
  localparam DRAIN = 400;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic tone_valid = 1'b0;
  logic tone_real = 1'b0;
  logic tone_last = 1'b0;
  logic [`HL_TONE_W-1:0] tone_index = '0;
  logic tone_bank = 1'b0;
  logic [`HL_HMAT_W-1:0] tone_h = '0;
  logic [`HL_EXP_W-1:0] tone_exp = '0;
  logic [`HL_SIGMA_W-1:0] tone_sigma = '0;
  logic [`HL_NSHIFT_W-1:0] tone_nshift = '0;
  logic [`HL_SIGMA_W-1:0] tone_sn = '0;
  logic tone_clamp = 1'b0;
  logic [1:0] tone_nss_m1 = '0;
  logic [1:0] tone_nrx_m1 = '0;

  wire wr_en;
  wire wr_bank;
  wire [`HL_TONE_W-1:0] wr_tone;
  wire [`HL_QGRP_W-1:0] wr_qgrp;
  wire [`HL_RGRP_W-1:0] wr_rgrp;
  wire set_done;
  wire set_done_bank;
  wire ev_rank;

  hl_qrd #(
      .MAX_STREAMS(MAX_STREAMS),
      .MAX_RX     (MAX_RX)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .tone_valid_i   (tone_valid),
      .tone_real_i    (tone_real),
      .tone_last_i    (tone_last),
      .tone_index_i   (tone_index),
      .tone_bank_i    (tone_bank),
      .tone_h_i       (tone_h),
      .tone_exp_i     (tone_exp),
      .tone_sigma_i   (tone_sigma),
      .tone_nshift_i  (tone_nshift),
      .tone_sn_i      (tone_sn),
      .tone_clamp_i   (tone_clamp),
      .tone_nss_m1_i  (tone_nss_m1),
      .tone_nrx_m1_i  (tone_nrx_m1),
      .wr_en_o        (wr_en),
      .wr_bank_o      (wr_bank),
      .wr_tone_o      (wr_tone),
      .wr_qgrp_o      (wr_qgrp),
      .wr_rgrp_o      (wr_rgrp),
      .set_done_o     (set_done),
      .set_done_bank_o(set_done_bank),
      .ev_rank_o      (ev_rank)
  );

  logic [WORD_W-1:0] words[MAX_TONES];
  int tones;
  int sets;
  int sent = 0;
  int written = 0;
  int done = 0;
  int ranks = 0;
  longint cycle = 0;
  longint last_activity = 0;
  string build;
  int log_file;

  always @(posedge clk) cycle <= cycle + 1;

  // MONITOR
  always @(posedge clk) begin
    if (rst_n) begin
      if (wr_en) begin
        $fdisplay(log_file, "W %0d %0d %0d %h %h", cycle, wr_bank, wr_tone, wr_qgrp, wr_rgrp);
        written++;
        last_activity = cycle;
      end
      if (set_done) begin
        $fdisplay(log_file, "D %0d %0d", cycle, set_done_bank);
        done++;
        last_activity = cycle;
      end
      if (ev_rank) begin
        $fdisplay(log_file, "K %0d", cycle);
        ranks++;
      end
    end
  end

  // WORKING R
  // The accuracy checks take R in Q4.16 from the back end's input, since the record holds its
  // diagonal and raw entries in noise units.
  int post_tones = 0;

  always @(posedge clk) begin
    if (rst_n && dut.u_post.in_valid_i) begin
      $fdisplay(log_file, "R %0d %h", post_tones, dut.u_post.in_r_i);
      post_tones++;
    end
  end

  // CORDIC DIRECTIONS
  // Every vectoring operation is logged with the tone, step and operation it serves, so that the
  // post step can rebuild Q from the rotations the unit applied. Direction i of an operation
  // leaves its unit (i + 1) / 2 cycles after the operands, so a word is whole nine cycles later.
  localparam QW = `HL_QR_W;
  localparam ITER = `HL_QR_ITER;
  localparam DIR_AGE = 9;
  localparam ENTRY_DELAY = 3;  // launch to local time 0 of step 0
  localparam STEP_CYCLES = 80;
  localparam PHASE_START = 3;  // phase step of row r at local time 3 + r
  localparam GIVENS_START = 18;  // Givens step m at local time 18 + 13m
  localparam GIVENS_GAP = 13;

  int tone_at[longint];
  int launches = 0;

  always @(posedge clk) begin
    if (rst_n && dut.u_core.launch) begin
      tone_at[cycle+ENTRY_DELAY] = launches;
      launches++;
    end
  end

  for (genvar k = 0; k < MAX_STREAMS; k++) begin : g_directions
    for (genvar unit = 0; unit < 2; unit++) begin : g_unit
      wire [QW-1:0] x_in;
      wire [QW-1:0] y_in;
      wire flip_in;
      wire [ITER-1:0] dir_in;
      logic [QW-1:0] x_seen[DIR_AGE+1];
      logic [QW-1:0] y_seen[DIR_AGE+1];
      logic flip_seen[DIR_AGE+1];
      logic [ITER-1:0] dir_seen[DIR_AGE+1];

      if (unit == 0) begin : g_phase
        assign x_in = dut.u_core.g_step[k].u_phase_vec.x_i;
        assign y_in = dut.u_core.g_step[k].u_phase_vec.y_i;
        assign flip_in = dut.u_core.g_step[k].u_phase_vec.flip_o;
        assign dir_in = dut.u_core.g_step[k].u_phase_vec.dir_o;
      end else begin : g_givens
        assign x_in = dut.u_core.g_step[k].u_givens_vec.x_i;
        assign y_in = dut.u_core.g_step[k].u_givens_vec.y_i;
        assign flip_in = dut.u_core.g_step[k].u_givens_vec.flip_o;
        assign dir_in = dut.u_core.g_step[k].u_givens_vec.dir_o;
      end

      always @(posedge clk) begin
        logic [ITER-1:0] word;
        longint start;
        longint key;
        for (int age = DIR_AGE; age > 0; age--) begin
          x_seen[age] = x_seen[age-1];
          y_seen[age] = y_seen[age-1];
          flip_seen[age] = flip_seen[age-1];
          dir_seen[age] = dir_seen[age-1];
        end
        x_seen[0] = x_in;
        y_seen[0] = y_in;
        flip_seen[0] = flip_in;
        dir_seen[0] = dir_in;
        for (int i = 0; i < ITER; i++) word[i] = dir_seen[DIR_AGE-(i+1)/2][i];

        start = cycle - DIR_AGE;
        for (int index = 0; index < 4; index++) begin
          if (unit == 0) key = start - STEP_CYCLES * k - PHASE_START - index;
          else key = start - STEP_CYCLES * k - GIVENS_START - GIVENS_GAP * index;
          if (rst_n && tone_at.exists(key)) begin
            $fdisplay(log_file, "Q %0d %0d %s %0d %0d %h %0d %0d", tone_at[key], k, (unit == 0) ? "P" : "G",
                      index, flip_seen[DIR_AGE], word, $signed(x_seen[DIR_AGE]), $signed(y_seen[DIR_AGE]));
          end
        end
      end
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (rst_n && cycle - last_activity > IDLE_LIMIT) begin
      $display("ERROR outputs stopped: %0d of %0d tones written, %0d of %0d sets done at cycle %0d",
               written, tones, done, sets, cycle);
      $fclose(log_file);
      $display("RESULT: FAIL watchdog");
      $finish;
    end
  end

  // STIMULUS
  initial begin
    int fd;
    if (!$value$plusargs("BUILD=%s", build)) build = ".";
    fd = $fopen({build, "/qrd_count.txt"}, "r");
    if (fd == 0) begin
      $display("RESULT: FAIL no stimulus in %s", build);
      $finish;
    end
    void'($fscanf(fd, "%d %d", tones, sets));
    $fclose(fd);
    if (tones < 1 || tones > MAX_TONES) begin
      $display("RESULT: FAIL tone count %0d", tones);
      $finish;
    end
    $readmemh({build, "/qrd_in.hex"}, words, 0, tones - 1);
    log_file = $fopen({build, "/qrd_out.txt"}, "w");
    $fdisplay(log_file, "S %0d %0d", MAX_STREAMS, MAX_RX);
    void'($urandom(11));

    // REFERENCE RECORDS
    begin
      hl_model model = new();
      for (int n = 0; n < tones; n++) begin
        logic [`HL_HMAT_W-1:0]  h;
        logic [`HL_SIGMA_W-1:0] sigma;
        logic [`HL_NSHIFT_W-1:0] nshift;
        logic [`HL_SIGMA_W-1:0] sn;
        logic [`HL_EXP_W-1:0]   exp_value;
        logic                   clamp;
        logic [1:0]             nss_m1;
        bit [`HL_QGRP_W-1:0]    qgrp;
        bit [`HL_RGRP_W-1:0]    rgrp;
        {nss_m1, clamp, exp_value, sigma} = words[n][`HL_HMAT_W + `HL_TONE_W +: 24];
        {sn, nshift} = words[n][WORD_W-1-:`HL_SIGMA_W+`HL_NSHIFT_W];
        h = words[n][`HL_HMAT_W-1:0];
        model.qr_record(h, sigma, nshift, sn, exp_value, int'(nss_m1) + 1, clamp, qgrp, rgrp);
        $fdisplay(log_file, "M %0d %h %h", n, qgrp, rgrp);
      end
      if (range_errors != 0) $display("ERROR %0d model range errors", range_errors);
    end

    repeat (6) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    last_activity = cycle;

    for (int n = 0; n < tones; n++) begin
      {tone_sn, tone_nshift, tone_last, tone_real, tone_bank, tone_nrx_m1, tone_nss_m1, tone_clamp,
       tone_exp, tone_sigma, tone_index, tone_h} <= words[n];
      tone_valid <= 1'b1;
      $fdisplay(log_file, "I %0d %0d", cycle, n);
      @(posedge clk);
      tone_valid <= 1'b0;

      // Idle cycles carry noise so that only the valid cycle may be sampled.
      for (int k = 1; k < SPACING; k++) begin
        tone_h <= {16{$urandom}};
        tone_sigma <= 17'($urandom);
        tone_sn <= 17'($urandom);
        tone_nshift <= 4'($urandom);
        {tone_last, tone_real, tone_bank, tone_clamp, tone_exp, tone_nss_m1, tone_nrx_m1} <= 12'($urandom);
        tone_index <= 11'($urandom);
        @(posedge clk);
      end
      sent++;
    end

    // DRAIN
    wait (written >= tones && done >= sets);
    repeat (DRAIN) @(posedge clk);
    $fclose(log_file);
    if (range_errors != 0) begin
      $display("RESULT: FAIL %0d model range errors", range_errors);
    end else if (written != tones || done != sets) begin
      $display("RESULT: FAIL %0d writes for %0d tones, %0d set completions for %0d sets", written, tones,
               done, sets);
    end else begin
      $display("tones %0d written %0d sets %0d rank events %0d", tones, written, sets, ranks);
      $display("RESULT: PASS");
    end
    $finish;
  end

endmodule
