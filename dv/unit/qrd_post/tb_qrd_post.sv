`include "hl_defs.vh"

module tb_qrd_post #(
    parameter int MaxStreams = 4,
    parameter int MaxRx = 4
);
  import hl_model_pkg::*;

  localparam int TONES = 3000;
  localparam int IN_BITS = 1739;
  localparam int EX_BITS = `HL_QGRP_W + `HL_RGRP_W + 1;
  localparam int EX_RANK = `HL_QGRP_W + `HL_RGRP_W;
  localparam int RESET_AT = 1500;
  localparam int RESET_WRITE_AT = 2222;  // reset meets the staged qh write
  localparam int WATCHDOG = TONES * 16 + 2000;
  localparam int BURST = 400;

  // INPUT WORD FIELDS
  localparam int IN_R = 0;
  localparam int IN_B = 832;
  localparam int IN_REAL = 1664;
  localparam int IN_LAST = 1665;
  localparam int IN_TONE = 1666;
  localparam int IN_BANK = 1677;
  localparam int IN_PERM = 1678;
  localparam int IN_SIGMA = 1686;
  localparam int IN_EXP = 1703;
  localparam int IN_CLAMP = 1707;
  localparam int IN_NSS = 1708;
  localparam int IN_GAP = 1710;
  localparam int IN_NSHIFT = 1718;
  localparam int IN_SN = 1722;

  logic clk = 0;
  logic rst_n = 0;
  logic in_valid = 0;
  logic [IN_BITS-1:0] word = '0;
  logic out_valid;
  logic out_real;
  logic out_last;
  logic [`HL_TONE_W-1:0] out_tone;
  logic out_bank;
  logic [`HL_QGRP_W-1:0] out_qgrp;
  logic [`HL_RGRP_W-1:0] out_rgrp;
  logic out_rank;

  logic [IN_BITS-1:0] in_mem[TONES];
  logic [EX_BITS-1:0] ex_mem[TONES];

  always #5 clk = ~clk;

  hl_qrd_post #(
      .MAX_STREAMS(MaxStreams),
      .MAX_RX     (MaxRx)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (in_valid),
      .in_real_i  (word[IN_REAL]),
      .in_last_i  (word[IN_LAST]),
      .in_tone_i  (word[IN_TONE+:`HL_TONE_W]),
      .in_bank_i  (word[IN_BANK]),
      .in_r_i     (word[IN_R+:`HL_QR_MAT_W]),
      .in_b_i     (word[IN_B+:`HL_QR_MAT_W]),
      .in_perm_i  (word[IN_PERM+:`HL_PERM_W]),
      .in_sigma_i (word[IN_SIGMA+:`HL_SIGMA_W]),
      .in_nshift_i(word[IN_NSHIFT+:`HL_NSHIFT_W]),
      .in_sn_i    (word[IN_SN+:`HL_SIGMA_W]),
      .in_exp_i   (word[IN_EXP+:`HL_EXP_W]),
      .in_clamp_i (word[IN_CLAMP]),
      .in_nss_m1_i(word[IN_NSS+:2]),
      .out_valid_o(out_valid),
      .out_real_o (out_real),
      .out_last_o (out_last),
      .out_tone_o (out_tone),
      .out_bank_o (out_bank),
      .out_qgrp_o (out_qgrp),
      .out_rgrp_o (out_rgrp),
      .out_rank_o (out_rank)
  );

  // BOOKKEEPING
  int cycle = 0;
  int pending[$];
  int issued_at[TONES];
  int checked = 0;
  int errors = 0;
  int model_differs = 0;
  int dropped = 0;
  int lat_min = 1 << 30;
  int lat_max = 0;
  int burst_first = -1;
  int burst_last = -1;
  int burst_count = 0;
  bit driving_done = 0;
  bit armed = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void report_fields(int k, logic [EX_BITS-1:0] got, logic [EX_BITS-1:0] want);
    string names[$];
    int lsb[$];
    int width[$];
    for (int e = 0; e < 16; e++) begin
      names.push_back($sformatf("qh%0d%0d", e / 4, e % 4));
      lsb.push_back(e * 36);
      width.push_back(36);
    end
    names.push_back("exp");
    lsb.push_back(`HL_QGRP_EXP_LSB);
    width.push_back(`HL_EXP_W);
    names.push_back("nshift");
    lsb.push_back(`HL_QGRP_NSHIFT_LSB);
    width.push_back(`HL_NSHIFT_W);
    for (int i = 0; i < 4; i++) begin
      names.push_back($sformatf("rdiag%0d", i));
      lsb.push_back(`HL_QGRP_W + `HL_RGRP_RDIAG_LSB + `HL_RDIAG_W * i);
      width.push_back(`HL_RDIAG_W);
      names.push_back($sformatf("rinv%0d", i));
      lsb.push_back(`HL_QGRP_W + `HL_RGRP_RINV_LSB + `HL_RINV_W * i);
      width.push_back(`HL_RINV_W);
      names.push_back($sformatf("sinr_m%0d", i));
      lsb.push_back(`HL_QGRP_W + `HL_RGRP_SINRM_LSB + `HL_SINR_W * i);
      width.push_back(`HL_SINR_W);
      names.push_back($sformatf("unb_m%0d", i));
      lsb.push_back(`HL_QGRP_W + `HL_RGRP_UNBM_LSB + `HL_UNB_W * i);
      width.push_back(`HL_UNB_W);
      names.push_back($sformatf("sinr_s%0d", i));
      lsb.push_back(`HL_QGRP_W + `HL_RGRP_SINRS_LSB + `HL_SINR_W * i);
      width.push_back(`HL_SINR_W);
      names.push_back($sformatf("unb_s%0d", i));
      lsb.push_back(`HL_QGRP_W + `HL_RGRP_UNBS_LSB + `HL_UNB_W * i);
      width.push_back(`HL_UNB_W);
    end
    for (int p = 0; p < 6; p++) begin
      names.push_back($sformatf("rtil_pair%0d", p));
      lsb.push_back(`HL_QGRP_W + `HL_RGRP_RTIL_LSB + 2 * `HL_RTIL_W * p);
      width.push_back(2 * `HL_RTIL_W);
      names.push_back($sformatf("roff_pair%0d", p));
      lsb.push_back(`HL_QGRP_W + `HL_RGRP_ROFF_LSB + 2 * `HL_ROFF_W * p);
      width.push_back(2 * `HL_ROFF_W);
    end
    names.push_back("ninv");
    lsb.push_back(`HL_QGRP_W + `HL_RGRP_NINV_LSB);
    width.push_back(`HL_NINV_W);
    names.push_back("sigma");
    lsb.push_back(`HL_QGRP_W + `HL_RGRP_SIGMA_LSB);
    width.push_back(`HL_SIGMA_W);
    names.push_back("perm");
    lsb.push_back(`HL_QGRP_W + `HL_RGRP_PERM_LSB);
    width.push_back(`HL_PERM_W);
    names.push_back("rank");
    lsb.push_back(`HL_QGRP_W + `HL_RGRP_RANK_LSB);
    width.push_back(4);
    names.push_back("clamp");
    lsb.push_back(`HL_QGRP_W + `HL_RGRP_CLAMP_BIT);
    width.push_back(1);
    names.push_back("rank_event");
    lsb.push_back(EX_RANK);
    width.push_back(1);
    for (int f = 0; f < names.size(); f++) begin
      logic [63:0] a;
      logic [63:0] b;
      a = (got >> lsb[f]) & ((64'd1 << width[f]) - 1);
      b = (want >> lsb[f]) & ((64'd1 << width[f]) - 1);
      if (a != b) $display("  tone %0d field %s got %h expected %h", k, names[f], a, b);
    end
  endfunction

  // REFERENCE MODEL
  // The stimulus file holds the record of an independent script. The record class of the model
  // must give the same word from the same working values, taken as already sorted.
  function automatic logic [EX_BITS-1:0] model_word(int k);
    hl_qr_work qr;
    hl_record rec;
    logic [IN_BITS-1:0] w;
    bit [`HL_QGRP_W-1:0] q;
    bit [`HL_RGRP_W-1:0] g;
    int nss;
    bit rank_event;
    qr = new();
    rec = new();
    w = in_mem[k];
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 4; j++) begin
        qr.ar[i][j] = longint'($signed(w[IN_R+(4*i+j)*52+:26]));
        qr.ai[i][j] = longint'($signed(w[IN_R+(4*i+j)*52+26+:26]));
        qr.br[i][j] = longint'($signed(w[IN_B+(4*i+j)*52+:26]));
        qr.bi[i][j] = longint'($signed(w[IN_B+(4*i+j)*52+26+:26]));
      end
      // the back end takes the real part of the diagonal only
      qr.ai[i][i] = 0;
      qr.perm[i] = i;
    end
    nss = int'(w[IN_NSS+:2]) + 1;
    rec.build(qr, int'(w[IN_NSHIFT+:`HL_NSHIFT_W]), longint'(w[IN_SN+:`HL_SIGMA_W]),
              int'(w[IN_EXP+:`HL_EXP_W]), nss, w[IN_CLAMP]);
    q = rec.pack_q();
    g = rec.pack_r();
    g[`HL_RGRP_PERM_LSB+:`HL_PERM_W] = w[IN_PERM+:`HL_PERM_W];
    rank_event = 0;
    for (int i = 0; i < 4; i++) begin
      for (int r = 0; r < 4; r++)
      if (i >= MaxStreams || r >= MaxRx) q[`HL_QGRP_QH_LSB+(4*i+r)*2*`HL_QH_W+:2*`HL_QH_W] = '0;
      if (i >= MaxStreams) begin
        g[`HL_RGRP_RDIAG_LSB+i*`HL_RDIAG_W+:`HL_RDIAG_W] = '0;
        g[`HL_RGRP_RINV_LSB+i*`HL_RINV_W+:`HL_RINV_W] = '0;
        g[`HL_RGRP_SINRM_LSB+i*`HL_SINR_W+:`HL_SINR_W] = '0;
        g[`HL_RGRP_UNBM_LSB+i*`HL_UNB_W+:`HL_UNB_W] = '0;
        g[`HL_RGRP_SINRS_LSB+i*`HL_SINR_W+:`HL_SINR_W] = '0;
        g[`HL_RGRP_UNBS_LSB+i*`HL_UNB_W+:`HL_UNB_W] = '0;
        g[`HL_RGRP_PERM_LSB+2*i+:2] = '0;
        g[`HL_RGRP_RANK_LSB+i] = 1'b0;
      end else if (i < nss && g[`HL_RGRP_RANK_LSB+i]) begin
        rank_event = 1;
      end
    end
    for (int p = 0, i = 0; i < 3; i++)
    for (int j = i + 1; j < 4; j++, p++)
    if (j >= MaxStreams) begin
      g[`HL_RGRP_RTIL_LSB+p*2*`HL_RTIL_W+:2*`HL_RTIL_W] = '0;
      g[`HL_RGRP_ROFF_LSB+p*2*`HL_ROFF_W+:2*`HL_ROFF_W] = '0;
    end
    return {rank_event, g, q};
  endfunction

  // MONITOR
  // Outputs count once a reset edge has cleared the random start-up state.
  always @(posedge clk) begin
    if (out_valid && armed) begin
      if (pending.size() == 0) begin
        errors++;
        $display("ERROR output without a pending tone at cycle %0d", cycle);
      end else begin
        int k;
        int latency;
        logic [EX_BITS-1:0] got;
        k = pending.pop_front();
        latency = cycle - issued_at[k];
        if (latency < lat_min) lat_min = latency;
        if (latency > lat_max) lat_max = latency;
        if (k < BURST) begin
          if (burst_first < 0) burst_first = cycle;
          burst_last = cycle;
          burst_count++;
        end
        got = {out_rank, out_rgrp, out_qgrp};
        if (got !== ex_mem[k] || out_real !== in_mem[k][IN_REAL] || out_last !== in_mem[k][IN_LAST]
            || out_tone !== in_mem[k][IN_TONE+:`HL_TONE_W] || out_bank !== in_mem[k][IN_BANK]) begin
          errors++;
          if (errors <= 5) begin
            $display("ERROR tone %0d record differs", k);
            report_fields(k, got, ex_mem[k]);
          end
        end
        checked++;
      end
    end
    if (!rst_n) begin
      armed = 1;
      dropped += pending.size();
      pending.delete();
    end
  end

  // DRIVER
  initial begin
    string build;
    if (!$value$plusargs("BUILD=%s", build)) build = ".";
    $readmemh({build, "/qrd_post_in.hex"}, in_mem);
    $readmemh({build, "/qrd_post_expect.hex"}, ex_mem);
    for (int k = 0; k < TONES; k++) begin
      logic [EX_BITS-1:0] want;
      want = model_word(k);
      if (want !== ex_mem[k]) begin
        model_differs++;
        if (model_differs <= 5) begin
          $display("ERROR tone %0d: the model record differs from the script", k);
          report_fields(k, want, ex_mem[k]);
        end
      end
    end
    repeat (5) @(posedge clk);
    rst_n <= 1;
    @(posedge clk);
    for (int k = 0; k < TONES; k++) begin
      int gap;
      gap = int'(in_mem[k][IN_GAP+:8]);
      in_valid <= 1;
      word <= in_mem[k];
      @(posedge clk);
      issued_at[k] = cycle;
      pending.push_back(k);
      in_valid <= 0;
      word <= {IN_BITS{1'bx}};
      if (k == RESET_WRITE_AT) begin
        // One reset cycle on the write of the staged qh word, then a tone in the first cycle
        // after reset.
        rst_n <= 0;
        @(posedge clk);
        rst_n <= 1;
      end else begin
        repeat (gap - 1) @(posedge clk);
      end
      if (k == RESET_AT) begin
        repeat (9) @(posedge clk);
        rst_n <= 0;
        repeat (3) @(posedge clk);
        rst_n <= 1;
        @(posedge clk);
      end
    end
    repeat (60) @(posedge clk);
    driving_done = 1;
  end

  // END AND WATCHDOG
  initial begin
    while (!driving_done && cycle < WATCHDOG) @(posedge clk);
    $display("qrd_post tones %0d checked %0d dropped by reset %0d errors %0d model differs %0d",
             TONES, checked, dropped, errors, model_differs);
    $display("FIGURE qrd_post_latency %0d target fixed", lat_max);
    $display("FIGURE qrd_post_interval %0.2f target 4", real'(burst_last - burst_first) /
             real'(burst_count - 1));
    if (!driving_done) $display("RESULT: FAIL watchdog at cycle %0d", cycle);
    else if (pending.size() != 0) $display("RESULT: FAIL %0d tones never came out", pending.size());
    else if (lat_min != lat_max) $display("RESULT: FAIL latency varies %0d to %0d", lat_min, lat_max);
    else if (checked + dropped != TONES) $display("RESULT: FAIL %0d tones unaccounted", TONES - checked - dropped);
    else if (dropped == 0) $display("RESULT: FAIL the reset dropped no tone in flight");
    else if (errors != 0) $display("RESULT: FAIL %0d records differ", errors);
    else if (model_differs != 0) $display("RESULT: FAIL %0d model records differ", model_differs);
    else $display("RESULT: PASS");
    $finish;
  end

endmodule
