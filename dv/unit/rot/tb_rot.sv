`include "hl_defs.vh"

module tb_rot #(
    parameter int MaxStreams = 4,
    parameter int MaxRx = 4
);

  localparam int TONES = 256;
  localparam int CYCLES = 120000;
  localparam int DEPTH = `HL_T_VEC;
  localparam int SEED = 20250611;
  localparam int STALL_LIMIT = 20000;
  localparam int MAX_REPORT = 20;

  localparam int FREE = 0;
  localparam int WRITING = 1;
  localparam int READY = 2;
  localparam int READING = 3;
  localparam int DRAINING = 4;

  // DUT PORTS
  logic                       clk = 1'b0;
  logic                       rst_n;
  logic                       s_rx_tvalid;
  wire                        s_rx_tready;
  logic [`HL_AXIS_DATA_W-1:0] s_rx_tdata;
  logic [ `HL_RX_TUSER_W-1:0] s_rx_tuser;
  logic                       s_rx_tlast;
  logic [       `HL_MW_W-1:0] mode_next;
  logic [       `HL_MW_W-1:0] mode_active;
  wire                        sop_admit;
  logic [               15:0] swap_wait;
  logic [                5:0] bank_state;
  logic [                7:0] bank_set;
  logic [                3:0] bank_nss_m1;
  logic [                3:0] bank_nrx_m1;
  wire                        swap;
  wire                        swap_bank;
  wire  [                1:0] rule_free;
  wire                        adm_tagged;
  wire                        adm_bank;
  wire                        q_rd;
  wire                        q_bank;
  wire  [     `HL_TONE_W-1:0] q_tone;
  logic [     `HL_QGRP_W-1:0] q_data;
  logic                       q_written;
  wire                        r_rd;
  wire                        r_bank;
  wire  [     `HL_TONE_W-1:0] r_tone;
  logic [     `HL_RGRP_W-1:0] r_data;
  logic                       sent;
  wire                        adm_any;
  wire                        adm_tree;
  wire                        vec_valid;
  wire  [      `HL_CTX_W-1:0] vec_ctx;
  wire  [       `HL_YR_W-1:0] vec_yr;
  wire  [     `HL_RGRP_W-1:0] vec_rgrp;
  wire                        ev_err_vec;
  wire                        ev_discard;
  wire                        ev_flag;
  wire                        ev_giveup;
  wire                        ev_sat_in;

  always #5 clk = ~clk;

  hl_rot #(
      .BANK_TONES (TONES),
      .MAX_STREAMS(MaxStreams),
      .MAX_RX     (MaxRx)
  ) dut (
`include "dv/formal/hl_rot_map.svh"
  );

  // BOOKKEEPING
  int cyc;
  int errors;
  int reported;

  typedef struct {
    int due;
    logic [`HL_CTX_W-1:0] ctx;
    logic [`HL_YR_W-1:0] yr;
    logic [`HL_RGRP_W-1:0] rgrp;
  } vec_t;

  typedef struct {
    int adm;
    bit tree;
    bit to_bank;
    int bank;
  } flight_t;

  vec_t expect_vec[$];
  int expect_err[$];
  int expect_sat_in[$];
  flight_t flight[$];

  int cov_rule[5];
  int cov_giveup_newer;
  int cov_giveup_timeout;
  int cov_discard;
  int cov_flag;
  int cov_tree;
  int cov_gap_block;
  int cov_full_lin;
  int cov_full_tree;
  int cov_satr;
  int cov_satr_tree;
  int cov_satr_lin;
  int cov_nshift[16];
  int cov_sat_in;
  int cov_err;
  int cov_oob;
  int cov_unwritten;
  int cov_wait_long;
  int cov_wait_unlimited;

  task automatic fail(input string what);
    errors++;
    if (reported < MAX_REPORT) begin
      $display("cycle %0d: %s", cyc, what);
      reported++;
    end
  endtask

  // CHANNEL BANKS AND RECORDS
  int bst[2];
  int bset[2];
  int bnss[2];
  int bnrx[2];
  int drain[2];
  int write_left[2];
  int next_set;
  logic [`HL_QGRP_W-1:0] qmem[2][TONES];
  logic [`HL_RGRP_W-1:0] rmem[2][TONES];
  bit written[2][TONES];

  function automatic int rnd(input int n);
    return int'($urandom % n);
  endfunction

  function automatic logic [17:0] rand_qh();
    int v;
    v = int'($urandom % 262143) - 131071;
    v = v >>> rnd(4);
    return v[17:0];
  endfunction

  function automatic logic [15:0] rand_sample();
    int v;
    case (rnd(
        8
    ))
      0: v = -32768;
      1: v = 32767;
      2: v = -32767;
      default: v = int'($urandom % 65536) - 32768;
    endcase
    if (rnd(2) == 0) v = v >>> rnd(16);
    return v[15:0];
  endfunction

  function automatic logic [`HL_NSHIFT_W-1:0] rand_nshift();
    case (rnd(
        4
    ))
      0: return '0;
      1: return `HL_NSHIFT_MAX;
      default: return `HL_NSHIFT_W'(rnd(int'(`HL_NSHIFT_MAX) + 1));
    endcase
  endfunction

  task automatic fill_bank(input int b);
    for (int t = 0; t < TONES; t++) begin
      for (int e = 0; e < 32; e++) begin
        qmem[b][t][18*e+:18] = rand_qh();
      end
      qmem[b][t][`HL_QGRP_EXP_LSB+:`HL_EXP_W] = (rnd(3) == 0) ? 4'(rnd(16)) : 4'(rnd(3));
      qmem[b][t][`HL_QGRP_NSHIFT_LSB+:`HL_NSHIFT_W] = rand_nshift();
      for (int w = 0; w < `HL_RGRP_W; w += 32) begin
        rmem[b][t][w+:32] = $urandom;
      end
      written[b][t] = rnd(10) != 0;
    end
  endtask

  // Fields of streams at or above MaxStreams are not carried by a reduced build.
  function automatic logic [`HL_RGRP_W-1:0] record_mask();
    logic [`HL_RGRP_W-1:0] mask;
    int pair;
    mask = '1;
    pair = 0;
    for (int i = 0; i < 4; i++) begin
      for (int j = i + 1; j < 4; j++) begin
        if (j >= MaxStreams) begin
          mask[`HL_RGRP_RTIL_LSB+54*pair+:54] = '0;
          mask[`HL_RGRP_ROFF_LSB+48*pair+:48] = '0;
        end
        pair++;
      end
      if (i >= MaxStreams) begin
        mask[`HL_RGRP_RDIAG_LSB+23*i+:23] = '0;
        mask[`HL_RGRP_RINV_LSB+28*i+:28] = '0;
        mask[`HL_RGRP_SINRM_LSB+33*i+:33] = '0;
        mask[`HL_RGRP_UNBM_LSB+24*i+:24] = '0;
        mask[`HL_RGRP_SINRS_LSB+33*i+:33] = '0;
        mask[`HL_RGRP_UNBS_LSB+24*i+:24] = '0;
        mask[`HL_RGRP_PERM_LSB+2*i+:2] = '0;
        mask[`HL_RGRP_RANK_LSB+i] = 1'b0;
      end
    end
    return mask;
  endfunction

  // MODE REGISTERS
  logic [31:0] act_mode;
  logic [31:0] pend_mode;
  bit armed;

  function automatic logic [31:0] random_mode();
    logic [31:0] m;
    m = $urandom;
    m[1:0] = (rnd(5) == 0) ? `HL_DET_KBEST : 2'(rnd(2));
    return m;
  endfunction

  // SOURCE
  bit have_beat;
  int sym_left;
  int sym_set;
  logic [`HL_AXIS_DATA_W-1:0] beat_data;
  logic [`HL_RX_TUSER_W-1:0] beat_user;
  logic beat_last;
  int beat_age;

  function automatic int choose_set();
    int pick;
    pick = rnd(100);
    for (int b = 0; b < 2; b++) begin
      if (pick < 40 && bst[b] == READY) return bset[b];
    end
    for (int b = 0; b < 2; b++) begin
      if (pick < 65 && bst[b] == READING) return bset[b];
    end
    for (int b = 0; b < 2; b++) begin
      if (pick < 80 && bst[b] == WRITING) return bset[b];
    end
    return rnd(16);
  endfunction

  task automatic new_beat();
    bit first_of_sym;
    int tone;
    first_of_sym = sym_left == 0;
    if (first_of_sym) begin
      sym_left = 1 + rnd(6);
      sym_set  = choose_set();
    end
    for (int r = 0; r < 4; r++) begin
      beat_data[32*r+:16] = rand_sample();
      beat_data[32*r+16+:16] = rand_sample();
    end
    tone = (rnd(25) == 0) ? TONES + rnd(2048 - TONES) : rnd(TONES);
    beat_user = '0;
    beat_user[`HL_RX_TONE_LSB+:`HL_TONE_W] = 11'(tone);
    beat_user[`HL_RX_SOP_BIT] = first_of_sym ? (rnd(4) == 0) : (rnd(60) == 0);
    beat_user[`HL_RX_SWAP_BIT] = first_of_sym ? (rnd(2) == 0) : (rnd(40) == 0);
    beat_user[`HL_RX_SET_LSB+:4] = (rnd(40) == 0) ? 4'(rnd(16)) : 4'(sym_set);
    beat_last = (sym_left == 1) ? (rnd(30) != 0) : (rnd(40) == 0);
    sym_left--;
    have_beat = 1'b1;
    beat_age  = 0;
  endtask

  // OUTPUT SIDE
  int stall_left;

  // MODEL STATE
  bit m_prev_rst;
  bit m_prev_acc;
  bit m_first;
  int m_count;
  int m_last_tree;
  int m_wait;
  int m_seq;

  // MODEL RESULTS OF THE CYCLE
  bit e_ready;
  bit e_acc;
  bit e_tree;
  int e_rule;
  int e_bank;
  bit e_giveup;
  logic [1:0] e_free;
  bit e_sop;
  bit e_sent;
  bit e_live;
  bit s_q_rd;
  bit s_q_bank;
  int s_q_tone;
  bit s_r_rd;
  bit s_r_bank;
  int s_r_tone;
  bit w_q_rd = 0;  // requests of the previous cycle, read by hl_tbuf now
  bit w_q_bank;
  int w_q_tone;
  bit w_r_rd = 0;
  bit w_r_bank;
  int w_r_tone;

  // Expected yr and flags from the reference model. yr of the streams at or
  // above nss is not defined, but the unit rotates every stream of its build,
  // so the model runs a second time on all four streams for those values.
  task automatic model_vector(input logic [127:0] y, input int nrx_m1, input int nss_m1,
                              input bit tree, input logic [`HL_QGRP_W-1:0] q,
                              output logic [`HL_YR_W-1:0] yr, output bit satr, output bit satin,
                              output bit satr_yr);
    hl_model_pkg::hl_record rec;
    longint yr_re[4];
    longint yr_im[4];
    longint yt_re[4];
    longint yt_im[4];
    longint limit;
    bit sat_all;
    bit satin_all;
    rec = new();
    rec.unpack(q, '0);
    hl_model_pkg::vector_front(rec, y, 4, nrx_m1 + 1, yr_re, yr_im, yt_re, yt_im, satin_all, sat_all,
                               tree);
    yr = '0;
    for (int i = 0; i < MaxStreams; i++) begin
      yr[48*i+:24] = 24'(yr_re[i]);
      yr[48*i+24+:24] = 24'(yr_im[i]);
    end
    hl_model_pkg::vector_front(rec, y, nss_m1 + 1, nrx_m1 + 1, yr_re, yr_im, yt_re, yt_im, satin,
                               satr, tree);

    // coverage only: a yr at its limit is taken as saturated
    limit = tree ? (64'sd1 <<< 23) - 1 : (64'sd1 <<< 19) - 1;
    satr_yr = 0;
    for (int i = 0; i <= nss_m1; i++) begin
      if (yr_re[i] == limit || yr_re[i] == -limit || yr_im[i] == limit || yr_im[i] == -limit)
        satr_yr = 1;
    end
  endtask

  // COMBINATIONAL MODEL AND CHECKS
  task automatic evaluate();
    int x;
    bit sop;
    bit swp;
    bit first;
    bit live;
    bit room;
    bit newer;
    int tone;
    logic [31:0] mode;
    int read_b;
    int ready_b;
    live = rst_n && m_prev_rst;
    e_live = live;
    x = int'(s_rx_tuser[`HL_RX_SET_LSB+:4]);
    sop = s_rx_tuser[`HL_RX_SOP_BIT];
    swp = s_rx_tuser[`HL_RX_SWAP_BIT];
    tone = int'(s_rx_tuser[`HL_RX_TONE_LSB+:`HL_TONE_W]);
    first = m_first || sop;
    mode = sop ? mode_next : mode_active;
    e_tree = mode[1:0] == `HL_DET_KBEST;

    read_b = -1;
    ready_b = -1;
    for (int b = 1; b >= 0; b--) begin
      if (bst[b] == READING && bset[b] == x) read_b = b;
      if (bst[b] == READY && bset[b] == x) ready_b = b;
    end
    if (read_b >= 0) begin
      e_rule = 1;
      e_bank = read_b;
    end else if (first && ready_b >= 0) begin
      e_rule = 2;
      e_bank = ready_b;
    end else if (first && swp) begin
      e_rule = 3;
      e_bank = 0;
    end else begin
      e_rule = 4;
      e_bank = 0;
    end

    newer  = 0;
    e_free = 2'b00;
    for (int b = 0; b < 2; b++) begin
      if (bst[b] == READY && ((bset[b] - x + 16) % 16) inside {[1 : 7]}) newer = 1;
      if (bst[b] == READY && ((x - bset[b] + 16) % 16) inside {[1 : 8]}) e_free[b] = 1'b1;
    end
    e_giveup = e_rule == 3 && (newer || (swap_wait != 0 && m_wait >= int'(swap_wait)));
    if (!(live && s_rx_tvalid && e_rule == 3)) e_free = 2'b00;

    if (e_tree) room = m_count < 64;
    else room = m_count < 32 && (cyc - m_last_tree >= `HL_LAT_TREE - `HL_LAT_LIN + 2);
    e_ready = live && !m_prev_acc && room && !(e_rule == 3 && !e_giveup);
    e_acc   = e_ready && s_rx_tvalid;
    e_sop   = sop;

    if (live && s_rx_tvalid && !m_prev_acc && !(e_rule == 3 && !e_giveup) && !room) begin
      if (!e_tree && m_count < 32) cov_gap_block++;
      if (!e_tree && m_count >= 32) cov_full_lin++;
      if (e_tree && m_count >= 64) cov_full_tree++;
    end

    // handshake-cycle outputs
    if (s_rx_tready !== e_ready) fail($sformatf("tready %b, expected %b", s_rx_tready, e_ready));
    if (rule_free !== e_free) fail($sformatf("free %b, expected %b", rule_free, e_free));
    if (ev_discard !== |e_free) fail("ev_discard");
    if (adm_any !== e_acc) fail("adm_any");
    if (adm_tree !== (e_acc && e_tree)) fail("adm_tree");
    if (sop_admit !== (e_acc && sop)) fail("sop_admit");
    if (swap !== (e_acc && e_rule == 2)) fail("swap");
    if (swap && swap_bank !== e_bank[0]) fail("swap_bank");
    if (adm_tagged !== (e_acc && e_rule <= 2)) fail("adm_tagged");
    if (adm_tagged && adm_bank !== e_bank[0]) fail("adm_bank");
    if (q_rd !== (e_acc && e_rule <= 2 && tone < TONES)) fail("q_rd");
    if (q_rd && (q_bank !== e_bank[0] || int'(q_tone) != tone)) fail("q_bank or q_tone");
    if (ev_flag !== (e_acc && ((sop && !m_first) || (swp && !first)))) fail("ev_flag");
    if (ev_giveup !== (e_acc && e_rule == 3)) fail("ev_giveup");
    if (r_rd && int'(r_tone) >= TONES) fail("r_rd out of range");
    s_q_rd   = q_rd;
    s_q_bank = q_bank;
    s_q_tone = int'(q_tone) % TONES;
    s_r_rd   = r_rd;
    s_r_bank = r_bank;
    s_r_tone = int'(r_tone) % TONES;

    if (|e_free) cov_discard++;
    if (e_acc) begin
      vec_t v;
      bit err;
      bit satr;
      bit satin;
      bit satr_yr;
      int nrx_m1;
      int nss_m1;
      flight_t f;
      cov_rule[e_rule]++;
      if (e_tree) cov_tree++;
      if (ev_flag) cov_flag++;
      if (e_rule == 3) begin
        if (newer) cov_giveup_newer++;
        else cov_giveup_timeout++;
      end
      err = e_rule > 2;
      if (!err && tone >= TONES) begin
        err = 1;
        cov_oob++;
      end else if (!err && !written[e_bank][tone]) begin
        err = 1;
        cov_unwritten++;
      end
      nss_m1 = (e_rule <= 2) ? bnss[e_bank] : 0;
      nrx_m1 = (e_rule <= 2) ? bnrx[e_bank] : 0;
      v.due = cyc + DEPTH;
      v.ctx = '0;
      v.ctx[`HL_CTX_TONE_LSB+:`HL_TONE_W] = 11'(tone);
      v.ctx[`HL_CTX_SOP_BIT] = sop;
      v.ctx[`HL_CTX_TLAST_BIT] = s_rx_tlast;
      v.ctx[`HL_CTX_ERR_BIT] = err;
      v.ctx[`HL_CTX_BANK_BIT] = (e_rule <= 2) ? e_bank[0] : 1'b0;
      v.ctx[`HL_CTX_TAGGED_BIT] = e_rule <= 2;
      v.ctx[`HL_CTX_MW_LSB+:32] = mode;
      v.ctx[`HL_CTX_NSS_LSB+:2] = 2'(nss_m1);
      v.ctx[`HL_CTX_NRX_LSB+:2] = 2'(nrx_m1);
      v.ctx[`HL_CTX_SEQ_LSB+:8] = 8'(m_seq);
      if (err) begin
        v.yr    = '0;
        v.rgrp  = '0;
        satr    = 0;
        satin   = 0;
        satr_yr = 0;
        cov_err++;
        expect_err.push_back(cyc + 3);
      end else begin
        model_vector(s_rx_tdata, nrx_m1, nss_m1, e_tree, qmem[e_bank][tone], v.yr, satr, satin,
                     satr_yr);
        if (e_tree) cov_nshift[qmem[e_bank][tone][`HL_QGRP_NSHIFT_LSB+:`HL_NSHIFT_W]]++;
        v.rgrp = rmem[e_bank][tone] & record_mask();
        if (satin) begin
          cov_sat_in++;
          expect_sat_in.push_back(cyc + 3);
        end
      end
      if (satr && !satr_yr) cov_satr++;
      if (satr_yr && e_tree) cov_satr_tree++;
      if (satr_yr && !e_tree) cov_satr_lin++;
      v.ctx[`HL_CTX_SATR_BIT] = satr;
      expect_vec.push_back(v);
      f.adm = cyc;
      f.tree = e_tree;
      f.to_bank = e_rule <= 2;
      f.bank = e_bank;
      flight.push_back(f);
    end

    // vector and event outputs
    if (vec_valid) begin
      if (expect_vec.size() == 0 || expect_vec[0].due != cyc) begin
        fail("unexpected vec_valid");
      end else begin
        if (vec_ctx !== expect_vec[0].ctx)
          fail($sformatf("ctx %h, expected %h", vec_ctx, expect_vec[0].ctx));
        if (vec_yr !== expect_vec[0].yr)
          fail($sformatf("yr %h, expected %h", vec_yr, expect_vec[0].yr));
        if (vec_rgrp !== expect_vec[0].rgrp) fail("rgrp");
        void'(expect_vec.pop_front());
      end
    end else if (expect_vec.size() != 0 && expect_vec[0].due <= cyc) begin
      fail("missing vec_valid");
      void'(expect_vec.pop_front());
    end
    if (ev_err_vec) begin
      if (expect_err.size() == 0 || expect_err[0] != cyc) fail("unexpected ev_err_vec");
      else void'(expect_err.pop_front());
    end else if (expect_err.size() != 0 && expect_err[0] <= cyc) begin
      fail("missing ev_err_vec");
      void'(expect_err.pop_front());
    end
    if (ev_sat_in) begin
      if (expect_sat_in.size() == 0 || expect_sat_in[0] != cyc) fail("unexpected ev_sat_in");
      else void'(expect_sat_in.pop_front());
    end else if (expect_sat_in.size() != 0 && expect_sat_in[0] <= cyc) begin
      fail("missing ev_sat_in");
      void'(expect_sat_in.pop_front());
    end
  endtask

  // STATE UPDATE AT THE CLOCK EDGE
  task automatic update();
    bit acc_sop_armed;
    int b_other;
    bit tv;
    tv = s_rx_tvalid;
    if (!rst_n) begin
      m_prev_rst = 0;
      m_prev_acc = 0;
      m_first = 1;
      m_count = 0;
      m_last_tree = -1000;
      m_wait = 0;
      m_seq = 0;
      expect_vec.delete();
      expect_err.delete();
      expect_sat_in.delete();
      flight.delete();
      w_q_rd = 0;
      w_r_rd = 0;
      for (int b = 0; b < 2; b++) begin
        bst[b]   = FREE;
        drain[b] = 0;
      end
      act_mode = `HL_MODE_RESET;
      pend_mode = `HL_MODE_RESET;
      armed = 0;
      have_beat = 0;
      sym_left = 0;
      stall_left = 0;
      return;
    end

    // model
    m_prev_rst = 1;
    m_prev_acc = e_acc;
    if (e_live && tv && e_rule == 3 && !e_acc) m_wait++;
    else m_wait = 0;
    if (m_wait > 40) cov_wait_long++;
    if (m_wait > 200 && swap_wait == 0) cov_wait_unlimited++;
    if (e_acc) begin
      m_first = s_rx_tlast;
      m_seq   = (m_seq + 1) % 256;
      m_count++;
      if (e_tree) m_last_tree = cyc;
    end
    if (e_sent) begin
      flight_t f;
      f = flight.pop_front();
      m_count--;
      if (f.to_bank) drain[f.bank]--;
    end

    // banks
    if (e_acc && e_rule <= 2) drain[e_bank]++;
    if (e_acc && e_rule == 2) begin
      b_other = 1 - e_bank;
      if (bst[b_other] == READING) bst[b_other] = DRAINING;
      bst[e_bank] = READING;
    end
    for (int b = 0; b < 2; b++) begin
      if (e_free[b] && bst[b] == READY) bst[b] = FREE;
      if (bst[b] == DRAINING && drain[b] == 0) bst[b] = FREE;
      if (bst[b] == WRITING) begin
        write_left[b]--;
        if (write_left[b] == 0) bst[b] = READY;
      end
    end
    if (rnd(3000) == 0) begin
      for (int b = 0; b < 2; b++)
      if (bst[b] == READY && !(e_acc && e_rule == 2 && e_bank == b)) bst[b] = FREE;
    end
    if (rnd(60) == 0 && bst[0] != WRITING && bst[1] != WRITING) begin
      for (int b = 0; b < 2; b++) begin
        if (bst[b] == FREE) begin
          bst[b] = WRITING;
          bset[b] = next_set;
          bnss[b] = rnd(MaxStreams);
          bnrx[b] = rnd(MaxRx);
          write_left[b] = 10 + rnd(300);
          next_set = (next_set + 1 + ((rnd(8) == 0) ? rnd(3) : 0)) % 16;
          fill_bank(b);
          break;
        end
      end
    end

    // mode registers
    acc_sop_armed = e_acc && e_sop && armed;
    if (acc_sop_armed) begin
      act_mode = pend_mode;
      armed = 0;
    end
    if (rnd(150) == 0) begin
      pend_mode = random_mode();
      armed = 1;
    end
    if (rnd(2000) == 0) begin
      case (rnd(
          5
      ))
        0: swap_wait = 16'd0;
        1: swap_wait = 16'd1;
        2: swap_wait = 16'd3;
        3: swap_wait = 16'd17;
        default: swap_wait = 16'd100;
      endcase
    end

    // record reads, two cycles after the request as in hl_tbuf
    if (w_q_rd) begin
      q_data = qmem[w_q_bank][w_q_tone];
      q_written = written[w_q_bank][w_q_tone];
    end else begin
      for (int w = 0; w < `HL_QGRP_W; w += 32) q_data[w+:32] = $urandom;
      q_written = rnd(2) == 0;
    end
    if (w_r_rd) r_data = rmem[w_r_bank][w_r_tone];
    else for (int w = 0; w < `HL_RGRP_W; w += 32) r_data[w+:32] = $urandom;
    w_q_rd   = s_q_rd;
    w_q_bank = s_q_bank;
    w_q_tone = s_q_tone;
    w_r_rd   = s_r_rd;
    w_r_bank = s_r_bank;
    w_r_tone = s_r_tone;

    // source
    if (e_acc) have_beat = 0;
    if (have_beat) beat_age++;
    if (beat_age > STALL_LIMIT) begin
      fail("beat stuck");
      beat_age = 0;
    end
  endtask

  // INPUTS OF THE CYCLE
  task automatic drive();
    if (rst_n && !have_beat && rnd(3) != 0) new_beat();
    s_rx_tvalid = have_beat;
    s_rx_tdata  = have_beat ? beat_data : 128'($urandom);
    s_rx_tuser  = have_beat ? beat_user : 17'($urandom);
    s_rx_tlast  = have_beat ? beat_last : 1'b0;
    mode_active = act_mode;
    mode_next   = armed ? pend_mode : act_mode;
    for (int b = 0; b < 2; b++) begin
      bank_state[3*b+:3] = 3'(bst[b]);
      bank_set[4*b+:4] = 4'(bset[b]);
      bank_nss_m1[2*b+:2] = 2'(bnss[b]);
      bank_nrx_m1[2*b+:2] = 2'(bnrx[b]);
    end
    if (stall_left > 0) stall_left--;
    else if (rnd(700) == 0) stall_left = rnd(900);
    e_sent = 0;
    if (rst_n && flight.size() != 0 && stall_left == 0) begin
      if (cyc >= flight[0].adm + (flight[0].tree ? `HL_LAT_TREE : `HL_LAT_LIN)) e_sent = 1;
    end
    sent = e_sent;
  endtask

  // MAIN LOOP
  initial begin
    void'($urandom(SEED));
    errors = 0;
    reported = 0;
    next_set = 0;
    swap_wait = 16'd0;
    for (int b = 0; b < 2; b++) begin
      bst[b]  = FREE;
      bset[b] = 0;
      bnss[b] = 0;
      bnrx[b] = 0;
      fill_bank(b);
    end
    rst_n = 1'b0;
    q_data = '0;
    q_written = 1'b0;
    r_data = '0;
    for (cyc = 0; cyc < CYCLES; cyc++) begin
      rst_n = !(cyc < 4 || (cyc >= 60000 && cyc < 60003) || cyc == 90000);
      drive();
      @(negedge clk);
      evaluate();
      @(posedge clk);
      #1;
      update();
    end

    $display("rules %0d %0d %0d %0d, giveups newer %0d timeout %0d, discards %0d", cov_rule[1],
             cov_rule[2], cov_rule[3], cov_rule[4], cov_giveup_newer, cov_giveup_timeout,
             cov_discard);
    $display("tree %0d, gap blocks %0d, full lin %0d, full tree %0d, flags %0d", cov_tree,
             cov_gap_block, cov_full_lin, cov_full_tree, cov_flag);
    $display("err %0d (range %0d, unwritten %0d), yn saturations %0d, sat_in %0d", cov_err, cov_oob,
             cov_unwritten, cov_satr, cov_sat_in);
    $display("yr saturations linear %0d tree %0d, tree vectors with nshift 0 %0d, 12 %0d",
             cov_satr_lin, cov_satr_tree, cov_nshift[0], cov_nshift[`HL_NSHIFT_MAX]);
    $display("long waits %0d, unlimited waits %0d", cov_wait_long, cov_wait_unlimited);
    if (cov_rule[1] == 0 || cov_rule[2] == 0 || cov_rule[3] == 0 || cov_rule[4] == 0 ||
        cov_giveup_newer == 0 || cov_giveup_timeout == 0 || cov_discard == 0 ||
        cov_tree == 0 || cov_gap_block == 0 || cov_full_lin == 0 || cov_full_tree == 0 ||
        cov_flag == 0 || cov_oob == 0 || cov_unwritten == 0 || cov_satr == 0 ||
        cov_satr_lin == 0 || cov_satr_tree == 0 || cov_nshift[0] == 0 ||
        cov_nshift[`HL_NSHIFT_MAX] == 0 ||
        cov_sat_in == 0 || cov_wait_long == 0 || cov_wait_unlimited == 0) begin
      $display("coverage hole");
      errors++;
    end
    if (errors == 0) $display("RESULT: PASS");
    else $display("RESULT: FAIL (%0d mismatches)", errors);
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (CYCLES + 1000) @(posedge clk);
    $display("RESULT: FAIL (watchdog)");
    $finish;
  end

endmodule
