// CORDIC gain compensation rnd(v * HL_QR_GAIN_C, HL_QR_GAIN_SHIFT) in two stages.
`include "hl_defs.vh"

module hl_cordic_gain (
    input  wire                clk,
    input  wire [`HL_QR_W-1:0] v_i,
    output wire [`HL_QR_W-1:0] v_o
);

  localparam QW = `HL_QR_W;
  localparam PW = QW + `HL_QR_GAIN_SHIFT + 2;

  // Canonical signed digits of HL_QR_GAIN_C: 2^23 + 2^21 - 2^18 - 2^15 - 2^12 + 2^10 + 2^8 - 2^4 - 2^1
  localparam D0 = 23;
  localparam D1 = 21;
  localparam D2 = 18;
  localparam D3 = 15;
  localparam D4 = 12;
  localparam D5 = 10;
  localparam D6 = 8;
  localparam D7 = 4;
  localparam D8 = 1;
  localparam [PW-1:0] HALF = {{(PW - 1) {1'b0}}, 1'b1} << (`HL_QR_GAIN_SHIFT - 1);

  wire signed [PW-1:0] value = {{(PW - QW) {v_i[QW-1]}}, v_i};

  reg signed [PW-1:0] part_a_reg;
  reg signed [PW-1:0] part_b_reg;
  reg signed [PW-1:0] part_c_reg;
  reg signed [PW-1:0] part_a_next;
  reg signed [PW-1:0] part_b_next;
  reg signed [PW-1:0] part_c_next;
  reg [QW-1:0] out_reg;
  reg [QW-1:0] out_next;
  reg signed [PW-1:0] total;

  // PARTIAL SUMS
  always @(*) begin
    part_a_next = ((value <<< D0) + (value <<< D1)) - ((value <<< D2) + (value <<< D3));
    part_b_next = ((value <<< D5) + (value <<< D6)) - ((value <<< D4) + (value <<< D7));
    part_c_next = $signed(HALF) - (value <<< D8);
  end

  // FINAL SUM AND ROUNDING
  always @(*) begin
    total    = (part_a_reg + part_b_reg) + part_c_reg;
    out_next = total[`HL_QR_GAIN_SHIFT+:QW];
  end

  always @(posedge clk) begin
    part_a_reg <= part_a_next;
    part_b_reg <= part_b_next;
    part_c_reg <= part_c_next;
    out_reg    <= out_next;
  end

  wire unused_total = ^{total[PW-1:QW+`HL_QR_GAIN_SHIFT], total[`HL_QR_GAIN_SHIFT-1:0]};

  assign v_o = out_reg;

endmodule
