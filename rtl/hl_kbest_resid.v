// Residual of one parent, b = sat(rnd((yr << 6) - sum of pj * s, 6), 24), two cycles.
`include "hl_defs.vh"

module hl_kbest_resid #(
    parameter SLOT = 1
) (
    input  wire                       clk,
    input  wire [ SLOT*`HL_SYM_W-1:0] path_i,  // symbols of slots 0 to SLOT - 1
    input  wire [SLOT*`HL_HALF_W-1:0] half_i,  // half PAM size per slot
    input  wire [           SLOT-1:0] bpsk_i,
    input  wire [SLOT*2*`HL_PJ_W-1:0] coef_i,  // pj of the slots above, real part low
    input  wire [     2*`HL_YN_W-1:0] yr_i,
    output wire [        `HL_B_W-1:0] b_re_o,
    output wire [        `HL_B_W-1:0] b_im_o
);

  localparam CW = `HL_PJ_W;
  localparam YW = `HL_YN_W;
  localparam LW = 7;  // signed level, |L| at most 63
  localparam PW = CW + LW;
  localparam RND = 6;  // Q.14 sum to the Q16.8 residual
  localparam SW = PW + 3;  // yr and up to six products
  localparam BW = `HL_B_W;
  localparam signed [SW-RND-1:0] B_MAX = (1 <<< (BW - 1)) - 1;
  localparam signed [SW-RND-1:0] B_MIN = -B_MAX;

  integer                    k;

  // LEVELS AND PRODUCTS
  reg signed [       LW-1:0] level_re;
  reg signed [       LW-1:0] level_im;
  reg        [       LW-2:0] offset_re;
  reg        [       LW-2:0] offset_im;
  reg        [SLOT*4*PW-1:0] prod_c1_next;
  reg        [SLOT*4*PW-1:0] prod_c1_reg;
  reg        [     2*YW-1:0] yr_c1_next;
  reg        [     2*YW-1:0] yr_c1_reg;

  always @(*) begin
    for (k = 0; k < SLOT; k = k + 1) begin
      offset_re = path_i[k*`HL_SYM_W+:`HL_LVL_W] - half_i[k*`HL_HALF_W+:`HL_HALF_W];
      offset_im = path_i[k*`HL_SYM_W+`HL_LVL_W+:`HL_LVL_W] - half_i[k*`HL_HALF_W+:`HL_HALF_W];
      level_re = {offset_re, 1'b1};
      level_im = bpsk_i[k] ? {LW{1'b0}} : {offset_im, 1'b1};
      prod_c1_next[(4*k)*PW+:PW] = $signed(coef_i[2*k*CW+:CW]) * level_re;
      prod_c1_next[(4*k+1)*PW+:PW] = $signed(coef_i[(2*k+1)*CW+:CW]) * level_im;
      prod_c1_next[(4*k+2)*PW+:PW] = $signed(coef_i[2*k*CW+:CW]) * level_im;
      prod_c1_next[(4*k+3)*PW+:PW] = $signed(coef_i[(2*k+1)*CW+:CW]) * level_re;
    end
    yr_c1_next = yr_i;
  end

  always @(posedge clk) begin
    prod_c1_reg <= prod_c1_next;
    yr_c1_reg   <= yr_c1_next;
  end

  // ROUNDED SUMS AND SATURATION
  localparam signed [SW-1:0] ROUND = 1 <<< (RND - 1);

  function automatic signed [SW-1:0] widen;
    input [PW-1:0] value;
    begin
      widen = {{(SW - PW) {value[PW-1]}}, value};
    end
  endfunction

  function automatic signed [SW-1:0] scale_up;
    input [YW-1:0] value;
    begin
      scale_up = {{(SW - YW - RND) {value[YW-1]}}, value, {RND{1'b0}}};
    end
  endfunction

  function automatic [BW-1:0] clamp;
    input signed [SW-RND-1:0] shifted;
    begin
      if (shifted > B_MAX) begin
        clamp = B_MAX[BW-1:0];
      end else if (shifted < B_MIN) begin
        clamp = B_MIN[BW-1:0];
      end else begin
        clamp = shifted[BW-1:0];
      end
    end
  endfunction

  reg signed [SW-1:0] sum_re;
  reg signed [SW-1:0] sum_im;
  reg        [BW-1:0] b_re_c2_next;
  reg        [BW-1:0] b_re_c2_reg;
  reg        [BW-1:0] b_im_c2_next;
  reg        [BW-1:0] b_im_c2_reg;

  always @(*) begin
    sum_re = scale_up(yr_c1_reg[0+:YW]) + ROUND;
    sum_im = scale_up(yr_c1_reg[YW+:YW]) + ROUND;
    for (k = 0; k < SLOT; k = k + 1) begin
      sum_re = sum_re - widen(prod_c1_reg[(4*k)*PW+:PW]) + widen(prod_c1_reg[(4*k+1)*PW+:PW]);
      sum_im = sum_im - widen(prod_c1_reg[(4*k+2)*PW+:PW]) - widen(prod_c1_reg[(4*k+3)*PW+:PW]);
    end
    b_re_c2_next = clamp(sum_re[SW-1:RND]);
    b_im_c2_next = clamp(sum_im[SW-1:RND]);
  end

  always @(posedge clk) begin
    b_re_c2_reg <= b_re_c2_next;
    b_im_c2_reg <= b_im_c2_next;
  end

  wire unused_sum = ^{sum_re[RND-1:0], sum_im[RND-1:0]};

  assign b_re_o = b_re_c2_reg;
  assign b_im_o = b_im_c2_reg;

endmodule
