// Data delay line of fixed length in a register file, written and read every cycle.
module hl_lin_rdelay #(
    parameter WIDTH = 64,
    parameter DEPTH = 18
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] d_i,
    output wire [WIDTH-1:0] q_o
);

  localparam RAM_DEPTH = 64;
  localparam ADDR_W = 6;

  // The read issued DEPTH - 1 cycles after a write returns its word one cycle later.
  reg  [ADDR_W-1:0] addr_reg;
  reg  [ADDR_W-1:0] addr_next;
  wire [ADDR_W-1:0] rd_addr = addr_reg - DEPTH[ADDR_W-1:0] + 1'b1;

  always @(*) begin
    addr_next = addr_reg + 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      addr_reg <= {ADDR_W{1'b0}};
    end else begin
      addr_reg <= addr_next;
    end
  end

  hl_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(RAM_DEPTH)
  ) u_ram (
      .clk    (clk),
      .we_i   (1'b1),
      .waddr_i(addr_reg),
      .wdata_i(d_i),
      .re_i   (1'b1),
      .raddr_i(rd_addr),
      .rdata_o(q_o)
  );

endmodule
