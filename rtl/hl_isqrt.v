// Pipelined digit-recurrence integer square root, floor of the exact root.
module hl_isqrt #(
    parameter RAD_W = 34,
    parameter STEPS_PER_STAGE = 2
) (
    input  wire               clk,
    input  wire [  RAD_W-1:0] rad_i,
    output wire [RAD_W/2-1:0] root_o
);

  localparam ROOT_W = RAD_W / 2;
  localparam REM_W = ROOT_W + 3;
  localparam STAGES = (ROOT_W + STEPS_PER_STAGE - 1) / STEPS_PER_STAGE;

  // STAGE REGISTERS
  reg [STAGES*RAD_W-1:0] rad_reg;
  reg [STAGES*RAD_W-1:0] rad_next;
  reg [STAGES*REM_W-1:0] rem_reg;
  reg [STAGES*REM_W-1:0] rem_next;
  reg [STAGES*ROOT_W-1:0] root_reg;
  reg [STAGES*ROOT_W-1:0] root_next;

  // RESTORING STEPS
  // Each step brings down the next two radicand bits and tries the digit 1 against 4 root + 1.
  integer s;
  integer k;
  reg [RAD_W-1:0] rad;
  reg [REM_W-1:0] rem;
  reg [ROOT_W-1:0] root;
  reg [REM_W-1:0] partial;
  reg [REM_W-1:0] trial;

  always @(*) begin
    for (s = 0; s < STAGES; s = s + 1) begin
      if (s == 0) begin
        rad  = rad_i;
        rem  = {REM_W{1'b0}};
        root = {ROOT_W{1'b0}};
      end else begin
        rad  = rad_reg[(s-1)*RAD_W+:RAD_W];
        rem  = rem_reg[(s-1)*REM_W+:REM_W];
        root = root_reg[(s-1)*ROOT_W+:ROOT_W];
      end

      for (k = 0; k < STEPS_PER_STAGE; k = k + 1) begin
        if (s * STEPS_PER_STAGE + k < ROOT_W) begin
          partial = {rem[REM_W-3:0], rad[RAD_W-1-:2]};
          trial   = {1'b0, root, 2'b01};
          if (partial >= trial) begin
            rem  = partial - trial;
            root = {root[ROOT_W-2:0], 1'b1};
          end else begin
            rem  = partial;
            root = {root[ROOT_W-2:0], 1'b0};
          end
          rad = {rad[RAD_W-3:0], 2'b00};
        end
      end

      rad_next[s*RAD_W+:RAD_W] = rad;
      rem_next[s*REM_W+:REM_W] = rem;
      root_next[s*ROOT_W+:ROOT_W] = root;
    end
  end

  always @(posedge clk) begin
    rad_reg  <= rad_next;
    rem_reg  <= rem_next;
    root_reg <= root_next;
  end

  assign root_o = root_reg[(STAGES-1)*ROOT_W+:ROOT_W];

endmodule
