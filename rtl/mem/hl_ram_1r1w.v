// Register-file RAM with one read and one write port, tiled from 64x64 macros.
module hl_ram_1r1w #(
    parameter WIDTH     = 64,
    parameter DEPTH     = 64,
    parameter FLOP_BITS = 0    // largest array kept in flops instead of macros
) (
    input  wire                     clk,
    input  wire                     we_i,
    input  wire [$clog2(DEPTH)-1:0] waddr_i,
    input  wire [        WIDTH-1:0] wdata_i,
    input  wire                     re_i,
    input  wire [$clog2(DEPTH)-1:0] raddr_i,
    output wire [        WIDTH-1:0] rdata_o
);

  // MACRO GEOMETRY
  localparam ADDR_W = $clog2(DEPTH);
  localparam MACRO_W = 64;
  localparam MACRO_A = 6;
  localparam MACROS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam PAD_W = MACROS * MACRO_W;
  localparam FLOPS = (WIDTH * DEPTH <= FLOP_BITS);

  genvar m;
  generate
    if (FLOPS) begin : g_flops
      // FLOP ARRAY
      // Same cycle behaviour as the macros: the read word arrives a cycle after the read, and a
      // read of the word written in the same cycle returns the old word.
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;
      reg [WIDTH-1:0] rdata_next;

      always @(*) begin
        rdata_next = rdata_reg;
        if (re_i) begin
          rdata_next = mem[raddr_i];
        end
      end

      always @(posedge clk) begin
        if (we_i) begin
          mem[waddr_i] <= wdata_i;
        end
        rdata_reg <= rdata_next;
      end

      assign rdata_o = rdata_reg;
    end else begin : g_macros
      wire [  PAD_W-1:0] wdata_pad;
      wire [  PAD_W-1:0] rdata_pad;
      wire [MACRO_A-1:0] waddr_pad;
      wire [MACRO_A-1:0] raddr_pad;

      // PADDING
      hl_ram_pad #(
          .WIDTH  (WIDTH),
          .ADDR_W (ADDR_W),
          .ADDRS  (2),
          .MACRO_A(MACRO_A),
          .PAD_W  (PAD_W)
      ) u_pad (
          .addr_i     ({raddr_i, waddr_i}),
          .wdata_i    (wdata_i),
          .rdata_pad_i(rdata_pad),
          .addr_pad_o ({raddr_pad, waddr_pad}),
          .wdata_pad_o(wdata_pad),
          .rdata_o    (rdata_o)
      );

      // MACRO TILES
      for (m = 0; m < MACROS; m = m + 1) begin : g_macro
        fakeregfile_64x64 u_rf (
            .rclk     (clk),
            .ren_in   (re_i),
            .raddr_in (raddr_pad),
            .rdata_out(rdata_pad[m*MACRO_W+:MACRO_W]),
            .wclk     (clk),
            .wen_in   (we_i),
            .waddr_in (waddr_pad),
            .wdata_in (wdata_pad[m*MACRO_W+:MACRO_W]),
            .wmask_in ({MACRO_W{1'b1}})
        );
      end
    end
  endgenerate

endmodule
