`include "hl_defs.vh"

module tb_kbest;

  localparam int Watchdog = 200000;
  localparam int Lanes = 4;

  logic clk = 1'b0;
  logic [Lanes-1:0] done;
  int errors[Lanes];
  int checked[Lanes];
  int latency[Lanes];
  int total;

  always #5 clk = ~clk;

  tb_kbest_lane #(
      .K_MAX  (16),
      .SEED   (11),
      .VECTORS(3000)
  ) u_k16 (
      .clk    (clk),
      .done   (done[0]),
      .errors (errors[0]),
      .checked(checked[0]),
      .latency(latency[0])
  );

  tb_kbest_lane #(
      .K_MAX  (4),
      .SEED   (12),
      .VECTORS(3000)
  ) u_k4 (
      .clk    (clk),
      .done   (done[1]),
      .errors (errors[1]),
      .checked(checked[1]),
      .latency(latency[1])
  );

  // Smaller builds take vectors within their limits only.
  tb_kbest_lane #(
      .K_MAX      (4),
      .MAX_STREAMS(2),
      .SEED       (13),
      .VECTORS    (2000)
  ) u_s2k4 (
      .clk    (clk),
      .done   (done[2]),
      .errors (errors[2]),
      .checked(checked[2]),
      .latency(latency[2])
  );

  tb_kbest_lane #(
      .K_MAX      (8),
      .MAX_STREAMS(3),
      .SEED       (14),
      .VECTORS    (1500)
  ) u_s3k8 (
      .clk    (clk),
      .done   (done[3]),
      .errors (errors[3]),
      .checked(checked[3]),
      .latency(latency[3])
  );

  bind hl_kbest hl_kbest_checker #(.K_MAX(K_MAX)) u_kbest_checker (.*);
  bind hl_kbest_merge hl_kbest_merge_sva #(.K_MAX(K_MAX), .LATENCY(LATENCY)) u_kbest_merge_sva (.*);

  tb_unit_watchdog #(.LIMIT(Watchdog)) u_watchdog (.clk(clk));

  initial begin
    repeat (2) @(posedge clk);
    wait (&done === 1'b1);
    $display("FIGURE kbest K_MAX=16 lists checked %0d, latency %0d cycles", checked[0], latency[0]);
    $display("FIGURE kbest K_MAX=4 lists checked %0d, latency %0d cycles", checked[1], latency[1]);
    $display("FIGURE kbest MAX_STREAMS=2 K_MAX=4 lists checked %0d, latency %0d cycles", checked[2],
             latency[2]);
    $display("FIGURE kbest MAX_STREAMS=3 K_MAX=8 lists checked %0d, latency %0d cycles", checked[3],
             latency[3]);
    total = 0;
    foreach (errors[k]) total += errors[k];
    if (checked[0] == 0 || checked[1] == 0 || checked[2] == 0 || checked[3] == 0)
      $display("RESULT: FAIL no list checked");
    else if (hl_model_pkg::range_errors != 0)
      $display("RESULT: FAIL %0d model range errors", hl_model_pkg::range_errors);
    else if (total == 0) $display("RESULT: PASS");
    else $display("RESULT: FAIL %0d errors", total);
    $finish;
  end

endmodule
