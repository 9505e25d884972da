// Back-end pivot reciprocals, rtil, the diagonal of S and isig2 for one tone every four cycles.
`include "hl_defs.vh"

module hl_qrd_post_solve (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    start_i,   // cycle 0 of a tone
    input  wire [            75:0] rdiag_i,   // 4 x 19, cycles 1 to 4
    input  wire [           239:0] rr_i,      // six pairs of rounded R, cycles 1 to 4
    input  wire [ `HL_SIGMA_W-1:0] sigma_i,   // cycles 1 to 4
    output wire [4*`HL_RINV_W-1:0] rinv_o,    // all four at cycle 15
    output wire [ `HL_ISIG2_W-1:0] isig2_o,   // cycles 13 to 16
    output wire [           239:0] rtil_o,    // all six at cycle 17
    output wire [            39:0] rtil01_o,  // cycles 17 to 20
    output wire [            39:0] rtil02_o,  // cycles 16 to 19
    output wire [            39:0] rtil03_o,  // cycles 17 to 20
    output wire [            39:0] rtil12_o,  // cycles 15 to 18
    output wire [            39:0] rtil13_o,  // cycles 15 to 18
    output wire [            39:0] rtil23_o,  // cycles 14 to 17
    output wire [     `HL_R_W-1:0] s00_o,     // cycles 16 to 19
    output wire [     `HL_R_W-1:0] s11_o,     // cycles 16 to 19
    output wire [     `HL_R_W-1:0] s22_o,     // cycles 14 to 17
    output wire [     `HL_R_W-1:0] s33_o      // cycles 14 to 17
);

  localparam RW = `HL_R_W;
  localparam VW = `HL_RINV_W;
  localparam LAST = 16;
  localparam PW = RW + VW + 1;  // lane product bits

  // PAIR SLOTS OF RR AND RTIL
  localparam P01 = 0;
  localparam P02 = 1;
  localparam P03 = 2;
  localparam P12 = 3;
  localparam P13 = 4;
  localparam P23 = 5;

  // TONE TIMING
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

  // RINV RECIPROCALS, LAST PIVOT FIRST
  reg  [  18:0] rinv_x;
  wire [VW-1:0] rinv_q;

  always @(*) begin
    if (at_reg[1]) begin
      rinv_x = rdiag_i[3*19+:19];
    end else if (at_reg[2]) begin
      rinv_x = rdiag_i[2*19+:19];
    end else if (at_reg[3]) begin
      rinv_x = rdiag_i[1*19+:19];
    end else begin
      rinv_x = rdiag_i[0+:19];
    end
  end

  hl_recip #(
      .IN_W(19),
      .P   (32),
      .W   (VW)
  ) u_rinv (
      .clk(clk),
      .x_i(rinv_x),
      .q_o(rinv_q)
  );

  reg [4*VW-1:0] rinv_reg;
  reg [4*VW-1:0] rinv_next;

  always @(*) begin
    rinv_next = rinv_reg;
    if (at_reg[11]) begin
      rinv_next[3*VW+:VW] = rinv_q;
    end
    if (at_reg[12]) begin
      rinv_next[2*VW+:VW] = rinv_q;
    end
    if (at_reg[13]) begin
      rinv_next[1*VW+:VW] = rinv_q;
    end
    if (at_reg[14]) begin
      rinv_next[0+:VW] = rinv_q;
    end
  end

  always @(posedge clk) begin
    rinv_reg <= rinv_next;
  end

  assign rinv_o = rinv_reg;

  // ISIG2
  reg  [2*`HL_SIGMA_W-1:0] power_reg;
  reg  [2*`HL_SIGMA_W-1:0] power_next;
  wire [  `HL_ISIG2_W-1:0] isig2_q;
  reg  [  `HL_ISIG2_W-1:0] isig2_reg;
  reg  [  `HL_ISIG2_W-1:0] isig2_next;

  always @(*) begin
    power_next = {{`HL_SIGMA_W{1'b0}}, sigma_i} * {{`HL_SIGMA_W{1'b0}}, sigma_i};
    isig2_next = at_reg[12] ? isig2_q : isig2_reg;
  end

  hl_recip #(
      .IN_W(2 * `HL_SIGMA_W),
      .P   (40),
      .W   (`HL_ISIG2_W)
  ) u_isig2 (
      .clk(clk),
      .x_i(power_reg),
      .q_o(isig2_q)
  );

  always @(posedge clk) begin
    power_reg <= power_next;
    isig2_reg <= isig2_next;
  end

  assign isig2_o = isig2_reg;

  // OPERAND HOLDS
  reg [239:0] rr_hold1_reg;
  reg [239:0] rr_hold1_next;
  reg [239:0] rr_hold2_reg;
  reg [239:0] rr_hold2_next;
  reg [239:0] rr_hold3_reg;
  reg [239:0] rr_hold3_next;
  reg [`HL_SIGMA_W-1:0] sigma_hold1_reg;
  reg [`HL_SIGMA_W-1:0] sigma_hold1_next;
  reg [`HL_SIGMA_W-1:0] sigma_hold2_reg;
  reg [`HL_SIGMA_W-1:0] sigma_hold2_next;
  reg [`HL_SIGMA_W-1:0] sigma_hold3_reg;
  reg [`HL_SIGMA_W-1:0] sigma_hold3_next;

  always @(*) begin
    rr_hold1_next    = at_reg[4] ? rr_i : rr_hold1_reg;
    rr_hold2_next    = at_reg[8] ? rr_hold1_reg : rr_hold2_reg;
    rr_hold3_next    = at_reg[12] ? rr_hold2_reg : rr_hold3_reg;
    sigma_hold1_next = at_reg[4] ? sigma_i : sigma_hold1_reg;
    sigma_hold2_next = at_reg[8] ? sigma_hold1_reg : sigma_hold2_reg;
    sigma_hold3_next = at_reg[12] ? sigma_hold2_reg : sigma_hold3_reg;
  end

  always @(posedge clk) begin
    rr_hold1_reg    <= rr_hold1_next;
    rr_hold2_reg    <= rr_hold2_next;
    rr_hold3_reg    <= rr_hold3_next;
    sigma_hold1_reg <= sigma_hold1_next;
    sigma_hold2_reg <= sigma_hold2_next;
    sigma_hold3_reg <= sigma_hold3_next;
  end

  // SHARED LANES, CYCLES 12 TO 15
  // cycle 12: rtil23 and S22 with rinv2, S33 with rinv3
  // cycle 13: rtil12 and rtil13 with rinv1
  // cycle 14: rtil02 and S00 with rinv0, S11 with rinv1
  // cycle 15: rtil01 and rtil03 with rinv0
  wire [RW-1:0] sigma_rw2 = {{(RW - `HL_SIGMA_W) {1'b0}}, sigma_hold2_reg};
  wire [RW-1:0] sigma_rw3 = {{(RW - `HL_SIGMA_W) {1'b0}}, sigma_hold3_reg};
  reg [4*RW-1:0] lane_a;
  reg [4*VW-1:0] lane_b;
  reg [4*PW-1:0] lane_prod_reg;
  reg [4*PW-1:0] lane_prod_next;
  integer lane;

  always @(*) begin
    if (at_reg[12]) begin
      lane_a = {sigma_rw2, sigma_rw2, rr_hold2_reg[P23*40+:40]};
      lane_b = {rinv_reg[3*VW+:VW], rinv_q, rinv_q, rinv_q};
    end else if (at_reg[13]) begin
      lane_a = {rr_hold3_reg[P13*40+:40], rr_hold3_reg[P12*40+:40]};
      lane_b = {rinv_q, rinv_q, rinv_q, rinv_q};
    end else if (at_reg[14]) begin
      lane_a = {sigma_rw3, sigma_rw3, rr_hold3_reg[P02*40+:40]};
      lane_b = {rinv_q, rinv_reg[1*VW+:VW], rinv_q, rinv_q};
    end else begin
      lane_a = {rr_hold3_reg[P03*40+:40], rr_hold3_reg[P01*40+:40]};
      lane_b = {rinv_reg[0+:VW], rinv_reg[0+:VW], rinv_reg[0+:VW], rinv_reg[0+:VW]};
    end
    for (lane = 0; lane < 4; lane = lane + 1) begin
      lane_prod_next[lane*PW+:PW] = $signed(lane_a[lane*RW+:RW]) *
          $signed({1'b0, lane_b[lane*VW+:VW]});
    end
  end

  always @(posedge clk) begin
    lane_prod_reg <= lane_prod_next;
  end

  // LANE ROUNDING: sat(rnd(p, 16), 20)
  function [RW-1:0] round_lane;
    input [PW-1:15] prod;
    reg [PW-17:0] rounded;
    begin
      rounded = prod[PW-1:16] + {{(PW - 17) {1'b0}}, prod[15]};
      if ($signed(rounded) > $signed({{(PW - 16 - RW + 1) {1'b0}}, {(RW - 1) {1'b1}}})) begin
        round_lane = {1'b0, {(RW - 1) {1'b1}}};
      end else if ($signed(
              rounded
          ) < -$signed(
              {{(PW - 16 - RW + 1) {1'b0}}, {(RW - 1) {1'b1}}}
          )) begin
        round_lane = {1'b1, {(RW - 2) {1'b0}}, 1'b1};
      end else begin
        round_lane = rounded[RW-1:0];
      end
    end
  endfunction

  reg [4*RW-1:0] lane_round;

  always @(*) begin
    for (lane = 0; lane < 4; lane = lane + 1) begin
      lane_round[lane*RW+:RW] = round_lane(lane_prod_reg[lane*PW+15+:PW-15]);
    end
  end

  // RESULTS BY CYCLE
  reg [ 239:0] rtil_reg;
  reg [ 239:0] rtil_next;
  reg [RW-1:0] s00_reg;
  reg [RW-1:0] s00_next;
  reg [RW-1:0] s11_reg;
  reg [RW-1:0] s11_next;
  reg [RW-1:0] s22_reg;
  reg [RW-1:0] s22_next;
  reg [RW-1:0] s33_reg;
  reg [RW-1:0] s33_next;

  always @(*) begin
    rtil_next = rtil_reg;
    s00_next  = s00_reg;
    s11_next  = s11_reg;
    s22_next  = s22_reg;
    s33_next  = s33_reg;
    if (at_reg[13]) begin
      rtil_next[P23*40+:40] = lane_round[0+:40];
      s22_next              = lane_round[2*RW+:RW];
      s33_next              = lane_round[3*RW+:RW];
    end
    if (at_reg[14]) begin
      rtil_next[P12*40+:40] = lane_round[0+:40];
      rtil_next[P13*40+:40] = lane_round[40+:40];
    end
    if (at_reg[15]) begin
      rtil_next[P02*40+:40] = lane_round[0+:40];
      s11_next              = lane_round[2*RW+:RW];
      s00_next              = lane_round[3*RW+:RW];
    end
    if (at_reg[16]) begin
      rtil_next[P01*40+:40] = lane_round[0+:40];
      rtil_next[P03*40+:40] = lane_round[40+:40];
    end
  end

  always @(posedge clk) begin
    rtil_reg <= rtil_next;
    s00_reg  <= s00_next;
    s11_reg  <= s11_next;
    s22_reg  <= s22_next;
    s33_reg  <= s33_next;
  end

  assign rtil_o   = rtil_reg;
  assign rtil01_o = rtil_reg[P01*40+:40];
  assign rtil02_o = rtil_reg[P02*40+:40];
  assign rtil03_o = rtil_reg[P03*40+:40];
  assign rtil12_o = rtil_reg[P12*40+:40];
  assign rtil13_o = rtil_reg[P13*40+:40];
  assign rtil23_o = rtil_reg[P23*40+:40];
  assign s00_o    = s00_reg;
  assign s11_o    = s11_reg;
  assign s22_o    = s22_reg;
  assign s33_o    = s33_reg;

endmodule
