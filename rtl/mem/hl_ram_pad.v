// Zero padding of a RAM word and its addresses to whole macros, and the cut of the read word.
module hl_ram_pad #(
    parameter WIDTH   = 64,
    parameter ADDR_W  = 6,
    parameter ADDRS   = 1,   // addresses padded side by side
    parameter MACRO_A = 6,
    parameter PAD_W   = 64   // whole macros
) (
    input  wire [ ADDRS*ADDR_W-1:0] addr_i,
    input  wire [        WIDTH-1:0] wdata_i,
    input  wire [        PAD_W-1:0] rdata_pad_i,
    output wire [ADDRS*MACRO_A-1:0] addr_pad_o,
    output wire [        PAD_W-1:0] wdata_pad_o,
    output wire [        WIDTH-1:0] rdata_o
);

  genvar a;
  generate
    if (PAD_W > WIDTH) begin : g_wpad
      wire unused_rdata_pad = ^rdata_pad_i[PAD_W-1:WIDTH];
      assign wdata_pad_o = {{(PAD_W - WIDTH) {1'b0}}, wdata_i};
    end else begin : g_wfit
      assign wdata_pad_o = wdata_i;
    end

    for (a = 0; a < ADDRS; a = a + 1) begin : g_addr
      if (MACRO_A > ADDR_W) begin : g_apad
        assign addr_pad_o[a*MACRO_A+:MACRO_A] = {
          {(MACRO_A - ADDR_W) {1'b0}}, addr_i[a*ADDR_W+:ADDR_W]
        };
      end else begin : g_afit
        assign addr_pad_o[a*MACRO_A+:MACRO_A] = addr_i[a*ADDR_W+:ADDR_W];
      end
    end
  endgenerate

  assign rdata_o = rdata_pad_i[WIDTH-1:0];

endmodule
