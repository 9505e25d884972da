// Ranked level lists of one axis for one parent.
`include "hl_defs.vh"
`include "hl_enum.vh"

module hl_enum_axis #(
    parameter R = 4,
    parameter HALVES = 1  // also the near-half and far-half lists
) (
    input  wire                                   clk,
    input  wire [                    `HL_B_W-1:0] bp_i,
    input  wire [                    `HL_G_W-1:0] g_i,
    input  wire [             `HL_ELV_MASK_W-1:0] mask_i,
    input  wire                                   gzero_i,
    output wire [(1+2*HALVES)*R*`HL_ENUM_T_W-1:0] t_o,        // full, near, far
    output wire [   (1+2*HALVES)*R*`HL_LVL_W-1:0] lvl_o,
    output wire [             (1+2*HALVES)*R-1:0] valid_o,
    output wire                                   near_neg_o
);

  localparam NE = (2 + HALVES) * R;
  localparam SIDE_W = `HL_B_W + `HL_G_W + `HL_ELV_MASK_W + 1;

  // SLICE
  wire [`HL_ENUM_R_W-1:0] r;
  wire [   `HL_LVL_W-1:0] m;
  wire [      SIDE_W-1:0] side;

  hl_enum_slice u_slice (
      .clk   (clk),
      .bp_i  (bp_i),
      .g_i   (g_i),
      .mask_i(mask_i),
      .r_o   (r),
      .m_o   (m)
  );

  hl_lin_delay #(
      .WIDTH(SIDE_W),
      .DEPTH(3)
  ) u_side_delay (
      .clk(clk),
      .d_i({bp_i, g_i, mask_i, gzero_i}),
      .q_o(side)
  );

  // WINDOW
  wire [NE*(`HL_D_CAP+1)-1:0] dcap;
  wire [    NE*`HL_LVL_W-1:0] lvl;
  wire [              NE-1:0] valid;
  wire [             2*R-1:0] near;
  wire [    2*R*`HL_RK_W-1:0] rank_full;
  wire [    2*R*`HL_RK_W-1:0] rank_near;
  wire [ 4*`HL_ENUM_IX_W-1:0] bound;
  wire                        flat;
  wire                        near_neg;

  hl_enum_window #(
      .R     (R),
      .HALVES(HALVES)
  ) u_window (
      .clk        (clk),
      .r_i        (r),
      .m_i        (m),
      .bp_i       (side[SIDE_W-1-:`HL_B_W]),
      .g_i        (side[`HL_ELV_MASK_W+1+:`HL_G_W]),
      .mask_i     (side[1+:`HL_ELV_MASK_W]),
      .gzero_i    (side[0]),
      .dcap_o     (dcap),
      .lvl_o      (lvl),
      .valid_o    (valid),
      .near_o     (near),
      .rank_full_o(rank_full),
      .rank_near_o(rank_near),
      .bound_o    (bound),
      .flat_o     (flat),
      .near_neg_o (near_neg)
  );

  // LISTS
  hl_enum_axis_sel #(
      .R     (R),
      .HALVES(HALVES)
  ) u_sel (
      .clk        (clk),
      .dcap_i     (dcap),
      .lvl_i      (lvl),
      .valid_i    (valid),
      .near_i     (near),
      .rank_full_i(rank_full),
      .rank_near_i(rank_near),
      .bound_i    (bound),
      .flat_i     (flat),
      .near_neg_i (near_neg),
      .t_o        (t_o),
      .lvl_o      (lvl_o),
      .valid_o    (valid_o),
      .near_neg_o (near_neg_o)
  );

endmodule
