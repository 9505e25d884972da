// Admission decision and bank rules for received vectors.
`include "hl_defs.vh"

module hl_rot_admit #(
    parameter BANK_TONES = 2048
) (
    input wire clk,
    input wire rst_n,

    input  wire                      s_rx_tvalid,
    output wire                      s_rx_tready,
    input  wire [`HL_RX_TUSER_W-1:0] s_rx_tuser,
    input  wire                      s_rx_tlast,

    input  wire [       `HL_MW_W-1:0] mode_next_i,
    input  wire [       `HL_MW_W-1:0] mode_active_i,
    output wire                       sop_admit_o,
    input  wire [`HL_SWAP_WAIT_W-1:0] swap_wait_i,

    input  wire [2*`HL_BANK_ST_W-1:0] bank_state_i,
    input  wire [ 2*`HL_SET_ID_W-1:0] bank_set_i,
    input  wire [    2*`HL_GEO_W-1:0] bank_nss_m1_i,
    input  wire [    2*`HL_GEO_W-1:0] bank_nrx_m1_i,
    output wire                       swap_o,
    output wire                       swap_bank_o,
    output wire [                1:0] free_o,
    output wire                       adm_tagged_o,
    output wire                       adm_bank_o,
    output wire                       q_rd_o,
    output wire                       q_bank_o,
    output wire [     `HL_TONE_W-1:0] q_tone_o,

    input  wire                 sent_i,
    output wire                 adm_any_o,
    output wire                 adm_tree_o,
    output wire [`HL_CTX_W-1:0] adm_ctx_o,

    output wire ev_discard_o,
    output wire ev_flag_o,
    output wire ev_giveup_o
);

  localparam ST_W = `HL_BANK_ST_W;
  localparam SET_W = `HL_SET_ID_W;
  localparam GEO_W = `HL_GEO_W;
  localparam CNT_W = `HL_CNT_W;
  localparam GAP_W = 7;
  localparam WAIT_W = `HL_SWAP_WAIT_W;
  localparam [CNT_W-1:0] LIMIT_LIN = `HL_LIMIT_LIN;
  localparam [CNT_W-1:0] LIMIT_TREE = `HL_LIMIT_TREE;
  localparam [GAP_W-1:0] GAP_LOAD = `HL_GAP_TREE_LIN - 1;
  localparam [`HL_TONE_W:0] TONES = BANK_TONES[`HL_TONE_W:0];
  localparam [SET_W-1:0] OLDER_MAX = 4'd8;

  // BEAT FIELDS
  wire [`HL_TONE_W-1:0] tone = s_rx_tuser[`HL_RX_TONE_LSB+:`HL_TONE_W];
  wire sop = s_rx_tuser[`HL_RX_SOP_BIT];
  wire swap = s_rx_tuser[`HL_RX_SWAP_BIT];
  wire [SET_W-1:0] set_id = s_rx_tuser[`HL_RX_SET_LSB+:SET_W];

  // CONTROL STATE
  reg live_reg;  // rst_n was high in the previous cycle
  reg live_next;
  reg taken_reg;  // a beat was accepted in the previous cycle
  reg taken_next;
  reg first_reg;  // the next beat starts a symbol
  reg first_next;
  reg [CNT_W-1:0] count_reg;  // vectors accepted and not yet sent
  reg [CNT_W-1:0] count_next;
  reg [GAP_W-1:0] gap_reg;  // cycles left before a linear beat may pass
  reg [GAP_W-1:0] gap_next;
  reg [WAIT_W-1:0] wait_reg;  // cycles the presented beat has waited under rule 3
  reg [WAIT_W-1:0] wait_next;
  reg [`HL_SEQ_W-1:0] seq_reg;
  reg [`HL_SEQ_W-1:0] seq_next;

  // CLASS
  wire first = first_reg | sop;
  wire [`HL_MW_W-1:0] mode = sop ? mode_next_i : mode_active_i;
  wire tree = mode[`HL_MW_DET_LSB+:`HL_DET_W] == `HL_DET_KBEST;
  wire room_lin = (count_reg < LIMIT_LIN) & (gap_reg == {GAP_W{1'b0}});
  wire room_tree = count_reg < LIMIT_TREE;
  wire room = tree ? room_tree : room_lin;

  // BANK MATCH
  reg [1:0] reading_hit;
  reg [1:0] ready_hit;
  reg [1:0] ready_older;
  reg [1:0] ready_newer;
  reg [ST_W-1:0] state;
  reg [SET_W-1:0] age;
  integer b;

  always @(*) begin
    for (b = 0; b < 2; b = b + 1) begin
      state = bank_state_i[ST_W*b+:ST_W];
      age = set_id - bank_set_i[SET_W*b+:SET_W];
      reading_hit[b] = (state == `HL_BANK_READING) & (age == {SET_W{1'b0}});
      ready_hit[b] = (state == `HL_BANK_READY) & (age == {SET_W{1'b0}});
      ready_older[b] = (state == `HL_BANK_READY) & (age != {SET_W{1'b0}}) & (age <= OLDER_MAX);
      ready_newer[b] = (state == `HL_BANK_READY) & (age > OLDER_MAX);
    end
  end

  // WAIT COMPARE
  // A prefix tree of greater and equal flags. Mapped as written, a >= b
  // became a ripple chain of 16 majority cells on the path from swap_wait_i
  // to swap_o and the admission outputs, which left that path short of the
  // neighbouring units' share of the cycle.
  function automatic at_least;
    input [WAIT_W-1:0] count;
    input [WAIT_W-1:0] limit;
    reg [WAIT_W-1:0] gt;
    reg [WAIT_W-1:0] eq;
    integer span;
    integer i;
    begin
      gt = count & ~limit;
      eq = ~(count ^ limit);
      for (span = 1; span < WAIT_W; span = span * 2) begin
        for (i = WAIT_W - 1; i >= span; i = i - 1) begin
          gt[i] = gt[i] | (eq[i] & gt[i-span]);
          eq[i] = eq[i] & eq[i-span];
        end
      end
      at_least = gt[WAIT_W-1] | eq[WAIT_W-1];
    end
  endfunction

  // BANK RULES
  wire rule_read = |reading_hit;
  wire rule_swap = ~rule_read & first & (|ready_hit);
  wire to_bank = rule_read | rule_swap;
  wire bank = rule_read ? reading_hit[1] : ~ready_hit[0];
  wire rule_wait = first & swap & ~rule_read & ~(|ready_hit);
  wire timeout = (swap_wait_i != {WAIT_W{1'b0}}) & at_least(wait_reg, swap_wait_i);
  wire giveup = rule_wait & ((|ready_newer) | timeout);
  wire hold = rule_wait & ~giveup;

  // HANDSHAKE
  // The rule-3 wait counts, and frees older ready banks, in every cycle the
  // beat is presented, also when the credit limit, the gap or the previous
  // transfer holds it as well.
  wire present = rst_n & live_reg & s_rx_tvalid;
  wire waiting = present & rule_wait;
  assign s_rx_tready = rst_n & live_reg & ~taken_reg & room & ~hold;
  wire accept = s_rx_tvalid & s_rx_tready;
  wire out_of_range = {1'b0, tone} >= TONES;

  assign sop_admit_o = accept & sop;
  assign swap_o = accept & rule_swap;
  assign swap_bank_o = bank;
  assign free_o = waiting ? ready_older : 2'b00;
  assign adm_tagged_o = accept & to_bank;
  assign adm_bank_o = bank;
  assign q_rd_o = accept & to_bank & ~out_of_range;
  assign q_bank_o = bank;
  assign q_tone_o = tone;
  assign adm_any_o = accept;
  assign adm_tree_o = accept & tree;
  assign ev_discard_o = |free_o;
  assign ev_flag_o = accept & ((sop & ~first_reg) | (swap & ~first));
  assign ev_giveup_o = accept & giveup;

  // VECTOR CONTEXT
  reg [`HL_CTX_W-1:0] ctx;

  always @(*) begin
    ctx = {`HL_CTX_W{1'b0}};
    ctx[`HL_CTX_TONE_LSB+:`HL_TONE_W] = tone;
    ctx[`HL_CTX_SOP_BIT] = sop;
    ctx[`HL_CTX_TLAST_BIT] = s_rx_tlast;
    ctx[`HL_CTX_ERR_BIT] = ~to_bank | out_of_range;
    ctx[`HL_CTX_BANK_BIT] = to_bank & bank;
    ctx[`HL_CTX_TAGGED_BIT] = to_bank;
    ctx[`HL_CTX_MW_LSB+:`HL_MW_W] = mode;
    if (to_bank) begin
      ctx[`HL_CTX_NSS_LSB+:GEO_W] = bank_nss_m1_i[GEO_W*bank+:GEO_W];
      ctx[`HL_CTX_NRX_LSB+:GEO_W] = bank_nrx_m1_i[GEO_W*bank+:GEO_W];
    end
    ctx[`HL_CTX_SEQ_LSB+:`HL_SEQ_W] = seq_reg;
  end

  assign adm_ctx_o = ctx;

  // STATE UPDATE
  always @(*) begin
    live_next  = 1'b1;
    taken_next = accept;
    first_next = accept ? s_rx_tlast : first_reg;
    count_next = count_reg + {{(CNT_W - 1) {1'b0}}, accept} - {{(CNT_W - 1) {1'b0}}, sent_i};
    if (accept & tree) begin
      gap_next = GAP_LOAD;
    end else if (gap_reg != {GAP_W{1'b0}}) begin
      gap_next = gap_reg - 1'b1;
    end else begin
      gap_next = gap_reg;
    end
    if (waiting & ~accept) begin
      wait_next = (&wait_reg) ? wait_reg : wait_reg + 1'b1;
    end else begin
      wait_next = {WAIT_W{1'b0}};
    end
    seq_next = seq_reg + {{(`HL_SEQ_W - 1) {1'b0}}, accept};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg  <= 1'b0;
      taken_reg <= 1'b0;
      first_reg <= 1'b1;
      count_reg <= {CNT_W{1'b0}};
      gap_reg   <= {GAP_W{1'b0}};
      wait_reg  <= {WAIT_W{1'b0}};
      seq_reg   <= {`HL_SEQ_W{1'b0}};
    end else begin
      live_reg  <= live_next;
      taken_reg <= taken_next;
      first_reg <= first_next;
      count_reg <= count_next;
      gap_reg   <= gap_next;
      wait_reg  <= wait_next;
      seq_reg   <= seq_next;
    end
  end

endmodule
