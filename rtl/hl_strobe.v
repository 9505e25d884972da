// Cycle strobe of a tone: bit k of at_o is high k cycles after start_i.
module hl_strobe #(
    parameter LAST = 16
) (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          start_i,
    output wire [LAST:1] at_o
);

  reg [LAST:1] at_reg;
  reg [LAST:1] at_next;

  always @(*) begin
    at_next = {at_reg[LAST-1:1], start_i};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      at_reg <= {LAST{1'b0}};
    end else begin
      at_reg <= at_next;
    end
  end

  assign at_o = at_reg;

endmodule
