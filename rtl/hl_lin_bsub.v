// Back-substitution of up to four levels for MMSE and MMSE-SIC.
`include "hl_defs.vh"

module hl_lin_bsub #(
    parameter MAX_STREAMS = 4,
    parameter YT_W = 33,
    parameter HALF_W = `HL_HALF_W,
    parameter SIDE_W = 5
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire [`HL_T_EST-`HL_T_VEC:0] vld_i,     // vld_i[k]: a vector entered k cycles ago
    input  wire [ MAX_STREAMS*YT_W-1:0] yt_i,      // real parts at 3, imaginary parts at 4
    input  wire [          `HL_X_W-1:0] x_top_i,   // sat(yt, 20) of the top stream, as yt_i
    input  wire [     6*`HL_RTIL_W-1:0] r_i,       // real parts at 0, imaginary parts at 1
    input  wire [  `HL_GU_W+SIDE_W-1:0] gain_a_i,  // stream 3 at 2, stream 2 at 3
    input  wire [  `HL_GU_W+SIDE_W-1:0] gain_b_i,  // stream 1 at 2, stream 0 at 3
    output wire [      `HL_EST_U_W-1:0] u_o        // at 18
);

  // The last stream is solved first, one part per cycle.
  localparam NS = MAX_STREAMS;
  localparam TOP = NS - 1;
  localparam XW = `HL_X_W;
  localparam RW = `HL_RTIL_W;
  localparam UW = `HL_U_W;
  localparam MMSE_FRAC = 16;
  localparam T_W = `HL_SICP_W + HALF_W + 3;  // yt less three P * s terms
  localparam S_W = HALF_W + 1;  // decisions up to 63
  // yt << 16 less the six rtil * x products of one part reaches 1.25 * 2^48
  // at the largest yr, rinv, rtil and x, which needs 50 bits.
  localparam ACC_W = YT_W + MMSE_FRAC + 1;
  localparam CTL_W = `HL_GU_W + SIDE_W;
  localparam MOD_LSB = `HL_GU_W;
  localparam USED_BIT = `HL_GU_W + `HL_MOD_W;
  localparam SIC_BIT = USED_BIT + 1;

  // Level l takes the real part of t at cycle 3 + 4 * (3 - l) in every build,
  // so a build with fewer streams starts late and holds yt until then.
  localparam SKIP = 4 * (3 - TOP);

  function integer start;
    input integer level;
    begin
      start = 3 + 4 * (3 - level);
    end
  endfunction

  // Pair order of rtil: (0,1) (0,2) (0,3) (1,2) (1,3) (2,3)
  function integer pair_index;
    input integer i;
    input integer j;
    begin
      pair_index = i * (7 - i) / 2 + j - i - 1;
    end
  endfunction

  genvar g;
  genvar h;

  // LEVEL CONTROL
  // Each level holds gu, modulation, use and detector for its two cycles.
  // The gains of streams 1 and 0 share a register-file delay with rtil of
  // pair (0,1), which is held two cycles to line up with them.
  wire [CTL_W-1:0] gain_b_c10;
  wire [CTL_W-1:0] gain_b_c14;
  wire [CTL_W-1:0] ctl_load[0:3];
  reg  [CTL_W-1:0] ctl_reg [0:NS-1];
  reg  [CTL_W-1:0] ctl_next[0:NS-1];
  wire [   RW-1:0] r01_c2;
  wire [   RW-1:0] r01_c10;

  hl_lin_delay #(
      .WIDTH(RW),
      .DEPTH(2)
  ) u_r01_delay (
      .clk(clk),
      .d_i(r_i[0+:RW]),
      .q_o(r01_c2)
  );

  hl_lin_rdelay #(
      .WIDTH(CTL_W + RW),
      .DEPTH(8)
  ) u_level1_rdelay (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  ({r01_c2, gain_b_i}),
      .q_o  ({r01_c10, gain_b_c10})
  );

  hl_lin_delay #(
      .WIDTH(CTL_W),
      .DEPTH(3)
  ) u_gain_b0_delay (
      .clk(clk),
      .d_i(gain_b_c10),
      .q_o(gain_b_c14)
  );

  assign ctl_load[0] = gain_b_c14;
  assign ctl_load[1] = gain_b_c10;
  assign ctl_load[3] = gain_a_i;

  generate
    if (NS > 2) begin : g_gain_a
      hl_lin_delay #(
          .WIDTH(CTL_W),
          .DEPTH(3)
      ) u_gain_a_delay (
          .clk(clk),
          .d_i(gain_a_i),
          .q_o(ctl_load[2])
      );
    end else begin : g_no_gain_a
      assign ctl_load[2] = {CTL_W{1'b0}};
      wire unused_gain_a = ^gain_a_i;
    end

    for (g = 0; g < NS; g = g + 1) begin : g_ctl
      always @(*) begin
        ctl_next[g] = vld_i[start(g)-1] ? ctl_load[g] : ctl_reg[g];
      end

      always @(posedge clk) begin
        ctl_reg[g] <= ctl_next[g];
      end
    end

    if (NS < 4) begin : g_unused_ctl
      wire unused_ctl = ^ctl_load[3];
    end
  endgenerate

  wire [`HL_A_W-1:0] a_lvl   [0:NS-1];
  wire [ HALF_W-1:0] half_lvl[0:NS-1];
  wire               bpsk_lvl[0:NS-1];

  generate
    for (g = 0; g < NS; g = g + 1) begin : g_const
      wire [`HL_INVA_W-2:0] ia_unused;
      wire [ `HL_A2M_W-1:0] a2m_unused;
      wire [ `HL_A2E_W-1:0] a2e_unused;

      hl_lin_const #(
          .HALF_W(HALF_W)
      ) u_const (
          .mod_i (ctl_reg[g][MOD_LSB+:`HL_MOD_W]),
          .a_o   (a_lvl[g]),
          .ia_o  (ia_unused),
          .a2m_o (a2m_unused),
          .a2e_o (a2e_unused),
          .half_o(half_lvl[g]),
          .bpsk_o(bpsk_lvl[g])
      );

      wire unused_const = ^{ia_unused, a2m_unused, a2e_unused};
    end
  endgenerate

  // TOP LEVEL INPUTS
  // The top level takes yt, and its pairs x = sat(yt, 20); pairs with the top
  // stream start from yt of the lower streams, shifted for MMSE so that the
  // later shift rounds: (yt << 16) + 2^15 - 1 - sum, then >> 16.
  wire [NS*YT_W-1:0] yt_top;
  wire [     XW-1:0] x_top;

  generate
    if (SKIP > 0) begin : g_yt_delay
      hl_lin_delay #(
          .WIDTH(NS * YT_W + XW),
          .DEPTH(SKIP)
      ) u_yt_delay (
          .clk(clk),
          .d_i({x_top_i, yt_i}),
          .q_o({x_top, yt_top})
      );
    end else begin : g_yt_direct
      assign yt_top = yt_i;
      assign x_top  = x_top_i;
    end
  endgenerate

  reg [TOP*YT_W-1:0] yt_re_reg;
  reg [TOP*YT_W-1:0] yt_re_next;

  always @(*) begin
    yt_re_next = yt_top[TOP*YT_W-1:0];
  end

  always @(posedge clk) begin
    yt_re_reg <= yt_re_next;
  end

  wire [2*ACC_W-1:0] base_top[0:TOP-1];

  generate
    for (g = 0; g < TOP; g = g + 1) begin : g_base
      wire [YT_W-1:0] y_re = yt_re_reg[g*YT_W+:YT_W];
      wire [YT_W-1:0] y_im = yt_top[g*YT_W+:YT_W];
      wire sic = ctl_reg[TOP][SIC_BIT];
      wire [ACC_W-1:0] b_re = sic ? {{(ACC_W - YT_W) {y_re[YT_W-1]}}, y_re}
          : {{(ACC_W - YT_W - MMSE_FRAC) {y_re[YT_W-1]}}, y_re, {1'b0, {(MMSE_FRAC - 1) {1'b1}}}};
      wire [ACC_W-1:0] b_im = sic ? {{(ACC_W - YT_W) {y_im[YT_W-1]}}, y_im}
          : {{(ACC_W - YT_W - MMSE_FRAC) {y_im[YT_W-1]}}, y_im, {1'b0, {(MMSE_FRAC - 1) {1'b1}}}};
      assign base_top[g] = {b_im, b_re};
    end
  endgenerate

  // ESTIMATES
  // Below the top, t of level l comes from the last pair of level l + 1.
  wire [2*ACC_W-1:0] pair_out[  0:15];  // pair (i, j) at 4 * i + j
  wire [    T_W-1:0] t_lvl   [0:NS-1];
  wire [     UW-1:0] u_lane  [0:NS-1];
  wire [    S_W-1:0] s_lane  [0:NS-1];

  generate
    for (g = 0; g < NS; g = g + 1) begin : g_est
      if (g == TOP) begin : g_top
        assign t_lvl[g] = {{(T_W - YT_W) {yt_top[g*YT_W+YT_W-1]}}, yt_top[g*YT_W+:YT_W]};
      end else begin : g_below
        wire [2*ACC_W-1:0] last = pair_out[4*g+g+1];
        assign t_lvl[g] = vld_i[start(g)+1] ? last[ACC_W+:T_W] : last[0+:T_W];
        wire unused_last = ^{last[ACC_W-1:T_W], last[2*ACC_W-1:ACC_W+T_W]};
      end

      hl_lin_est #(
          .T_W   (T_W),
          .HALF_W(HALF_W),
          .S_W   (S_W)
      ) u_est (
          .clk   (clk),
          .t_i   (t_lvl[g]),
          .gu_i  (ctl_reg[g][`HL_GU_W-1:0]),
          .half_i(half_lvl[g]),
          .bpsk_i(bpsk_lvl[g]),
          .used_i(ctl_reg[g][USED_BIT]),
          .im_i  (vld_i[start(g)+1]),
          .u_o   (u_lane[g]),
          .s_o   (s_lane[g])
      );
    end
  endgenerate

  // PAIRS
  // Pair (i, j) takes x, A and the decision of level j and passes its sum on
  // to pair (i, j - 1); the last pair of a level gives t of level j - 1.
  wire [2*RW-1:0] r2_c6;

  generate
    if (NS > 2) begin : g_r2_rdelay
      hl_lin_rdelay #(
          .WIDTH(2 * RW),
          .DEPTH(start(2) - 1)
      ) u_r2_rdelay (
          .clk  (clk),
          .rst_n(rst_n),
          .d_i  ({r_i[pair_index(1, 2)*RW+:RW], r_i[pair_index(0, 2)*RW+:RW]}),
          .q_o  (r2_c6)
      );
    end else begin : g_no_r2
      assign r2_c6 = {2 * RW{1'b0}};
      wire unused_r2 = ^r2_c6;
    end

    for (h = 1; h < NS; h = h + 1) begin : g_level
      for (g = 0; g < h; g = g + 1) begin : g_pair
        wire [RW-1:0] r_lane;

        if (h == 1) begin : g_r_level1
          assign r_lane = r01_c10;
        end else if (h == 2) begin : g_r_level2
          assign r_lane = r2_c6[g*RW+:RW];
        end else begin : g_r_flops
          hl_lin_delay #(
              .WIDTH(RW),
              .DEPTH(start(h) - 1)
          ) u_r_delay (
              .clk(clk),
              .d_i(r_i[pair_index(g, h)*RW+:RW]),
              .q_o(r_lane)
          );
        end

        wire [2*ACC_W-1:0] base;
        wire [     XW-1:0] x_lane;

        if (h == TOP) begin : g_base_top
          assign base   = base_top[g];
          assign x_lane = x_top;
        end else begin : g_base_pair
          assign base   = pair_out[4*g+h+1];
          assign x_lane = t_lvl[h][XW-1:0];
        end

        hl_lin_pair #(
            .ACC_W(ACC_W),
            .T_W  (T_W),
            .S_W  (S_W),
            .LAST (g == h - 1)
        ) u_pair (
            .clk   (clk),
            .ph_i  (vld_i[start(h)+:4]),
            .sic_i (ctl_reg[h][SIC_BIT]),
            .r_i   (r_lane),
            .a_i   (a_lvl[h]),
            .x_i   (x_lane),
            .base_i(base),
            .s_i   (s_lane[h]),
            .acc_o (pair_out[4*g+h])
        );
      end
    end

    // rtil of pairs with a stream at or above MAX_STREAMS
    for (h = NS; h < 4; h = h + 1) begin : g_absent_level
      for (g = 0; g < h; g = g + 1) begin : g_absent_pair
        wire unused_r = ^r_i[pair_index(g, h)*RW+:RW];
      end
    end
  endgenerate

  // Level 0 feeds no pair.
  wire unused_level0 = ^{s_lane[0], a_lvl[0], ctl_reg[0][SIC_BIT]};

  // ESTIMATE ALIGNMENT
  // Each lane carries the real part, then the imaginary part one cycle later.
  wire [UW-1:0] u_im_c18[0:NS-1];
  reg [UW-1:0] u_re_reg[0:NS-1];
  reg [UW-1:0] u_re_next[0:NS-1];
  reg [`HL_EST_U_W-1:0] u_all;

  assign u_im_c18[0] = u_lane[0];

  // With four streams, stream 3 is held four cycles and then shares a
  // register-file delay with stream 2.
  generate
    for (g = 1; g < NS; g = g + 1) begin : g_u_delay
      if (NS == 4 && g == 3) begin : g_u_shared
        wire [UW-1:0] u3_c10;

        hl_lin_delay #(
            .WIDTH(UW),
            .DEPTH(4)
        ) u_u3_delay (
            .clk(clk),
            .d_i(u_lane[3]),
            .q_o(u3_c10)
        );

        hl_lin_rdelay #(
            .WIDTH(2 * UW),
            .DEPTH(8)
        ) u_u_rdelay (
            .clk  (clk),
            .rst_n(rst_n),
            .d_i  ({u3_c10, u_lane[2]}),
            .q_o  ({u_im_c18[3], u_im_c18[2]})
        );
      end else if (!(NS == 4 && g == 2)) begin : g_u_flops
        hl_lin_delay #(
            .WIDTH(UW),
            .DEPTH(4 * g)
        ) u_u_delay (
            .clk(clk),
            .d_i(u_lane[g]),
            .q_o(u_im_c18[g])
        );
      end
    end

    for (g = 0; g < NS; g = g + 1) begin : g_u_out
      always @(*) begin
        u_re_next[g] = u_im_c18[g];
      end

      always @(posedge clk) begin
        u_re_reg[g] <= u_re_next[g];
      end
    end
  endgenerate

  integer k;

  always @(*) begin
    u_all = {`HL_EST_U_W{1'b0}};
    for (k = 0; k < NS; k = k + 1) begin
      u_all[2*UW*k+:2*UW] = {u_im_c18[k], u_re_reg[k]};
    end
  end

  assign u_o = u_all;

endmodule
