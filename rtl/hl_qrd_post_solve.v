// Back-end pivot reciprocals, rtil, the diagonal of S and ninv for one tone every four cycles.
`include "hl_defs.vh"
`include "hl_sat.vh"

module hl_qrd_post_solve #(
    parameter MAX_STREAMS = 4
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     start_i,   // cycle 0 of a tone
    input  wire [4*(`HL_R_W-1)-1:0] rdiag_i,   // rd, 4 x 19, cycles 1 to 4
    input  wire [   12*`HL_R_W-1:0] rr_i,      // six pairs of rounded R, cycles 1 to 4
    input  wire [  `HL_SIGMA_W-1:0] sn_i,      // cycles 1 to 4
    output wire [ 4*`HL_RINV_W-1:0] rinv_o,    // all four at cycle 15
    output wire [   `HL_NINV_W-1:0] ninv_o,    // cycles 13 to 16
    output wire [12*`HL_RTIL_W-1:0] rtil_o,    // all six at cycle 17
    output wire [ 2*`HL_RTIL_W-1:0] rtil01_o,  // cycles 17 to 20
    output wire [ 2*`HL_RTIL_W-1:0] rtil02_o,  // cycles 16 to 19
    output wire [ 2*`HL_RTIL_W-1:0] rtil03_o,  // cycles 17 to 20
    output wire [ 2*`HL_RTIL_W-1:0] rtil12_o,  // cycles 15 to 18
    output wire [ 2*`HL_RTIL_W-1:0] rtil13_o,  // cycles 15 to 18
    output wire [ 2*`HL_RTIL_W-1:0] rtil23_o,  // cycles 14 to 17
    output wire [      `HL_S_W-1:0] s00_o,     // cycles 16 to 19
    output wire [      `HL_S_W-1:0] s11_o,     // cycles 16 to 19
    output wire [      `HL_S_W-1:0] s22_o,     // cycles 14 to 17
    output wire [      `HL_S_W-1:0] s33_o      // cycles 14 to 17
);

  localparam RW = `HL_R_W;
  localparam DW = RW - 1;  // rd bits, below the unsigned limit
  localparam SW = `HL_S_W;
  localparam VW = `HL_RINV_W;
  localparam TW = `HL_RTIL_W;
  localparam CT = 2 * TW;  // complex rtil
  localparam LAST = 16;
  localparam PW = RW + VW + 1;  // lane product bits
  localparam LW = PW - 15;  // lane product bits kept for rounding
  localparam PR = 2 * RW;  // complex rounded R

  // PAIR SLOTS OF RR AND RTIL
  localparam P01 = 0;
  localparam P02 = 1;
  localparam P03 = 2;
  localparam P12 = 3;
  localparam P13 = 4;
  localparam P23 = 5;

  // TONE TIMING
  wire [LAST:1] at;

  hl_strobe #(
      .LAST(LAST)
  ) u_strobe (
      .clk    (clk),
      .rst_n  (rst_n),
      .start_i(start_i),
      .at_o   (at)
  );

  // RINV RECIPROCALS, LAST PIVOT FIRST
  reg  [DW-1:0] rinv_x;
  wire [VW-1:0] rinv_q;

  always @(*) begin
    if (at[1]) begin
      rinv_x = rdiag_i[3*DW+:DW];
    end else if (at[2]) begin
      rinv_x = rdiag_i[2*DW+:DW];
    end else if (at[3]) begin
      rinv_x = rdiag_i[1*DW+:DW];
    end else begin
      rinv_x = rdiag_i[0+:DW];
    end
  end

  hl_recip #(
      .IN_W(DW),
      .P   (32),
      .W   (VW)
  ) u_rinv (
      .clk(clk),
      .x_i(rinv_x),
      .q_o(rinv_q)
  );

  // stream i leaves the reciprocal at cycle 14 - i
  reg [MAX_STREAMS*VW-1:0] rinv_reg;
  reg [MAX_STREAMS*VW-1:0] rinv_next;
  integer stream;

  always @(*) begin
    rinv_next = rinv_reg;
    for (stream = 0; stream < MAX_STREAMS; stream = stream + 1) begin
      if (at[14-stream]) begin
        rinv_next[stream*VW+:VW] = rinv_q;
      end
    end
  end

  always @(posedge clk) begin
    rinv_reg <= rinv_next;
  end

  generate
    if (MAX_STREAMS < 4) begin : g_rinv_cut
      assign rinv_o = {{((4 - MAX_STREAMS) * VW) {1'b0}}, rinv_reg};
    end else begin : g_rinv_all
      assign rinv_o = rinv_reg;
    end
  endgenerate

  // NINV
  // max(sn^2, 2^32) is sn^2 exactly when sn has its top bit set.
  localparam [2*`HL_SIGMA_W-1:0] POWER_FLOOR = {2'b01, {(2 * `HL_SIGMA_W - 2) {1'b0}}};
  reg  [2*`HL_SIGMA_W-1:0] power_reg;
  reg  [2*`HL_SIGMA_W-1:0] power_next;
  wire [   `HL_NINV_W-1:0] ninv_q;
  reg  [   `HL_NINV_W-1:0] ninv_reg;
  reg  [   `HL_NINV_W-1:0] ninv_next;

  always @(*) begin
    if (sn_i[`HL_SIGMA_W-1]) begin
      power_next = {{`HL_SIGMA_W{1'b0}}, sn_i} * {{`HL_SIGMA_W{1'b0}}, sn_i};
    end else begin
      power_next = POWER_FLOOR;
    end
    ninv_next = at[12] ? ninv_q : ninv_reg;
  end

  hl_recip #(
      .IN_W(2 * `HL_SIGMA_W),
      .P   (48),
      .W   (`HL_NINV_W)
  ) u_ninv (
      .clk(clk),
      .x_i(power_reg),
      .q_o(ninv_q)
  );

  always @(posedge clk) begin
    power_reg <= power_next;
    ninv_reg  <= ninv_next;
  end

  assign ninv_o = ninv_reg;

  // OPERAND HOLDS
  reg [12*RW-1:0] rr_hold1_reg;
  reg [12*RW-1:0] rr_hold1_next;
  reg [12*RW-1:0] rr_hold2_reg;
  reg [12*RW-1:0] rr_hold2_next;
  reg [12*RW-1:0] rr_hold3_reg;
  reg [12*RW-1:0] rr_hold3_next;
  reg [`HL_SIGMA_W-1:0] sn_hold1_reg;
  reg [`HL_SIGMA_W-1:0] sn_hold1_next;
  reg [`HL_SIGMA_W-1:0] sn_hold2_reg;
  reg [`HL_SIGMA_W-1:0] sn_hold2_next;
  reg [`HL_SIGMA_W-1:0] sn_hold3_reg;
  reg [`HL_SIGMA_W-1:0] sn_hold3_next;

  always @(*) begin
    rr_hold1_next = at[4] ? rr_i : rr_hold1_reg;
    rr_hold2_next = at[8] ? rr_hold1_reg : rr_hold2_reg;
    rr_hold3_next = at[12] ? rr_hold2_reg : rr_hold3_reg;
    sn_hold1_next = at[4] ? sn_i : sn_hold1_reg;
    sn_hold2_next = at[8] ? sn_hold1_reg : sn_hold2_reg;
    sn_hold3_next = at[12] ? sn_hold2_reg : sn_hold3_reg;
  end

  always @(posedge clk) begin
    rr_hold1_reg <= rr_hold1_next;
    rr_hold2_reg <= rr_hold2_next;
    rr_hold3_reg <= rr_hold3_next;
    sn_hold1_reg <= sn_hold1_next;
    sn_hold2_reg <= sn_hold2_next;
    sn_hold3_reg <= sn_hold3_next;
  end

  // LANE ROUNDING
  // rtil lanes saturate to 27 bits; diagonal lanes hold sn times rinv and saturate to 30.
  function automatic [PW-17:0] round_lane;
    input [PW-1:15] prod;
    begin
      round_lane = prod[PW-1:16] + {{(PW - 17) {1'b0}}, prod[15]};
    end
  endfunction

  `HL_SAT_SIGNED(sat_til, PW - 16, TW)
  `HL_SAT_HIGH(sat_diag, PW - 16, SW)

  function automatic [PW-1:0] lane_mul;
    input [RW-1:0] a;
    input [VW-1:0] b;
    begin
      lane_mul = $signed(a) * $signed({1'b0, b});
    end
  endfunction

  function automatic [CT-1:0] til_pair;
    input [PW-1:15] real_prod;
    input [PW-1:15] imag_prod;
    begin
      til_pair = {sat_til(round_lane(imag_prod)), sat_til(round_lane(real_prod))};
    end
  endfunction

  function automatic [SW-1:0] diag_lane;
    input [PW-1:15] prod;
    begin
      diag_lane = sat_diag(round_lane(prod));
    end
  endfunction

  wire [RW-1:0] sn_rw2 = {{(RW - `HL_SIGMA_W) {1'b0}}, sn_hold2_reg};
  wire [RW-1:0] sn_rw3 = {{(RW - `HL_SIGMA_W) {1'b0}}, sn_hold3_reg};
  wire [CT-1:0] rtil01;
  wire [CT-1:0] rtil02;
  wire [CT-1:0] rtil03;
  wire [CT-1:0] rtil12;
  wire [CT-1:0] rtil13;
  wire [CT-1:0] rtil23;
  wire [SW-1:0] s00;
  wire [SW-1:0] s11;
  wire [SW-1:0] s22;
  wire [SW-1:0] s33;

  generate
    if (MAX_STREAMS > 2) begin : g_four_lanes
      // SHARED LANES, CYCLES 12 TO 15
      // cycle 12: rtil23 and S22 with rinv2, S33 with rinv3
      // cycle 13: rtil12 and rtil13 with rinv1
      // cycle 14: rtil02 and S00 with rinv0, S11 with rinv1
      // cycle 15: rtil01 and rtil03 with rinv0
      wire [VW-1:0] rinv3;
      reg [4*RW-1:0] lane_a;
      reg [4*VW-1:0] lane_b;
      reg [4*PW-1:0] lane_prod_reg;
      reg [4*PW-1:0] lane_prod_next;
      reg [CT-1:0] rtil01_reg;
      reg [CT-1:0] rtil01_next;
      reg [CT-1:0] rtil02_reg;
      reg [CT-1:0] rtil02_next;
      reg [CT-1:0] rtil12_reg;
      reg [CT-1:0] rtil12_next;
      reg [SW-1:0] s00_reg;
      reg [SW-1:0] s00_next;
      reg [SW-1:0] s11_reg;
      reg [SW-1:0] s11_next;
      reg [SW-1:0] s22_reg;
      reg [SW-1:0] s22_next;
      integer lane;

      if (MAX_STREAMS > 3) begin : g_rinv3
        assign rinv3 = rinv_reg[3*VW+:VW];
      end else begin : g_no_rinv3
        assign rinv3 = {VW{1'b0}};
      end

      always @(*) begin
        if (at[12]) begin
          lane_a = {sn_rw2, sn_rw2, rr_hold2_reg[P23*PR+:PR]};
          lane_b = {rinv3, rinv_q, rinv_q, rinv_q};
        end else if (at[13]) begin
          lane_a = {rr_hold3_reg[P13*PR+:PR], rr_hold3_reg[P12*PR+:PR]};
          lane_b = {rinv_q, rinv_q, rinv_q, rinv_q};
        end else if (at[14]) begin
          lane_a = {sn_rw3, sn_rw3, rr_hold3_reg[P02*PR+:PR]};
          lane_b = {rinv_q, rinv_reg[1*VW+:VW], rinv_q, rinv_q};
        end else begin
          lane_a = {rr_hold3_reg[P03*PR+:PR], rr_hold3_reg[P01*PR+:PR]};
          lane_b = {rinv_reg[0+:VW], rinv_reg[0+:VW], rinv_reg[0+:VW], rinv_reg[0+:VW]};
        end
        for (lane = 0; lane < 4; lane = lane + 1) begin
          lane_prod_next[lane*PW+:PW] = lane_mul(lane_a[lane*RW+:RW], lane_b[lane*VW+:VW]);
        end
      end

      always @(posedge clk) begin
        lane_prod_reg <= lane_prod_next;
      end

      reg [4*LW-1:0] lane_top;

      always @(*) begin
        for (lane = 0; lane < 4; lane = lane + 1) begin
          lane_top[lane*LW+:LW] = lane_prod_reg[lane*PW+15+:LW];
        end
      end

      // RESULTS BY CYCLE
      always @(*) begin
        rtil01_next = at[16] ? til_pair(lane_top[0+:LW], lane_top[LW+:LW]) : rtil01_reg;
        rtil02_next = at[15] ? til_pair(lane_top[0+:LW], lane_top[LW+:LW]) : rtil02_reg;
        rtil12_next = at[14] ? til_pair(lane_top[0+:LW], lane_top[LW+:LW]) : rtil12_reg;
        s00_next    = at[15] ? diag_lane(lane_top[3*LW+:LW]) : s00_reg;
        s11_next    = at[15] ? diag_lane(lane_top[2*LW+:LW]) : s11_reg;
        s22_next    = at[13] ? diag_lane(lane_top[2*LW+:LW]) : s22_reg;
      end

      always @(posedge clk) begin
        rtil01_reg <= rtil01_next;
        rtil02_reg <= rtil02_next;
        rtil12_reg <= rtil12_next;
        s00_reg    <= s00_next;
        s11_reg    <= s11_next;
        s22_reg    <= s22_next;
      end

      assign rtil01 = rtil01_reg;
      assign rtil02 = rtil02_reg;
      assign rtil12 = rtil12_reg;
      assign s00    = s00_reg;
      assign s11    = s11_reg;
      assign s22    = s22_reg;

      if (MAX_STREAMS > 3) begin : g_stream3
        reg [CT-1:0] rtil03_reg;
        reg [CT-1:0] rtil03_next;
        reg [CT-1:0] rtil13_reg;
        reg [CT-1:0] rtil13_next;
        reg [CT-1:0] rtil23_reg;
        reg [CT-1:0] rtil23_next;
        reg [SW-1:0] s33_reg;
        reg [SW-1:0] s33_next;

        always @(*) begin
          rtil03_next = at[16] ? til_pair(lane_top[2*LW+:LW], lane_top[3*LW+:LW]) : rtil03_reg;
          rtil13_next = at[14] ? til_pair(lane_top[2*LW+:LW], lane_top[3*LW+:LW]) : rtil13_reg;
          rtil23_next = at[13] ? til_pair(lane_top[0+:LW], lane_top[LW+:LW]) : rtil23_reg;
          s33_next    = at[13] ? diag_lane(lane_top[3*LW+:LW]) : s33_reg;
        end

        always @(posedge clk) begin
          rtil03_reg <= rtil03_next;
          rtil13_reg <= rtil13_next;
          rtil23_reg <= rtil23_next;
          s33_reg    <= s33_next;
        end

        assign rtil03 = rtil03_reg;
        assign rtil13 = rtil13_reg;
        assign rtil23 = rtil23_reg;
        assign s33    = s33_reg;
      end else begin : g_no_stream3
        wire unused_lanes = ^{rr_hold2_reg[P23*PR+:PR], rr_hold3_reg[P13*PR+:PR],
                              rr_hold3_reg[P03*PR+:PR]};

        assign rtil03 = {CT{1'b0}};
        assign rtil13 = {CT{1'b0}};
        assign rtil23 = {CT{1'b0}};
        assign s33    = {SW{1'b0}};
      end
    end else begin : g_two_lanes
      // TWO LANES, CYCLES 14 AND 15
      // cycle 14: S00 with rinv0, S11 with rinv1; cycle 15: rtil01 with rinv0
      reg [2*RW-1:0] lane_a;
      reg [2*VW-1:0] lane_b;
      reg [2*PW-1:0] lane_prod_reg;
      reg [2*PW-1:0] lane_prod_next;
      reg [CT-1:0] rtil01_reg;
      reg [CT-1:0] rtil01_next;
      reg [SW-1:0] s00_reg;
      reg [SW-1:0] s00_next;
      reg [SW-1:0] s11_reg;
      reg [SW-1:0] s11_next;
      integer lane;
      wire unused_lanes = ^{rr_hold2_reg, rr_hold3_reg[PR+:5*PR], sn_rw2};

      always @(*) begin
        if (at[14]) begin
          lane_a = {sn_rw3, sn_rw3};
          lane_b = {rinv_q, rinv_reg[1*VW+:VW]};
        end else begin
          lane_a = rr_hold3_reg[P01*PR+:PR];
          lane_b = {rinv_reg[0+:VW], rinv_reg[0+:VW]};
        end
        for (lane = 0; lane < 2; lane = lane + 1) begin
          lane_prod_next[lane*PW+:PW] = lane_mul(lane_a[lane*RW+:RW], lane_b[lane*VW+:VW]);
        end
      end

      always @(posedge clk) begin
        lane_prod_reg <= lane_prod_next;
      end

      reg [2*LW-1:0] lane_top;

      always @(*) begin
        for (lane = 0; lane < 2; lane = lane + 1) begin
          lane_top[lane*LW+:LW] = lane_prod_reg[lane*PW+15+:LW];
        end
      end

      always @(*) begin
        rtil01_next = at[16] ? til_pair(lane_top[0+:LW], lane_top[LW+:LW]) : rtil01_reg;
        s00_next    = at[15] ? diag_lane(lane_top[LW+:LW]) : s00_reg;
        s11_next    = at[15] ? diag_lane(lane_top[0+:LW]) : s11_reg;
      end

      always @(posedge clk) begin
        rtil01_reg <= rtil01_next;
        s00_reg    <= s00_next;
        s11_reg    <= s11_next;
      end

      assign rtil01 = rtil01_reg;
      assign rtil02 = {CT{1'b0}};
      assign rtil03 = {CT{1'b0}};
      assign rtil12 = {CT{1'b0}};
      assign rtil13 = {CT{1'b0}};
      assign rtil23 = {CT{1'b0}};
      assign s00    = s00_reg;
      assign s11    = s11_reg;
      assign s22    = {SW{1'b0}};
      assign s33    = {SW{1'b0}};
    end
  endgenerate

  assign rtil_o   = {rtil23, rtil13, rtil12, rtil03, rtil02, rtil01};
  assign rtil01_o = rtil01;
  assign rtil02_o = rtil02;
  assign rtil03_o = rtil03;
  assign rtil12_o = rtil12;
  assign rtil13_o = rtil13;
  assign rtil23_o = rtil23;
  assign s00_o    = s00;
  assign s11_o    = s11;
  assign s22_o    = s22;
  assign s33_o    = s33;

endmodule
