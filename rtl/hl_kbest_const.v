// Level constants of the tree search in slot order, three cycles after the vector.
`include "hl_defs.vh"

module hl_kbest_const (
    input  wire                      clk,
    input  wire [   4*`HL_MOD_W-1:0] mods_i,
    input  wire                      presel_i,
    input  wire [    `HL_KSEL_W-1:0] ksel_i,
    input  wire [     `HL_GEO_W-1:0] nss_m1_i,
    input  wire [    `HL_PERM_W-1:0] perm_i,
    input  wire [ 4*`HL_RDIAG_W-1:0] rdiag_i,
    input  wire [6*2*`HL_ROFF_W-1:0] roff_i,
    input  wire [      `HL_YR_W-1:0] yr_i,
    output wire [     4*`HL_G_W-1:0] g_o,       // slot j at 29j, Q15.14
    output wire [   4*`HL_MOD_W-1:0] mod_o,     // slot j at 3j
    output wire [  4*2*`HL_YN_W-1:0] yr_o,      // slot j at 48j, real part low
    output wire [6*2*`HL_ROFF_W-1:0] roff_o,    // pair (j, k), k < j, at 48(j(j-1)/2 + k)
    output wire                      presel_o,
    output wire [    `HL_KSEL_W-1:0] ksel_o,
    output wire [     `HL_GEO_W-1:0] nss_m1_o
);

  localparam SLOTS = 4;
  localparam PAIRS = 6;
  localparam DW = `HL_RDIAG_W;
  localparam OW = `HL_ROFF_W;
  localparam YW = `HL_YN_W;
  localparam AW = `HL_A_W;
  localparam GW = `HL_G_W;
  localparam MODW = `HL_MOD_W;
  localparam GEO_W = `HL_GEO_W;
  localparam FLAGS_W = `HL_KSEL_W + 1;  // presel and ksel
  localparam PAIR_W = $clog2(PAIRS);
  localparam GP_W = DW + AW;
  localparam RND = 10;  // rdiag A in Q.24 to g in Q15.14

  integer                  j;
  integer                  k;
  integer                  p;

  // SLOT ORDER
  // Slot j holds sorted stream nss - 1 - j. Slots at or above nss wrap around
  // and carry values that the levels never use.
  reg     [     GEO_W-1:0] stream         [0:SLOTS-1];
  reg     [    PAIR_W-1:0] pair_index     [0:PAIRS-1];
  reg     [SLOTS*MODW-1:0] mod_c1_next;
  reg     [SLOTS*MODW-1:0] mod_c1_reg;
  reg     [  SLOTS*DW-1:0] rdiag_c1_next;
  reg     [  SLOTS*DW-1:0] rdiag_c1_reg;
  reg     [SLOTS*2*YW-1:0] yr_c1_next;
  reg     [SLOTS*2*YW-1:0] yr_c1_reg;
  reg     [PAIRS*2*OW-1:0] roff_c1_next;
  reg     [PAIRS*2*OW-1:0] roff_c1_reg;
  reg                      presel_c1_next;
  reg                      presel_c1_reg;
  reg     [`HL_KSEL_W-1:0] ksel_c1_next;
  reg     [`HL_KSEL_W-1:0] ksel_c1_reg;
  reg     [     GEO_W-1:0] nss_c1_next;
  reg     [     GEO_W-1:0] nss_c1_reg;

  function automatic [PAIR_W-1:0] pair_of;
    input [GEO_W-1:0] upper;
    input [GEO_W-1:0] lower;
    begin
      case ({
        lower, upper
      })
        4'b00_01: pair_of = 3'd0;
        4'b00_10: pair_of = 3'd1;
        4'b00_11: pair_of = 3'd2;
        4'b01_10: pair_of = 3'd3;
        4'b01_11: pair_of = 3'd4;
        default:  pair_of = 3'd5;
      endcase
    end
  endfunction

  always @(*) begin
    for (j = 0; j < SLOTS; j = j + 1) begin
      stream[j] = nss_m1_i - j[1:0];
      mod_c1_next[MODW*j+:MODW] = mods_i[perm_i[2*stream[j]+:2]*`HL_MOD_W+:`HL_MOD_W];
      rdiag_c1_next[j*DW+:DW] = rdiag_i[stream[j]*DW+:DW];
      yr_c1_next[j*2*YW+:2*YW] = yr_i[stream[j]*2*YW+:2*YW];
    end
    p = 0;
    for (j = 1; j < SLOTS; j = j + 1) begin
      for (k = 0; k < j; k = k + 1) begin
        pair_index[p] = pair_of(stream[k], stream[j]);
        roff_c1_next[p*2*OW+:2*OW] = roff_i[pair_index[p]*2*OW+:2*OW];
        p = p + 1;
      end
    end
    presel_c1_next = presel_i;
    ksel_c1_next = ksel_i;
    nss_c1_next = nss_m1_i;
  end

  always @(posedge clk) begin
    mod_c1_reg    <= mod_c1_next;
    rdiag_c1_reg  <= rdiag_c1_next;
    yr_c1_reg     <= yr_c1_next;
    roff_c1_reg   <= roff_c1_next;
    presel_c1_reg <= presel_c1_next;
    ksel_c1_reg   <= ksel_c1_next;
    nss_c1_reg    <= nss_c1_next;
  end

  // MODULATION SCALE
  wire [SLOTS*AW-1:0] a_slot;
  genvar s;

  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_const
      wire [`HL_INVA_W-2:0] ia_unused;
      wire [`HL_A2M_W-1:0] a2m_unused;
      wire [`HL_A2E_W-1:0] a2e_unused;
      wire [`HL_HALF_W-1:0] half_unused;
      wire bpsk_unused;

      hl_lin_const #(
          .HALF_W(`HL_HALF_W)
      ) u_const (
          .mod_i (mod_c1_reg[MODW*s+:MODW]),
          .a_o   (a_slot[s*AW+:AW]),
          .ia_o  (ia_unused),
          .a2m_o (a2m_unused),
          .a2e_o (a2e_unused),
          .half_o(half_unused),
          .bpsk_o(bpsk_unused)
      );

      wire unused_const = ^{ia_unused, a2m_unused, a2e_unused, half_unused, bpsk_unused};
    end
  endgenerate

  // PRODUCTS
  reg [SLOTS*GP_W-1:0] gprod_c2_next;
  reg [SLOTS*GP_W-1:0] gprod_c2_reg;
  reg [SLOTS*MODW-1:0] mod_c2_next;
  reg [SLOTS*MODW-1:0] mod_c2_reg;
  reg [SLOTS*2*YW-1:0] yr_c2_next;
  reg [SLOTS*2*YW-1:0] yr_c2_reg;
  reg [PAIRS*2*OW-1:0] roff_c2_next;
  reg [PAIRS*2*OW-1:0] roff_c2_reg;
  reg [   FLAGS_W-1:0] flags_c2_next;
  reg [   FLAGS_W-1:0] flags_c2_reg;
  reg [     GEO_W-1:0] nss_c2_next;
  reg [     GEO_W-1:0] nss_c2_reg;

  always @(*) begin
    for (j = 0; j < SLOTS; j = j + 1) begin
      gprod_c2_next[j*GP_W+:GP_W] = rdiag_c1_reg[j*DW+:DW] * a_slot[j*AW+:AW];
    end
    mod_c2_next = mod_c1_reg;
    yr_c2_next = yr_c1_reg;
    roff_c2_next = roff_c1_reg;
    flags_c2_next = {presel_c1_reg, ksel_c1_reg};
    nss_c2_next = nss_c1_reg;
  end

  always @(posedge clk) begin
    gprod_c2_reg <= gprod_c2_next;
    mod_c2_reg   <= mod_c2_next;
    yr_c2_reg    <= yr_c2_next;
    roff_c2_reg  <= roff_c2_next;
    flags_c2_reg <= flags_c2_next;
    nss_c2_reg   <= nss_c2_next;
  end

  // ROUNDING
  // rdiag below 2^23 times A at most 2^16 keeps g below 2^29.
  reg [SLOTS*GW-1:0] g_c3_next;
  reg [SLOTS*GW-1:0] g_c3_reg;
  reg [SLOTS*MODW-1:0] mod_c3_next;
  reg [SLOTS*MODW-1:0] mod_c3_reg;
  reg [SLOTS*2*YW-1:0] yr_c3_next;
  reg [SLOTS*2*YW-1:0] yr_c3_reg;
  reg [PAIRS*2*OW-1:0] roff_c3_next;
  reg [PAIRS*2*OW-1:0] roff_c3_reg;
  reg [FLAGS_W-1:0] flags_c3_next;
  reg [FLAGS_W-1:0] flags_c3_reg;
  reg [GEO_W-1:0] nss_c3_next;
  reg [GEO_W-1:0] nss_c3_reg;
  reg [GP_W-1:0] gsum;

  always @(*) begin
    for (j = 0; j < SLOTS; j = j + 1) begin
      gsum = gprod_c2_reg[j*GP_W+:GP_W] + ({{(GP_W - 1) {1'b0}}, 1'b1} << (RND - 1));
      g_c3_next[j*GW+:GW] = gsum[RND+:GW];
    end
    mod_c3_next = mod_c2_reg;
    yr_c3_next = yr_c2_reg;
    roff_c3_next = roff_c2_reg;
    flags_c3_next = flags_c2_reg;
    nss_c3_next = nss_c2_reg;
  end

  always @(posedge clk) begin
    g_c3_reg     <= g_c3_next;
    mod_c3_reg   <= mod_c3_next;
    yr_c3_reg    <= yr_c3_next;
    roff_c3_reg  <= roff_c3_next;
    flags_c3_reg <= flags_c3_next;
    nss_c3_reg   <= nss_c3_next;
  end

  wire unused_gsum = ^{gsum[RND-1:0], gsum[GP_W-1:RND+GW]};

  assign g_o = g_c3_reg;
  assign mod_o = mod_c3_reg;
  assign yr_o = yr_c3_reg;
  assign roff_o = roff_c3_reg;
  assign presel_o = flags_c3_reg[`HL_KSEL_W];
  assign ksel_o = flags_c3_reg[`HL_KSEL_W-1:0];
  assign nss_m1_o = nss_c3_reg;

endmodule
