// Behavioural model of the 256x34 single-port SRAM macro.
module fakeram7_256x34 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [33:0] wd_in,
    output wire [33:0] rd_out
);

  reg [33:0] mem[0:255];
  reg [33:0] rdata_reg;

  assign rd_out = rdata_reg;

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rdata_reg <= mem[addr_in];
    end
  end

endmodule
