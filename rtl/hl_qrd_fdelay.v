// Delay of whole frames.
`include "hl_defs.vh"

module hl_qrd_fdelay #(
    parameter WIDTH  = 1,
    parameter FRAMES = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             load_i,
    input  wire [WIDTH-1:0] data_i,
    output wire [WIDTH-1:0] data_o
);

  // A chain of registers loaded on one strobe, or a register file for long chains.
  // The output holds the word taken FRAMES - 1 strobes before the last strobe.
  localparam RAM_FRAMES = 16;  // shortest chain kept in a register file
  localparam FLOP_BITS = 4096;  // largest chain kept in flops
  localparam RAM_DEPTH = 64;
  localparam ADDR_W = 6;
  localparam USE_RAM = (FRAMES >= 2) && ((FRAMES >= RAM_FRAMES) || (WIDTH * FRAMES > FLOP_BITS));

  generate
    if (USE_RAM) begin : g_ram
      reg  [ADDR_W-1:0] wr_addr_reg;
      reg  [ADDR_W-1:0] wr_addr_next;
      wire [ADDR_W-1:0] rd_addr = wr_addr_reg - FRAMES[ADDR_W-1:0] + 1'b1;

      always @(*) begin
        wr_addr_next = wr_addr_reg;
        if (load_i) wr_addr_next = wr_addr_reg + 1'b1;
      end

      always @(posedge clk) begin
        if (!rst_n) wr_addr_reg <= {ADDR_W{1'b0}};
        else wr_addr_reg <= wr_addr_next;
      end

      hl_ram_1r1w #(
          .WIDTH(WIDTH),
          .DEPTH(RAM_DEPTH)
      ) u_ram (
          .clk    (clk),
          .we_i   (load_i),
          .waddr_i(wr_addr_reg),
          .wdata_i(data_i),
          .re_i   (load_i),
          .raddr_i(rd_addr),
          .rdata_o(data_o)
      );
    end else begin : g_flops
      // One flat vector, so that synthesis keeps the chain as pipeline flops.
      reg  [WIDTH*FRAMES-1:0] chain_reg;
      reg  [WIDTH*FRAMES-1:0] chain_next;
      wire [WIDTH*FRAMES-1:0] shifted;
      wire                    unused_rst_n = rst_n;

      if (FRAMES == 1) begin : g_single
        assign shifted = data_i;
      end else begin : g_shift
        assign shifted = {chain_reg[WIDTH*(FRAMES-1)-1:0], data_i};
      end

      always @(*) begin
        chain_next = chain_reg;
        if (load_i) chain_next = shifted;
      end

      always @(posedge clk) begin
        chain_reg <= chain_next;
      end

      assign data_o = chain_reg[WIDTH*FRAMES-1-:WIDTH];
    end
  endgenerate

endmodule
