// Levels next to the sliced point of one axis, their ranks and rounded distances.
`include "hl_defs.vh"
`include "hl_enum.vh"

module hl_enum_window #(
    parameter R      = 4,  // ranks kept per list
    parameter HALVES = 1,  // near-half ranks
    parameter FAR    = 1   // far-half slots
) (
    input  wire                           clk,
    input  wire [       `HL_ENUM_R_W-1:0] r_i,
    input  wire [          `HL_LVL_W-1:0] m_i,
    input  wire                           tie_i,        // r = -g
    input  wire                           bp_neg_i,
    input  wire [      `HL_ENUM_GC_W-1:0] g_lim_i,
    input  wire [      `HL_ENUM_G3_W-1:0] g3_i,
    input  wire [       `HL_ENUM_D_W-1:0] far_i,        // limited g + |bp << 6|
    input  wire [     `HL_ELV_MASK_W-1:0] mask_i,
    input  wire                           gzero_i,
    output wire [ (2+FAR)*R*`HL_DQ_W-1:0] dq_o,         // axis window, then far half
    output wire [(2+FAR)*R*`HL_LVL_W-1:0] lvl_o,
    output wire [          (2+FAR)*R-1:0] valid_o,
    output wire [                2*R-1:0] near_o,       // window slot lies in the near half
    output wire [       2*R*`HL_RK_W-1:0] rank_full_o,
    output wire [       2*R*`HL_RK_W-1:0] rank_near_o,
    output wire [    4*`HL_ENUM_IX_W-1:0] bound_o,      // near low, near high, far low, top
    output wire                           flat_o
);

  localparam NE = (2 + FAR) * R;
  localparam FAR0 = 2 * R;
  localparam RW = `HL_ENUM_R_W;
  localparam DW = `HL_ENUM_D_W;
  localparam CW = `HL_ENUM_GC_W;
  localparam G3W = `HL_ENUM_G3_W;
  localparam IW = `HL_ENUM_IX_W;
  localparam QW = `HL_DQ_W;
  localparam LW = `HL_LVL_W;
  localparam KW = `HL_RK_W;
  localparam LIM = `HL_ENUM_LIM_W;
  localparam RND = 6;  // Q.14 distance to Q7.8
  localparam SPLIT = (R > 4) ? 1 : 0;
  localparam signed [IW-1:0] RI = R[IW-1:0];
  localparam MULTS = R + 1;
  localparam XW = LIM + 6;  // 2 g k before the limit, k up to 16
  localparam WR_W = MULTS * DW;
  localparam signed [DW-1:0] R_MAX = 1 <<< LIM;
  localparam signed [DW-1:0] R_MIN = -R_MAX;
  localparam [DW-1:0] M_MAX = 1 << (LIM + 1);
  localparam [DW-1:0] HALF_UNIT = 1 << (RND - 1);
  localparam [QW-1:0] DQ_MAX = {QW{1'b1}};

  integer k;
  integer o;
  integer u;

  // Multiples 2 g k of the limited g, from shifted copies of g and 3 g with
  // at most one adder, and limited to 2^22. A distance that takes a limited
  // multiple is at least 2^21 and rounds to the largest dq either way.
  function automatic [DW-1:0] spacing;
    input [CW-1:0] g;
    input [G3W-1:0] g3;
    input integer n;
    reg [XW-1:0] gw;
    reg [XW-1:0] tw;
    reg [XW-1:0] x;
    begin
      gw = {{(XW - CW) {1'b0}}, g};
      tw = {{(XW - G3W) {1'b0}}, g3};
      case (n)
        0:       x = {XW{1'b0}};
        1:       x = gw << 1;
        2:       x = gw << 2;
        3:       x = tw << 1;
        4:       x = gw << 3;
        5:       x = (gw << 3) + (gw << 1);
        6:       x = tw << 2;
        7:       x = (tw << 2) + (gw << 1);
        8:       x = gw << 4;
        9:       x = (gw << 4) + (gw << 1);
        10:      x = (gw << 4) + (gw << 2);
        11:      x = (tw << 3) - (gw << 1);
        12:      x = tw << 3;
        13:      x = (tw << 3) + (gw << 1);
        14:      x = (tw << 3) + (gw << 2);
        15:      x = (gw << 5) - (gw << 1);
        default: x = gw << 5;
      endcase
      spacing = (|x[XW-1:LIM+1]) ? M_MAX : {{(DW - LIM - 1) {1'b0}}, x[LIM:0]};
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
  // mL is the nearest level at or below the residual. Inside the axis the
  // slicer leaves r in [-g, g), so mL comes before mL + 1 when r is not
  // negative, and also on the tie at r = -g. Where r is outside that range,
  // one level of the pair does not exist and the order is not used.
  reg signed [  IW-1:0] ml_a;
  reg signed [  IW-1:0] half_a;
  reg signed [  IW-1:0] top_a;
  reg signed [  IW-1:0] h0n_a;
  reg signed [  IW-1:0] h1n_a;
  reg                   near_neg_a;
  reg                   far_ok_a;
  reg                   neg_a;
  reg                   left_first_a;
  reg                   on_level_a;
  reg signed [  DW-1:0] r_lim_a;
  reg        [WR_W-1:0] mult_a;
  reg                   single;

  always @(*) begin
    single = (mask_i == {`HL_ELV_MASK_W{1'b0}});
    top_a = {{(IW - `HL_ELV_MASK_W) {1'b0}}, mask_i};
    half_a = (top_a + 1) >>> 1;
    near_neg_a = !single && bp_neg_i;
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

    neg_a = r_i[RW-1];
    ml_a = {{(IW - LW) {1'b0}}, m_i} - {{(IW - 1) {1'b0}}, neg_a};

    left_first_a = !neg_a || tie_i;
    on_level_a = (r_i == {RW{1'b0}});

    if (!neg_a && |r_i[RW-2:LIM]) r_lim_a = R_MAX;
    else if (neg_a && !(&r_i[RW-2:LIM])) r_lim_a = R_MIN;
    else r_lim_a = {{(DW - LIM - 1) {r_i[RW-1]}}, r_i[LIM:0]};

    for (k = 0; k < MULTS; k = k + 1) mult_a[k*DW+:DW] = spacing(g_lim_i, g3_i, k);
  end

  // The root enumerator reaches further out, so its multiples get a cycle
  // of their own before the distance adders.
  localparam AW = 2 * DW + 5 * IW + 6 + WR_W;

  wire signed [  DW-1:0] r_lim_b;
  wire        [  DW-1:0] far_b;
  wire signed [  IW-1:0] ml_b;
  wire signed [  IW-1:0] half_b;
  wire signed [  IW-1:0] top_b;
  wire signed [  IW-1:0] h0n_b;
  wire signed [  IW-1:0] h1n_b;
  wire                   near_neg_b;
  wire                   far_ok_b;
  wire                   neg_b;
  wire                   left_first_b;
  wire                   on_level_b;
  wire                   gzero_b;
  wire        [WR_W-1:0] mult_b;

  generate
    if (SPLIT) begin : g_split
      reg [AW-1:0] anchor_reg;
      reg [AW-1:0] anchor_next;

      always @(*) begin
        anchor_next = {
          r_lim_a,
          far_i,
          ml_a,
          half_a,
          top_a,
          h0n_a,
          h1n_a,
          near_neg_a,
          far_ok_a,
          neg_a,
          left_first_a,
          on_level_a,
          gzero_i,
          mult_a
        };
      end

      always @(posedge clk) begin
        anchor_reg <= anchor_next;
      end

      assign {r_lim_b, far_b, ml_b, half_b, top_b, h0n_b, h1n_b, near_neg_b, far_ok_b, neg_b,
              left_first_b, on_level_b, gzero_b, mult_b} = anchor_reg;
    end else begin : g_direct
      assign r_lim_b = r_lim_a;
      assign far_b = far_i;
      assign ml_b = ml_a;
      assign half_b = half_a;
      assign top_b = top_a;
      assign h0n_b = h0n_a;
      assign h1n_b = h1n_a;
      assign near_neg_b = near_neg_a;
      assign far_ok_b = far_ok_a;
      assign neg_b = neg_a;
      assign left_first_b = left_first_a;
      assign on_level_b = on_level_a;
      assign gzero_b = gzero_i;
      assign mult_b = mult_a;
    end
  endgenerate

  // RANKS
  // Both sides grow by 2g per slot, so the (d, L) order of the window only
  // depends on which of mL and mL + 1 comes first and on r = 0, where the
  // level below the next one up ties with it and goes first.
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
    for (o = 0; o < R; o = o + 1) begin
      pos = o[KW-1:0];

      ahead = (o == 0) ? {{(KW - 1) {1'b0}}, !left_first_b}
                       : pos - 1 + {{(KW - 1) {1'b0}}, !on_level_b} + {{(KW - 1) {1'b0}}, !left_first_b};
      rank_full_next[o*KW+:KW] = pos + clip_count(ahead, lim_right);
      rank_near_next[o*KW+:KW] = pos + clip_count(ahead, lim_near_right);
      near_next[o] = ($signed({{(IW - KW) {1'b0}}, pos}) < near_left);

      ahead = pos + {{(KW - 1) {1'b0}}, left_first_b} + {{(KW - 1) {1'b0}}, on_level_b};
      rank_full_next[(R+o)*KW+:KW] = pos + clip_count(ahead, lim_left);
      rank_near_next[(R+o)*KW+:KW] = pos + clip_count(ahead, lim_near_left);
      near_next[R+o] = ($signed({{(IW - KW) {1'b0}}, pos}) < near_right);
    end
  end

  // DISTANCES
  // dq = min(rnd(d, 6), 2^15 - 1) with d = r + 2 g (u + 1) or r + 2 g u on
  // the left, 2 g (u + 1) - r or 2 g u - r on the right, and the far anchor
  // plus 2 g u in the far half. A slot out of range may give any dq.
  reg signed [   DW-1:0] distance;
  reg signed [   IW-1:0] lvl;
  reg                    in_range;
  reg        [NE*QW-1:0] dq_next;
  reg        [NE*LW-1:0] lvl_next;
  reg        [   NE-1:0] valid_next;
  reg        [ 4*IW-1:0] bound_next;
  reg                    flat_next;
  reg signed [   IW-1:0] h0f;
  reg signed [   IW-1:0] slot;
  wire                   unused_lvl = ^{lvl[IW-1:LW], distance[RND-1:0]};

  always @(*) begin
    h0f = near_neg_b ? half_b : {IW{1'b0}};
    bound_next = {h0n_b, h1n_b, h0f, top_b};
    flat_next = gzero_b;
    for (u = 0; u < NE; u = u + 1) begin
      slot = u[IW-1:0];
      if (u < R) begin
        distance = r_lim_b + $signed(mult_b[(u+neg_b)*DW+:DW]) + $signed(HALF_UNIT);
        lvl = ml_b - u[IW-1:0];
        in_range = (slot < count_left);
      end else if (u < FAR0) begin
        distance = $signed(mult_b[(u-R+1-neg_b)*DW+:DW]) - r_lim_b + $signed(HALF_UNIT);
        lvl = ml_b + 1 + u[IW-1:0] - R[IW-1:0];
        in_range = ((slot - R[IW-1:0]) < count_right);
      end else begin
        distance = $signed(far_b) + $signed(mult_b[(u-FAR0)*DW+:DW]) + $signed(HALF_UNIT);
        lvl = near_neg_b ? half_b + u[IW-1:0] - FAR0[IW-1:0] : half_b - 1 - u[IW-1:0] + FAR0[IW-1:0];
        in_range = far_ok_b && ((slot - FAR0[IW-1:0]) < half_b);
      end
      lvl_next[u*LW+:LW] = lvl[LW-1:0];
      valid_next[u] = in_range;
      dq_next[u*QW+:QW] = (|distance[DW-1:RND+QW]) ? DQ_MAX : distance[RND+:QW];
    end
  end

  reg [ NE*QW-1:0] dq_reg;
  reg [ NE*LW-1:0] lvl_reg;
  reg [    NE-1:0] valid_reg;
  reg [2*R*KW-1:0] rank_full_reg;
  reg [2*R*KW-1:0] rank_near_reg;
  reg [   2*R-1:0] near_reg;
  reg [  4*IW-1:0] bound_reg;
  reg              flat_reg;

  always @(posedge clk) begin
    dq_reg        <= dq_next;
    lvl_reg       <= lvl_next;
    valid_reg     <= valid_next;
    rank_full_reg <= rank_full_next;
    rank_near_reg <= rank_near_next;
    near_reg      <= near_next;
    bound_reg     <= bound_next;
    flat_reg      <= flat_next;
  end

  assign dq_o = dq_reg;
  assign lvl_o = lvl_reg;
  assign valid_o = valid_reg;
  assign near_o = HALVES ? near_reg : {(2 * R) {1'b0}};
  assign rank_full_o = rank_full_reg;
  assign rank_near_o = HALVES ? rank_near_reg : {(2 * R * KW) {1'b0}};
  assign bound_o = HALVES ? bound_reg : {{(3 * IW) {1'b0}}, bound_reg[0+:IW]};
  assign flat_o = flat_reg;

endmodule
