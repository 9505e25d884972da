// Behavioural model of the 256x34 single-port SRAM macro.
module fakeram7_256x34 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [33:0] wd_in,
    output wire [33:0] rd_out
);

  // A write cycle leaves the read word as it was.
  hl_sim_ram #(
      .WIDTH (34),
      .ADDR_W(8)
  ) u_ram (
      .wclk   (clk),
      .wen_i  (ce_in && we_in),
      .waddr_i(addr_in),
      .wdata_i(wd_in),
      .wmask_i({34{1'b1}}),
      .rclk   (clk),
      .ren_i  (ce_in && !we_in),
      .raddr_i(addr_in),
      .rdata_o(rd_out)
  );

endmodule
