// Single-port RAM tiled from the 2048x39 or 256x34 SRAM macros.
module hl_ram_sp #(
    parameter WIDTH = 39,
    parameter DEPTH = 2048
) (
    input  wire                     clk,
    input  wire                     ce_i,
    input  wire                     we_i,
    input  wire [$clog2(DEPTH)-1:0] addr_i,
    input  wire [        WIDTH-1:0] wdata_i,
    output wire [        WIDTH-1:0] rdata_o
);

  // MACRO CHOICE
  localparam ADDR_W = $clog2(DEPTH);
  localparam SMALL = (DEPTH <= 256);
  localparam MACRO_W = SMALL ? 34 : 39;
  localparam MACRO_A = SMALL ? 8 : 11;
  localparam MACROS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam PAD_W = MACROS * MACRO_W;

  wire [  PAD_W-1:0] wdata_pad;
  wire [  PAD_W-1:0] rdata_pad;
  wire [MACRO_A-1:0] addr_pad;

  // PADDING
  hl_ram_pad #(
      .WIDTH  (WIDTH),
      .ADDR_W (ADDR_W),
      .MACRO_A(MACRO_A),
      .PAD_W  (PAD_W)
  ) u_pad (
      .addr_i     (addr_i),
      .wdata_i    (wdata_i),
      .rdata_pad_i(rdata_pad),
      .addr_pad_o (addr_pad),
      .wdata_pad_o(wdata_pad),
      .rdata_o    (rdata_o)
  );

  // MACRO TILES
  genvar m;
  generate
    for (m = 0; m < MACROS; m = m + 1) begin : g_macro
      if (SMALL) begin : g_small
        fakeram7_256x34 u_ram (
            .clk    (clk),
            .ce_in  (ce_i),
            .we_in  (we_i),
            .addr_in(addr_pad),
            .wd_in  (wdata_pad[m*MACRO_W+:MACRO_W]),
            .rd_out (rdata_pad[m*MACRO_W+:MACRO_W])
        );
      end else begin : g_large
        fakeram7_2048x39 u_ram (
            .clk    (clk),
            .ce_in  (ce_i),
            .we_in  (we_i),
            .addr_in(addr_pad),
            .wd_in  (wdata_pad[m*MACRO_W+:MACRO_W]),
            .rd_out (rdata_pad[m*MACRO_W+:MACRO_W])
        );
      end
    end
  endgenerate

endmodule
