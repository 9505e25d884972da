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
  generate
    if (PAD_W > WIDTH) begin : g_wpad
      wire unused_rdata_pad;
      assign wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata_i};
      assign unused_rdata_pad = ^rdata_pad[PAD_W-1:WIDTH];
    end else begin : g_wfit
      assign wdata_pad = wdata_i;
    end

    if (MACRO_A > ADDR_W) begin : g_apad
      assign addr_pad = {{(MACRO_A - ADDR_W) {1'b0}}, addr_i};
    end else begin : g_afit
      assign addr_pad = addr_i;
    end
  endgenerate

  assign rdata_o = rdata_pad[WIDTH-1:0];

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
