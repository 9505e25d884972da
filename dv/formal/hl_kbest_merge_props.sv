`include "hl_defs.vh"

// Two merges in a chain, as two consecutive levels of hl_kbest: the list of
// level a, registered as the gather does, is the parent list of level b.
// Children, partial metrics and the parent metrics of level a are free
// within what hl_kbest_level delivers.
module hl_kbest_merge_props #(
    parameter K_MAX   = 4,
    parameter LATENCY = 10
) (
    input wire clk,

    input wire                                      first_i,
    input wire                                      a_active_i,
    input wire [                       K_MAX/2-1:0] a_parent_live_i,
    input wire [            (K_MAX/2)*`HL_MET_W-1:0] a_parent_metric_i,
    input wire [         (K_MAX/2)*`HL_CHILDREN-1:0] a_child_live_i,
    input wire [(K_MAX/2)*`HL_CHILDREN*`HL_PART_W-1:0] a_child_part_i,
    input wire [ (K_MAX/2)*`HL_CHILDREN*`HL_SYM_W-1:0] a_child_sym_i,

    input wire                                      b_active_i,
    input wire [         (K_MAX/2)*`HL_CHILDREN-1:0] b_child_live_i,
    input wire [(K_MAX/2)*`HL_CHILDREN*`HL_PART_W-1:0] b_child_part_i,
    input wire [ (K_MAX/2)*`HL_CHILDREN*`HL_SYM_W-1:0] b_child_sym_i
);

  localparam H = K_MAX / 2;
  localparam C = `HL_CHILDREN;
  localparam MW = `HL_MET_W;
  localparam PW = `HL_PART_W;
  localparam SW = `HL_SYM_W;
  localparam NW = MW + 1;
  localparam PIW = $clog2(K_MAX);
  localparam EW = NW + PIW + 2 + SW;

  // Parent metrics and partial metrics take any value of their widths, so
  // sums reach the limit of 2^22 - 1 and limited children tie on metric.

  genvar p;
  genvar c;

  // LEVEL A
  wire [K_MAX*EW-1:0] a_list;
  wire                a_done;

  hl_kbest_merge #(
      .K_MAX  (K_MAX),
      .LATENCY(LATENCY)
  ) u_a (
      .clk            (clk),
      .first_i        (first_i),
      .active_i       (a_active_i),
      .parent_live_i  (a_parent_live_i),
      .parent_metric_i(a_parent_metric_i),
      .child_live_i   (a_child_live_i),
      .child_part_i   (a_child_part_i),
      .child_sym_i    (a_child_sym_i),
      .list_o         (a_list)
  );

  hl_kbest_merge_check #(
      .K_MAX  (K_MAX),
      .LATENCY(LATENCY)
  ) u_a_check (
      .clk            (clk),
      .first_i        (first_i),
      .active_i       (a_active_i),
      .parent_live_i  (a_parent_live_i),
      .parent_metric_i(a_parent_metric_i),
      .child_live_i   (a_child_live_i),
      .child_part_i   (a_child_part_i),
      .child_sym_i    (a_child_sym_i),
      .half_list_i    (u_a.half_list),
      .hold_i         (u_a.hold_reg),
      .cross_list_i   (u_a.cross_list),
      .list_i         (a_list),
      .done_o         (a_done)
  );

  // GATHER
  // Live is a clear top bit, and a dead entry leaves with metric 0.
  reg  [K_MAX*MW-1:0] gather_metric = {K_MAX * MW{1'b0}};
  reg  [   K_MAX-1:0] gather_live = {K_MAX{1'b0}};
  reg                 b_first = 1'b0;
  reg                 b_second = 1'b0;
  integer             e;

  always @(posedge clk) begin
    b_first  <= a_done;
    b_second <= b_first;
    if (a_done) begin
      for (e = 0; e < K_MAX; e = e + 1) begin
        gather_live[e] <= !a_list[e*EW+EW-1];
        gather_metric[e*MW+:MW] <= !a_list[e*EW+EW-1] ? a_list[e*EW+EW-2-:MW] : {MW{1'b0}};
      end
    end
  end

  wire [     H-1:0] b_parent_live = b_first ? gather_live[0+:H] : gather_live[H+:H];
  wire [H*MW-1:0] b_parent_metric = b_first ? gather_metric[0+:H*MW] : gather_metric[H*MW+:H*MW];

  // LEVEL B
  wire [K_MAX*EW-1:0] b_list;
  wire                b_done;

  hl_kbest_merge #(
      .K_MAX  (K_MAX),
      .LATENCY(LATENCY)
  ) u_b (
      .clk            (clk),
      .first_i        (b_first),
      .active_i       (b_active_i),
      .parent_live_i  (b_parent_live),
      .parent_metric_i(b_parent_metric),
      .child_live_i   (b_child_live_i),
      .child_part_i   (b_child_part_i),
      .child_sym_i    (b_child_sym_i),
      .list_o         (b_list)
  );

  hl_kbest_merge_check #(
      .K_MAX  (K_MAX),
      .LATENCY(LATENCY)
  ) u_b_check (
      .clk            (clk),
      .first_i        (b_first),
      .active_i       (b_active_i),
      .parent_live_i  (b_parent_live),
      .parent_metric_i(b_parent_metric),
      .child_live_i   (b_child_live_i),
      .child_part_i   (b_child_part_i),
      .child_sym_i    (b_child_sym_i),
      .half_list_i    (u_b.half_list),
      .hold_i         (u_b.hold_reg),
      .cross_list_i   (u_b.cross_list),
      .list_i         (b_list),
      .done_o         (b_done)
  );

  // ASSUMPTIONS
  // A vector takes two cycles, one per half of the parents, so a first half
  // never follows a first half. Children are constrained only in the cycles
  // of a vector.
  reg first_q = 1'b0;

  always @(posedge clk) begin
    first_q <= first_i;
  end

  wire a_vector = first_i || first_q;
  wire b_vector = b_first || b_second;

  assume property (@(posedge clk) !(first_i && first_q));

  generate
    for (p = 0; p < H; p = p + 1) begin : g_parent
      // hl_enum: live children first, in ascending order of partial metric
      for (c = 0; c < C; c = c + 1) begin : g_child
        localparam J = p * C + c;
        if (c > 0) begin : g_order
          assume property (@(posedge clk)
              !(a_vector && a_child_live_i[J] &&
                !(a_child_live_i[J-1] && a_child_part_i[(J-1)*PW+:PW] <= a_child_part_i[J*PW+:PW])));
          assume property (@(posedge clk)
              !(b_vector && b_child_live_i[J] &&
                !(b_child_live_i[J-1] && b_child_part_i[(J-1)*PW+:PW] <= b_child_part_i[J*PW+:PW])));
        end
      end
    end
  endgenerate

  // REACHABILITY
  reg [3:0] b_done_q = 4'd0;

  always @(posedge clk) begin
    b_done_q <= {b_done_q[2:0], b_done};
  end

  wire [K_MAX-1:0] a_live;
  wire [K_MAX-1:0] b_live;
  wire [K_MAX-1:0] b_upper;

  generate
    for (p = 0; p < K_MAX; p = p + 1) begin : g_entry
      assign a_live[p] = !a_list[p*EW+EW-1];
      assign b_live[p] = !b_list[p*EW+EW-1];
      assign b_upper[p] = b_list[p*EW+2+SW+PIW-1];
    end
  endgenerate

  cp_a_short : cover property (@(posedge clk) a_done && a_live[0] && !a_live[K_MAX-1]);
  cp_b_full : cover property (@(posedge clk) b_done && &b_live && |b_upper && !(&b_upper));
  cp_b_tie : cover property (@(posedge clk)
      b_done && b_live[1] && b_list[0+EW-1-:NW] == b_list[EW+EW-1-:NW]);
  cp_b_limit : cover property (@(posedge clk)
      b_done && b_live[1] && b_list[EW+EW-2-:MW] == {MW{1'b1}} && !(&b_upper));
  cp_b_back_to_back : cover property (@(posedge clk) b_done && b_done_q[1] && &b_live);

endmodule

// K smallest children of one merge, checked against the inputs of its
// vector. A list entry is live when the top bit of its metric is clear.
module hl_kbest_merge_check #(
    parameter K_MAX = 4,
    parameter LATENCY = 10
) (
    input wire                                         clk,
    input wire                                         first_i,
    input wire                                         active_i,
    input wire [                          K_MAX/2-1:0] parent_live_i,
    input wire [               (K_MAX/2)*`HL_MET_W-1:0] parent_metric_i,
    input wire [            (K_MAX/2)*`HL_CHILDREN-1:0] child_live_i,
    input wire [(K_MAX/2)*`HL_CHILDREN*`HL_PART_W-1:0] child_part_i,
    input wire [ (K_MAX/2)*`HL_CHILDREN*`HL_SYM_W-1:0] child_sym_i,
    input wire [(1<<$clog2(K_MAX))*(`HL_MET_W+1+$clog2(K_MAX)+2+`HL_SYM_W)-1:0] half_list_i,
    input wire [(1<<$clog2(K_MAX))*(`HL_MET_W+1+$clog2(K_MAX)+2+`HL_SYM_W)-1:0] hold_i,
    input wire [(1<<$clog2(K_MAX))*(`HL_MET_W+1+$clog2(K_MAX)+2+`HL_SYM_W)-1:0] cross_list_i,
    input wire [K_MAX*(`HL_MET_W+1+$clog2(K_MAX)+2+`HL_SYM_W)-1:0] list_i,
    output wire                                        done_o
);

  localparam H = K_MAX / 2;
  localparam C = `HL_CHILDREN;
  localparam N = K_MAX * C;
  localparam MW = `HL_MET_W;
  localparam PW = `HL_PART_W;
  localparam SW = `HL_SYM_W;
  localparam NW = MW + 1;
  localparam PIW = $clog2(K_MAX);
  localparam KEY_W = NW + PIW + 2;
  localparam EW = KEY_W + SW;
  localparam [NW-1:0] NONE = {NW{1'b1}};

  // Sum of a parent metric and a partial metric, limited to 2^22 - 1
  function automatic [MW-1:0] limit_sum;
    input [MW-1:0] metric;
    input [PW-1:0] part;
    reg [PW:0] sum;
    begin
      sum = {{(PW + 1 - MW) {1'b0}}, metric} + {1'b0, part};
      limit_sum = (|sum[PW:MW]) ? {MW{1'b1}} : sum[MW-1:0];
    end
  endfunction

  genvar j;
  genvar e;

  // NETWORK SHAPE
  // Registers of the half tree, and of the cross merge up to cross_list, as
  // hl_kbest_merge places them after every odd compare stage.
  localparam HP = 1 << $clog2(H);
  localparam KP = 1 << $clog2(K_MAX);
  localparam HALF_LEVELS = $clog2(HP);

  function integer group_len;
    input integer level;
    begin
      group_len = 4 << level;
      if (group_len > KP) group_len = KP;
    end
  endfunction

  function integer cross_base;
    input integer levels;
    integer u;
    begin
      cross_base = 1;
      for (u = 0; u < levels; u = u + 1) begin
        if (2 * group_len(u) <= KP) begin
          cross_base = cross_base + $clog2(2 * group_len(u));
        end else begin
          cross_base = cross_base + $clog2(KP) + 1;
        end
      end
    end
  endfunction

  localparam CROSS_BASE = cross_base(HALF_LEVELS);
  localparam HALF_REGS = CROSS_BASE / 2;
  localparam CROSS_REGS = (CROSS_BASE + $clog2(KP) + 1) / 2 - CROSS_BASE / 2;

  // LEAVES
  // Every child of the present half as the network takes it: a dead child
  // has metric NONE, padding parents have dead children only.
  localparam LEAF_N = HP * C;
  wire [LEAF_N*EW-1:0] leaf;

  generate
    for (j = 0; j < LEAF_N; j = j + 1) begin : g_leaf
      localparam P = j / C;
      localparam R = j % C;
      if (P < H) begin : g_used
        wire live = parent_live_i[P] && (active_i ? child_live_i[j] : (R == 0));
        wire [NW-1:0] metric = live ? {1'b0, limit_sum(parent_metric_i[P*MW+:MW],
            active_i ? child_part_i[j*PW+:PW] : {PW{1'b0}})} : NONE;
        wire [PIW-1:0] parent = first_i ? P[PIW-1:0] : P[PIW-1:0] + H[PIW-1:0];
        wire [SW-1:0] sym = active_i ? child_sym_i[j*SW+:SW] : {SW{1'b0}};
        assign leaf[j*EW+:EW] = {metric, parent, R[1:0], sym};
      end else begin : g_pad
        assign leaf[j*EW+:EW] = {NONE, {PIW{1'b1}}, R[1:0], {SW{1'b0}}};
      end
    end
  endgenerate

  // HALF LIST
  // Each half list is the sorted KP smallest leaves of its half.
  reg [HALF_REGS*(1+LEAF_N*EW)-1:0] leaf_line;
  reg [HALF_REGS-1:0] leaf_valid = {HALF_REGS{1'b0}};
  reg second_q = 1'b0;

  always @(posedge clk) begin
    second_q   <= first_i;
    leaf_line  <= {leaf_line, second_q, leaf};
    leaf_valid <= {leaf_valid, first_i || second_q};
  end

  wire [LEAF_N*EW:0] leaf_rec = leaf_line[(HALF_REGS-1)*(1+LEAF_N*EW)+:1+LEAF_N*EW];
  wire leaf_second = leaf_rec[LEAF_N*EW];

  // The children of a parent come sorted by key, one cycle after they enter.
  wire [LEAF_N*EW-1:0] leaf_q = leaf_line[0+:LEAF_N*EW];

  generate
    for (j = 0; j < LEAF_N; j = j + 1) begin : g_leaf_order
      if (j % C != 0) begin : g_next
        ap_leaf_order : assert property (@(posedge clk)
            !(leaf_valid[0] && !(leaf_q[(j-1)*EW+EW-1-:KEY_W] < leaf_q[j*EW+EW-1-:KEY_W])));
      end
    end
  endgenerate

  hl_kbest_topk_check #(
      .N_IN (LEAF_N),
      .N_OUT(KP),
      .KEY_W(KEY_W),
      .EW   (EW)
  ) u_half_check (
      .clk    (clk),
      .valid_i(leaf_valid[HALF_REGS-1]),
      .cand_i (leaf_rec[0+:LEAF_N*EW]),
      .list_i (half_list_i)
  );

  // CROSS LIST
  // The second half list meets the held first one, and the cross merge
  // keeps the KP smallest of both.
  reg [CROSS_REGS*2*KP*EW-1:0] cross_line;
  reg [CROSS_REGS-1:0] cross_valid = {CROSS_REGS{1'b0}};

  always @(posedge clk) begin
    cross_line  <= {cross_line, half_list_i, hold_i};
    cross_valid <= {cross_valid, leaf_valid[HALF_REGS-1] && leaf_second};
  end

  hl_kbest_topk_check #(
      .N_IN (2 * KP),
      .N_OUT(KP),
      .KEY_W(KEY_W),
      .EW   (EW)
  ) u_cross_check (
      .clk    (clk),
      .valid_i(cross_valid[CROSS_REGS-1]),
      .cand_i (cross_line[(CROSS_REGS-1)*2*KP*EW+:2*KP*EW]),
      .list_i (cross_list_i)
  );

  // CHILDREN OF THE PRESENT HALF
  // A level above nss has one child per parent, the parent itself.
  wire [H*C-1:0] half_live;
  wire [H*C*MW-1:0] half_metric;
  wire [H*C*SW-1:0] half_sym;

  generate
    for (j = 0; j < H * C; j = j + 1) begin : g_half
      assign half_live[j] = parent_live_i[j/C] && (active_i ? child_live_i[j] : (j % C == 0));
      assign half_metric[j*MW+:MW] = limit_sum(parent_metric_i[(j/C)*MW+:MW],
          active_i ? child_part_i[j*PW+:PW] : {PW{1'b0}});
      assign half_sym[j*SW+:SW] = active_i ? child_sym_i[j*SW+:SW] : {SW{1'b0}};
    end
  endgenerate

  // VECTOR RECORD
  // The first half is held for the second, then the whole vector travels
  // with the merge to its list.
  localparam REC_W = N * (1 + MW + SW);
  localparam HALF_W = REC_W / 2;

  reg [HALF_W-1:0] first_half;
  reg              second = 1'b0;
  reg [(LATENCY-1)*REC_W-1:0] rec_line;
  reg [LATENCY-2:0] done_line = {(LATENCY - 1) {1'b0}};

  always @(posedge clk) begin
    second <= first_i;
    if (first_i) begin
      first_half <= {half_live, half_metric, half_sym};
    end
    rec_line  <= {rec_line, {half_live, half_metric, half_sym}, first_half};
    done_line <= {done_line, second};
  end

  wire [REC_W-1:0] rec = rec_line[(LATENCY-2)*REC_W+:REC_W];
  wire [N-1:0] ref_live = {rec[HALF_W+H*C*(MW+SW)+:H*C], rec[H*C*(MW+SW)+:H*C]};
  wire [N*MW-1:0] ref_metric = {rec[HALF_W+H*C*SW+:H*C*MW], rec[H*C*SW+:H*C*MW]};
  wire [N*SW-1:0] ref_sym = {rec[HALF_W+:H*C*SW], rec[0+:H*C*SW]};

  assign done_o = done_line[LATENCY-2];

  // Lists leave at most every other cycle, as the halves came in. The
  // spacing holds all along the line, so that it is inductive at any depth.
  wire [LATENCY-1:0] halves = {done_line, second};

  ap_spacing : assert property (@(posedge clk) !(done_o && done_line[LATENCY-3]));
  ap_spacing_line : assert property (@(posedge clk)
      !(first_i && second) && !(|(halves[LATENCY-1:1] & halves[LATENCY-2:0])));

  // LIST ENTRIES
  wire [K_MAX-1:0] live;
  wire [K_MAX*KEY_W-1:0] key;
  wire [K_MAX*(PIW+2)-1:0] index;

  generate
    for (e = 0; e < K_MAX; e = e + 1) begin : g_entry
      wire [MW-1:0] metric = list_i[e*EW+EW-2-:MW];
      wire [SW-1:0] sym = list_i[e*EW+:SW];
      wire [PIW+1:0] at = list_i[e*EW+SW+:PIW+2];

      assign live[e] = !list_i[e*EW+EW-1];
      assign key[e*KEY_W+:KEY_W] = list_i[e*EW+SW+:KEY_W];
      assign index[e*(PIW+2)+:PIW+2] = at;

      // Every live entry is a live child with its own metric and symbol.
      reg member;
      integer k;

      always @(*) begin
        member = 1'b0;
        for (k = 0; k < N; k = k + 1) begin
          member = member || (at == k[PIW+1:0] && ref_live[k] && ref_metric[k*MW+:MW] == metric
              && ref_sym[k*SW+:SW] == sym);
        end
      end

      ap_member : assert property (@(posedge clk) !(done_o && live[e] && !member));

      // Live entries come first, in strictly ascending order of the key.
      if (e > 0) begin : g_order
        ap_order : assert property (@(posedge clk)
            !(done_o && live[e] && !(live[e-1] && key[(e-1)*KEY_W+:KEY_W] < key[e*KEY_W+:KEY_W])));
      end
    end

    // A live child missing from the list comes after a full list.
    for (j = 0; j < N; j = j + 1) begin : g_child
      wire [KEY_W-1:0] child_key = {1'b0, ref_metric[j*MW+:MW], j[PIW+1:0]};
      reg listed;
      integer k;

      always @(*) begin
        listed = 1'b0;
        for (k = 0; k < K_MAX; k = k + 1) begin
          listed = listed || (live[k] && index[k*(PIW+2)+:PIW+2] == j[PIW+1:0]);
        end
      end

      ap_kept : assert property (@(posedge clk)
          !(done_o && ref_live[j] && !listed &&
            !(live[K_MAX-1] && child_key > key[(K_MAX-1)*KEY_W+:KEY_W])));
    end
  endgenerate

endmodule

// A list that holds exactly the N_OUT smallest of N_IN candidates with
// distinct keys, in ascending order. Dead entries take part with key NONE.
module hl_kbest_topk_check #(
    parameter N_IN  = 8,
    parameter N_OUT = 4,
    parameter KEY_W = 30,
    parameter EW    = 42
) (
    input wire                clk,
    input wire                valid_i,
    input wire [ N_IN*EW-1:0] cand_i,
    input wire [N_OUT*EW-1:0] list_i
);

  genvar e;
  genvar j;

  generate
    for (e = 0; e < N_OUT; e = e + 1) begin : g_entry
      reg member;
      integer k;

      always @(*) begin
        member = 1'b0;
        for (k = 0; k < N_IN; k = k + 1) begin
          member = member || list_i[e*EW+:EW] == cand_i[k*EW+:EW];
        end
      end

      ap_top_member : assert property (@(posedge clk) !(valid_i && !member));

      if (e > 0) begin : g_order
        ap_top_order : assert property (@(posedge clk)
            !(valid_i && !(list_i[(e-1)*EW+EW-1-:KEY_W] < list_i[e*EW+EW-1-:KEY_W])));
      end
    end

    for (j = 0; j < N_IN; j = j + 1) begin : g_cand
      reg listed;
      integer k;

      always @(*) begin
        listed = 1'b0;
        for (k = 0; k < N_OUT; k = k + 1) begin
          listed = listed || list_i[k*EW+:EW] == cand_i[j*EW+:EW];
        end
      end

      ap_top_kept : assert property (@(posedge clk)
          !(valid_i && !listed && !(cand_i[j*EW+EW-1-:KEY_W] > list_i[(N_OUT-1)*EW+EW-1-:KEY_W])));
    end
  endgenerate

endmodule
