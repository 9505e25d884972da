// Back-end S = sn R^-1 above the diagonal and the per-stream sums wm and ws.
`include "hl_defs.vh"
`include "hl_sat.vh"

module hl_qrd_post_smat #(
    parameter MAX_STREAMS = 4
) (
    input wire clk,
    input wire rst_n,
    input wire start_i,  // cycle 0 of a tone
    input wire [1:0] nss_m1_i,  // cycles 1 to 4
    input wire [`HL_NSHIFT_W-1:0] nshift_i,  // cycles 1 to 4
    input wire [2*`HL_RTIL_W-1:0] rtil01_i,
    input wire [2*`HL_RTIL_W-1:0] rtil02_i,
    input wire [2*`HL_RTIL_W-1:0] rtil03_i,
    input wire [2*`HL_RTIL_W-1:0] rtil12_i,
    input wire [2*`HL_RTIL_W-1:0] rtil13_i,
    input wire [2*`HL_RTIL_W-1:0] rtil23_i,
    input wire [`HL_S_W-1:0] s00_i,
    input wire [`HL_S_W-1:0] s11_i,
    input wire [`HL_S_W-1:0] s22_i,
    input wire [`HL_S_W-1:0] s33_i,
    output wire [4*`HL_W_W-1:0] wm_o,  // stream 3 from cycle 23, 2 from 24, 1 from 25, 0 from 26
    output wire [4*`HL_W_W-1:0] ws_o  // same cycles as wm_o
);

  localparam SW = `HL_S_W;
  localparam TW = `HL_RTIL_W;
  localparam CT = 2 * TW;  // complex rtil
  localparam MW = TW + SW;  // real product bits
  localparam SQW = 2 * SW;  // square bits
  localparam AW = MW + 4;  // sum bits
  localparam QW = 2 * SW + 2;  // square sum bits
  localparam WW = `HL_W_W;
  localparam WF = 24;  // fraction bits of w
  localparam LAST = 25;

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

  // Not every cycle of the strobe has a use here.
  wire unused_cycles = ^at;

  // ARITHMETIC HELPERS
  function automatic [MW-1:0] mul;
    input [TW-1:0] a;
    input [SW-1:0] b;
    begin
      mul = $signed(a) * $signed(b);
    end
  endfunction

  function automatic [SQW-1:0] square;
    input [SW-1:0] a;
    begin
      square = $signed(a) * $signed(a);
    end
  endfunction

  function automatic [AW-1:0] ext;
    input [MW-1:0] value;
    begin
      ext = {{(AW - MW) {value[MW-1]}}, value};
    end
  endfunction

  `HL_SAT_SIGNED(sat_s, AW - 15, SW)

  // sat(-rnd(acc, 16), 30)
  function automatic [SW-1:0] neg_round;
    input [AW-1:15] acc;
    begin
      neg_round = sat_s(-({acc[AW-1], acc[AW-1:16]} +{{(AW - 16) {1'b0}}, acc[15]}));
    end
  endfunction

  function automatic [2*MW-1:0] mul_real;
    input [CT-1:0] a;
    input [SW-1:0] b;
    begin
      mul_real = {mul(a[TW+:TW], b), mul(a[0+:TW], b)};
    end
  endfunction

  // ar br, ai bi, ar bi, ai br
  function automatic [4*MW-1:0] mul_complex;
    input [CT-1:0] a;
    input [2*SW-1:0] b;
    begin
      mul_complex = {
        mul(a[TW+:TW], b[0+:SW]),
        mul(a[0+:TW], b[SW+:SW]),
        mul(a[TW+:TW], b[SW+:SW]),
        mul(a[0+:TW], b[0+:SW])
      };
    end
  endfunction

  // sums of the real and imaginary pairs of a complex product
  function automatic [AW-1:0] pair_diff;
    input [2*MW-1:0] pair;
    begin
      pair_diff = ext(pair[0+:MW]) - ext(pair[MW+:MW]);
    end
  endfunction

  function automatic [AW-1:0] pair_sum;
    input [2*MW-1:0] pair;
    begin
      pair_sum = ext(pair[0+:MW]) + ext(pair[MW+:MW]);
    end
  endfunction

  // both parts of an S entry from the kept bits of its sum
  function automatic [2*SW-1:0] s_entry;
    input [AW-1:15] acc_im;
    input [AW-1:15] acc_re;
    begin
      s_entry = {neg_round(acc_im), neg_round(acc_re)};
    end
  endfunction

  // W = min(2^(24+2n), sum >> 8)
  function automatic [WW-1:0] limit_w;
    input [QW-1:8] sum;
    input [`HL_NSHIFT_W-1:0] nshift;
    reg [QW-9:0] full;
    begin
      full = {{(QW - 9) {1'b0}}, 1'b1} << (WF + 2 * nshift);
      if (sum >= full) begin
        limit_w = full[WW-1:0];
      end else begin
        limit_w = sum[WW+7:8];
      end
    end
  endfunction

  // NSS HOLDS
  reg [1:0] nss_hold1_reg;
  reg [1:0] nss_hold1_next;
  reg [1:0] nss_hold2_reg;
  reg [1:0] nss_hold2_next;
  reg [1:0] nss_hold3_reg;
  reg [1:0] nss_hold3_next;
  reg [1:0] nss_hold4_reg;
  reg [1:0] nss_hold4_next;
  reg [1:0] nss_hold5_reg;
  reg [1:0] nss_hold5_next;

  always @(*) begin
    nss_hold1_next = at[4] ? nss_m1_i : nss_hold1_reg;
    nss_hold2_next = at[8] ? nss_hold1_reg : nss_hold2_reg;
    nss_hold3_next = at[12] ? nss_hold2_reg : nss_hold3_reg;
    nss_hold4_next = at[16] ? nss_hold3_reg : nss_hold4_reg;
    nss_hold5_next = at[20] ? nss_hold4_reg : nss_hold5_reg;
  end

  always @(posedge clk) begin
    nss_hold1_reg <= nss_hold1_next;
    nss_hold2_reg <= nss_hold2_next;
    nss_hold3_reg <= nss_hold3_next;
    nss_hold4_reg <= nss_hold4_next;
    nss_hold5_reg <= nss_hold5_next;
  end

  // NOISE SHIFT HOLDS, THE LAST FOR CYCLES 22 TO 25
  reg [`HL_NSHIFT_W-1:0] nshift_hold1_reg;
  reg [`HL_NSHIFT_W-1:0] nshift_hold1_next;
  reg [`HL_NSHIFT_W-1:0] nshift_hold2_reg;
  reg [`HL_NSHIFT_W-1:0] nshift_hold2_next;
  reg [`HL_NSHIFT_W-1:0] nshift_hold3_reg;
  reg [`HL_NSHIFT_W-1:0] nshift_hold3_next;
  reg [`HL_NSHIFT_W-1:0] nshift_hold4_reg;
  reg [`HL_NSHIFT_W-1:0] nshift_hold4_next;
  reg [`HL_NSHIFT_W-1:0] nshift_hold5_reg;
  reg [`HL_NSHIFT_W-1:0] nshift_hold5_next;
  reg [`HL_NSHIFT_W-1:0] nshift_hold6_reg;
  reg [`HL_NSHIFT_W-1:0] nshift_hold6_next;

  always @(*) begin
    nshift_hold1_next = at[4] ? nshift_i : nshift_hold1_reg;
    nshift_hold2_next = at[8] ? nshift_hold1_reg : nshift_hold2_reg;
    nshift_hold3_next = at[12] ? nshift_hold2_reg : nshift_hold3_reg;
    nshift_hold4_next = at[16] ? nshift_hold3_reg : nshift_hold4_reg;
    nshift_hold5_next = at[20] ? nshift_hold4_reg : nshift_hold5_reg;
    nshift_hold6_next = at[21] ? nshift_hold5_reg : nshift_hold6_reg;
  end

  always @(posedge clk) begin
    nshift_hold1_reg <= nshift_hold1_next;
    nshift_hold2_reg <= nshift_hold2_next;
    nshift_hold3_reg <= nshift_hold3_next;
    nshift_hold4_reg <= nshift_hold4_next;
    nshift_hold5_reg <= nshift_hold5_next;
    nshift_hold6_reg <= nshift_hold6_next;
  end

  // A term |S[i][j]|^2 enters wm[i] when j is below nss.
  wire has1 = (nss_hold5_reg >= 2'd1);
  wire has2 = (nss_hold5_reg >= 2'd2);
  wire has3 = (nss_hold5_reg == 2'd3);

  // COMPLEX TIMES REAL, UNIT 1
  // T01 = rtil01 S11 (17), with four streams also T13b = rtil13 S33 (15)
  reg [CT-1:0] unit1_a;
  reg [SW-1:0] unit1_b;
  wire [2*MW-1:0] unit1_p = mul_real(unit1_a, unit1_b);

  // TERM AND SUM OF S01, S01 FROM 20
  reg [2*MW-1:0] t01_reg;
  reg [2*MW-1:0] t01_next;
  reg [2*AW-1:0] acc01_reg;
  reg [2*AW-1:0] acc01_next;
  reg [2*SW-1:0] s01_reg;
  reg [2*SW-1:0] s01_next;
  wire [AW-1:0] t01_re = ext(t01_reg[0+:MW]);
  wire [AW-1:0] t01_im = ext(t01_reg[MW+:MW]);

  always @(*) begin
    t01_next   = at[17] ? unit1_p : t01_reg;
    acc01_next = at[18] ? {t01_im, t01_re} : acc01_reg;
    s01_next   = at[19] ? s_entry(acc01_reg[AW+15+:AW-15], acc01_reg[15+:AW-15]) : s01_reg;
  end

  always @(posedge clk) begin
    t01_reg   <= t01_next;
    acc01_reg <= acc01_next;
    s01_reg   <= s01_next;
  end

  // DIAGONAL HOLDS FOR THE SQUARES
  reg [SW-1:0] s11_hold_reg;
  reg [SW-1:0] s11_hold_next;
  reg [SW-1:0] s00_hold_reg;
  reg [SW-1:0] s00_hold_next;

  always @(*) begin
    s11_hold_next = at[19] ? s11_i : s11_hold_reg;
    s00_hold_next = at[19] ? s00_i : s00_hold_reg;
  end

  always @(posedge clk) begin
    s11_hold_reg <= s11_hold_next;
    s00_hold_reg <= s00_hold_next;
  end

  // SQUARE LANES
  localparam LANES = (MAX_STREAMS > 2) ? 4 : 2;
  reg [LANES*SW-1:0] square_in;
  reg [LANES*SQW-1:0] square_reg;
  reg [LANES*SQW-1:0] square_next;
  integer lane;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      square_next[lane*SQW+:SQW] = square(square_in[lane*SW+:SW]);
    end
  end

  always @(posedge clk) begin
    square_reg <= square_next;
  end

  wire [QW-1:0] sq_lane0 = {2'b00, square_reg[0+:SQW]};
  wire [QW-1:0] sq_lane1 = {2'b00, square_reg[SQW+:SQW]};
  wire [QW-1:0] sq_pair_low = {2'b00, square_reg[0+:SQW]} + {2'b00, square_reg[SQW+:SQW]};

  // W SUMS OF ROWS 1 AND 0
  reg  [QW-1:0] sum_m1_reg;
  reg  [QW-1:0] sum_m1_next;
  reg  [QW-1:0] sum_s1_reg;
  reg  [QW-1:0] sum_s1_next;
  reg  [QW-1:0] sum_m0_reg;
  reg  [QW-1:0] sum_m0_next;
  reg  [QW-1:0] sum_s0_reg;
  reg  [QW-1:0] sum_s0_next;

  always @(*) begin
    sum_s1_next = at[22] ? sq_lane0 : sum_s1_reg;
    sum_s0_next = at[22] ? sq_lane1 : sum_s0_reg;
  end

  always @(posedge clk) begin
    sum_m1_reg <= sum_m1_next;
    sum_s1_reg <= sum_s1_next;
    sum_m0_reg <= sum_m0_next;
    sum_s0_reg <= sum_s0_next;
  end

  // W OF ROWS 1 AND 0, AT 24 AND 25
  reg [2*WW-1:0] wm_low_reg;
  reg [2*WW-1:0] wm_low_next;
  reg [2*WW-1:0] ws_low_reg;
  reg [2*WW-1:0] ws_low_next;
  reg [2*WW-1:0] wm_high_reg;
  reg [2*WW-1:0] wm_high_next;
  reg [2*WW-1:0] ws_high_reg;
  reg [2*WW-1:0] ws_high_next;

  always @(*) begin
    wm_low_next = wm_low_reg;
    ws_low_next = ws_low_reg;
    if (at[24]) begin
      wm_low_next[WW+:WW] = limit_w(sum_m1_reg[QW-1:8], nshift_hold6_reg);
      ws_low_next[WW+:WW] = limit_w(sum_s1_reg[QW-1:8], nshift_hold6_reg);
    end
    if (at[25]) begin
      wm_low_next[0+:WW] = limit_w(sum_m0_reg[QW-1:8], nshift_hold6_reg);
      ws_low_next[0+:WW] = limit_w(sum_s0_reg[QW-1:8], nshift_hold6_reg);
    end
  end

  always @(posedge clk) begin
    wm_low_reg  <= wm_low_next;
    ws_low_reg  <= ws_low_next;
    wm_high_reg <= wm_high_next;
    ws_high_reg <= ws_high_next;
  end

  assign wm_o = {wm_high_reg, wm_low_reg};
  assign ws_o = {ws_high_reg, ws_low_reg};

  generate
    if (MAX_STREAMS > 2) begin : g_three
      // COMPLEX TIMES REAL, UNIT 0, CYCLES 14 TO 17
      // T23 = rtil23 S33 (14), T12 = rtil12 S22 (15), T02b = rtil02 S22 (16), T03c = rtil03 S33 (17)
      reg  [  CT-1:0] unit0_a;
      reg  [  SW-1:0] unit0_b;
      wire [2*MW-1:0] unit0_p = mul_real(unit0_a, unit0_b);

      // COMPLEX TIMES COMPLEX, ONE UNIT, CYCLES 17 TO 20
      // T13a = rtil12 S23 (17), T02a = rtil01 S12 (18), T03b = rtil02 S23 (19), T03a = rtil01 S13 (20)
      reg  [  CT-1:0] full_a;
      reg  [2*SW-1:0] full_b;
      wire [4*MW-1:0] full_p = mul_complex(full_a, full_b);
      reg  [2*SW-1:0] s12_reg;
      reg  [2*SW-1:0] s12_next;
      reg  [2*SW-1:0] s02_reg;
      reg  [2*SW-1:0] s02_next;
      wire [2*SW-1:0] s23;
      wire [2*SW-1:0] s13;
      wire [2*SW-1:0] s03;
      wire [  SW-1:0] s33_hold;

      if (MAX_STREAMS > 3) begin : g_operands4
        always @(*) begin
          if (at[14]) begin
            unit0_a = rtil23_i;
            unit0_b = s33_i;
          end else if (at[15]) begin
            unit0_a = rtil12_i;
            unit0_b = s22_i;
          end else if (at[16]) begin
            unit0_a = rtil02_i;
            unit0_b = s22_i;
          end else begin
            unit0_a = rtil03_i;
            unit0_b = s33_i;
          end
          if (at[15]) begin
            unit1_a = rtil13_i;
            unit1_b = s33_i;
          end else begin
            unit1_a = rtil01_i;
            unit1_b = s11_i;
          end
          if (at[17]) begin
            full_a = rtil12_i;
            full_b = s23;
          end else if (at[18]) begin
            full_a = rtil01_i;
            full_b = s12_reg;
          end else if (at[19]) begin
            full_a = rtil02_i;
            full_b = s23;
          end else begin
            full_a = rtil01_i;
            full_b = s13;
          end
        end
      end else begin : g_operands3
        wire unused_stream3 = ^{rtil03_i, rtil13_i, rtil23_i, s33_i};

        always @(*) begin
          unit0_a = at[15] ? rtil12_i : rtil02_i;
          unit0_b = s22_i;
          unit1_a = rtil01_i;
          unit1_b = s11_i;
          full_a  = rtil01_i;
          full_b  = s12_reg;
        end
      end

      // TERMS AND SUMS OF S12 AND S02
      // S12 from 17, S02 from 21
      reg  [2*MW-1:0] t12_reg;
      reg  [2*MW-1:0] t12_next;
      reg  [2*MW-1:0] t02b_reg;
      reg  [2*MW-1:0] t02b_next;
      reg  [4*MW-1:0] t02a_reg;
      reg  [4*MW-1:0] t02a_next;
      reg  [2*AW-1:0] acc12_reg;
      reg  [2*AW-1:0] acc12_next;
      reg  [2*AW-1:0] acc02_reg;
      reg  [2*AW-1:0] acc02_next;
      wire [  AW-1:0] t12_re = ext(t12_reg[0+:MW]);
      wire [  AW-1:0] t12_im = ext(t12_reg[MW+:MW]);
      wire [  AW-1:0] t02_re = pair_diff(t02a_reg[0+:2*MW]) + ext(t02b_reg[0+:MW]);
      wire [  AW-1:0] t02_im = pair_sum(t02a_reg[2*MW+:2*MW]) + ext(t02b_reg[MW+:MW]);

      always @(*) begin
        t12_next   = at[15] ? unit0_p : t12_reg;
        t02b_next  = at[16] ? unit0_p : t02b_reg;
        t02a_next  = at[18] ? full_p : t02a_reg;
        acc12_next = at[16] ? {t12_im, t12_re} : acc12_reg;
        acc02_next = at[19] ? {t02_im, t02_re} : acc02_reg;
        s12_next   = at[17] ? s_entry(acc12_reg[AW+15+:AW-15], acc12_reg[15+:AW-15]) : s12_reg;
        s02_next   = at[20] ? s_entry(acc02_reg[AW+15+:AW-15], acc02_reg[15+:AW-15]) : s02_reg;
      end

      always @(posedge clk) begin
        t12_reg   <= t12_next;
        t02b_reg  <= t02b_next;
        t02a_reg  <= t02a_next;
        acc12_reg <= acc12_next;
        acc02_reg <= acc02_next;
        s12_reg   <= s12_next;
        s02_reg   <= s02_next;
      end

      // TERMS AND SUMS OF STREAM 3
      // S23 from 17, S13 from 20, S03 from 23
      if (MAX_STREAMS > 3) begin : g_terms4
        reg  [2*MW-1:0] t23_reg;
        reg  [2*MW-1:0] t23_next;
        reg  [2*MW-1:0] t13b_reg;
        reg  [2*MW-1:0] t13b_next;
        reg  [2*MW-1:0] t03c_reg;
        reg  [2*MW-1:0] t03c_next;
        reg  [4*MW-1:0] t13a_reg;
        reg  [4*MW-1:0] t13a_next;
        reg  [4*MW-1:0] t03b_reg;
        reg  [4*MW-1:0] t03b_next;
        reg  [4*MW-1:0] t03a_reg;
        reg  [4*MW-1:0] t03a_next;
        reg  [2*AW-1:0] acc23_reg;
        reg  [2*AW-1:0] acc23_next;
        reg  [2*AW-1:0] acc13_reg;
        reg  [2*AW-1:0] acc13_next;
        reg  [2*AW-1:0] acc03_reg;
        reg  [2*AW-1:0] acc03_next;
        reg  [2*SW-1:0] s23_reg;
        reg  [2*SW-1:0] s23_next;
        reg  [2*SW-1:0] s13_reg;
        reg  [2*SW-1:0] s13_next;
        reg  [2*SW-1:0] s03_reg;
        reg  [2*SW-1:0] s03_next;
        reg  [  SW-1:0] s33_hold_reg;
        reg  [  SW-1:0] s33_hold_next;
        wire [  AW-1:0] t23_re = ext(t23_reg[0+:MW]);
        wire [  AW-1:0] t23_im = ext(t23_reg[MW+:MW]);
        wire [  AW-1:0] t13_re = pair_diff(t13a_reg[0+:2*MW]) + ext(t13b_reg[0+:MW]);
        wire [  AW-1:0] t13_im = pair_sum(t13a_reg[2*MW+:2*MW]) + ext(t13b_reg[MW+:MW]);
        wire [  AW-1:0] t03_a_re = pair_diff(t03a_reg[0+:2*MW]) + ext(t03b_reg[0+:MW]);
        wire [  AW-1:0] t03_a_im = pair_sum(t03a_reg[2*MW+:2*MW]) + ext(t03b_reg[2*MW+:MW]);
        wire [  AW-1:0] t03_re = t03_a_re - ext(t03b_reg[MW+:MW]) + ext(t03c_reg[0+:MW]);
        wire [  AW-1:0] t03_im = t03_a_im + ext(t03b_reg[3*MW+:MW]) + ext(t03c_reg[MW+:MW]);

        always @(*) begin
          t23_next      = at[14] ? unit0_p : t23_reg;
          t13b_next     = at[15] ? unit1_p : t13b_reg;
          t03c_next     = at[17] ? unit0_p : t03c_reg;
          t13a_next     = at[17] ? full_p : t13a_reg;
          t03b_next     = at[19] ? full_p : t03b_reg;
          t03a_next     = at[20] ? full_p : t03a_reg;
          acc23_next    = at[15] ? {t23_im, t23_re} : acc23_reg;
          acc13_next    = at[18] ? {t13_im, t13_re} : acc13_reg;
          acc03_next    = at[21] ? {t03_im, t03_re} : acc03_reg;
          s23_next      = at[16] ? s_entry(acc23_reg[AW+15+:AW-15], acc23_reg[15+:AW-15]) : s23_reg;
          s13_next      = at[19] ? s_entry(acc13_reg[AW+15+:AW-15], acc13_reg[15+:AW-15]) : s13_reg;
          s03_next      = at[22] ? s_entry(acc03_reg[AW+15+:AW-15], acc03_reg[15+:AW-15]) : s03_reg;
          s33_hold_next = at[17] ? s33_i : s33_hold_reg;
        end

        always @(posedge clk) begin
          t23_reg      <= t23_next;
          t13b_reg     <= t13b_next;
          t03c_reg     <= t03c_next;
          t13a_reg     <= t13a_next;
          t03b_reg     <= t03b_next;
          t03a_reg     <= t03a_next;
          acc23_reg    <= acc23_next;
          acc13_reg    <= acc13_next;
          acc03_reg    <= acc03_next;
          s23_reg      <= s23_next;
          s13_reg      <= s13_next;
          s03_reg      <= s03_next;
          s33_hold_reg <= s33_hold_next;
        end

        assign s23 = s23_reg;
        assign s13 = s13_reg;
        assign s03 = s03_reg;
        assign s33_hold = s33_hold_reg;
      end else begin : g_no_terms4
        assign s23 = {2 * SW{1'b0}};
        assign s13 = {2 * SW{1'b0}};
        assign s03 = {2 * SW{1'b0}};
        assign s33_hold = {SW{1'b0}};
      end

      reg [SW-1:0] s22_hold_reg;
      reg [SW-1:0] s22_hold_next;

      always @(*) begin
        s22_hold_next = at[17] ? s22_i : s22_hold_reg;
      end

      always @(posedge clk) begin
        s22_hold_reg <= s22_hold_next;
      end

      // SQUARES OF CYCLES 20 TO 23
      // 20: S33, S22, S23; 21: S11, S00, S12; 22: S13, S01; 23: S02, S03
      always @(*) begin
        if (at[20]) begin
          square_in = {s23, s22_hold_reg, s33_hold};
        end else if (at[21]) begin
          square_in = {s12_reg, s00_hold_reg, s11_hold_reg};
        end else if (at[22]) begin
          square_in = {s01_reg, s13};
        end else begin
          square_in = {s03, s02_reg};
        end
      end

      wire [QW-1:0] sq_pair_high = {2'b00, square_reg[2*SQW+:SQW]} + {2'b00, square_reg[3*SQW+:SQW]};

      // W SUMS
      reg [QW-1:0] sum_m2_reg;
      reg [QW-1:0] sum_m2_next;
      reg [QW-1:0] sum_s2_reg;
      reg [QW-1:0] sum_s2_next;
      wire [QW-1:8] w3_m;
      wire [QW-1:8] w3_s;

      always @(*) begin
        sum_m2_next = sum_m2_reg;
        sum_s2_next = sum_s2_reg;
        sum_m1_next = sum_m1_reg;
        sum_m0_next = sum_m0_reg;
        if (at[21]) begin
          sum_m2_next = has2 ? sq_lane1 + (has3 ? sq_pair_high : {QW{1'b0}}) : {QW{1'b0}};
          sum_s2_next = sq_lane1;
        end
        if (at[22]) begin
          sum_m1_next = has1 ? sq_lane0 + (has2 ? sq_pair_high : {QW{1'b0}}) : {QW{1'b0}};
          sum_m0_next = sq_lane1;
        end
        if (at[23]) begin
          sum_m1_next = sum_m1_reg + (has3 ? sq_pair_low : {QW{1'b0}});
          sum_m0_next = sum_m0_reg + (has1 ? sq_pair_high : {QW{1'b0}});
        end
        if (at[24]) begin
          sum_m0_next = sum_m0_reg + (has2 ? sq_pair_low : {QW{1'b0}}) + (has3 ? sq_pair_high : {QW{1'b0}});
        end
      end

      always @(posedge clk) begin
        sum_m2_reg <= sum_m2_next;
        sum_s2_reg <= sum_s2_next;
      end

      if (MAX_STREAMS > 3) begin : g_sum3
        reg [QW-1:0] sum_m3_reg;
        reg [QW-1:0] sum_m3_next;
        reg [QW-1:0] sum_s3_reg;
        reg [QW-1:0] sum_s3_next;

        always @(*) begin
          sum_m3_next = at[21] ? (has3 ? sq_lane0 : {QW{1'b0}}) : sum_m3_reg;
          sum_s3_next = at[21] ? sq_lane0 : sum_s3_reg;
        end

        always @(posedge clk) begin
          sum_m3_reg <= sum_m3_next;
          sum_s3_reg <= sum_s3_next;
        end

        assign w3_m = sum_m3_reg[QW-1:8];
        assign w3_s = sum_s3_reg[QW-1:8];
      end else begin : g_no_sum3
        assign w3_m = {(QW - 8) {1'b0}};
        assign w3_s = {(QW - 8) {1'b0}};
      end

      // W OF ROWS 3 AND 2, AT 22
      always @(*) begin
        wm_high_next = wm_high_reg;
        ws_high_next = ws_high_reg;
        if (at[22]) begin
          wm_high_next[WW+:WW] = limit_w(w3_m, nshift_hold6_reg);
          ws_high_next[WW+:WW] = limit_w(w3_s, nshift_hold6_reg);
          wm_high_next[0+:WW]  = limit_w(sum_m2_reg[QW-1:8], nshift_hold6_reg);
          ws_high_next[0+:WW]  = limit_w(sum_s2_reg[QW-1:8], nshift_hold6_reg);
        end
        if (MAX_STREAMS < 4) begin
          wm_high_next[WW+:WW] = {WW{1'b0}};
          ws_high_next[WW+:WW] = {WW{1'b0}};
        end
      end
    end else begin : g_two
      // TWO STREAMS
      // squares of S11 and S00 at 21, of S01 at 22
      wire unused_streams = ^{rtil02_i, rtil03_i, rtil12_i, rtil13_i, rtil23_i, s22_i, s33_i, has2,
                              has3};

      always @(*) begin
        unit1_a   = rtil01_i;
        unit1_b   = s11_i;
        square_in = at[21] ? {s00_hold_reg, s11_hold_reg} : s01_reg;
      end

      always @(*) begin
        sum_m1_next = at[22] ? (has1 ? sq_lane0 : {QW{1'b0}}) : sum_m1_reg;
        sum_m0_next = sum_m0_reg;
        if (at[22]) begin
          sum_m0_next = sq_lane1;
        end
        if (at[23]) begin
          sum_m0_next = sum_m0_reg + (has1 ? sq_pair_low : {QW{1'b0}});
        end
        wm_high_next = {2 * WW{1'b0}};
        ws_high_next = {2 * WW{1'b0}};
      end
    end
  endgenerate

endmodule
