// One level of the tree search below the root: residuals, children, merge and path gather.
`include "hl_defs.vh"
`include "hl_enum.vh"

module hl_kbest_level #(
    parameter K_MAX = 16,
    parameter SLOT  = 1,   // pipeline slot, sorted stream nss - 1 - SLOT
    parameter LAST  = 0    // paths leave in sorted stream order
) (
    input wire clk,
    input wire rst_n,
    input wire valid_i,  // one cycle before the parents
    input wire [2*`HL_YN_W-1:0] yr_i,  // level constants, with valid_i
    input wire [SLOT*2*`HL_PJ_W-1:0] coef_i,
    input wire [`HL_G_W-1:0] g_i,
    input wire [(SLOT+1)*`HL_MOD_W-1:0] mod_i,
    input wire [`HL_KSEL_W-1:0] ksel_i,
    input wire active_i,
    input wire [`HL_GEO_W-1:0] nss_m1_i,
    input wire [K_MAX-1:0] parent_live_i,  // held for two cycles
    input wire [K_MAX*`HL_MET_W-1:0] parent_metric_i,
    input wire [K_MAX*SLOT*`HL_SYM_W-1:0] parent_path_i,
    output wire valid_o,  // one cycle before the list
    output wire [K_MAX-1:0] list_live_o,
    output wire [K_MAX*`HL_MET_W-1:0] list_metric_o,
    output wire [K_MAX*(LAST ? 4 : SLOT+1)*`HL_SYM_W-1:0] list_path_o
);

  localparam H = K_MAX / 2;
  localparam C = `HL_CHILDREN;
  localparam MW = `HL_MET_W;
  localparam SW = `HL_SYM_W;
  localparam RW = `HL_PJ_W;
  localparam YW = `HL_YN_W;
  localparam PIW = $clog2(K_MAX);
  localparam EW = MW + 1 + PIW + 2 + SW;
  localparam IN_W = SLOT * SW;
  localparam OUT_SYMS = LAST ? 4 : SLOT + 1;
  localparam OUT_W = OUT_SYMS * SW;
  localparam RESID_LAT = 2;
  localparam LEVEL_LAT = 25;
  localparam MERGE_LAT = LEVEL_LAT - 1 - RESID_LAT - `HL_ENUM_LAT;
  localparam CHILD_AT = RESID_LAT + `HL_ENUM_LAT;
  localparam GATHER_AT = LEVEL_LAT - 1;
  localparam PIPE = LEVEL_LAT + 1;
  localparam CONST_W = 2 * YW + SLOT * 2 * RW + `HL_G_W + (SLOT + 1) * `HL_MOD_W + `HL_KSEL_W + 1
      + `HL_GEO_W;
  localparam MET_LINE_W = H * (MW + 1) + 1;
  localparam PATH_LINE_W = H * IN_W + `HL_KSEL_W + `HL_GEO_W;

  integer e;
  integer q;
  genvar i;

  // VALID PIPE
  // Bit k is the valid of the cycle k - 1 after the first half of the parents.
  reg  [PIPE-1:1] valid_reg;
  reg  [PIPE-1:1] valid_next;
  wire [PIPE-1:0] vld = {valid_reg, valid_i};

  always @(*) begin
    valid_next = vld[PIPE-2:0];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {(PIPE - 1) {1'b0}};
    end else begin
      valid_reg <= valid_next;
    end
  end

  assign valid_o = vld[PIPE-1];

  // LEVEL CONSTANTS
  reg [CONST_W-1:0] const_reg;
  reg [CONST_W-1:0] const_next;

  always @(*) begin
    const_next = valid_i ? {yr_i, coef_i, g_i, mod_i, ksel_i, active_i, nss_m1_i} : const_reg;
  end

  always @(posedge clk) begin
    const_reg <= const_next;
  end

  wire [2*YW-1:0] yr;
  wire [SLOT*2*RW-1:0] coef;
  wire [`HL_G_W-1:0] g;
  wire [(SLOT+1)*`HL_MOD_W-1:0] mods;
  wire [`HL_KSEL_W-1:0] ksel;
  wire active;
  wire [`HL_GEO_W-1:0] nss_m1;

  assign {yr, coef, g, mods, ksel, active, nss_m1} = const_reg;

  // Half PAM sizes of the slots above, for the levels of the parent symbols.
  wire [SLOT*`HL_HALF_W-1:0] half;
  wire [SLOT-1:0] bpsk;

  generate
    for (i = 0; i < SLOT; i = i + 1) begin : g_const
      wire [`HL_A_W-1:0] a_unused;
      wire [`HL_INVA_W-2:0] ia_unused;
      wire [`HL_A2M_W-1:0] a2m_unused;
      wire [`HL_A2E_W-1:0] a2e_unused;

      hl_lin_const #(
          .HALF_W(`HL_HALF_W)
      ) u_const (
          .mod_i (mods[i*`HL_MOD_W+:`HL_MOD_W]),
          .a_o   (a_unused),
          .ia_o  (ia_unused),
          .a2m_o (a2m_unused),
          .a2e_o (a2e_unused),
          .half_o(half[i*`HL_HALF_W+:`HL_HALF_W]),
          .bpsk_o(bpsk[i])
      );

      wire unused_const = ^{a_unused, ia_unused, a2m_unused, a2e_unused};
    end
  endgenerate

  // PARENT HALVES
  // The first half of the parents enters in the first cycle of the vector and
  // the second half in the next.
  wire first = vld[1];
  reg [H-1:0] half_live;
  reg [H*MW-1:0] half_metric;
  reg [H*IN_W-1:0] half_path;

  always @(*) begin
    if (first) begin
      half_live   = parent_live_i[0+:H];
      half_metric = parent_metric_i[0+:H*MW];
      half_path   = parent_path_i[0+:H*IN_W];
    end else begin
      half_live   = parent_live_i[H+:H];
      half_metric = parent_metric_i[H*MW+:H*MW];
      half_path   = parent_path_i[H*IN_W+:H*IN_W];
    end
  end

  // CHILD ENUMERATION
  // The level bus is due with the first residual. Only the root preselects.
  localparam LEVEL_WAIT = RESID_LAT - `HL_ENUM_LEVEL_LAT;
  wire [`HL_G_W+`HL_MOD_W-1:0] level_in;

  generate
    if (LEVEL_WAIT > 0) begin : g_level_wait
      hl_lin_delay #(
          .WIDTH(`HL_G_W + `HL_MOD_W),
          .DEPTH(LEVEL_WAIT)
      ) u_level_delay (
          .clk(clk),
          .d_i({mods[SLOT*`HL_MOD_W+:`HL_MOD_W], g}),
          .q_o(level_in)
      );
    end else begin : g_level_now
      assign level_in = {mods[SLOT*`HL_MOD_W+:`HL_MOD_W], g};
    end
  endgenerate

  wire [`HL_ELV_W-1:0] level_bus;

  hl_enum_level u_enum_level (
      .clk    (clk),
      .g_i    (level_in[0+:`HL_G_W]),
      .mod_i  (level_in[`HL_G_W+:`HL_MOD_W]),
      .level_o(level_bus)
  );

  wire [H*C-1:0] child_live;
  wire [H*C*`HL_PART_W-1:0] child_part;
  wire [H*C*SW-1:0] child_sym;

  generate
    for (i = 0; i < H; i = i + 1) begin : g_parent
      wire [`HL_B_W-1:0] b_re;
      wire [`HL_B_W-1:0] b_im;

      hl_kbest_resid #(
          .SLOT(SLOT)
      ) u_resid (
          .clk   (clk),
          .path_i(half_path[i*IN_W+:IN_W]),
          .half_i(half),
          .bpsk_i(bpsk),
          .coef_i(coef),
          .yr_i  (yr),
          .b_re_o(b_re),
          .b_im_o(b_im)
      );

      hl_enum_child u_enum (
          .clk    (clk),
          .b_re_i (b_re),
          .b_im_i (b_im),
          .level_i(level_bus),
          .live_o (child_live[i*C+:C]),
          .part_o (child_part[i*C*`HL_PART_W+:C*`HL_PART_W]),
          .sym_o  (child_sym[i*C*SW+:C*SW])
      );
    end
  endgenerate

  // PARENT METRICS
  wire [MET_LINE_W-1:0] met_line;

  hl_lin_rdelay #(
      .WIDTH(MET_LINE_W),
      .DEPTH(CHILD_AT)
  ) u_metric_rdelay (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  ({active, half_live, half_metric}),
      .q_o  (met_line)
  );

  // MERGE
  wire [K_MAX*EW-1:0] merged;

  hl_kbest_merge #(
      .K_MAX  (K_MAX),
      .LATENCY(MERGE_LAT)
  ) u_merge (
      .clk            (clk),
      .first_i        (vld[CHILD_AT+1]),
      .active_i       (met_line[MET_LINE_W-1]),
      .parent_live_i  (met_line[H*MW+:H]),
      .parent_metric_i(met_line[0+:H*MW]),
      .child_live_i   (child_live),
      .child_part_i   (child_part),
      .child_sym_i    (child_sym),
      .list_o         (merged)
  );

  // PARENT PATHS
  // The first half leaves the delay line one cycle before the gather and is held.
  wire [PATH_LINE_W-1:0] path_line;

  hl_lin_rdelay #(
      .WIDTH(PATH_LINE_W),
      .DEPTH(GATHER_AT - 1)
  ) u_path_rdelay (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  ({ksel, nss_m1, half_path}),
      .q_o  (path_line)
  );

  reg [H*IN_W-1:0] path_hold_reg;
  reg [H*IN_W-1:0] path_hold_next;

  always @(*) begin
    path_hold_next = vld[GATHER_AT] ? path_line[0+:H*IN_W] : path_hold_reg;
  end

  always @(posedge clk) begin
    path_hold_reg <= path_hold_next;
  end

  wire [K_MAX*IN_W-1:0] parent_paths = {path_line[0+:H*IN_W], path_hold_reg};
  wire [`HL_KSEL_W-1:0] ksel_gather = path_line[H*IN_W+`HL_GEO_W+:`HL_KSEL_W];
  wire [`HL_GEO_W-1:0] nss_gather = path_line[H*IN_W+:`HL_GEO_W];

  // GATHER
  reg [K_MAX-1:0] live_reg;
  reg [K_MAX-1:0] live_next;
  reg [K_MAX*MW-1:0] metric_reg;
  reg [K_MAX*MW-1:0] metric_next;
  reg [K_MAX*OUT_W-1:0] path_reg;
  reg [K_MAX*OUT_W-1:0] path_next;
  reg [MW:0] entry_metric;
  reg [PIW-1:0] entry_parent;
  reg [SW-1:0] entry_sym;
  reg [IN_W-1:0] entry_above;
  reg [4*SW-1:0] entry_slots;
  reg [OUT_W-1:0] entry_path;
  reg entry_live;
  reg [`HL_GEO_W-1:0] slot_of;

  always @(*) begin
    live_next   = live_reg;
    metric_next = metric_reg;
    path_next   = path_reg;
    for (e = 0; e < K_MAX; e = e + 1) begin
      entry_metric = merged[e*EW+PIW+2+SW+:MW+1];
      entry_parent = merged[e*EW+2+SW+:PIW];
      entry_sym = merged[e*EW+:SW];
      entry_above = {IN_W{1'b0}};
      for (q = 0; q < K_MAX; q = q + 1) begin
        entry_above = entry_above
            | (parent_paths[q*IN_W+:IN_W] & {IN_W{entry_parent == q[PIW-1:0]}});
      end
      entry_slots = {4 * SW{1'b0}};
      entry_slots[0+:(SLOT+1)*SW] = {entry_sym, entry_above};
      if (LAST) begin
        // A build with fewer streams ends its search early and keeps the
        // paths of the streams it lacks at zero.
        for (q = 0; q < OUT_SYMS; q = q + 1) begin
          slot_of = nss_gather - q[1:0];
          if (q <= nss_gather && q <= SLOT) begin
            entry_path[q*SW+:SW] = entry_slots[slot_of*SW+:SW];
          end else begin
            entry_path[q*SW+:SW] = {SW{1'b0}};
          end
        end
      end else begin
        entry_path = entry_slots[0+:OUT_W];
      end
      entry_live = !entry_metric[MW] && ((e >> 2) <= ksel_gather);
      if (vld[GATHER_AT+1]) begin
        live_next[e] = entry_live;
        metric_next[e*MW+:MW] = entry_live ? entry_metric[MW-1:0] : {MW{1'b0}};
        path_next[e*OUT_W+:OUT_W] = entry_live ? entry_path : {OUT_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    live_reg   <= live_next;
    metric_reg <= metric_next;
    path_reg   <= path_next;
  end

  assign list_live_o   = live_reg;
  assign list_metric_o = metric_reg;
  assign list_path_o   = path_reg;

endmodule
