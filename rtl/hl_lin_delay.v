// Data delay line without reset.
module hl_lin_delay #(
    parameter WIDTH = 1,
    parameter DEPTH = 1
) (
    input  wire             clk,
    input  wire [WIDTH-1:0] d_i,
    output wire [WIDTH-1:0] q_o
);

  reg     [WIDTH-1:0] line_reg [0:DEPTH-1];
  reg     [WIDTH-1:0] line_next[0:DEPTH-1];
  integer             k;
  integer             n;

  always @(*) begin
    line_next[0] = d_i;
    for (k = 1; k < DEPTH; k = k + 1) begin
      line_next[k] = line_reg[k-1];
    end
  end

  always @(posedge clk) begin
    for (n = 0; n < DEPTH; n = n + 1) begin
      line_reg[n] <= line_next[n];
    end
  end

  assign q_o = line_reg[DEPTH-1];

endmodule
