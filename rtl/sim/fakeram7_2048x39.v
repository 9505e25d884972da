// Behavioural model of the 2048x39 single-port SRAM macro.
module fakeram7_2048x39 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [10:0] addr_in,
    input  wire [38:0] wd_in,
    output wire [38:0] rd_out
);

  reg [38:0] mem[0:2047];
  reg [38:0] rdata_reg;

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
