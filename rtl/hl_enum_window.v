// Levels next to the sliced point of one axis, their ranks and distances.
`include "hl_defs.vh"
`include "hl_enum.vh"

module hl_enum_window #(
    parameter R      = 4,  // ranks kept per list
    parameter HALVES = 1   // also the far half and the near-half ranks
) (
    input  wire                                  clk,
    input  wire [              `HL_ENUM_R_W-1:0] r_i,
    input  wire [                 `HL_LVL_W-1:0] m_i,
    input  wire [                   `HL_B_W-1:0] bp_i,
    input  wire [                   `HL_G_W-1:0] g_i,
    input  wire [            `HL_ELV_MASK_W-1:0] mask_i,
    input  wire                                  gzero_i,
    output wire [(2+HALVES)*R*(`HL_D_CAP+1)-1:0] dcap_o,       // axis window, then far half, capped
    output wire [    (2+HALVES)*R*`HL_LVL_W-1:0] lvl_o,
    output wire [              (2+HALVES)*R-1:0] valid_o,
    output wire [                       2*R-1:0] near_o,       // window slot lies in the near half
    output wire [              2*R*`HL_RK_W-1:0] rank_full_o,
    output wire [              2*R*`HL_RK_W-1:0] rank_near_o,
    output wire [           4*`HL_ENUM_IX_W-1:0] bound_o,      // near low, near high, far low, top
    output wire                                  flat_o,
    output wire                                  near_neg_o
);

  localparam NE = (2 + HALVES) * R;
  localparam FAR0 = 2 * R;
  localparam RW = `HL_ENUM_R_W;
  localparam DW = `HL_ENUM_D_W;
  localparam IW = `HL_ENUM_IX_W;
  localparam CW = `HL_D_CAP + 1;
  localparam LW = `HL_LVL_W;
  localparam KW = `HL_RK_W;
  localparam CAP = `HL_D_CAP;
  localparam SPLIT = (R > 4) ? 1 : 0;
  localparam signed [IW-1:0] RI = R[IW-1:0];
  localparam WR_W = R * DW;

  integer k;
  integer o;
  integer u;

  // Multiples 2g o, each written as a sum or difference of at most three
  // shifted copies of g to keep the adder depth at two.
  function automatic [DW-1:0] spacing;
    input [`HL_G_W-1:0] half;
    input integer n;
    reg [DW-1:0] gw;
    begin
      gw = {{(DW - `HL_G_W) {1'b0}}, half};
      case (n)
        0:       spacing = {DW{1'b0}};
        1:       spacing = gw << 1;
        2:       spacing = gw << 2;
        3:       spacing = (gw << 2) + (gw << 1);
        4:       spacing = gw << 3;
        5:       spacing = (gw << 3) + (gw << 1);
        6:       spacing = (gw << 3) + (gw << 2);
        7:       spacing = (gw << 4) - (gw << 1);
        8:       spacing = gw << 4;
        9:       spacing = (gw << 4) + (gw << 1);
        10:      spacing = (gw << 4) + (gw << 2);
        11:      spacing = (gw << 4) + (gw << 2) + (gw << 1);
        12:      spacing = (gw << 4) + (gw << 3);
        13:      spacing = (gw << 5) - (gw << 2) - (gw << 1);
        14:      spacing = (gw << 5) - (gw << 2);
        default: spacing = (gw << 5) - (gw << 1);
      endcase
    end
  endfunction

  // Count of one side's slots ahead of a slot of the other side, clipped
  // to the slots that exist.
  function automatic [KW-1:0] clip_count;
    input [KW-1:0] count;
    input [KW-1:0] limit;
    begin
      clip_count = (count < limit) ? count : limit;
    end
  endfunction

  function automatic [KW-1:0] limit;
    input signed [IW-1:0] n;
    begin
      if (n > RI) limit = R[KW-1:0];
      else if (n < 0) limit = {KW{1'b0}};
      else limit = n[KW-1:0];
    end
  endfunction

  // ANCHORS
  // mL is the nearest level at or below the residual, e and f the distances
  // to mL and to mL + 1. The near half holds the sliced level.
  reg signed [  DW-1:0] e_a;
  reg signed [  DW-1:0] f_a;
  reg signed [  DW-1:0] fd_a;
  reg signed [  IW-1:0] ml_a;
  reg signed [  IW-1:0] half_a;
  reg signed [  IW-1:0] top_a;
  reg signed [  IW-1:0] h0n_a;
  reg signed [  IW-1:0] h1n_a;
  reg                   near_neg_a;
  reg                   far_ok_a;
  reg        [WR_W-1:0] mult_a;
  reg signed [  DW-1:0] r_ext;
  reg signed [  DW-1:0] bp_ext;
  reg signed [  DW-1:0] g_ext;
  reg                   single;

  always @(*) begin
    r_ext = {{(DW - RW) {r_i[RW-1]}}, r_i};
    bp_ext = {{(DW - `HL_B_W) {bp_i[`HL_B_W-1]}}, bp_i};
    g_ext = {{(DW - `HL_G_W) {1'b0}}, g_i};
    single = (mask_i == {`HL_ELV_MASK_W{1'b0}});

    top_a = {{(IW - `HL_ELV_MASK_W) {1'b0}}, mask_i};
    half_a = (top_a + 1) >>> 1;
    near_neg_a = !single && bp_i[`HL_B_W-1];
    far_ok_a = !single;
    if (single) begin
      h0n_a = 0;
      h1n_a = 0;
    end else if (near_neg_a) begin
      h0n_a = 0;
      h1n_a = half_a - 1;
    end else begin
      h0n_a = half_a;
      h1n_a = top_a;
    end

    if (!r_ext[DW-1]) begin
      ml_a = {{(IW - LW) {1'b0}}, m_i};
      e_a  = r_ext;
      f_a  = (g_ext <<< 1) - r_ext;
    end else begin
      ml_a = {{(IW - LW) {1'b0}}, m_i} - 1;
      e_a  = r_ext + (g_ext <<< 1);
      f_a  = -r_ext;
    end
    fd_a = g_ext + (bp_ext[DW-1] ? -bp_ext : bp_ext);

    for (k = 0; k < R; k = k + 1) mult_a[k*DW+:DW] = spacing(g_i, k);
  end

  // The root enumerator reaches further out, so its multiples get a cycle
  // of their own before the distance adders.
  localparam AW = 3 * DW + 5 * IW + 3 + WR_W;

  wire signed [  DW-1:0] e_b;
  wire signed [  DW-1:0] f_b;
  wire signed [  DW-1:0] fd_b;
  wire signed [  IW-1:0] ml_b;
  wire signed [  IW-1:0] half_b;
  wire signed [  IW-1:0] top_b;
  wire signed [  IW-1:0] h0n_b;
  wire signed [  IW-1:0] h1n_b;
  wire                   near_neg_b;
  wire                   far_ok_b;
  wire                   gzero_b;
  wire        [WR_W-1:0] mult_b;

  generate
    if (SPLIT) begin : g_split
      reg [AW-1:0] anchor_reg;
      reg [AW-1:0] anchor_next;

      always @(*) begin
        anchor_next = {
          e_a, f_a, fd_a, ml_a, half_a, top_a, h0n_a, h1n_a, near_neg_a, far_ok_a, gzero_i, mult_a
        };
      end

      always @(posedge clk) begin
        anchor_reg <= anchor_next;
      end

      assign {e_b, f_b, fd_b, ml_b, half_b, top_b, h0n_b, h1n_b, near_neg_b, far_ok_b, gzero_b,
              mult_b} = anchor_reg;
    end else begin : g_direct
      assign e_b = e_a;
      assign f_b = f_a;
      assign fd_b = fd_a;
      assign ml_b = ml_a;
      assign half_b = half_a;
      assign top_b = top_a;
      assign h0n_b = h0n_a;
      assign h1n_b = h1n_a;
      assign near_neg_b = near_neg_a;
      assign far_ok_b = far_ok_a;
      assign gzero_b = gzero_i;
      assign mult_b = mult_a;
    end
  endgenerate

  // RANKS
  // Both sides grow by 2g per slot, so the (d, L) order of the window only
  // depends on e against f and on e = 0, where the level below the next one
  // up ties with it and goes first.
  reg signed [    IW-1:0] count_left;
  reg signed [    IW-1:0] count_right;
  reg signed [    IW-1:0] near_left;
  reg signed [    IW-1:0] near_right;
  reg        [    KW-1:0] lim_left;
  reg        [    KW-1:0] lim_right;
  reg        [    KW-1:0] lim_near_left;
  reg        [    KW-1:0] lim_near_right;
  reg        [    KW-1:0] pos;
  reg        [    KW-1:0] ahead;
  reg                     left_first;
  reg                     on_level;
  reg        [2*R*KW-1:0] rank_full_next;
  reg        [2*R*KW-1:0] rank_near_next;
  reg        [   2*R-1:0] near_next;

  always @(*) begin
    count_left  = ml_b + 1;
    count_right = top_b - ml_b;
    if (near_neg_b) begin
      near_left  = count_left;
      near_right = h1n_b - ml_b;
    end else begin
      near_left  = ml_b - h0n_b + 1;
      near_right = count_right;
    end
    lim_left = limit(count_left);
    lim_right = limit(count_right);
    lim_near_left = limit(near_left);
    lim_near_right = limit(near_right);
    left_first = (e_b <= f_b);
    on_level = (e_b == {DW{1'b0}});
    for (o = 0; o < R; o = o + 1) begin
      pos = o[KW-1:0];

      ahead = (o == 0) ? {{(KW - 1) {1'b0}}, !left_first}
                       : pos - 1 + {{(KW - 1) {1'b0}}, !on_level} + {{(KW - 1) {1'b0}}, !left_first};
      rank_full_next[o*KW+:KW] = pos + clip_count(ahead, lim_right);
      rank_near_next[o*KW+:KW] = pos + clip_count(ahead, lim_near_right);
      near_next[o] = ($signed({{(IW - KW) {1'b0}}, pos}) < near_left);

      ahead = pos + {{(KW - 1) {1'b0}}, left_first} + {{(KW - 1) {1'b0}}, on_level};
      rank_full_next[(R+o)*KW+:KW] = pos + clip_count(ahead, lim_left);
      rank_near_next[(R+o)*KW+:KW] = pos + clip_count(ahead, lim_near_left);
      near_next[R+o] = ($signed({{(IW - KW) {1'b0}}, pos}) < near_right);
    end
  end

  // DISTANCES
  reg signed [   DW-1:0] distance;
  reg signed [   IW-1:0] lvl;
  reg                    in_range;
  reg        [NE*CW-1:0] dcap_next;
  reg        [NE*LW-1:0] lvl_next;
  reg        [   NE-1:0] valid_next;
  reg        [ 4*IW-1:0] bound_next;
  reg                    flat_next;
  reg                    near_neg_next;
  reg signed [   IW-1:0] h0f;
  reg signed [   IW-1:0] slot;
  wire                   unused_lvl = ^lvl[IW-1:LW];

  always @(*) begin
    h0f = near_neg_b ? half_b : {IW{1'b0}};
    bound_next = {h0n_b, h1n_b, h0f, top_b};
    flat_next = gzero_b;
    near_neg_next = near_neg_b;
    for (u = 0; u < NE; u = u + 1) begin
      slot = u[IW-1:0];
      if (u < R) begin
        distance = e_b + $signed(mult_b[u*DW+:DW]);
        lvl = ml_b - u[IW-1:0];
        in_range = (slot < count_left);
      end else if (u < FAR0) begin
        distance = f_b + $signed(mult_b[(u-R)*DW+:DW]);
        lvl = ml_b + 1 + u[IW-1:0] - R[IW-1:0];
        in_range = ((slot - R[IW-1:0]) < count_right);
      end else begin
        distance = fd_b + $signed(mult_b[(u-FAR0)*DW+:DW]);
        lvl = near_neg_b ? half_b + u[IW-1:0] - FAR0[IW-1:0] : half_b - 1 - u[IW-1:0] + FAR0[IW-1:0];
        in_range = far_ok_b && ((slot - FAR0[IW-1:0]) < half_b);
      end
      lvl_next[u*LW+:LW] = lvl[LW-1:0];
      valid_next[u] = in_range;
      dcap_next[u*CW+:CW] = (distance < (1 <<< CAP)) ? {1'b0, distance[CAP-1:0]} : (16'd1 << CAP);
    end
  end

  reg [ NE*CW-1:0] dcap_reg;
  reg [ NE*LW-1:0] lvl_reg;
  reg [    NE-1:0] valid_reg;
  reg [2*R*KW-1:0] rank_full_reg;
  reg [2*R*KW-1:0] rank_near_reg;
  reg [   2*R-1:0] near_reg;
  reg [  4*IW-1:0] bound_reg;
  reg              flat_reg;
  reg              near_neg_reg;

  always @(posedge clk) begin
    dcap_reg      <= dcap_next;
    lvl_reg       <= lvl_next;
    valid_reg     <= valid_next;
    rank_full_reg <= rank_full_next;
    rank_near_reg <= rank_near_next;
    near_reg      <= near_next;
    bound_reg     <= bound_next;
    flat_reg      <= flat_next;
    near_neg_reg  <= near_neg_next;
  end

  assign dcap_o = dcap_reg;
  assign lvl_o = lvl_reg;
  assign valid_o = valid_reg;
  assign near_o = HALVES ? near_reg : {(2 * R) {1'b0}};
  assign rank_full_o = rank_full_reg;
  assign rank_near_o = HALVES ? rank_near_reg : {(2 * R * KW) {1'b0}};
  assign bound_o = HALVES ? bound_reg : {{(3 * IW) {1'b0}}, bound_reg[0+:IW]};
  assign flat_o = flat_reg;
  assign near_neg_o = near_neg_reg;

endmodule
