`include "hl_defs.vh"

// List properties of hl_kbest_merge as concurrent assertions, for binding in
// simulation. hl_kbest_merge_props.sv proves them at K_MAX = 4 over two
// chained levels.
module hl_kbest_merge_sva #(
    parameter int K_MAX = 16,
    parameter int LATENCY = 10
) (
    input logic                                                    clk,
    input logic                                                    first_i,
    input logic                                                    active_i,
    input logic [                                     K_MAX/2-1:0] parent_live_i,
    input logic [                          (K_MAX/2)*`HL_MET_W-1:0] parent_metric_i,
    input logic [                       (K_MAX/2)*`HL_CHILDREN-1:0] child_live_i,
    input logic [            (K_MAX/2)*`HL_CHILDREN*`HL_PART_W-1:0] child_part_i,
    input logic [             (K_MAX/2)*`HL_CHILDREN*`HL_SYM_W-1:0] child_sym_i,
    input logic [(1<<$clog2(K_MAX))*(`HL_MET_W+1+$clog2(K_MAX)+2+`HL_SYM_W)-1:0] half_list,
    input logic [(1<<$clog2(K_MAX))*(`HL_MET_W+1+$clog2(K_MAX)+2+`HL_SYM_W)-1:0] hold_reg,
    input logic [(1<<$clog2(K_MAX))*(`HL_MET_W+1+$clog2(K_MAX)+2+`HL_SYM_W)-1:0] cross_list,
    input logic [K_MAX*(`HL_MET_W+1+$clog2(K_MAX)+2+`HL_SYM_W)-1:0] list_o
);

  localparam int H = K_MAX / 2;
  localparam int C = `HL_CHILDREN;
  localparam int N = K_MAX * C;
  localparam int MW = `HL_MET_W;
  localparam int PW = `HL_PART_W;
  localparam int SW = `HL_SYM_W;
  localparam int NW = MW + 1;
  localparam int PIW = $clog2(K_MAX);
  localparam int KEY_W = NW + PIW + 2;
  localparam int EW = KEY_W + SW;
  localparam logic [NW-1:0] NONE = '1;

  // Sum of a parent metric and a partial metric, limited to 2^22 - 1
  function automatic logic [MW-1:0] limit_sum(logic [MW-1:0] metric, logic [PW-1:0] part);
    logic [PW:0] sum = (PW + 1)'(metric) + (PW + 1)'(part);
    return (|sum[PW:MW]) ? '1 : sum[MW-1:0];
  endfunction

  // CHILDREN OF THE PRESENT HALF
  logic [H*C-1:0] half_live;
  logic [H*C*MW-1:0] half_metric;
  logic [H*C*SW-1:0] half_sym;

  always_comb begin
    for (int j = 0; j < H * C; j++) begin
      half_live[j] = parent_live_i[j/C] && (active_i ? child_live_i[j] : (j % C == 0));
      half_metric[j*MW+:MW] = limit_sum(parent_metric_i[(j/C)*MW+:MW],
          active_i ? child_part_i[j*PW+:PW] : '0);
      half_sym[j*SW+:SW] = active_i ? child_sym_i[j*SW+:SW] : '0;
    end
  end

  // Live children first and in order of partial metric, as hl_enum delivers
  // them. Vectors that enter during reset may break this and are not checked.
  logic half_sorted;

  always_comb begin
    half_sorted = 1'b1;
    for (int j = 0; j < H * C; j++) begin
      if (active_i && j % C != 0 && child_live_i[j] && !(child_live_i[j-1]
          && child_part_i[(j-1)*PW+:PW] <= child_part_i[j*PW+:PW])) begin
        half_sorted = 1'b0;
      end
    end
  end

  // NETWORK SHAPE
  // Registers of the half tree, and of the cross merge up to cross_list.
  localparam int HP = 1 << $clog2(H);
  localparam int KP = 1 << $clog2(K_MAX);

  function automatic int cross_base();
    int base = 1;
    for (int u = 0; u < $clog2(HP); u++) begin
      int len = (4 << u) > KP ? KP : (4 << u);
      base += 2 * len <= KP ? $clog2(2 * len) : $clog2(KP) + 1;
    end
    return base;
  endfunction

  localparam int CROSS_BASE = cross_base();
  localparam int HALF_REGS = CROSS_BASE / 2;
  localparam int CROSS_REGS = (CROSS_BASE + $clog2(KP) + 1) / 2 - CROSS_BASE / 2;

  // LEAVES
  // Every child of the present half as the network takes it.
  localparam int LEAF_N = HP * C;
  logic [LEAF_N*EW-1:0] leaf;

  always_comb begin
    for (int j = 0; j < LEAF_N; j++) begin
      int p;
      logic live;
      logic [MW-1:0] metric;
      p = j / C;
      if (p < H) begin
        live = parent_live_i[p] && (active_i ? child_live_i[j] : (j % C == 0));
        metric = limit_sum(parent_metric_i[p*MW+:MW], active_i ? child_part_i[j*PW+:PW] : '0);
        leaf[j*EW+:EW] = {live ? {1'b0, metric} : NONE, first_i ? PIW'(p) : PIW'(p + H), 2'(j % C),
                          active_i ? child_sym_i[j*SW+:SW] : SW'(0)};
      end else begin
        leaf[j*EW+:EW] = {NONE, {PIW{1'b1}}, 2'(j % C), SW'(0)};
      end
    end
  end

  // HALF AND CROSS LISTS
  // The children of a parent come sorted by key, each half list holds the
  // KP smallest leaves of its half and the cross merge the KP smallest of
  // both half lists.
  /* verilator lint_off PROCASSINIT */
  logic second = 1'b0;
  logic [HALF_REGS-1:0] leaf_valid = '0;
  logic [CROSS_REGS-1:0] cross_valid = '0;
  /* verilator lint_on PROCASSINIT */
  logic leaf_sorted_q;
  logic leaf_sorted;
  logic first_sorted_line;
  logic cross_sorted;
  logic leaf_second;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LEAF_N*EW-1:0] leaf_q;  // keys only
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LEAF_N*EW-1:0] leaf_rec;
  logic [2*KP*EW-1:0] cross_rec;

  hl_lin_delay #(
      .WIDTH(1 + LEAF_N * EW),
      .DEPTH(1)
  ) u_leaf_first (
      .clk(clk),
      .d_i({half_sorted, leaf}),
      .q_o({leaf_sorted_q, leaf_q})
  );

  hl_lin_delay #(
      .WIDTH(2 + LEAF_N * EW),
      .DEPTH(HALF_REGS)
  ) u_leaf_line (
      .clk(clk),
      .d_i({half_sorted, second, leaf}),
      .q_o({leaf_sorted, leaf_second, leaf_rec})
  );

  hl_lin_delay #(
      .WIDTH(1 + 2 * KP * EW),
      .DEPTH(CROSS_REGS)
  ) u_cross_line (
      .clk(clk),
      .d_i({leaf_sorted && first_sorted_line, half_list, hold_reg}),
      .q_o({cross_sorted, cross_rec})
  );

  always_ff @(posedge clk) begin
    leaf_valid  <= HALF_REGS'({leaf_valid, first_i || second});
    cross_valid <= CROSS_REGS'({cross_valid, leaf_valid[HALF_REGS-1] && leaf_second});
    if (leaf_valid[HALF_REGS-1] && !leaf_second) first_sorted_line <= leaf_sorted;
  end

  for (genvar j = 0; j < LEAF_N; j++) begin : g_leaf_order
    if (j % C != 0) begin : g_next
      ap_leaf_order :
      assert property (@(posedge clk)
          leaf_valid[0] && leaf_sorted_q |-> leaf_q[(j-1)*EW+EW-1-:KEY_W] < leaf_q[j*EW+EW-1-:KEY_W]);
    end
  end

  hl_kbest_topk_sva #(
      .N_IN (LEAF_N),
      .N_OUT(KP),
      .KEY_W(KEY_W),
      .EW   (EW)
  ) u_half_check (
      .clk    (clk),
      .valid_i(leaf_valid[HALF_REGS-1] && leaf_sorted),
      .cand_i (leaf_rec),
      .list_i (half_list)
  );

  hl_kbest_topk_sva #(
      .N_IN (2 * KP),
      .N_OUT(KP),
      .KEY_W(KEY_W),
      .EW   (EW)
  ) u_cross_check (
      .clk    (clk),
      .valid_i(cross_valid[CROSS_REGS-1] && cross_sorted),
      .cand_i (cross_rec),
      .list_i (cross_list)
  );

  // VECTOR RECORD
  // The first half is held for the second. The whole vector is then
  // delayed to its list.
  logic [H*C-1:0] first_live;
  logic [H*C*MW-1:0] first_metric;
  logic [H*C*SW-1:0] first_sym;
  logic first_sorted;
  logic sorted;
  logic [N-1:0] ref_live;
  logic [N*MW-1:0] ref_metric;
  logic [N*SW-1:0] ref_sym;
  logic done;

  always_ff @(posedge clk) begin
    if (first_i) begin
      first_sorted <= half_sorted;
      first_live   <= half_live;
      first_metric <= half_metric;
      first_sym    <= half_sym;
    end
  end

  hl_lin_delay #(
      .WIDTH(1 + N * (1 + MW + SW)),
      .DEPTH(LATENCY - 1)
  ) u_record (
      .clk(clk),
      .d_i({half_sorted && first_sorted, half_live, first_live, half_metric, first_metric,
            half_sym, first_sym}),
      .q_o({sorted, ref_live, ref_metric, ref_sym})
  );

  // There is no reset here, so these start cleared and no list is checked
  // before a vector has passed.
  /* verilator lint_off PROCASSINIT */
  logic [LATENCY-2:0] done_line = '0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    second    <= first_i;
    done_line <= {done_line[LATENCY-3:0], second};
  end

  assign done = done_line[LATENCY-2] && sorted;

  // LIST ENTRIES
  logic [K_MAX-1:0] live;
  logic [K_MAX-1:0] member;
  logic [K_MAX*KEY_W-1:0] key;
  logic [K_MAX*(PIW+2)-1:0] index;

  always_comb begin
    for (int e = 0; e < K_MAX; e++) begin
      live[e] = !list_o[e*EW+EW-1];
      key[e*KEY_W+:KEY_W] = list_o[e*EW+SW+:KEY_W];
      index[e*(PIW+2)+:PIW+2] = list_o[e*EW+SW+:PIW+2];
      member[e] = 1'b0;
      for (int j = 0; j < N; j++) begin
        if (index[e*(PIW+2)+:PIW+2] == (PIW + 2)'(j) && ref_live[j]
            && ref_metric[j*MW+:MW] == list_o[e*EW+EW-2-:MW]
            && ref_sym[j*SW+:SW] == list_o[e*EW+:SW]) begin
          member[e] = 1'b1;
        end
      end
    end
  end

  // Every live entry is a live child with its own metric and symbol.
  ap_member :
  assert property (@(posedge clk) done |-> ((live & ~member) == '0));

  // Live entries come first, in strictly ascending order of the key.
  for (genvar e = 1; e < K_MAX; e++) begin : g_order
    ap_order :
    assert property (@(posedge clk)
        done && live[e] |-> live[e-1] && key[(e-1)*KEY_W+:KEY_W] < key[e*KEY_W+:KEY_W]);
  end

  // A live child missing from the list comes after a full list.
  logic [N-1:0] missed;

  always_comb begin
    for (int j = 0; j < N; j++) begin
      missed[j] = ref_live[j];
      for (int e = 0; e < K_MAX; e++) begin
        if (live[e] && index[e*(PIW+2)+:PIW+2] == (PIW + 2)'(j)) missed[j] = 1'b0;
      end
      if (live[K_MAX-1] && {1'b0, ref_metric[j*MW+:MW], (PIW + 2)'(j)} > key[(K_MAX-1)*KEY_W+:KEY_W])
        missed[j] = 1'b0;
    end
  end

  ap_kept :
  assert property (@(posedge clk) done |-> missed == '0);

endmodule

// A list that holds exactly the N_OUT smallest of N_IN candidates with
// distinct keys, in ascending order. Dead entries take part with key NONE.
module hl_kbest_topk_sva #(
    parameter int N_IN  = 8,
    parameter int N_OUT = 4,
    parameter int KEY_W = 30,
    parameter int EW    = 42
) (
    input logic                clk,
    input logic                valid_i,
    input logic [ N_IN*EW-1:0] cand_i,
    input logic [N_OUT*EW-1:0] list_i
);

  logic [N_OUT-1:0] member;
  logic [ N_IN-1:0] listed;

  always_comb begin
    member = '0;
    listed = '0;
    for (int e = 0; e < N_OUT; e++) begin
      for (int j = 0; j < N_IN; j++) begin
        if (list_i[e*EW+:EW] == cand_i[j*EW+:EW]) begin
          member[e] = 1'b1;
          listed[j] = 1'b1;
        end
      end
    end
  end

  ap_top_member :
  assert property (@(posedge clk) valid_i |-> &member);

  for (genvar e = 1; e < N_OUT; e++) begin : g_order
    ap_top_order :
    assert property (@(posedge clk)
        valid_i |-> list_i[(e-1)*EW+EW-1-:KEY_W] < list_i[e*EW+EW-1-:KEY_W]);
  end

  for (genvar j = 0; j < N_IN; j++) begin : g_kept
    ap_top_kept :
    assert property (@(posedge clk)
        valid_i && !listed[j] |-> cand_i[j*EW+EW-1-:KEY_W] > list_i[(N_OUT-1)*EW+EW-1-:KEY_W]);
  end

endmodule
