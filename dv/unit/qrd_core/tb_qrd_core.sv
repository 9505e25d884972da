`timescale 1ns / 1ps
`include "hl_defs.vh"

module tb_qrd_core #(
    parameter MAX_STREAMS = 4,
    parameter MAX_RX = 4
);

  localparam MAX_CASES = 1024;
  localparam IN_W = 3 + 2 + 2 + 1 + 4 + 17 + 4 + 17 + 512 + 11 + 1 + 1 + 1;
  localparam EXP_W = 832 + 832 + 8 + 17 + 4 + 17 + 4 + 1 + 2 + 11 + 1 + 1 + 1;
  localparam BURST = 64;  // leading tones sent at the full rate
  localparam QUIET = 600;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic in_valid = 1'b0;
  logic in_real;
  logic in_last;
  logic [10:0] in_tone;
  logic in_bank;
  logic [511:0] in_h;
  logic [3:0] in_exp;
  logic [16:0] in_sigma;
  logic [3:0] in_nshift;
  logic [16:0] in_sn;
  logic in_clamp;
  logic [1:0] in_nss_m1;
  logic [1:0] in_nrx_m1;

  wire out_valid;
  wire out_real;
  wire out_last;
  wire [10:0] out_tone;
  wire out_bank;
  wire [831:0] out_r;
  wire [831:0] out_b;
  wire [7:0] out_perm;
  wire [16:0] out_sigma;
  wire [3:0] out_nshift;
  wire [16:0] out_sn;
  wire [3:0] out_exp;
  wire out_clamp;
  wire [1:0] out_nss_m1;

  hl_qrd_core #(
      .MAX_STREAMS(MAX_STREAMS),
      .MAX_RX     (MAX_RX)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid_i  (in_valid),
      .in_real_i   (in_real),
      .in_last_i   (in_last),
      .in_tone_i   (in_tone),
      .in_bank_i   (in_bank),
      .in_h_i      (in_h),
      .in_exp_i    (in_exp),
      .in_sigma_i  (in_sigma),
      .in_nshift_i (in_nshift),
      .in_sn_i     (in_sn),
      .in_clamp_i  (in_clamp),
      .in_nss_m1_i (in_nss_m1),
      .in_nrx_m1_i (in_nrx_m1),
      .out_valid_o (out_valid),
      .out_real_o  (out_real),
      .out_last_o  (out_last),
      .out_tone_o  (out_tone),
      .out_bank_o  (out_bank),
      .out_r_o     (out_r),
      .out_b_o     (out_b),
      .out_perm_o  (out_perm),
      .out_sigma_o (out_sigma),
      .out_nshift_o(out_nshift),
      .out_sn_o    (out_sn),
      .out_exp_o   (out_exp),
      .out_clamp_o (out_clamp),
      .out_nss_m1_o(out_nss_m1)
  );

  logic [IN_W-1:0] in_mem[MAX_CASES];
  logic [EXP_W-1:0] exp_mem[MAX_CASES];
  longint in_cycle[MAX_CASES];
  int cases;
  int sent = 0;
  int received = 0;
  int errors = 0;
  int extra = 0;
  longint cycle = 0;
  longint latency = -1;
  int lat_min = 1 << 30;
  int lat_max = 0;
  int gaps[4];
  string build;
  int out_file;
  bit checking = 1'b1;

  always @(posedge clk) cycle <= cycle + 1;

  // DRIVER
  task automatic send(input int n);
    logic [IN_W-1:0] word;
    word = in_mem[n];
    {in_nrx_m1, in_nss_m1, in_clamp, in_exp, in_sigma, in_nshift, in_sn, in_h, in_tone, in_bank,
     in_real, in_last} <= word[IN_W-4:0];
    in_valid <= 1'b1;
    @(posedge clk);
    in_valid <= 1'b0;
    {in_real, in_last, in_h} <= {$urandom, $urandom, {16{$urandom}}};
    {in_nshift, in_sn} <= 21'($urandom);
  endtask

  // MONITOR
  int taken = 0;
  always @(posedge clk) begin
    if (in_valid && checking) begin
      in_cycle[taken] = cycle;
      taken++;
    end
    if (!rst_n) begin
    end else if (out_valid && checking) begin
      if (received >= sent) begin
        extra++;
        $display("ERROR output without input at cycle %0d", cycle);
      end else begin
        check(received);
      end
      received++;
    end else if (out_valid) begin
      extra++;
      $display("ERROR output after reset at cycle %0d", cycle);
    end
  end

  task automatic check(input int n);
    logic [EXP_W-1:0] e;
    logic [831:0] r_exp, b_exp;
    logic [7:0] perm_exp;
    logic [16:0] sigma_exp;
    logic [3:0] nshift_exp;
    logic [16:0] sn_exp;
    logic [3:0] exp_exp;
    logic clamp_exp, real_exp, last_exp, bank_exp;
    logic [1:0] nss_exp;
    logic [10:0] tone_exp;
    int lat;
    e = exp_mem[n];
    {r_exp, b_exp, perm_exp, sigma_exp, nshift_exp, sn_exp, exp_exp, clamp_exp, nss_exp, tone_exp,
     bank_exp, real_exp, last_exp} = e;
    lat = int'(cycle - in_cycle[n]);

    if (lat < lat_min) lat_min = lat;
    if (lat > lat_max) lat_max = lat;
    if ({out_sigma, out_nshift, out_sn, out_exp, out_clamp, out_nss_m1, out_tone, out_bank, out_real,
         out_last} !== {sigma_exp, nshift_exp, sn_exp, exp_exp, clamp_exp, nss_exp, tone_exp, bank_exp,
                        real_exp, last_exp}) begin
      errors++;
      if (errors < 10) $display("ERROR case %0d side fields differ", n);
    end
    // Fields of streams and lanes the build lacks must be zero.
    for (int k = 0; k < 16; k++) begin
      if (k / 4 >= MAX_STREAMS || k % 4 >= MAX_STREAMS) r_exp[k*52+:52] = '0;
      if (k / 4 >= MAX_STREAMS || k % 4 >= MAX_RX) b_exp[k*52+:52] = '0;
    end
    for (int i = MAX_STREAMS; i < 4; i++) perm_exp[2*i+:2] = '0;

    if (real_exp) begin
      for (int k = 0; k < 16; k++) begin
        if (out_r[k*52+:52] !== r_exp[k*52+:52]) begin
          errors++;
          if (errors < 10)
            $display("ERROR case %0d R[%0d][%0d] got %h expected %h", n, k / 4, k % 4,
                     out_r[k*52+:52], r_exp[k*52+:52]);
        end
        if (out_b[k*52+:52] !== b_exp[k*52+:52]) begin
          errors++;
          if (errors < 10)
            $display("ERROR case %0d B[%0d][%0d] got %h expected %h", n, k / 4, k % 4,
                     out_b[k*52+:52], b_exp[k*52+:52]);
        end
      end
      if (out_perm !== perm_exp) begin
        errors++;
        if (errors < 10) $display("ERROR case %0d perm got %h expected %h", n, out_perm, perm_exp);
      end
    end
    $fdisplay(out_file, "%0d %h %h %h", real_exp, out_r, out_b, out_perm);
  endtask

  // WATCHDOG
  initial begin
    #(2 * 40000 * 2);
    $display("RESULT: FAIL watchdog");
    $finish;
  end

  // SEQUENCE
  initial begin
    int fd;
    int gap;
    if (!$value$plusargs("BUILD=%s", build)) build = ".";
    fd = $fopen({build, "/qrd_count.txt"}, "r");
    if (fd == 0) begin
      $display("RESULT: FAIL no input files in %s", build);
      $finish;
    end
    void'($fscanf(fd, "%d", cases));
    $fclose(fd);
    $readmemh({build, "/qrd_in.hex"}, in_mem);
    $readmemh({build, "/qrd_exp.hex"}, exp_mem);
    out_file = $fopen({build, "/qrd_out.txt"}, "w");
    void'($urandom(7));

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    for (int n = 0; n < cases; n++) begin
      gap = (n < BURST) ? 4 : int'(in_mem[n][IN_W-1-:3]);
      if (gap < 4) begin
        $display("RESULT: FAIL input gap %0d below four cycles", gap);
        $finish;
      end
      if (n > 0) begin
        gaps[gap-4]++;
        repeat (gap - 1) @(posedge clk);
      end else begin
        repeat (n % 4) @(posedge clk);
      end
      send(n);
      sent++;
    end

    while (received < sent && cycle < 40000) @(posedge clk);
    repeat (20) @(posedge clk);

    // RESET WITH TONES IN FLIGHT
    checking = 1'b0;
    for (int n = 0; n < 20; n++) begin
      send(n);
      repeat (3) @(posedge clk);
    end
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    repeat (QUIET) @(posedge clk);

    $fclose(out_file);
    $display("FIGURE qrd_core_latency_cycles %0d", lat_max);
    $display("tones %0d sent, %0d checked, gaps 4:%0d 5:%0d 6:%0d 7:%0d", sent, received, gaps[0],
             gaps[1], gaps[2], gaps[3]);
    if (received != sent) $display("ERROR %0d outputs missing", sent - received);
    if (lat_min != lat_max) $display("ERROR latency varies from %0d to %0d", lat_min, lat_max);
    if (errors == 0 && extra == 0 && received == sent && sent > 0 && lat_min == lat_max)
      $display("RESULT: PASS");
    else $display("RESULT: FAIL %0d mismatches, %0d unexpected outputs", errors, extra);
    $finish;
  end

endmodule
