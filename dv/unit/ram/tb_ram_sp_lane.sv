`include "tb_lane_ports.svh"

module tb_ram_sp_lane #(
    parameter int WIDTH = 39,
    parameter int DEPTH = 2048,
    parameter int SEED  = 1,
    parameter int OPS   = 20000
) (
    `TB_LANE_PORTS
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic              ce;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  hl_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk    (clk),
      .ce_i   (ce),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

`include "tb_ram_lane.svh"

  initial begin
    int a;
    errors = 0;
    done = 0;
    ce = 0;
    we = 0;
    addr = '0;
    wdata = '0;
    @(posedge clk);
    for (int k = 0; k < OPS; k++) begin
      #1;
      a = int'(rnd() % (k < OPS / 2 ? 16 : DEPTH));
      ce = (rnd() % 4) != 0;
      we = (rnd() % 2) != 0;
      addr = ADDR_W'(a);
      wdata = random_word();
      if (k < 64) begin
        ce = 1;
        we = 1;
        a = k % 16;
        addr = ADDR_W'(a);
      end
      if (k == 64) begin
        ce = 1;
        we = 0;
        a = DEPTH - 1;
        addr = ADDR_W'(a);
        shadow.delete(a);
      end
      @(posedge clk);
      if (ce && we) shadow[a] = wdata;
      #1;
      if (ce && !we) begin
        held_known = shadow.exists(a);
        if (held_known) held = shadow[a];
        if (held_known) begin
          reads++;
          if (rdata !== held) begin
            errors++;
            if (errors < 10) $display("ERROR sp %0dx%0d read %0d", WIDTH, DEPTH, a);
          end
        end
      end else if (held_known) begin
        holds++;
        if (rdata !== held) begin
          errors++;
          if (errors < 10) $display("ERROR sp %0dx%0d hold", WIDTH, DEPTH);
        end
      end
      #0;
    end
    $display("sp %0dx%0d: %0d reads, %0d holds checked", WIDTH, DEPTH, reads, holds);
    if (reads < OPS / 10 || holds < OPS / 10) begin
      errors++;
      $display("ERROR sp %0dx%0d: too few checks", WIDTH, DEPTH);
    end
    done = 1;
  end

endmodule
