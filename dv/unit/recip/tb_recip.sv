module tb_recip;

  localparam int LANES = 12;
  localparam longint WATCHDOG = (longint'(1) << 25) + 4096;

  logic clk = 0;
  logic run = 0;
  logic [LANES-1:0] done;
  longint checked[LANES];
  longint errors[LANES];
  longint cycles = 0;

  always #5 clk = ~clk;

  // LANES
  tb_recip_lane #(.IN_W(19), .P(32), .W(28), .COUNT(longint'(1) << 19), .EXHAUSTIVE(1), .SEED(11))
      u_rinv (.clk(clk), .run(run), .done(done[0]), .checked(checked[0]), .errors(errors[0]));
  tb_recip_lane #(.IN_W(34), .P(48), .W(17), .COUNT(longint'(1) << 22), .EXHAUSTIVE(0), .SEED(12))
      u_ninv (.clk(clk), .run(run), .done(done[1]), .checked(checked[1]), .errors(errors[1]));
  tb_recip_lane #(.IN_W(25), .P(34), .W(25), .COUNT(longint'(1) << 25), .EXHAUSTIVE(1), .SEED(13))
      u_sinr (.clk(clk), .run(run), .done(done[2]), .checked(checked[2]), .errors(errors[2]));
  tb_recip_lane #(.IN_W(25), .P(40), .W(24), .COUNT(longint'(1) << 25), .EXHAUSTIVE(1), .SEED(14))
      u_unb (.clk(clk), .run(run), .done(done[3]), .checked(checked[3]), .errors(errors[3]));
  tb_recip_lane #(.IN_W(8), .P(10), .W(6), .COUNT(longint'(1) << 8), .EXHAUSTIVE(1), .SEED(15))
      u_small (.clk(clk), .run(run), .done(done[4]), .checked(checked[4]), .errors(errors[4]));
  tb_recip_lane #(.IN_W(12), .P(16), .W(12), .COUNT(longint'(1) << 12), .EXHAUSTIVE(1), .SEED(16))
      u_mid (.clk(clk), .run(run), .done(done[5]), .checked(checked[5]), .errors(errors[5]));
  tb_recip_lane #(.IN_W(10), .P(30), .W(25), .COUNT(longint'(1) << 10), .EXHAUSTIVE(1), .SEED(17))
      u_wide (.clk(clk), .run(run), .done(done[6]), .checked(checked[6]), .errors(errors[6]));
  tb_recip_lane #(.IN_W(12), .P(36), .W(28), .COUNT(longint'(1) << 12), .EXHAUSTIVE(1), .SEED(18))
      u_narrow_wide (.clk(clk), .run(run), .done(done[7]), .checked(checked[7]), .errors(errors[7]));
  tb_recip_lane #(.IN_W(34), .P(44), .W(28), .COUNT(longint'(1) << 22), .EXHAUSTIVE(0), .SEED(19))
      u_random_wide (.clk(clk), .run(run), .done(done[8]), .checked(checked[8]), .errors(errors[8]));
  tb_recip_lane #(.IN_W(49), .P(58), .W(34), .COUNT(longint'(1) << 23), .EXHAUSTIVE(0), .SEED(20))
      u_sinr_scaled (.clk(clk), .run(run), .done(done[9]), .checked(checked[9]), .errors(errors[9]));
  tb_recip_lane #(.IN_W(12), .P(44), .W(34), .COUNT(longint'(1) << 12), .EXHAUSTIVE(1), .SEED(21))
      u_refine_narrow (.clk(clk), .run(run), .done(done[10]), .checked(checked[10]), .errors(errors[10]));
  tb_recip_lane #(.IN_W(22), .P(48), .W(30), .COUNT(longint'(1) << 22), .EXHAUSTIVE(1), .SEED(22))
      u_refine_mid (.clk(clk), .run(run), .done(done[11]), .checked(checked[11]), .errors(errors[11]));

  initial begin
    longint total_checked;
    longint total_errors;
    repeat (2) @(posedge clk);
    run = 1;
    while (done != '1 && cycles < WATCHDOG) begin
      @(posedge clk);
      cycles++;
    end
    total_checked = 0;
    total_errors = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      total_checked += checked[lane];
      total_errors += errors[lane];
    end
    $display("recip lanes checked %0d values with %0d errors in %0d cycles", total_checked,
             total_errors, cycles);
    $display("FIGURE recip_latency 10 target fixed");
    if (done != '1) $display("RESULT: FAIL watchdog after %0d cycles", cycles);
    else if (total_errors != 0) $display("RESULT: FAIL %0d wrong quotients", total_errors);
    else $display("RESULT: PASS");
    $finish;
  end

endmodule
