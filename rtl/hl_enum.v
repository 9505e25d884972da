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
    input  wire                           q_re_i,
    input  wire                           q_im_i,
    output wire [           CHILDREN-1:0] live_o,
    output wire [CHILDREN*`HL_PART_W-1:0] part_o,
    output wire [ CHILDREN*`HL_SYM_W-1:0] sym_o
);

  localparam C = CHILDREN;
  localparam R = CHILDREN;
  localparam TW = `HL_ENUM_T_W;
  localparam LW = `HL_LVL_W;
  localparam NL = 1 + 2 * PRESEL;  // lists per axis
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
  wire [       NL*R*TW-1:0] i_t;
  wire [       NL*R*LW-1:0] i_lvl;
  wire [          NL*R-1:0] i_valid;
  wire                      i_near_neg;
  wire [       NL*R*TW-1:0] q_t;
  wire [       NL*R*LW-1:0] q_lvl;
  wire [          NL*R-1:0] q_valid;
  wire                      q_near_neg;

  hl_enum_axis #(
      .R     (R),
      .HALVES(PRESEL)
  ) u_axis_i (
      .clk       (clk),
      .bp_i      (b_re_reg),
      .g_i       (g),
      .mask_i    (mask),
      .gzero_i   (gzero),
      .t_o       (i_t),
      .lvl_o     (i_lvl),
      .valid_o   (i_valid),
      .near_neg_o(i_near_neg)
  );

  hl_enum_axis #(
      .R     (R),
      .HALVES(PRESEL)
  ) u_axis_q (
      .clk       (clk),
      .bp_i      (b_im_reg),
      .g_i       (g),
      .mask_i    (bpsk ? {`HL_ELV_MASK_W{1'b0}} : mask),
      .gzero_i   (gzero),
      .t_o       (q_t),
      .lvl_o     (q_lvl),
      .valid_o   (q_valid),
      .near_neg_o(q_near_neg)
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
      // With it, A keeps the estimate's I sign with every Q level and B the
      // other I sign with the estimate's Q sign.
      localparam SELECT_W = 3;  // presel and the estimate signs

      reg  [SELECT_W-1:0] select_reg;
      reg  [SELECT_W-1:0] select_next;
      wire [  SELECT_W:0] select;

      always @(*) begin
        select_next = {presel_i, q_im_i, q_re_i};
      end

      always @(posedge clk) begin
        select_reg <= select_next;
      end

      hl_lin_delay #(
          .WIDTH(SELECT_W + 1),
          .DEPTH(AXIS_LAT)
      ) u_select_delay (
          .clk(clk),
          .d_i({bpsk, select_reg}),
          .q_o(select)
      );

      wire presel = select[2] && !select[3];
      wire i_same_near = (select[0] == i_near_neg);
      wire q_same_near = (select[1] == q_near_neg);

      reg [R*TW-1:0] a_i_t;
      reg [R*LW-1:0] a_i_lvl;
      reg [   R-1:0] a_i_valid;
      reg [R*TW-1:0] b_i_t;
      reg [R*LW-1:0] b_i_lvl;
      reg [   R-1:0] b_i_valid;
      reg [R*TW-1:0] b_q_t;
      reg [R*LW-1:0] b_q_lvl;
      reg [   R-1:0] b_q_valid;

      always @(*) begin
        if (!presel) begin
          a_i_t = i_t[0+:R*TW];
          a_i_lvl = i_lvl[0+:R*LW];
          a_i_valid = i_valid[0+:R];
        end else if (i_same_near) begin
          a_i_t = i_t[R*TW+:R*TW];
          a_i_lvl = i_lvl[R*LW+:R*LW];
          a_i_valid = i_valid[R+:R];
        end else begin
          a_i_t = i_t[2*R*TW+:R*TW];
          a_i_lvl = i_lvl[2*R*LW+:R*LW];
          a_i_valid = i_valid[2*R+:R];
        end

        if (i_same_near) begin
          b_i_t = i_t[2*R*TW+:R*TW];
          b_i_lvl = i_lvl[2*R*LW+:R*LW];
          b_i_valid = i_valid[2*R+:R];
        end else begin
          b_i_t = i_t[R*TW+:R*TW];
          b_i_lvl = i_lvl[R*LW+:R*LW];
          b_i_valid = i_valid[R+:R];
        end

        if (q_same_near) begin
          b_q_t = q_t[R*TW+:R*TW];
          b_q_lvl = q_lvl[R*LW+:R*LW];
          b_q_valid = q_valid[R+:R] & {R{presel}};
        end else begin
          b_q_t = q_t[2*R*TW+:R*TW];
          b_q_lvl = q_lvl[2*R*LW+:R*LW];
          b_q_valid = q_valid[2*R+:R] & {R{presel}};
        end
      end

      assign rect_i_t = {b_i_t, a_i_t};
      assign rect_i_lvl = {b_i_lvl, a_i_lvl};
      assign rect_i_valid = {b_i_valid, a_i_valid};
      assign rect_q_t = {b_q_t, q_t[0+:R*TW]};
      assign rect_q_lvl = {b_q_lvl, q_lvl[0+:R*LW]};
      assign rect_q_valid = {b_q_valid, q_valid[0+:R]};
    end else begin : g_full
      // The sign inputs are not used below the root.
      wire unused_select = ^{presel_i, q_re_i, q_im_i, i_near_neg, q_near_neg};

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
