`include "hl_defs.vh"

module tb_tbuf_lane #(
    parameter int BANK_TONES = 2048,
    parameter int MAX_STREAMS = 4,
    parameter int MAX_RX = 4,
    parameter int SEED = 1
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int FREE = 0;
  localparam int WRITING = 1;
  localparam int READY = 2;
  localparam int READING = 3;
  localparam int DRAINING = 4;
  localparam int Q_WORDS = (`HL_QGRP_W + 31) / 32;
  localparam int R_WORDS = (`HL_RGRP_W + 31) / 32;

  // DUT
  logic         rst_n;
  logic         claim_ok;
  logic         claim_bank;
  logic         claim;
  logic [  1:0] claim_nss_m1;
  logic [  1:0] claim_nrx_m1;
  logic [  3:0] claim_set;
  logic         discard;
  logic         wr_en;
  logic         wr_bank;
  logic [ 10:0] wr_tone;
  logic [`HL_QGRP_W-1:0] wr_qgrp;
  logic [`HL_RGRP_W-1:0] wr_rgrp;
  logic         set_done;
  logic         set_done_bank;
  logic [  5:0] bank_state;
  logic [  7:0] bank_set;
  logic [  3:0] bank_nss_m1;
  logic [  3:0] bank_nrx_m1;
  logic         swap;
  logic         swap_bank;
  logic [  1:0] free;
  logic         adm;
  logic         adm_bank;
  logic         q_rd;
  logic         q_bank;
  logic [ 10:0] q_tone;
  logic [`HL_QGRP_W-1:0] q_data;
  logic         q_written;
  logic         r_rd;
  logic         r_bank;
  logic [ 10:0] r_tone;
  logic [`HL_RGRP_W-1:0] r_data;
  logic         sent;
  logic         sent_bank;
  logic         ev_discard;

  hl_tbuf #(
      .BANK_TONES (BANK_TONES),
      .MAX_STREAMS(MAX_STREAMS),
      .MAX_RX     (MAX_RX)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .claim_ok_o     (claim_ok),
      .claim_bank_o   (claim_bank),
      .claim_i        (claim),
      .claim_nss_m1_i (claim_nss_m1),
      .claim_nrx_m1_i (claim_nrx_m1),
      .claim_set_i    (claim_set),
      .discard_i      (discard),
      .wr_en_i        (wr_en),
      .wr_bank_i      (wr_bank),
      .wr_tone_i      (wr_tone),
      .wr_qgrp_i      (wr_qgrp),
      .wr_rgrp_i      (wr_rgrp),
      .set_done_i     (set_done),
      .set_done_bank_i(set_done_bank),
      .bank_state_o   (bank_state),
      .bank_set_o     (bank_set),
      .bank_nss_m1_o  (bank_nss_m1),
      .bank_nrx_m1_o  (bank_nrx_m1),
      .swap_i         (swap),
      .swap_bank_i    (swap_bank),
      .free_i         (free),
      .adm_i          (adm),
      .adm_bank_i     (adm_bank),
      .q_rd_i         (q_rd),
      .q_bank_i       (q_bank),
      .q_tone_i       (q_tone),
      .q_data_o       (q_data),
      .q_written_o    (q_written),
      .r_rd_i         (r_rd),
      .r_bank_i       (r_bank),
      .r_tone_i       (r_tone),
      .r_data_o       (r_data),
      .sent_i         (sent),
      .sent_bank_i    (sent_bank),
      .ev_discard_o   (ev_discard)
  );

  // RANDOM SOURCE
  localparam int unsigned RngSalt = 1;
`include "tb_rng.svh"

  function automatic logic [`HL_QGRP_W-1:0] random_q();
    logic [32*Q_WORDS-1:0] v;
    for (int k = 0; k < Q_WORDS; k++) v[32*k+:32] = rnd();
    return v[`HL_QGRP_W-1:0];
  endfunction

  function automatic logic [`HL_RGRP_W-1:0] random_r();
    logic [32*R_WORDS-1:0] v;
    for (int k = 0; k < R_WORDS; k++) v[32*k+:32] = rnd();
    return v[`HL_RGRP_W-1:0];
  endfunction

  // FIELDS OF THE BUILD
  // A record reads back with the fields of absent streams and lanes at zero.
  function automatic logic [`HL_QGRP_W-1:0] keep_q(logic [`HL_QGRP_W-1:0] v);
    for (int i = 0; i < 4; i++)
    for (int r = 0; r < 4; r++)
    if (i >= MAX_STREAMS || r >= MAX_RX) v[`HL_QGRP_QH_LSB+(4*i+r)*2*`HL_QH_W+:2*`HL_QH_W] = '0;
    return v;
  endfunction

  function automatic logic [`HL_RGRP_W-1:0] keep_r(logic [`HL_RGRP_W-1:0] v);
    int pair;
    for (int i = MAX_STREAMS; i < 4; i++) begin
      v[`HL_RGRP_RDIAG_LSB+i*`HL_RDIAG_W+:`HL_RDIAG_W] = '0;
      v[`HL_RGRP_RINV_LSB+i*`HL_RINV_W+:`HL_RINV_W] = '0;
      v[`HL_RGRP_SINRM_LSB+i*`HL_SINR_W+:`HL_SINR_W] = '0;
      v[`HL_RGRP_UNBM_LSB+i*`HL_UNB_W+:`HL_UNB_W] = '0;
      v[`HL_RGRP_SINRS_LSB+i*`HL_SINR_W+:`HL_SINR_W] = '0;
      v[`HL_RGRP_UNBS_LSB+i*`HL_UNB_W+:`HL_UNB_W] = '0;
      v[`HL_RGRP_PERM_LSB+2*i+:2] = '0;
      v[`HL_RGRP_RANK_LSB+i] = 1'b0;
    end
    pair = 0;
    for (int i = 0; i < 3; i++)
    for (int j = i + 1; j < 4; j++) begin
      if (j >= MAX_STREAMS) begin
        v[`HL_RGRP_RTIL_LSB+pair*2*`HL_RTIL_W+:2*`HL_RTIL_W] = '0;
        v[`HL_RGRP_ROFF_LSB+pair*2*`HL_ROFF_W+:2*`HL_ROFF_W] = '0;
      end
      pair++;
    end
    return v;
  endfunction

  string size_tag = (MAX_STREAMS == 4 && MAX_RX == 4) ? "" :
      $sformatf("_s%0dr%0d", MAX_STREAMS, MAX_RX);

  // bank word widths from the fields kept
  localparam int Q_BITS = MAX_STREAMS * MAX_RX * 2 * `HL_QH_W + `HL_EXP_W + `HL_NSHIFT_W;
  localparam int R_BITS = MAX_STREAMS * (`HL_RDIAG_W + `HL_RINV_W + 2 * `HL_SINR_W + 2 * `HL_UNB_W + 3) +
      MAX_STREAMS * (MAX_STREAMS - 1) / 2 * 2 * (`HL_RTIL_W + `HL_ROFF_W) + `HL_NINV_W +
      `HL_SIGMA_W + 1;

  // MODEL
  int m_state[2];
  int m_set[2];
  int m_nss[2];
  int m_nrx[2];
  int m_count[2];
  bit m_map[2][4096];
  bit m_closed[2];  // set completed, no further record writes
  bit m_done;  // set completion in the write stage
  bit m_done_bank;
  bit m_discard_event;
  logic [`HL_QGRP_W-1:0] q_shadow[int];  // keyed by bank * 4096 + tone
  logic [`HL_RGRP_W-1:0] r_shadow[int];

  // A request is registered before the macros, so its group is checked two edges later.
  bit q_pending = 0;
  bit q_known;
  logic [`HL_QGRP_W-1:0] q_expected;
  bit q_written_expected;
  bit r_pending = 0;
  bit r_known;
  logic [`HL_RGRP_W-1:0] r_expected;
  bit q_due = 0;
  bit q_due_known;
  logic [`HL_QGRP_W-1:0] q_due_data;
  bit q_due_written;
  bit r_due = 0;
  bit r_due_known;
  logic [`HL_RGRP_W-1:0] r_due_data;

  int transitions[5][5];

  function automatic int key(logic bank, logic [10:0] tone);
    return int'(bank) * 4096 + int'(tone) % BANK_TONES;
  endfunction

  function automatic int model_claim_bank();
    return m_state[0] == FREE ? 0 : 1;
  endfunction

  function automatic bit model_claim_ok();
    return m_state[0] == FREE || m_state[1] == FREE;
  endfunction

  function automatic void model_reset();
    for (int b = 0; b < 2; b++) begin
      m_state[b] = FREE;
      m_set[b]   = 0;
      m_nss[b]   = 0;
      m_nrx[b]   = 0;
      m_count[b] = 0;
      m_closed[b] = 0;
      foreach (m_map[b][t]) m_map[b][t] = 0;
    end
    m_done = 0;
    m_done_bank = 0;
    m_discard_event = 0;
    q_pending = 0;
    r_pending = 0;
    q_due = 0;
    r_due = 0;
  endfunction

  // one clock edge with the inputs now driven
  function automatic void model_step();
    int next_state[2];
    int count[2];
    int claimed_bank;
    bit claim_ok_now;
    claim_ok_now = model_claim_ok();
    claimed_bank = model_claim_bank();
    m_discard_event = 0;

    // requests of the previous cycle reach their macros
    q_due = q_pending;
    q_due_known = q_known;
    q_due_data = q_expected;
    q_due_written = q_written_expected;
    r_due = r_pending;
    r_due_known = r_known;
    r_due_data = r_expected;

    // reads see the state before the edge
    if (q_rd) begin
      q_pending = 1;
      q_known   = q_shadow.exists(key(q_bank, q_tone));
      if (q_known) q_expected = q_shadow[key(q_bank, q_tone)];
      q_written_expected = m_map[q_bank][key(0, q_tone)];
    end else q_pending = 0;
    if (r_rd) begin
      r_pending = 1;
      r_known   = r_shadow.exists(key(r_bank, r_tone));
      if (r_known) r_expected = r_shadow[key(r_bank, r_tone)];
    end else r_pending = 0;

    for (int b = 0; b < 2; b++) begin
      count[b] = m_count[b] + int'(adm && adm_bank == b) - int'(sent && sent_bank == b);
      next_state[b] = m_state[b];
      case (m_state[b])
        FREE:
        if (claim && claim_ok_now && claimed_bank == b) begin
          next_state[b] = WRITING;
          m_set[b] = int'(claim_set);
          m_nss[b] = int'(claim_nss_m1);
          m_nrx[b] = int'(claim_nrx_m1);
          m_closed[b] = 0;
          foreach (m_map[b][t]) m_map[b][t] = 0;
        end
        WRITING: if (m_done && m_done_bank == b) next_state[b] = READY;
        READY:
        if (swap && swap_bank == b) next_state[b] = READING;
        else if (discard || free[b]) begin
          next_state[b] = FREE;
          if (discard) m_discard_event = 1;
        end
        READING:
        if (swap && swap_bank != b && m_state[1-b] == READY)
          next_state[b] = count[b] == 0 ? FREE : DRAINING;
        DRAINING: if (count[b] == 0) next_state[b] = FREE;
        default: ;
      endcase
    end

    if (wr_en) begin
      m_map[wr_bank][key(0, wr_tone)] = 1;
      q_shadow[key(wr_bank, wr_tone)] = keep_q(wr_qgrp);
      r_shadow[key(wr_bank, wr_tone)] = keep_r(wr_rgrp);
    end
    m_done = set_done;
    m_done_bank = set_done_bank;
    if (set_done) m_closed[set_done_bank] = 1;

    for (int b = 0; b < 2; b++) begin
      transitions[m_state[b]][next_state[b]]++;
      m_state[b] = next_state[b];
      m_count[b] = count[b];
    end
  endfunction

  // CHECKS
  longint cycle = 0;
  int q_checked = 0;
  int r_checked = 0;
  int discard_events = 0;

  task automatic fail(string what);
    errors++;
    if (errors <= 20)
      $display("ERROR lane %0d/%0d/%0d cycle %0d: %s", BANK_TONES, MAX_STREAMS, MAX_RX, cycle, what);
  endtask

  always @(posedge clk) begin
    if (!rst_n) model_reset();
    else model_step();
  end

  always @(negedge clk) begin
    cycle++;
    for (int b = 0; b < 2; b++) begin
      if (int'(bank_state[3*b+:3]) != m_state[b])
        fail($sformatf("bank %0d state %0d expected %0d", b, bank_state[3*b+:3], m_state[b]));
      if (int'(bank_set[4*b+:4]) != m_set[b] || int'(bank_nss_m1[2*b+:2]) != m_nss[b] ||
          int'(bank_nrx_m1[2*b+:2]) != m_nrx[b])
        fail($sformatf("bank %0d fields", b));
    end
    if (claim_ok !== model_claim_ok()) fail("claim_ok");
    if (model_claim_ok() && claim_bank !== 1'(model_claim_bank())) fail("claim_bank");
    if (ev_discard !== m_discard_event) fail("discard event");
    if (ev_discard) discard_events++;
    if (q_due) begin
      if (q_written !== q_due_written)
        fail($sformatf("written bit %0b expected %0b", q_written, q_due_written));
      if (q_due_known && q_data !== q_due_data) fail("q data");
      q_checked++;
    end
    if (r_due) begin
      if (r_due_known && r_data !== r_due_data) fail("r data");
      r_checked++;
    end
  end

  // DRIVE
  task automatic idle();
    claim = 0;
    discard = 0;
    wr_en = 0;
    set_done = 0;
    swap = 0;
    free = 0;
    adm = 0;
    q_rd = 0;
    r_rd = 0;
    sent = 0;
    claim_nss_m1 = 2'(rnd());
    claim_nrx_m1 = 2'(rnd());
    claim_set = 4'(rnd());
    wr_bank = 1'(rnd());
    wr_tone = 11'(rnd());
    set_done_bank = 1'(rnd());
    swap_bank = 1'(rnd());
    adm_bank = 1'(rnd());
    q_bank = 1'(rnd());
    q_tone = 11'(rnd());
    r_bank = 1'(rnd());
    r_tone = 11'(rnd());
    sent_bank = 1'(rnd());
  endtask

  task automatic step();
    @(posedge clk);
    #1;
    idle();
  endtask

  function automatic int pick_tone();
    return below(4) == 0 ? below(4) : below(BANK_TONES);
  endfunction

  function automatic int bank_in(int state);
    bit b;
    b = 1'(rnd());
    if (m_state[b] == state) return b;
    if (m_state[!b] == state) return !b;
    return -1;
  endfunction

  // The macros read a cycle after the request, so a request never names a bank that
  // this cycle's traffic frees. In the block a bank frees only after every vector
  // admitted against it has left, well after its last read.
  function automatic bit frees_next(int b);
    int left;
    left = m_count[b] + int'(adm && adm_bank == b) - int'(sent && sent_bank == b);
    case (m_state[b])
      READY: return !(swap && swap_bank == b) && (discard || free[b]);
      READING: return swap && swap_bank != b && m_state[1-b] == READY && left == 0;
      DRAINING: return left == 0;
      default: return 0;
    endcase
  endfunction

  // random legal traffic for one cycle
  task automatic random_cycle();
    int b;
    int writer;
    int swap_to;
    writer  = bank_in(WRITING);
    if (writer >= 0 && m_closed[writer]) writer = -1;
    swap_to = -1;
    if (model_claim_ok() && below(8) == 0) begin
      claim = 1;
    end
    if (writer >= 0 && below(3) == 0) begin
      wr_en   = 1;
      wr_bank = 1'(writer);
      wr_tone = 11'(pick_tone());
      wr_qgrp = random_q();
      wr_rgrp = random_r();
    end
    if (writer >= 0 && below(40) == 0) begin
      set_done = 1;
      set_done_bank = 1'(writer);
    end
    b = bank_in(READY);
    if (b >= 0 && below(6) == 0) begin
      swap = 1;
      swap_bank = 1'(b);
      swap_to = b;
    end
    if (below(40) == 0) discard = 1;
    b = bank_in(READY);
    if (b >= 0 && b != swap_to && below(40) == 0) free[b] = 1;
    b = swap_to >= 0 ? swap_to : bank_in(READING);
    if (b >= 0 && below(2) == 0 && m_count[0] + m_count[1] < 60) begin
      adm = 1;
      adm_bank = 1'(b);
    end
    b = m_count[0] > 0 && m_count[1] > 0 ?
        below(2) : (m_count[0] > 0 ? 0 : (m_count[1] > 0 ? 1 : -1));
    if (b >= 0 && below(3) == 0) begin
      sent = 1;
      sent_bank = 1'(b);
    end
    b = below(2);
    if ((m_state[b] == READY || m_state[b] == READING || m_state[b] == DRAINING) && !frees_next(b) && below(
            2
        ) == 0) begin
      q_rd   = 1;
      q_bank = 1'(b);
      q_tone = 11'(pick_tone());
    end
    b = below(2);
    if ((m_state[b] == READY || m_state[b] == READING || m_state[b] == DRAINING) && !frees_next(b) && below(
            2
        ) == 0) begin
      r_rd   = 1;
      r_bank = 1'(b);
      r_tone = 11'(pick_tone());
    end
  endtask

  task automatic expect_state(int b, int state, string where);
    if (m_state[b] != state) fail($sformatf("%s: model bank %0d in %0d", where, b, m_state[b]));
  endtask

  task automatic do_reset();
    rst_n = 0;
    idle();
    repeat (2) step();
    rst_n = 1;
    step();
  endtask

  // claim a bank and write some tones, ending ready
  task automatic load(int set, int tones);
    int b;
    b = model_claim_bank();
    claim = 1;
    claim_set = 4'(set);
    step();
    for (int k = 0; k < tones; k++) begin
      wr_en   = 1;
      wr_bank = 1'(b);
      wr_tone = 11'(k * 3);
      wr_qgrp = random_q();
      wr_rgrp = random_r();
      step();
    end
    set_done = 1;
    set_done_bank = 1'(b);
    step();
    step();
    expect_state(b, READY, "load");
  endtask

  // The last record of a set is read in the first cycle its bank shows ready, with the set
  // completed in the cycle of that write or in the next one.
  task automatic read_first_ready(int set, bit late);
    int b;
    int waited;
    b = model_claim_bank();
    claim = 1;
    claim_set = 4'(set);
    step();
    wr_en   = 1;
    wr_bank = 1'(b);
    wr_tone = 11'd5;
    wr_qgrp = random_q();
    wr_rgrp = random_r();
    if (!late) begin
      set_done = 1;
      set_done_bank = 1'(b);
    end
    step();
    if (late) begin
      set_done = 1;
      set_done_bank = 1'(b);
      step();
    end
    waited = 0;
    while (int'(bank_state[3*b+:3]) != READY && waited < 4) begin
      step();
      waited++;
    end
    if (int'(bank_state[3*b+:3]) != READY) fail("set never became ready");
    q_rd   = 1;
    q_bank = 1'(b);
    q_tone = 11'd5;
    r_rd   = 1;
    r_bank = 1'(b);
    r_tone = 11'd5;
    step();
    step();
  endtask

  // Reads of a bank in the cycle of its swap and in the two after it, while the other
  // bank takes record writes of the same tones in those cycles.
  task automatic read_around_swap(int set);
    int b;
    b = model_claim_bank();
    load(set, 3);
    claim = 1;
    claim_set = 4'(set + 1);
    step();
    expect_state(!b, WRITING, "claim beside a ready bank");
    for (int k = 0; k < 3; k++) begin
      if (k == 0) begin
        swap = 1;
        swap_bank = 1'(b);
        adm = 1;
        adm_bank = 1'(b);
      end
      q_rd   = 1;
      q_bank = 1'(b);
      q_tone = 11'(k * 3);
      r_rd   = 1;
      r_bank = 1'(b);
      r_tone = 11'(6 - k * 3);
      wr_en   = 1;
      wr_bank = 1'(!b);
      wr_tone = 11'(k * 3);
      wr_qgrp = random_q();
      wr_rgrp = random_r();
      step();
    end
    expect_state(b, READING, "swap");
    step();
    step();
  endtask

  initial begin
    errors = 0;
    done   = 0;
    for (int i = 0; i < 5; i++) for (int j = 0; j < 5; j++) transitions[i][j] = 0;
    wr_qgrp = '0;
    wr_rgrp = '0;
    rst_n   = 0;
    idle();
    repeat (3) step();
    rst_n = 1;
    step();

    // written map after reset over random memory
    if (dut.g_bank[0].map_reg !== '0 || dut.g_bank[1].map_reg !== '0)
      fail("written map not cleared by reset");
    load(1, 0);
    for (int t = 0; t < BANK_TONES; t++) begin
      q_rd   = 1;
      q_bank = 0;
      q_tone = 11'(t);
      step();
    end
    step();

    // discard and a swap in one cycle: the swap keeps its bank
    load(2, 4);
    expect_state(1, READY, "two ready");
    swap = 1;
    swap_bank = 1;
    discard = 1;
    adm = 1;
    adm_bank = 1;
    step();
    step();
    expect_state(1, READING, "swap with discard");
    expect_state(0, FREE, "freed by discard");

    // rule-3 free and a claim in one cycle
    load(3, 2);
    expect_state(0, READY, "reload");
    if (claim_ok !== 0) fail("claim_ok with both banks busy");
    free[0] = 1;
    step();
    if (claim_ok !== 1 || claim_bank !== 0) fail("claim_ok after rule-3 free");

    // written map after a new claim: tones of the old set read as unwritten
    load(4, 0);
    swap = 1;
    swap_bank = 0;
    adm = 1;
    adm_bank = 0;
    step();
    expect_state(1, DRAINING, "drain after swap");
    q_rd   = 1;
    q_bank = 0;
    q_tone = 11'd3;
    step();
    step();
    if (q_written !== 0) fail("written bit survived the claim");

    // drain completion frees the bank for a claim from the next cycle
    if (claim_ok !== 0) fail("claim_ok while draining");
    sent = 1;
    sent_bank = 1;
    step();
    expect_state(1, FREE, "drained");
    expect_state(0, READING, "still reading");
    if (claim_ok !== 1 || claim_bank !== 1) fail("claim_ok after drain");

    // swap away from a reading bank with nothing in flight
    sent = 1;
    sent_bank = 0;
    step();
    load(5, 3);
    swap = 1;
    swap_bank = 1;
    step();
    expect_state(0, FREE, "reading bank with no vectors");

    // first ready cycle after the last record write
    for (int late = 0; late < 2; late++) begin
      do_reset();
      read_first_ready(6 + late, 1'(late));
      read_first_ready(8 + late, 1'(late));
    end

    // reads around a swap
    do_reset();
    read_around_swap(11);

    // random traffic with resets
    for (int k = 0; k < 40000; k++) begin
      random_cycle();
      step();
      if (k % 9973 == 9972) do_reset();
    end

    $display("lane %0d%s: %0d q reads, %0d r reads, %0d discard events", BANK_TONES, size_tag, q_checked,
             r_checked, discard_events);
    for (int i = 0; i < 5; i++)
    for (int j = 0; j < 5; j++)
    if (i != j && transitions[i][j] > 0) $display("  %0d -> %0d: %0d", i, j, transitions[i][j]);
    if (transitions[READING][FREE] == 0 || transitions[DRAINING][FREE] == 0 ||
        transitions[READY][FREE] == 0 || transitions[READING][DRAINING] == 0 || discard_events == 0)
      fail("coverage too thin");

    // macro tiling of one bank, from the macro widths of the two builds
    begin
      int macro_w;
      int q_macros;
      int r_macros;
      macro_w  = BANK_TONES <= 256 ? 34 : 39;
      q_macros = $bits(dut.g_bank[0].u_qram.rdata_pad) / macro_w;
      r_macros = $bits(dut.g_bank[0].u_rram.rdata_pad) / macro_w;
      $display("FIGURE tbuf_macros_%0d%s q %0d r %0d per bank", BANK_TONES, size_tag, q_macros,
               r_macros);
      if (q_macros != (Q_BITS + macro_w - 1) / macro_w ||
          r_macros != (R_BITS + macro_w - 1) / macro_w)
        fail($sformatf("macro tiling q %0d r %0d", q_macros, r_macros));
      // a full-size bank holds whole groups, 584 and 1,319 bits
      if (MAX_STREAMS == 4 && MAX_RX == 4 && (Q_BITS != `HL_QGRP_W || R_BITS != `HL_RGRP_W))
        fail($sformatf("bank word bits q %0d r %0d", Q_BITS, R_BITS));
      if (MAX_STREAMS == 4 && MAX_RX == 4 && BANK_TONES > 256 && (q_macros != 15 || r_macros != 34))
        fail($sformatf("full-size bank of q %0d r %0d macros, expected 15 and 34", q_macros, r_macros));
    end
    done = 1;
  end

endmodule
