// Behavioural model of the 64x64 register file macro with one read and one write port.
module fakeregfile_64x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 5:0] raddr_in,
    output wire [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 5:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  hl_sim_ram #(
      .WIDTH (64),
      .ADDR_W(6)
  ) u_ram (
      .wclk   (wclk),
      .wen_i  (wen_in),
      .waddr_i(waddr_in),
      .wdata_i(wdata_in),
      .wmask_i(wmask_in),
      .rclk   (rclk),
      .ren_i  (ren_in),
      .raddr_i(raddr_in),
      .rdata_o(rdata_out)
  );

endmodule
