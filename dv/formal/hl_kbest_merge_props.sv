`include "hl_defs.vh"

// Two merges in a chain, as two consecutive levels of hl_kbest: the list of
// level a, registered as the gather does, is the parent list of level b.
// Children, partial metrics and the parent metrics of level a are free
// within what hl_kbest_level delivers.
module hl_kbest_merge_props #(
    parameter K_MAX   = 4,
    parameter LATENCY = 10,
    parameter SPAN    = 4,   // free bits of a metric, 0 for all of them
    parameter SHIFT   = 1    // the free bits may sit anywhere in the word
) (
    input wire clk,
    input wire [4:0] scale_i,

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
  localparam PIW = $clog2(K_MAX);
  localparam EW = MW + PIW + 2 + SW;
  localparam [MW-1:0] NONE = {MW{1'b1}};

  // Partial metrics are at most 2^23. Level a stands for slot 2, whose
  // parents carry two partial metrics, so the list of level b stays below
  // 2^25 and a live metric never reaches NONE.
  localparam [MW-1:0] PART_MAX = 26'd1 << 23;
  localparam [MW-1:0] A_PARENT_MAX = 26'd2 << 23;
  localparam [MW-1:0] A_LIST_MAX = 26'd3 << 23;
  localparam [MW-1:0] B_LIST_MAX = 26'd4 << 23;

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
      .K_MAX   (K_MAX),
      .LATENCY (LATENCY),
      .LIST_MAX(A_LIST_MAX)
  ) u_a_check (
      .clk            (clk),
      .first_i        (first_i),
      .active_i       (a_active_i),
      .parent_live_i  (a_parent_live_i),
      .parent_metric_i(a_parent_metric_i),
      .child_live_i   (a_child_live_i),
      .child_part_i   (a_child_part_i),
      .child_sym_i    (a_child_sym_i),
      .list_i         (a_list),
      .done_o         (a_done)
  );

  // GATHER
  // Live is a metric other than NONE, and a dead entry leaves with metric 0.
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
        gather_live[e] <= a_list[e*EW+EW-1-:MW] != NONE;
        gather_metric[e*MW+:MW] <= (a_list[e*EW+EW-1-:MW] != NONE) ? a_list[e*EW+EW-1-:MW]
            : {MW{1'b0}};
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
      .K_MAX   (K_MAX),
      .LATENCY (LATENCY),
      .LIST_MAX(B_LIST_MAX)
  ) u_b_check (
      .clk            (clk),
      .first_i        (b_first),
      .active_i       (b_active_i),
      .parent_live_i  (b_parent_live),
      .parent_metric_i(b_parent_metric),
      .child_live_i   (b_child_live_i),
      .child_part_i   (b_child_part_i),
      .child_sym_i    (b_child_sym_i),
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

  // VALUE WINDOW
  // Partial metrics and the parent metrics of level a have their free bits
  // in one window of SPAN bits, at the same place for the whole run. The
  // network acts only on the order of the keys, and every order of the
  // children, ties included, is reached within four bits. With SHIFT = 0 the
  // window is the low end of the word, so the upper metric bits are zero in
  // every comparison. SHIFT = 1 moves it over the word, but the solver then
  // stalls at the first list.
  localparam [MW-1:0] WINDOW = (26'd1 << SPAN) - 26'd1;

  reg       started = 1'b0;
  reg [4:0] scale_q;

  always @(posedge clk) begin
    started <= 1'b1;
    scale_q <= scale_i;
  end

  wire [4:0] scale = SHIFT ? scale_i : 5'd0;
  wire [MW-1:0] outside = ~(WINDOW << scale);

  assume property (@(posedge clk) !started || scale_i == scale_q);
  assume property (@(posedge clk) scale_i <= 5'd23 - SPAN[4:0]);

  generate
    for (p = 0; p < H; p = p + 1) begin : g_parent
      assume property (@(posedge clk)
          !(a_vector && a_parent_live_i[p] && a_parent_metric_i[p*MW+:MW] > A_PARENT_MAX));
      assume property (@(posedge clk)
          !(SPAN != 0 && a_vector && a_parent_live_i[p] && |(a_parent_metric_i[p*MW+:MW] & outside)));

      // hl_enum: live children first, in ascending order of partial metric
      for (c = 0; c < C; c = c + 1) begin : g_child
        localparam J = p * C + c;
        assume property (@(posedge clk)
            !(a_vector && a_child_live_i[J] && a_child_part_i[J*PW+:PW] > PART_MAX[PW-1:0]));
        assume property (@(posedge clk)
            !(b_vector && b_child_live_i[J] && b_child_part_i[J*PW+:PW] > PART_MAX[PW-1:0]));
        assume property (@(posedge clk)
            !(SPAN != 0 && a_vector && a_child_live_i[J] && |(a_child_part_i[J*PW+:PW] & outside[PW-1:0])));
        assume property (@(posedge clk)
            !(SPAN != 0 && b_vector && b_child_live_i[J] && |(b_child_part_i[J*PW+:PW] & outside[PW-1:0])));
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
      assign a_live[p] = a_list[p*EW+EW-1-:MW] != NONE;
      assign b_live[p] = b_list[p*EW+EW-1-:MW] != NONE;
      assign b_upper[p] = b_list[p*EW+2+SW+PIW-1];
    end
  endgenerate

  cp_a_short : cover property (@(posedge clk) a_done && a_live[0] && !a_live[K_MAX-1]);
  cp_b_full : cover property (@(posedge clk) b_done && &b_live && |b_upper && !(&b_upper));
  cp_b_tie : cover property (@(posedge clk)
      b_done && b_live[1] && b_list[0+EW-1-:MW] == b_list[EW+EW-1-:MW]);
  cp_b_back_to_back : cover property (@(posedge clk) b_done && b_done_q[1] && &b_live);

endmodule

// K smallest children of one merge, checked against the inputs of its
// vector. A list entry is live when its metric is not NONE.
module hl_kbest_merge_check #(
    parameter K_MAX = 4,
    parameter LATENCY = 10,
    parameter [`HL_MET_W-1:0] LIST_MAX = 0
) (
    input wire                                         clk,
    input wire                                         first_i,
    input wire                                         active_i,
    input wire [                          K_MAX/2-1:0] parent_live_i,
    input wire [               (K_MAX/2)*`HL_MET_W-1:0] parent_metric_i,
    input wire [            (K_MAX/2)*`HL_CHILDREN-1:0] child_live_i,
    input wire [(K_MAX/2)*`HL_CHILDREN*`HL_PART_W-1:0] child_part_i,
    input wire [ (K_MAX/2)*`HL_CHILDREN*`HL_SYM_W-1:0] child_sym_i,
    input wire [K_MAX*(`HL_MET_W+$clog2(K_MAX)+2+`HL_SYM_W)-1:0] list_i,
    output wire                                        done_o
);

  localparam H = K_MAX / 2;
  localparam C = `HL_CHILDREN;
  localparam N = K_MAX * C;
  localparam MW = `HL_MET_W;
  localparam PW = `HL_PART_W;
  localparam SW = `HL_SYM_W;
  localparam PIW = $clog2(K_MAX);
  localparam KEY_W = MW + PIW + 2;
  localparam EW = KEY_W + SW;
  localparam [MW-1:0] NONE = {MW{1'b1}};

  genvar j;
  genvar e;

  // CHILDREN OF THE PRESENT HALF
  // A level above nss has one child per parent, the parent itself.
  wire [H*C-1:0] half_live;
  wire [H*C*MW-1:0] half_metric;
  wire [H*C*SW-1:0] half_sym;

  generate
    for (j = 0; j < H * C; j = j + 1) begin : g_half
      assign half_live[j] = parent_live_i[j/C] && (active_i ? child_live_i[j] : (j % C == 0));
      assign half_metric[j*MW+:MW] = parent_metric_i[(j/C)*MW+:MW]
          + (active_i ? {{(MW - PW) {1'b0}}, child_part_i[j*PW+:PW]} : {MW{1'b0}});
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

  // Lists leave at most every other cycle, as the halves came in.
  ap_spacing : assert property (@(posedge clk) !(done_o && done_line[LATENCY-3]));

  // LIST ENTRIES
  wire [K_MAX-1:0] live;
  wire [K_MAX*KEY_W-1:0] key;
  wire [K_MAX*(PIW+2)-1:0] index;

  generate
    for (e = 0; e < K_MAX; e = e + 1) begin : g_entry
      wire [MW-1:0] metric = list_i[e*EW+EW-1-:MW];
      wire [SW-1:0] sym = list_i[e*EW+:SW];
      wire [PIW+1:0] at = list_i[e*EW+SW+:PIW+2];

      assign live[e] = metric != NONE;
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

      // The list stays within the metric range of the next level.
      ap_range : assert property (@(posedge clk) !(done_o && live[e] && metric > LIST_MAX));

      // Live entries come first, in strictly ascending order of the key.
      if (e > 0) begin : g_order
        ap_order : assert property (@(posedge clk)
            !(done_o && live[e] && !(live[e-1] && key[(e-1)*KEY_W+:KEY_W] < key[e*KEY_W+:KEY_W])));
      end
    end

    // A live child missing from the list comes after a full list.
    for (j = 0; j < N; j = j + 1) begin : g_child
      wire [KEY_W-1:0] child_key = {ref_metric[j*MW+:MW], j[PIW+1:0]};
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
