// Merge of the sorted child lists of one level into its K_MAX smallest keys.
`include "hl_defs.vh"

module hl_kbest_merge #(
    parameter K_MAX   = 16,
    parameter LATENCY = 10   // first half in to list out, at least the network depth
) (
    input wire clk,
    input wire first_i,  // first half of a vector
    input wire active_i,  // level of a used stream
    input wire [K_MAX/2-1:0] parent_live_i,
    input wire [(K_MAX/2)*`HL_MET_W-1:0] parent_metric_i,
    input wire [(K_MAX/2)*`HL_CHILDREN-1:0] child_live_i,
    input wire [(K_MAX/2)*`HL_CHILDREN*`HL_PART_W-1:0] child_part_i,
    input wire [(K_MAX/2)*`HL_CHILDREN*`HL_SYM_W-1:0] child_sym_i,
    output wire [K_MAX*(`HL_MET_W+1+$clog2(
K_MAX
)+2+`HL_SYM_W)-1:0] list_o  // {dead, metric, parent, rank, symbol}
);

  localparam H = K_MAX / 2;
  localparam C = `HL_CHILDREN;
  localparam MW = `HL_MET_W;
  localparam PW = `HL_PART_W;
  localparam NW = MW + 1;  // metric of the network, top bit set for a dead entry
  localparam PIW = $clog2(K_MAX);
  localparam KEY_W = NW + PIW + 2;
  localparam EW = KEY_W + `HL_SYM_W;
  localparam HP = 1 << $clog2(H);
  localparam KP = 1 << $clog2(K_MAX);
  localparam HALF_LEVELS = $clog2(HP);
  localparam [NW-1:0] NONE = {NW{1'b1}};
  localparam [MW-1:0] MET_MAX = {MW{1'b1}};

  // TREE SHAPE
  function integer group_len;
    input integer level;
    begin
      group_len = 4 << level;
      if (group_len > KP) group_len = KP;
    end
  endfunction

  function integer level_stages;
    input integer level;
    begin
      if (2 * group_len(level) <= KP) begin
        level_stages = $clog2(2 * group_len(level));
      end else begin
        level_stages = $clog2(KP) + 1;
      end
    end
  endfunction

  function integer stage_base;
    input integer level;
    integer u;
    begin
      stage_base = 1;
      for (u = 0; u < level; u = u + 1) begin
        stage_base = stage_base + level_stages(u);
      end
    end
  endfunction

  localparam CROSS_BASE = stage_base(HALF_LEVELS);
  localparam LAST_STAGE = CROSS_BASE + $clog2(KP);
  localparam TAIL_REG = (LAST_STAGE % 2 == 0) ? 1 : 0;
  localparam DEPTH = 1 + (LAST_STAGE + 1) / 2 + TAIL_REG;
  localparam PAD = LATENCY - DEPTH;

  genvar p;
  genvar c;
  genvar v;

  // ACCUMULATED METRICS
  // A level above nss passes each parent on as its child 0 with a zero partial
  // metric, so the list goes through in order and with the same delay. Sums
  // are limited before the network, so that limited children order by
  // parent and rank.
  wire [HP*C*EW-1:0] leaf;

  generate
    for (p = 0; p < HP; p = p + 1) begin : g_parent
      for (c = 0; c < C; c = c + 1) begin : g_child
        if (p < H) begin : g_used
          wire live = parent_live_i[p] & (active_i ? child_live_i[p*C+c] : (c == 0));
          wire [PW-1:0] part = active_i ? child_part_i[(p*C+c)*PW+:PW] : {PW{1'b0}};
          wire [PW:0] sum = {{(PW + 1 - MW) {1'b0}}, parent_metric_i[p*MW+:MW]} + {1'b0, part};
          wire [MW-1:0] limited = (|sum[PW:MW]) ? MET_MAX : sum[MW-1:0];
          wire [NW-1:0] metric = live ? {1'b0, limited} : NONE;
          wire [PIW-1:0] parent = first_i ? p[PIW-1:0] : p[PIW-1:0] + H[PIW-1:0];
          wire [`HL_SYM_W-1:0] sym = active_i ? child_sym_i[(p*C+c)*`HL_SYM_W+:`HL_SYM_W]
              : {`HL_SYM_W{1'b0}};
          assign leaf[(p*C+c)*EW+:EW] = {metric, parent, c[1:0], sym};
        end else begin : g_pad
          assign leaf[(p*C+c)*EW+:EW] = {NONE, {PIW{1'b1}}, c[1:0], {`HL_SYM_W{1'b0}}};
        end
      end
    end
  endgenerate

  // HALF TREE
  generate
    for (v = 0; v < HALF_LEVELS; v = v + 1) begin : g_half
      localparam GIN = HP >> v;
      localparam NIN = group_len(v);
      localparam NOUT = group_len(v + 1);
      wire [GIN*NIN*EW-1:0] data_in;
      wire [(GIN/2)*NOUT*EW-1:0] data_out;
      wire tag_in;
      wire tag_out;

      if (v == 0) begin : g_leaf
        assign data_in = leaf;
        assign tag_in  = first_i;
      end else begin : g_link
        assign data_in = g_half[v-1].data_out;
        assign tag_in  = g_half[v-1].tag_out;
      end

      hl_kbest_mlevel #(
          .GROUPS(GIN),
          .N     (NIN),
          .T     (KP),
          .KEY_W (KEY_W),
          .EW    (EW),
          .STAGE0(stage_base(v))
      ) u_level (
          .clk   (clk),
          .tag_i (tag_in),
          .data_i(data_in),
          .tag_o (tag_out),
          .data_o(data_out)
      );
    end
  endgenerate

  // HALVES
  // The first half waits one cycle for the second, whose network output
  // meets it in the cross merge.
  wire [KP*EW-1:0] half_list = g_half[HALF_LEVELS-1].data_out;
  wire half_first = g_half[HALF_LEVELS-1].tag_out;
  reg [KP*EW-1:0] hold_reg;
  reg [KP*EW-1:0] hold_next;

  always @(*) begin
    hold_next = half_first ? half_list : hold_reg;
  end

  always @(posedge clk) begin
    hold_reg <= hold_next;
  end

  wire [KP*EW-1:0] cross_list;
  wire cross_tag_unused;

  hl_kbest_mlevel #(
      .GROUPS(2),
      .N     (KP),
      .T     (KP),
      .KEY_W (KEY_W),
      .EW    (EW),
      .STAGE0(CROSS_BASE)
  ) u_cross (
      .clk   (clk),
      .tag_i (half_first),
      .data_i({half_list, hold_reg}),
      .tag_o (cross_tag_unused),
      .data_o(cross_list)
  );

  // OUTPUT ALIGNMENT
  wire [K_MAX*EW-1:0] tail_list;

  generate
    if (TAIL_REG) begin : g_tail
      reg [K_MAX*EW-1:0] tail_reg;
      reg [K_MAX*EW-1:0] tail_next;

      always @(*) begin
        tail_next = cross_list[K_MAX*EW-1:0];
      end

      always @(posedge clk) begin
        tail_reg <= tail_next;
      end

      assign tail_list = tail_reg;
    end else begin : g_direct
      assign tail_list = cross_list[K_MAX*EW-1:0];
    end

    if (KP > K_MAX) begin : g_cut
      wire unused_cut = ^cross_list[KP*EW-1:K_MAX*EW];
    end

    if (PAD > 0) begin : g_pad
      hl_lin_delay #(
          .WIDTH(K_MAX * EW),
          .DEPTH(PAD)
      ) u_pad (
          .clk(clk),
          .d_i(tail_list),
          .q_o(list_o)
      );
    end else begin : g_nopad
      assign list_o = tail_list;
    end
  endgenerate

endmodule
