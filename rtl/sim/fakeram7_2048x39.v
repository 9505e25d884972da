// Behavioural model of the 2048x39 single-port SRAM macro.
module fakeram7_2048x39 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [10:0] addr_in,
    input  wire [38:0] wd_in,
    output wire [38:0] rd_out
);

  // A write cycle leaves the read word as it was.
  hl_sim_ram #(
      .WIDTH (39),
      .ADDR_W(11)
  ) u_ram (
      .wclk   (clk),
      .wen_i  (ce_in && we_in),
      .waddr_i(addr_in),
      .wdata_i(wd_in),
      .wmask_i({39{1'b1}}),
      .rclk   (clk),
      .ren_i  (ce_in && !we_in),
      .raddr_i(addr_in),
      .rdata_o(rd_out)
  );

endmodule
