// APB4 register file with the mode sets, status, interrupt and event counters.
`include "hl_defs.vh"

module hl_ctl #(
    parameter K_MAX       = 16,
    parameter MAX_STREAMS = 4,
    parameter MAX_RX      = 4,
    parameter BANK_TONES  = 2048
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [ `HL_APB_ADDR_W-1:0] s_apb_paddr,
    // PPROT is ignored, and bytes 3 and 2 hold only reserved bits in every
    // writable register.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ `HL_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [                3:0] s_apb_pstrb,
    input  wire [                2:0] s_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [ `HL_APB_DATA_W-1:0] s_apb_prdata,
    output wire                       s_apb_pready,
    output wire                       s_apb_pslverr,
    output wire [       `HL_MW_W-1:0] mode_next_o,
    output wire [       `HL_MW_W-1:0] mode_active_o,
    input  wire                       sop_admit_i,
    output wire [`HL_SWAP_WAIT_W-1:0] swap_wait_o,
    input  wire [   `HL_STATUS_W-1:0] event_i,
    input  wire                       inc_sat_in_i,
    input  wire                       inc_sat_rot_i,
    input  wire                       inc_sat_llr_i,
    input  wire                       inc_clamp_i,
    input  wire                       inc_rank_i,
    input  wire                       inc_err_vec_i,
    input  wire [2*`HL_BANK_ST_W-1:0] bank_state_i,
    input  wire [ 2*`HL_SET_ID_W-1:0] bank_set_i,
    output wire                       irq
);

  localparam DATA_W = `HL_APB_DATA_W;

  // REGISTER FIELDS
  localparam CTRL_COMMIT_BIT = 0;
  localparam CTRL_CANCEL_BIT = 1;
  localparam MODE_DET_LSB = 0;
  localparam MODE_KSEL_LSB = 2;
  localparam MODE_PRESEL_BIT = 4;
  localparam MODE_W = MODE_PRESEL_BIT + 1;
  localparam MODUL_STREAMS = 4;
  localparam MODUL_W = MODUL_STREAMS * `HL_MOD_W;
  localparam LLR_SCALE_LSB = 0;
  localparam LLR_CLIP_LSB = 8;
  localparam LLR_W = LLR_CLIP_LSB + `HL_CLIP_W;
  localparam SWAP_WAIT_W = `HL_SWAP_WAIT_W;
  localparam WRITE_W = SWAP_WAIT_W;  // widest writable field group
  localparam BANK_STRIDE = 8;
  localparam BANK_SET_LSB = 4;
  localparam KSEL_W = 2;

  localparam [1:0] DET_ILLEGAL = 2'd3;
  localparam [3:0] KSEL_OK = {K_MAX >= 16, K_MAX >= 12, K_MAX >= 8, K_MAX >= 4};  // K = 4(KSEL+1)
  localparam [`HL_MOD_W-1:0] MOD_ILLEGAL = 3'd7;

  localparam [2:0] CFG_STREAMS = MAX_STREAMS[2:0];
  localparam [2:0] CFG_RX = MAX_RX[2:0];
  localparam [4:0] CFG_K = K_MAX[4:0];
  localparam TONES_LOG2 = $clog2(BANK_TONES);
  localparam [4:0] CFG_TONES = TONES_LOG2[4:0];
  localparam [DATA_W-1:0] CONFIG_VALUE = {16'd0, CFG_TONES, CFG_K, CFG_RX, CFG_STREAMS};

  // COUNTERS
  localparam CNT_W = 32;
  localparam CNT_N = 6;
  localparam CNT_SAT_IN = 0;
  localparam CNT_SAT_ROT = 1;
  localparam CNT_SAT_LLR = 2;
  localparam CNT_CLAMP = 3;
  localparam CNT_RANK = 4;
  localparam CNT_ERR_VEC = 5;

  // ACCESS DECODE
  reg                ready_reg;
  reg                ready_next;
  wire               access;
  wire               write;
  wire [WRITE_W-1:0] strobe_mask;

  // The ready flag is masked during reset because its synchronous clear only shows
  // in the cycle after the first reset cycle.
  wire               ready = ready_reg & rst_n;

  assign access = s_apb_psel & s_apb_penable & ready;
  assign write = access & s_apb_pwrite;
  assign strobe_mask = {{8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}};

  wire sel_id = (s_apb_paddr == `HL_REG_ID);
  wire sel_config = (s_apb_paddr == `HL_REG_CONFIG);
  wire sel_ctrl = (s_apb_paddr == `HL_REG_CTRL);
  wire sel_mode = (s_apb_paddr == `HL_REG_MODE);
  wire sel_modul = (s_apb_paddr == `HL_REG_MODULATION);
  wire sel_llr = (s_apb_paddr == `HL_REG_LLR);
  wire sel_act_mode = (s_apb_paddr == `HL_REG_ACT_MODE);
  wire sel_act_modul = (s_apb_paddr == `HL_REG_ACT_MODUL);
  wire sel_act_llr = (s_apb_paddr == `HL_REG_ACT_LLR);
  wire sel_status = (s_apb_paddr == `HL_REG_STATUS);
  wire sel_irq_enable = (s_apb_paddr == `HL_REG_IRQ_ENABLE);
  wire sel_bank = (s_apb_paddr == `HL_REG_BANK);
  wire sel_swap_wait = (s_apb_paddr == `HL_REG_SWAP_WAIT);

  wire [CNT_N-1:0] sel_count;

  assign sel_count[CNT_SAT_IN]  = (s_apb_paddr == `HL_REG_CNT_SAT_IN);
  assign sel_count[CNT_SAT_ROT] = (s_apb_paddr == `HL_REG_CNT_SAT_ROT);
  assign sel_count[CNT_SAT_LLR] = (s_apb_paddr == `HL_REG_CNT_SAT_LLR);
  assign sel_count[CNT_CLAMP]   = (s_apb_paddr == `HL_REG_CNT_CLAMP);
  assign sel_count[CNT_RANK]    = (s_apb_paddr == `HL_REG_CNT_RANK);
  assign sel_count[CNT_ERR_VEC] = (s_apb_paddr == `HL_REG_CNT_ERR_VEC);

  wire sel_pending = sel_mode | sel_modul | sel_llr;
  wire sel_read_only = sel_id | sel_config | sel_act_mode | sel_act_modul | sel_act_llr | sel_bank;
  wire mapped = sel_read_only | sel_ctrl | sel_pending | sel_status | sel_irq_enable
              | sel_swap_wait | (|sel_count);

  // REGISTER STATE
  reg [`HL_MW_W-1:0] pending_reg;
  reg [`HL_MW_W-1:0] pending_next;
  reg [`HL_MW_W-1:0] active_reg;
  reg [`HL_MW_W-1:0] active_next;
  reg armed_reg;
  reg armed_next;
  reg [`HL_STATUS_W-1:0] status_reg;
  reg [`HL_STATUS_W-1:0] status_next;
  reg [`HL_STATUS_W-1:0] irq_enable_reg;
  reg [`HL_STATUS_W-1:0] irq_enable_next;
  reg [SWAP_WAIT_W-1:0] swap_wait_reg;
  reg [SWAP_WAIT_W-1:0] swap_wait_next;
  reg [CNT_N*CNT_W-1:0] count_reg;
  reg [CNT_N*CNT_W-1:0] count_next;
  reg irq_reg;
  reg irq_next;

  // REGISTER VIEWS OF THE MODE WORDS
  function [DATA_W-1:0] mode_view;
    input [`HL_DET_W-1:0] det;
    input [KSEL_W-1:0] ksel;
    input presel;
    begin
      mode_view = {DATA_W{1'b0}};
      mode_view[MODE_DET_LSB+:`HL_DET_W] = det;
      mode_view[MODE_KSEL_LSB+:KSEL_W] = ksel;
      mode_view[MODE_PRESEL_BIT] = presel;
    end
  endfunction

  function [DATA_W-1:0] llr_view;
    input [`HL_SCALE_W-1:0] scale;
    input [`HL_CLIP_W-1:0] clip;
    begin
      llr_view = {DATA_W{1'b0}};
      llr_view[LLR_SCALE_LSB+:`HL_SCALE_W] = scale;
      llr_view[LLR_CLIP_LSB+:`HL_CLIP_W] = clip;
    end
  endfunction

  function [`HL_MW_W-1:0] mode_word;
    input [MODE_W-1:0] mode;
    input [MODUL_W-1:0] modul;
    input [LLR_W-1:0] llr;
    begin
      mode_word = {`HL_MW_W{1'b0}};
      mode_word[`HL_MW_DET_LSB+:`HL_DET_W] = mode[MODE_DET_LSB+:`HL_DET_W];
      mode_word[`HL_MW_KSEL_LSB+:KSEL_W] = mode[MODE_KSEL_LSB+:KSEL_W];
      mode_word[`HL_MW_PRESEL_BIT] = mode[MODE_PRESEL_BIT];
      mode_word[`HL_MW_MOD_LSB+:MODUL_W] = modul;
      mode_word[`HL_MW_SCALE_LSB+:`HL_SCALE_W] = llr[LLR_SCALE_LSB+:`HL_SCALE_W];
      mode_word[`HL_MW_CLIP_LSB+:`HL_CLIP_W] = llr[LLR_CLIP_LSB+:`HL_CLIP_W];
    end
  endfunction

  localparam [DATA_W-1:0] MODE_RESET = `HL_MODE_RESET;
  localparam [DATA_W-1:0] MODUL_RESET = `HL_MODUL_RESET;
  localparam [DATA_W-1:0] LLR_RESET = `HL_LLR_RESET;
  localparam [`HL_MW_W-1:0] MW_RESET = mode_word(
      MODE_RESET[MODE_W-1:0], MODUL_RESET[MODUL_W-1:0], LLR_RESET[LLR_W-1:0]
  );

  // READ VALUES
  wire [DATA_W-1:0] mode_value = mode_view(
      pending_reg[`HL_MW_DET_LSB+:`HL_DET_W],
      pending_reg[`HL_MW_KSEL_LSB+:KSEL_W],
      pending_reg[`HL_MW_PRESEL_BIT]
  );
  wire [DATA_W-1:0] modul_value = {
    {(DATA_W - MODUL_W) {1'b0}}, pending_reg[`HL_MW_MOD_LSB+:MODUL_W]
  };
  wire [DATA_W-1:0] llr_value = llr_view(
      pending_reg[`HL_MW_SCALE_LSB+:`HL_SCALE_W], pending_reg[`HL_MW_CLIP_LSB+:`HL_CLIP_W]
  );
  wire [DATA_W-1:0] act_mode_value = mode_view(
      active_reg[`HL_MW_DET_LSB+:`HL_DET_W],
      active_reg[`HL_MW_KSEL_LSB+:KSEL_W],
      active_reg[`HL_MW_PRESEL_BIT]
  );
  wire [DATA_W-1:0] act_modul_value = {
    {(DATA_W - MODUL_W) {1'b0}}, active_reg[`HL_MW_MOD_LSB+:MODUL_W]
  };
  wire [DATA_W-1:0] act_llr_value = llr_view(
      active_reg[`HL_MW_SCALE_LSB+:`HL_SCALE_W], active_reg[`HL_MW_CLIP_LSB+:`HL_CLIP_W]
  );
  wire [DATA_W-1:0] ctrl_value = {{(DATA_W - 1) {1'b0}}, armed_reg} << CTRL_COMMIT_BIT;
  wire [DATA_W-1:0] status_value = {{(DATA_W - `HL_STATUS_W) {1'b0}}, status_reg};
  wire [DATA_W-1:0] irq_enable_value = {{(DATA_W - `HL_STATUS_W) {1'b0}}, irq_enable_reg};
  wire [DATA_W-1:0] swap_wait_value = {{(DATA_W - SWAP_WAIT_W) {1'b0}}, swap_wait_reg};
  wire [DATA_W-1:0] bank_value;

  assign bank_value[0+:`HL_BANK_ST_W] = bank_state_i[0+:`HL_BANK_ST_W];
  assign bank_value[`HL_BANK_ST_W] = 1'b0;
  assign bank_value[BANK_SET_LSB+:`HL_SET_ID_W] = bank_set_i[0+:`HL_SET_ID_W];
  assign bank_value[BANK_STRIDE+:`HL_BANK_ST_W] = bank_state_i[`HL_BANK_ST_W+:`HL_BANK_ST_W];
  assign bank_value[BANK_STRIDE+`HL_BANK_ST_W] = 1'b0;
  assign bank_value[BANK_STRIDE+BANK_SET_LSB+:`HL_SET_ID_W] =
      bank_set_i[`HL_SET_ID_W+:`HL_SET_ID_W];
  assign bank_value[DATA_W-1:2*BANK_STRIDE] = {(DATA_W - 2 * BANK_STRIDE) {1'b0}};

  reg     [DATA_W-1:0] read_value;
  integer              n;

  always @(*) begin
    read_value = {DATA_W{1'b0}};
    if (sel_id) read_value = `HL_ID_VALUE;
    if (sel_config) read_value = CONFIG_VALUE;
    if (sel_ctrl) read_value = ctrl_value;
    if (sel_mode) read_value = mode_value;
    if (sel_modul) read_value = modul_value;
    if (sel_llr) read_value = llr_value;
    if (sel_act_mode) read_value = act_mode_value;
    if (sel_act_modul) read_value = act_modul_value;
    if (sel_act_llr) read_value = act_llr_value;
    if (sel_status) read_value = status_value;
    if (sel_irq_enable) read_value = irq_enable_value;
    if (sel_bank) read_value = bank_value;
    if (sel_swap_wait) read_value = swap_wait_value;
    for (n = 0; n < CNT_N; n = n + 1) begin
      if (sel_count[n]) read_value = count_reg[n*CNT_W+:CNT_W];
    end
  end

  // WRITE MERGE AND LEGALITY
  // A partial write is judged on the register value it would leave behind.
  wire [WRITE_W-1:0] write_bits = s_apb_pwdata[WRITE_W-1:0] & strobe_mask[WRITE_W-1:0];
  wire [MODE_W-1:0] mode_merged = (mode_value[MODE_W-1:0] & ~strobe_mask[MODE_W-1:0])
      | write_bits[MODE_W-1:0];
  wire [MODUL_W-1:0] modul_merged = (modul_value[MODUL_W-1:0] & ~strobe_mask[MODUL_W-1:0])
      | write_bits[MODUL_W-1:0];
  wire [LLR_W-1:0] llr_merged = (llr_value[LLR_W-1:0] & ~strobe_mask[LLR_W-1:0])
      | write_bits[LLR_W-1:0];
  wire [`HL_STATUS_W-1:0] irq_enable_merged;
  wire [SWAP_WAIT_W-1:0] swap_wait_merged;

  assign irq_enable_merged = (irq_enable_reg & ~strobe_mask[`HL_STATUS_W-1:0])
      | write_bits[`HL_STATUS_W-1:0];
  assign swap_wait_merged = (swap_wait_reg & ~strobe_mask[SWAP_WAIT_W-1:0])
      | write_bits[SWAP_WAIT_W-1:0];

  reg modul_legal;
  integer s;

  always @(*) begin
    modul_legal = 1'b1;
    for (s = 0; s < MODUL_STREAMS; s = s + 1) begin
      if (modul_merged[s*`HL_MOD_W+:`HL_MOD_W] == MOD_ILLEGAL) modul_legal = 1'b0;
    end
  end

  wire [`HL_DET_W-1:0] merged_det = mode_merged[MODE_DET_LSB+:`HL_DET_W];
  wire [KSEL_W-1:0] merged_ksel = mode_merged[MODE_KSEL_LSB+:KSEL_W];
  wire mode_legal = (merged_det != DET_ILLEGAL) & KSEL_OK[merged_ksel];
  wire llr_legal = (llr_merged[LLR_CLIP_LSB+:`HL_CLIP_W] != {`HL_CLIP_W{1'b0}});

  wire write_error = sel_read_only
                   | (sel_pending & armed_reg)
                   | (sel_mode & ~mode_legal)
                   | (sel_modul & ~modul_legal)
                   | (sel_llr & ~llr_legal);
  wire error = ~mapped | (s_apb_pwrite & write_error);
  wire commit = write & ~error;

  // NEXT STATE
  wire sat_event = inc_sat_in_i | inc_sat_rot_i | inc_sat_llr_i;
  wire [CNT_N-1:0] count_inc;

  assign count_inc[CNT_SAT_IN]  = inc_sat_in_i;
  assign count_inc[CNT_SAT_ROT] = inc_sat_rot_i;
  assign count_inc[CNT_SAT_LLR] = inc_sat_llr_i;
  assign count_inc[CNT_CLAMP]   = inc_clamp_i;
  assign count_inc[CNT_RANK]    = inc_rank_i;
  assign count_inc[CNT_ERR_VEC] = inc_err_vec_i;

  reg     [`HL_STATUS_W-1:0] status_set;
  integer                    c;

  always @(*) begin
    pending_next = mode_word(
      commit & sel_mode ? mode_merged : mode_value[MODE_W-1:0],
      commit & sel_modul ? modul_merged : modul_value[MODUL_W-1:0],
      commit & sel_llr ? llr_merged : llr_value[LLR_W-1:0]
    );

    // The sop applies the set as armed at the start of the cycle; a COMMIT in
    // the same cycle arms again for the next sop.
    active_next = active_reg;
    armed_next = armed_reg;
    if (sop_admit_i & armed_reg) begin
      active_next = pending_reg;
      armed_next  = 1'b0;
    end
    if (commit & sel_ctrl & s_apb_pstrb[0]) begin
      if (s_apb_pwdata[CTRL_CANCEL_BIT]) armed_next = 1'b0;
      else if (s_apb_pwdata[CTRL_COMMIT_BIT]) armed_next = 1'b1;
    end

    status_set = event_i;
    status_set[`HL_ST_SAT] = event_i[`HL_ST_SAT] | sat_event;
    status_next = status_reg | status_set;
    if (commit & sel_status) begin
      status_next = (status_reg & ~write_bits[`HL_STATUS_W-1:0]) | status_set;
    end

    irq_enable_next = irq_enable_reg;
    if (commit & sel_irq_enable) irq_enable_next = irq_enable_merged;

    swap_wait_next = swap_wait_reg;
    if (commit & sel_swap_wait) swap_wait_next = swap_wait_merged;

    // A clearing write wins over a count in the same cycle.
    count_next = count_reg;
    for (c = 0; c < CNT_N; c = c + 1) begin
      if (commit & sel_count[c]) count_next[c*CNT_W+:CNT_W] = {CNT_W{1'b0}};
      else if (count_inc[c] & ~(&count_reg[c*CNT_W+:CNT_W]))
        count_next[c*CNT_W+:CNT_W] = count_reg[c*CNT_W+:CNT_W] + {{(CNT_W - 1) {1'b0}}, 1'b1};
    end

    irq_next   = |(status_reg & irq_enable_reg);
    ready_next = 1'b1;
  end

  // REGISTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg      <= 1'b0;
      pending_reg    <= MW_RESET;
      active_reg     <= MW_RESET;
      armed_reg      <= 1'b0;
      status_reg     <= {`HL_STATUS_W{1'b0}};
      irq_enable_reg <= {`HL_STATUS_W{1'b0}};
      swap_wait_reg  <= {SWAP_WAIT_W{1'b0}};
      count_reg      <= {(CNT_N * CNT_W) {1'b0}};
      irq_reg        <= 1'b0;
    end else begin
      ready_reg      <= ready_next;
      pending_reg    <= pending_next;
      active_reg     <= active_next;
      armed_reg      <= armed_next;
      status_reg     <= status_next;
      irq_enable_reg <= irq_enable_next;
      swap_wait_reg  <= swap_wait_next;
      count_reg      <= count_next;
      irq_reg        <= irq_next;
    end
  end

  // OUTPUTS
  assign s_apb_pready = ready;
  assign s_apb_pslverr = access & error;
  assign s_apb_prdata = (access & ~s_apb_pwrite & ~error) ? read_value : {DATA_W{1'b0}};
  assign mode_next_o = armed_reg ? pending_reg : active_reg;
  assign mode_active_o = active_reg;
  assign swap_wait_o = swap_wait_reg;
  assign irq = irq_reg;

endmodule
