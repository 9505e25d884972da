// Children of one parent at one tree level, in the order of the K-best search.
`include "hl_defs.vh"
`include "hl_enum.vh"

module hl_enum #(
    parameter CHILDREN = 4,
    parameter PRESEL   = 1   // 0 below the root, where no point is excluded
) (
    input  wire                           clk,
    input  wire [            `HL_B_W-1:0] b_re_i,
    input  wire [            `HL_B_W-1:0] b_im_i,
    input  wire [          `HL_ELV_W-1:0] level_i,
    input  wire                           presel_i,
    output wire [           CHILDREN-1:0] live_o,
    output wire [CHILDREN*`HL_PART_W-1:0] part_o,
    output wire [ CHILDREN*`HL_SYM_W-1:0] sym_o
);

  localparam C = CHILDREN;
  localparam R = CHILDREN;
  localparam TW = `HL_ENUM_T_W;
  localparam LW = `HL_LVL_W;
  localparam I_NL = 1 + 2 * PRESEL;  // lists of the I axis
  localparam Q_NL = 1 + PRESEL;  // lists of the Q axis
  localparam RECTS = 1 + PRESEL;
  localparam AXIS_LAT = 3 + ((R > 4) ? 2 : 1) + 2;
  localparam TARGET = (C == 4) ? `HL_ENUM_LAT : `HL_ENUM_ROOT_LAT;
  localparam SORT_LAT = TARGET - 1 - AXIS_LAT;

  // INPUT STAGE
  reg [  `HL_B_W-1:0] b_re_reg;
  reg [  `HL_B_W-1:0] b_re_next;
  reg [  `HL_B_W-1:0] b_im_reg;
  reg [  `HL_B_W-1:0] b_im_next;
  reg [`HL_ELV_W-1:0] level_reg;
  reg [`HL_ELV_W-1:0] level_next;

  always @(*) begin
    b_re_next  = b_re_i;
    b_im_next  = b_im_i;
    level_next = level_i;
  end

  always @(posedge clk) begin
    b_re_reg  <= b_re_next;
    b_im_reg  <= b_im_next;
    level_reg <= level_next;
  end

  wire [       `HL_G_W-1:0] g = level_reg[`HL_ELV_G_LSB+:`HL_G_W];
  wire [`HL_ELV_MASK_W-1:0] mask = level_reg[`HL_ELV_MASK_LSB+:`HL_ELV_MASK_W];
  wire                      bpsk = level_reg[`HL_ELV_BPSK_BIT];
  wire                      gzero = level_reg[`HL_ELV_GZERO_BIT];

  // AXES
  // The near half of an axis holds the levels with the sign of its part of
  // the residual, zero counting as positive. At the root the residual is yr,
  // so the near halves carry the preselection signs.
  wire [     I_NL*R*TW-1:0] i_t;
  wire [     I_NL*R*LW-1:0] i_lvl;
  wire [        I_NL*R-1:0] i_valid;
  wire [     Q_NL*R*TW-1:0] q_t;
  wire [     Q_NL*R*LW-1:0] q_lvl;
  wire [        Q_NL*R-1:0] q_valid;

  hl_enum_axis #(
      .R     (R),
      .HALVES(PRESEL),
      .FAR   (PRESEL)
  ) u_axis_i (
      .clk    (clk),
      .bp_i   (b_re_reg),
      .g_i    (g),
      .mask_i (mask),
      .gzero_i(gzero),
      .t_o    (i_t),
      .lvl_o  (i_lvl),
      .valid_o(i_valid)
  );

  hl_enum_axis #(
      .R     (R),
      .HALVES(PRESEL),
      .FAR   (0)
  ) u_axis_q (
      .clk    (clk),
      .bp_i   (b_im_reg),
      .g_i    (g),
      .mask_i (bpsk ? {`HL_ELV_MASK_W{1'b0}} : mask),
      .gzero_i(gzero),
      .t_o    (q_t),
      .lvl_o  (q_lvl),
      .valid_o(q_valid)
  );

  // RECTANGLES
  wire [RECTS*R*TW-1:0] rect_i_t;
  wire [RECTS*R*LW-1:0] rect_i_lvl;
  wire [   RECTS*R-1:0] rect_i_valid;
  wire [RECTS*R*TW-1:0] rect_q_t;
  wire [RECTS*R*LW-1:0] rect_q_lvl;
  wire [   RECTS*R-1:0] rect_q_valid;

  generate
    if (PRESEL) begin : g_presel
      // Without preselection rectangle A spans both axes and B is empty.
      // With it, A keeps the near I half with every Q level and B the far I
      // half with the near Q half. A BPSK root is never preselected.
      reg  presel_reg;
      reg  presel_next;
      wire select;

      always @(*) begin
        presel_next = presel_i;
      end

      always @(posedge clk) begin
        presel_reg <= presel_next;
      end

      hl_lin_delay #(
          .WIDTH(1),
          .DEPTH(AXIS_LAT)
      ) u_select_delay (
          .clk(clk),
          .d_i(presel_reg && !bpsk),
          .q_o(select)
      );

      assign rect_i_t = {i_t[2*R*TW+:R*TW], select ? i_t[R*TW+:R*TW] : i_t[0+:R*TW]};
      assign rect_i_lvl = {i_lvl[2*R*LW+:R*LW], select ? i_lvl[R*LW+:R*LW] : i_lvl[0+:R*LW]};
      assign rect_i_valid = {i_valid[2*R+:R], select ? i_valid[R+:R] : i_valid[0+:R]};
      assign rect_q_t = {q_t[R*TW+:R*TW], q_t[0+:R*TW]};
      assign rect_q_lvl = {q_lvl[R*LW+:R*LW], q_lvl[0+:R*LW]};
      assign rect_q_valid = {q_valid[R+:R] & {R{select}}, q_valid[0+:R]};
    end else begin : g_full
      // The preselection input is not used below the root.
      wire unused_select = presel_i;

      assign rect_i_t = i_t;
      assign rect_i_lvl = i_lvl;
      assign rect_i_valid = i_valid;
      assign rect_q_t = q_t;
      assign rect_q_lvl = q_lvl;
      assign rect_q_valid = q_valid;
    end
  endgenerate

  // CHILDREN
  hl_enum_sort #(
      .C    (C),
      .RECTS(RECTS),
      .LAT  (SORT_LAT)
  ) u_sort (
      .clk      (clk),
      .i_t_i    (rect_i_t),
      .i_lvl_i  (rect_i_lvl),
      .i_valid_i(rect_i_valid),
      .q_t_i    (rect_q_t),
      .q_lvl_i  (rect_q_lvl),
      .q_valid_i(rect_q_valid),
      .live_o   (live_o),
      .part_o   (part_o),
      .sym_o    (sym_o)
  );

endmodule
