module tb_recip_lane #(
    parameter IN_W = 19,
    parameter P = 32,
    parameter W = 24,
    parameter longint COUNT = 1 << 19,
    parameter EXHAUSTIVE = 1,
    parameter int SEED = 1
) (
    input  logic clk,
    input  logic run,
    output logic done,
    output longint checked,
    output longint errors
);

  localparam int LATENCY = 10;
  localparam int EDGES = 8 * IN_W + 8;
  localparam int CELL_BITS = 14;  // index and fraction bits of the seed line in hl_recip
  localparam longint SWEEP = (IN_W > CELL_BITS + 1) ? longint'(2) << CELL_BITS : 0;

  logic [IN_W-1:0] x;
  logic [W-1:0] q;
  logic [IN_W-1:0] edge_value[EDGES];
  logic [IN_W-1:0] history[16];
  longint sent;
  int rand_state;

  hl_recip #(
      .IN_W(IN_W),
      .P   (P),
      .W   (W)
  ) u_dut (
      .clk(clk),
      .x_i(x),
      .q_o(q)
  );

  function automatic logic [W-1:0] expect_q(logic [IN_W-1:0] value);
    logic [127:0] quotient;
    if (value == 0) return {W{1'b1}};
    quotient = (128'd1 << P) / value;
    if (quotient > {W{1'b1}}) return {W{1'b1}};
    return quotient[W-1:0];
  endfunction

  // EDGE VALUES
  initial begin
    int n;
    logic [IN_W-1:0] one;
    one = 1;
    n = 0;
    for (int k = 0; k < IN_W; k++) begin
      edge_value[n++] = one << k;
      edge_value[n++] = (one << k) - 1;
      edge_value[n++] = (one << k) + 1;
      edge_value[n++] = ((one << k) - 1) >> 1;
      edge_value[n++] = (one << k) | ((one << k) >> 11);
      edge_value[n++] = ((one << k) | ((one << k) >> 11)) - 1;
      edge_value[n++] = (one << k) + ((one << k) >> 1);
      edge_value[n++] = ~((one << k) - 1);
    end
    edge_value[n++] = (one << (P - W));
    edge_value[n++] = (one << (P - W)) + 1;
    edge_value[n++] = (one << (P - W)) - 1;
    edge_value[n++] = (one << (P - W)) + 2;
    edge_value[n++] = {IN_W{1'b1}};
    edge_value[n++] = 0;
    edge_value[n++] = 1;
    edge_value[n++] = 3;
  end

  // Both ends of every seed line cell: the mantissa bits below the cell all zero or all one.
  function automatic logic [IN_W-1:0] cell_end(longint n);
    logic [127:0] value;
    int low;
    low = IN_W - 1 - CELL_BITS;
    value = ((128'd1 << CELL_BITS) | 128'(n >> 1)) << low;
    if (n[0]) value = value | ((128'd1 << low) - 1);
    return value[IN_W-1:0] >> ((n >> 1) % 4);
  endfunction

  function automatic logic [IN_W-1:0] stimulus(longint index);
    logic [63:0] raw;
    int shift;
    if (EXHAUSTIVE != 0) return index[IN_W-1:0];
    if (index < EDGES) return edge_value[index];
    if (index < EDGES + SWEEP) return cell_end(index - EDGES);
    raw = {$urandom(), $urandom()};
    shift = $urandom_range(IN_W - 1, 0);
    return raw[IN_W-1:0] >> shift;
  endfunction

  initial begin
    rand_state = $urandom(SEED);
    x = '0;
    sent = 0;
    checked = 0;
    errors = 0;
    done = 0;
  end

  // DRIVE AND CHECK
  always @(posedge clk) begin
    if (run && !done) begin
      if (sent >= LATENCY + 1) begin
        logic [IN_W-1:0] past;
        past = history[(sent - LATENCY - 1) % 16];
        if (q !== expect_q(past)) begin
          errors <= errors + 1;
          if (errors < 5)
            $display("ERROR recip %0d/%0d/%0d x %0d got %0d expected %0d", IN_W, P, W, past, q,
                     expect_q(past));
        end
        checked <= checked + 1;
        if (sent - LATENCY - 1 == COUNT - 1) done <= 1;
      end
      if (sent < COUNT) begin
        logic [IN_W-1:0] value;
        value = stimulus(sent);
        x <= value;
        history[sent % 16] = value;
      end
      sent <= sent + 1;
    end
  end

endmodule
