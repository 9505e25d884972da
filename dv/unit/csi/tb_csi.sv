module tb_csi #(
    parameter int TONES  [2]  = '{2048, 256},
    parameter int STREAMS[2]  = '{4, 4},
    parameter int RX     [2]  = '{4, 4},
    parameter int SEEDS  [2]  = '{11, 23},
    parameter int ROOT_CHECKS = 20000,  // 0 skips the hl_isqrt check
    parameter int NOISE_SWEEP = 1  // 0 skips the sweep of the noise exponents
);

  logic       clk = 0;
  logic [3:0] done;
  int         errors[4];

  always #5 clk = ~clk;

`define TB_LANE tb_csi_lane
`include "tb_lanes.svh"
`undef TB_LANE

  // SQUARE ROOT ON FREE RADICANDS
  localparam int ROOT_LATENCY = 9;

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

`include "tb_root_floor.svh"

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
        if (root_checked == ROOT_CHECKS)
          $display("isqrt: %0d radicands, %0d wrong", root_checked, root_errors);
      end
      root_expected.push_back(root_floor(longint'(radicand)));
      radicand <= next_radicand();
    end
  end

  // isqrt as the third lane
  assign done[2]   = root_checked == ROOT_CHECKS;
  assign errors[2] = root_errors;

  // noise sweep as the fourth lane
  tb_csi_noise #(
      .SWEEP(NOISE_SWEEP)
  ) u_noise (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  tb_unit_end #(
      .WATCHDOG(400000),
      .LANES   (4)
  ) u_end (
      .clk   (clk),
      .done  (done),
      .errors(errors)
  );

endmodule
