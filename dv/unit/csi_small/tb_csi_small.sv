module tb_csi_small;

  localparam int WATCHDOG = 200000;

  logic clk = 0;
  logic done_reduced;
  logic done_mixed;
  int   errors_reduced;
  int   errors_mixed;
  int   cycles = 0;

  always #5 clk = ~clk;

  tb_csi_lane #(
      .BANK_TONES (256),
      .MAX_STREAMS(2),
      .MAX_RX     (2),
      .SEED       (31)
  ) u_reduced (
      .clk   (clk),
      .done  (done_reduced),
      .errors(errors_reduced)
  );

  tb_csi_lane #(
      .BANK_TONES (2048),
      .MAX_STREAMS(3),
      .MAX_RX     (4),
      .SEED       (37)
  ) u_mixed (
      .clk   (clk),
      .done  (done_mixed),
      .errors(errors_mixed)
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
    wait (done_reduced === 1'b1 && done_mixed === 1'b1);
    if (errors_reduced + errors_mixed == 0) $display("RESULT: PASS");
    else $display("RESULT: FAIL %0d errors", errors_reduced + errors_mixed);
    $finish;
  end

endmodule
