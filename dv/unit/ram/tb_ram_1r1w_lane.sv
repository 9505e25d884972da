`include "tb_lane_ports.svh"

module tb_ram_1r1w_lane #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 64,
    parameter int SEED  = 1,
    parameter int OPS   = 20000
) (
    `TB_LANE_PORTS
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;

  hl_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk    (clk),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

`include "tb_ram_lane.svh"

  int collisions = 0;

  initial begin
    int wa;
    int ra;
    errors = 0;
    done = 0;
    we = 0;
    re = 0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    @(posedge clk);
    for (int k = 0; k < OPS; k++) begin
      #1;
      wa = int'(rnd() % DEPTH);
      ra = (rnd() % 4) == 0 ? wa : int'(rnd() % DEPTH);
      we = (rnd() % 2) != 0;
      re = (rnd() % 3) != 0;
      if (k < DEPTH) begin
        we = 1;
        wa = k;
      end
      waddr = ADDR_W'(wa);
      raddr = ADDR_W'(ra);
      wdata = random_word();
      // the read takes the word as it was before this cycle's write
      if (re) begin
        held_known = shadow.exists(ra);
        if (held_known) held = shadow[ra];
        if (held_known && we && wa == ra) collisions++;
      end
      @(posedge clk);
      if (we) shadow[wa] = wdata;
      #1;
      if (re && held_known) reads++;
      else if (!re && held_known) holds++;
      if (held_known && rdata !== held) begin
        errors++;
        if (errors < 10) $display("ERROR 1r1w %0dx%0d read %0d", WIDTH, DEPTH, ra);
      end
    end
    $display("1r1w %0dx%0d: %0d reads (%0d on the written word), %0d holds", WIDTH, DEPTH, reads,
             collisions, holds);
    if (reads < OPS / 10 || holds < OPS / 10 || collisions < OPS / 100) begin
      errors++;
      $display("ERROR 1r1w %0dx%0d: too few checks", WIDTH, DEPTH);
    end
    done = 1;
  end

endmodule
