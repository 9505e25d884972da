// Behavioural body of the macro models.
module hl_sim_ram #(
    parameter WIDTH  = 64,
    parameter ADDR_W = 6
) (
    input  wire              wclk,
    input  wire              wen_i,
    input  wire [ADDR_W-1:0] waddr_i,
    input  wire [ WIDTH-1:0] wdata_i,
    input  wire [ WIDTH-1:0] wmask_i,
    input  wire              rclk,
    input  wire              ren_i,
    input  wire [ADDR_W-1:0] raddr_i,
    output wire [ WIDTH-1:0] rdata_o
);

  // One masked write port and one read port, each on its own clock.
  reg [WIDTH-1:0] mem[0:(1<<ADDR_W)-1];
  reg [WIDTH-1:0] rdata_reg;

  assign rdata_o = rdata_reg;

  // WRITE PORT
  always @(posedge wclk) begin
    if (wen_i) begin
      mem[waddr_i] <= (mem[waddr_i] & ~wmask_i) | (wdata_i & wmask_i);
    end
  end

  // READ PORT
  // A read of the word written in the same cycle returns the old word.
  always @(posedge rclk) begin
    if (ren_i) begin
      rdata_reg <= mem[raddr_i];
    end
  end

endmodule
