// First C points of one or two rectangles, merged from their sorted rows and columns.
`include "hl_defs.vh"
`include "hl_enum.vh"

module hl_enum_sort #(
    parameter C = 4,
    parameter RECTS = 1,  // 2 with rectangle B
    parameter LAT = 4     // cycles from the axis lists to the children
) (
    input  wire                            clk,
    input  wire [RECTS*C*`HL_ENUM_T_W-1:0] i_t_i,      // rectangle A, then B
    input  wire [   RECTS*C*`HL_LVL_W-1:0] i_lvl_i,
    input  wire [             RECTS*C-1:0] i_valid_i,
    input  wire [RECTS*C*`HL_ENUM_T_W-1:0] q_t_i,
    input  wire [   RECTS*C*`HL_LVL_W-1:0] q_lvl_i,
    input  wire [             RECTS*C-1:0] q_valid_i,
    output wire [                   C-1:0] live_o,
    output wire [        C*`HL_PART_W-1:0] part_o,
    output wire [         C*`HL_SYM_W-1:0] sym_o
);

  localparam TW = `HL_ENUM_T_W;
  localparam LW = `HL_LVL_W;
  localparam PW = `HL_PART_W;
  localparam PIW = (C > 8) ? 4 : (C > 4) ? 3 : 2;  // position in an axis list
  localparam KW = 1 + PW + 1 + 2 * PIW;  // absent, partial, rectangle, I and Q positions
  localparam EW = KW + 2 * LW;

  // LIST GEOMETRY
  // The points (i, j) with (i + 1)(j + 1) <= C are covered by rows 0 to S-1
  // and by the columns below row S. Every row and every column is already in
  // key order, because the terms of an axis never decrease with the rank.
  function integer square_root;
    input integer n;
    begin
      square_root = 0;
      while ((square_root + 1) * (square_root + 1) <= n) square_root = square_root + 1;
    end
  endfunction

  localparam S = square_root(C);
  localparam L = S + C / (S + 1);

  function integer list_length;
    input integer x;
    begin
      if (x < S) list_length = C / (x + 1);
      else list_length = C / (x - S + 1) - S;
    end
  endfunction

  // The tree starts from the shortest list, which keeps it shallow.
  function integer leaf_list;
    input integer k;
    integer x;
    integer y;
    integer place;
    begin
      leaf_list = 0;
      for (x = 0; x < L; x = x + 1) begin
        place = 0;
        for (y = 0; y < L; y = y + 1)
        if ((list_length(y) < list_length(x)) || ((list_length(y) == list_length(x)) && (y < x)))
          place = place + 1;
        if (place == k) leaf_list = x;
      end
    end
  endfunction

  function integer leaf_offset;
    input integer k;
    integer n;
    begin
      leaf_offset = 0;
      for (n = 0; n < k; n = n + 1) leaf_offset = leaf_offset + list_length(leaf_list(n));
    end
  endfunction

  function integer point_i;
    input integer x;
    input integer e;
    begin
      point_i = (x < S) ? x : S + e;
    end
  endfunction

  function integer point_j;
    input integer x;
    input integer e;
    begin
      point_j = (x < S) ? e : x - S;
    end
  endfunction

  localparam NP = leaf_offset(L);

  // MERGE TIMING
  // Mirrors the stage count of hl_enum_merge. Times count comparator stages,
  // two to a cycle, from the candidate register.
  function integer merge_depth;
    input integer na;
    input integer nb;
    input integer no;
    integer k;
    integer d;
    integer i;
    integer count;
    reg [63:0] now;
    reg [63:0] after;
    begin
      k = 1;
      while (k < no) k = k * 2;
      merge_depth = 0;
      count = 0;
      now = 64'd0;
      for (i = 0; i < k; i = i + 1) begin
        now[i] = (i < na) || (k - 1 - i < nb);
        if ((i < na) && (k - 1 - i < nb)) count = count + 1;
      end
      if (count > 0) merge_depth = 1;
      for (d = k / 2; d >= 1; d = d / 2) begin
        count = 0;
        after = now;
        for (i = 0; i < k; i = i + 1) begin
          if ((i & d) == 0) begin
            if (now[i] && now[i+d]) count = count + 1;
            after[i]   = now[i] | now[i+d];
            after[i+d] = now[i] & now[i+d];
          end
        end
        now = after;
        if (count > 0) merge_depth = merge_depth + 1;
      end
    end
  endfunction

  function integer min2;
    input integer a;
    input integer b;
    begin
      min2 = (a < b) ? a : b;
    end
  endfunction

  function integer max2;
    input integer a;
    input integer b;
    begin
      max2 = (a > b) ? a : b;
    end
  endfunction

  // Items of tree level v, item k: its length (what = 0) or the stage its
  // entries are ready at (what = 1). Level 0 holds the lists.
  function integer tree_item;
    input integer v;
    input integer k;
    input integer what;
    integer level;
    integer n;
    integer count;
    reg [16*32-1:0] length;
    reg [16*32-1:0] ready;
    reg [16*32-1:0] length_up;
    reg [16*32-1:0] ready_up;
    begin
      length = {(16 * 32) {1'b0}};
      ready  = {(16 * 32) {1'b0}};
      for (n = 0; n < L; n = n + 1) length[n*32+:32] = list_length(leaf_list(n));
      count = L;
      for (level = 1; level <= v; level = level + 1) begin
        length_up = {(16 * 32) {1'b0}};
        ready_up  = {(16 * 32) {1'b0}};
        for (n = 0; 2 * n < count; n = n + 1) begin
          if (2 * n + 1 < count) begin
            length_up[n*32+:32] = min2(C, length[2*n*32+:32] + length[(2*n+1)*32+:32]);
            ready_up[n*32+:32] = max2(ready[2*n*32+:32], ready[(2*n+1)*32+:32]) +
                merge_depth(length[2*n*32+:32], length[(2*n+1)*32+:32], length_up[n*32+:32]);
          end else begin
            length_up[n*32+:32] = length[2*n*32+:32];
            ready_up[n*32+:32]  = ready[2*n*32+:32];
          end
        end
        length = length_up;
        ready  = ready_up;
        count  = (count + 1) / 2;
      end
      tree_item = (what == 0) ? length[k*32+:32] : ready[k*32+:32];
    end
  endfunction

  function integer level_items;
    input integer v;
    integer n;
    begin
      level_items = L;
      for (n = 0; n < v; n = n + 1) level_items = (level_items + 1) / 2;
    end
  endfunction

  function integer log2_up;
    input integer n;
    begin
      log2_up = 0;
      while ((1 << log2_up) < n) log2_up = log2_up + 1;
    end
  endfunction

  localparam LEVELS = log2_up(L);

  localparam TREE_READY = tree_item(LEVELS, 0, 1);
  localparam DONE = (RECTS == 2) ? TREE_READY + merge_depth(C, C, C) : TREE_READY;
  localparam PAD = LAT - 1 - DONE / 2;  // at least 1 when DONE is odd

  genvar r;
  genvar v;
  genvar k;
  genvar e;

  generate
    for (r = 0; r < RECTS; r = r + 1) begin : g_rect

      // CANDIDATES
      // A key is (absent, partial, rectangle, I position, Q position), with
      // the two level indices riding below it.
      localparam [0:0] RECT = r;

      wire [NP*EW-1:0] cand;
      reg  [NP*EW-1:0] cand_reg;
      reg  [NP*EW-1:0] cand_next;

      for (k = 0; k < L; k = k + 1) begin : g_list
        localparam X = leaf_list(k);

        for (e = 0; e < list_length(X); e = e + 1) begin : g_point
          localparam PI = point_i(X, e);
          localparam PJ = point_j(X, e);
          localparam [PIW-1:0] IPOS = PI[PIW-1:0];
          localparam [PIW-1:0] JPOS = PJ[PIW-1:0];

          wire [PW-1:0] part = {{(PW - TW) {1'b0}}, i_t_i[(r*C+PI)*TW+:TW]} +
                               {{(PW - TW) {1'b0}}, q_t_i[(r*C+PJ)*TW+:TW]};
          wire absent = !(i_valid_i[r*C+PI] && q_valid_i[r*C+PJ]);

          assign cand[(leaf_offset(
                  k
              )+e)*EW+:EW] = {
                absent, part, RECT, IPOS, JPOS, i_lvl_i[(r*C+PI)*LW+:LW], q_lvl_i[(r*C+PJ)*LW+:LW]
              };
        end
      end

      always @(*) begin
        cand_next = cand;
      end

      always @(posedge clk) begin
        cand_reg <= cand_next;
      end

      // MERGE TREE
      for (v = 0; v <= LEVELS; v = v + 1) begin : g_level
        for (k = 0; k < level_items(v); k = k + 1) begin : g_item
          localparam LEN = tree_item(v, k, 0);

          wire [LEN*EW-1:0] entry;

          if (v == 0) begin : g_leaf
            assign entry = cand_reg[leaf_offset(k)*EW+:LEN*EW];
          end else if (2 * k + 1 == level_items(v - 1)) begin : g_carry
            assign entry = g_level[v-1].g_item[2*k].entry;
          end else begin : g_merge
            localparam NA = tree_item(v - 1, 2 * k, 0);
            localparam NB = tree_item(v - 1, 2 * k + 1, 0);
            localparam FROM_A = tree_item(v - 1, 2 * k, 1);
            localparam FROM_B = tree_item(v - 1, 2 * k + 1, 1);
            localparam START = max2(FROM_A, FROM_B);

            wire [NA*EW-1:0] a;
            wire [NB*EW-1:0] b;

            // ALIGN
            if (START / 2 > FROM_A / 2) begin : g_delay_a
              hl_lin_delay #(
                  .WIDTH(NA * EW),
                  .DEPTH(START / 2 - FROM_A / 2)
              ) u_align (
                  .clk(clk),
                  .d_i(g_level[v-1].g_item[2*k].entry),
                  .q_o(a)
              );
            end else begin : g_now_a
              assign a = g_level[v-1].g_item[2*k].entry;
            end

            if (START / 2 > FROM_B / 2) begin : g_delay_b
              hl_lin_delay #(
                  .WIDTH(NB * EW),
                  .DEPTH(START / 2 - FROM_B / 2)
              ) u_align (
                  .clk(clk),
                  .d_i(g_level[v-1].g_item[2*k+1].entry),
                  .q_o(b)
              );
            end else begin : g_now_b
              assign b = g_level[v-1].g_item[2*k+1].entry;
            end

            hl_enum_merge #(
                .NA   (NA),
                .NB   (NB),
                .NO   (LEN),
                .KW   (KW),
                .EW   (EW),
                .PHASE(START % 2)
            ) u_merge (
                .clk    (clk),
                .a_i    (a),
                .b_i    (b),
                .entry_o(entry)
            );
          end
        end
      end
    end
  endgenerate

  // RECTANGLES A AND B
  wire [C*EW-1:0] child;

  generate
    if (RECTS == 2) begin : g_both
      wire [C*EW-1:0] a = g_rect[0].g_level[LEVELS].g_item[0].entry;
      wire [C*EW-1:0] b = g_rect[1].g_level[LEVELS].g_item[0].entry;

      hl_enum_merge #(
          .NA   (C),
          .NB   (C),
          .NO   (C),
          .KW   (KW),
          .EW   (EW),
          .PHASE(TREE_READY % 2)
      ) u_merge (
          .clk    (clk),
          .a_i    (a),
          .b_i    (b),
          .entry_o(child)
      );
    end else begin : g_one
      assign child = g_rect[0].g_level[LEVELS].g_item[0].entry;
    end
  endgenerate

  // OUTPUT
  // Absent children leave every field zero.
  reg     [          C-1:0] live;
  reg     [       C*PW-1:0] part;
  reg     [C*`HL_SYM_W-1:0] sym;
  wire    [C*(KW-PW-1)-1:0] unused_order;
  integer                   n;

  always @(*) begin
    for (n = 0; n < C; n = n + 1) begin
      live[n] = !child[n*EW+EW-1];
      part[n*PW+:PW] = live[n] ? child[n*EW+EW-2-:PW] : {PW{1'b0}};
      sym[n*`HL_SYM_W+:LW] = live[n] ? child[n*EW+LW+:LW] : {LW{1'b0}};
      sym[n*`HL_SYM_W+LW+:LW] = live[n] ? child[n*EW+:LW] : {LW{1'b0}};
    end
  end

  genvar c;
  generate
    for (c = 0; c < C; c = c + 1) begin : g_unused
      assign unused_order[c*(KW-PW-1)+:(KW-PW-1)] = child[c*EW+2*LW+:(KW-PW-1)];
    end
  endgenerate

  generate
    if (PAD > 0) begin : g_pad
      hl_lin_delay #(
          .WIDTH(C * (1 + PW + `HL_SYM_W)),
          .DEPTH(PAD)
      ) u_pad (
          .clk(clk),
          .d_i({live, part, sym}),
          .q_o({live_o, part_o, sym_o})
      );
    end else begin : g_direct
      assign live_o = live;
      assign part_o = part;
      assign sym_o  = sym;
    end
  endgenerate

endmodule
