module tb_csi;

  localparam int WATCHDOG = 200000;

  logic clk = 0;
  logic done_large;
  logic done_small;
  int   errors_large;
  int   errors_small;
  int   cycles = 0;

  always #5 clk = ~clk;

  tb_csi_lane #(
      .BANK_TONES(2048),
      .SEED      (11)
  ) u_large (
      .clk   (clk),
      .done  (done_large),
      .errors(errors_large)
  );

  tb_csi_lane #(
      .BANK_TONES(256),
      .SEED      (23)
  ) u_small (
      .clk   (clk),
      .done  (done_small),
      .errors(errors_small)
  );

  // SQUARE ROOT ON FREE RADICANDS
  localparam int ROOT_LATENCY = 9;
  localparam int ROOT_CHECKS = 20000;

  logic [33:0] radicand = '0;
  logic [16:0] root;
  longint root_expected[$];
  int root_errors = 0;
  int root_checked = 0;
  int unsigned root_rng = 32'h1234_5678;

  hl_isqrt #(
      .RAD_W          (34),
      .STEPS_PER_STAGE(2)
  ) u_isqrt (
      .clk   (clk),
      .rad_i (radicand),
      .root_o(root)
  );

  function automatic longint root_floor(longint n);
    longint r;
    r = longint'($floor($sqrt(real'(n))));
    while (r * r > n) r--;
    while ((r + 1) * (r + 1) <= n) r++;
    return r;
  endfunction

  function automatic logic [33:0] next_radicand();
    longint k;
    root_rng ^= root_rng << 13;
    root_rng ^= root_rng >> 17;
    root_rng ^= root_rng << 5;
    k = longint'(root_rng & 32'h1FFFF);
    case (root_rng >> 29)
      0: return 34'(k * k);
      1: return 34'(k * k - 1);
      2: return 34'(k * k + 2 * k);
      3: return root_rng[3] ? 34'h3_FFFF_FFFF : 34'(root_rng[4:0]);
      default: return {root_rng[1:0], root_rng};
    endcase
  endfunction

  always @(posedge clk) begin
    if (root_checked < ROOT_CHECKS) begin
      if (root_expected.size() == ROOT_LATENCY) begin
        if (longint'(root) != root_expected.pop_front()) root_errors++;
        root_checked++;
      end
      root_expected.push_back(root_floor(longint'(radicand)));
      radicand <= next_radicand();
    end
  end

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
    wait (root_checked == ROOT_CHECKS);
    $display("isqrt: %0d radicands, %0d wrong", root_checked, root_errors);
    if (errors_large + errors_small + root_errors == 0) $display("RESULT: PASS");
    else $display("RESULT: FAIL %0d errors", errors_large + errors_small + root_errors);
    $finish;
  end

endmodule
