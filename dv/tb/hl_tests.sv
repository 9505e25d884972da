`include "hl_defs.vh"

package hl_test_pkg;

  import hl_check_pkg::*;
  import hl_tb_pkg::*;

  typedef int int_q[$];

  class hl_mode;
    int det;
    int ksel;    // K = 4(KSEL+1)
    bit presel;
    int modulation[4];
    int scale = 16;
    int clip  = 127;

    static int ksel_top = 3;  // largest legal KSEL of the build

    function bit [31:0] mode_word();
      return {27'd0, presel, 2'(ksel), 2'(det)};
    endfunction

    function int k();
      return 4 * (ksel + 1);
    endfunction

    function bit [31:0] mod_word();
      bit [31:0] w;
      w = '0;
      for (int s = 0; s < 4; s++) w[3*s+:3] = 3'(modulation[s]);
      return w;
    endfunction

    function bit [31:0] llr_word();
      return {17'd0, 7'(clip), 8'(scale)};
    endfunction

    static function hl_mode make(int det, int m0, int m1, int m2, int m3);
      hl_mode m;
      m               = new;
      m.det           = det;
      m.modulation[0] = m0;
      m.modulation[1] = m1;
      m.modulation[2] = m2;
      m.modulation[3] = m3;
      return m;
    endfunction

    static function hl_mode random(int det = -1);
      hl_mode m;
      m     = new;
      m.det = (det < 0) ? urange(0, 1) : det;
      foreach (m.modulation[s]) m.modulation[s] = urange(0, 6);
      m.scale = chance(10) ? urange(0, 255) : urange(8, 48);
      m.clip  = chance(30) ? urange(1, 127) : 127;
      if (m.det == `HL_DET_KBEST) begin
        m.ksel   = urange(0, ksel_top);
        m.presel = chance(50);
      end
      return m;
    endfunction

    // any detector; a linear mode also gets KSEL and PRESEL, which it must ignore
    static function hl_mode random_any(int tree_pct);
      hl_mode m;
      m = random(chance(tree_pct) ? `HL_DET_KBEST : urange(0, 1));
      if (m.det != `HL_DET_KBEST) begin
        m.ksel   = urange(0, ksel_top);
        m.presel = chance(50);
      end
      return m;
    endfunction

    function string name();
      string d;
      d = (det == `HL_DET_KBEST) ? $sformatf("kbest K=%0d presel %0d", k(), presel) :
          (det == `HL_DET_SIC) ? "mmse-sic" : "mmse";
      return $sformatf("%s mod %0d%0d%0d%0d scale %0d clip %0d", d, modulation[0], modulation[1], modulation[2],
                       modulation[3], scale, clip);
    endfunction
  endclass

  typedef class hl_cover_tests;
  typedef class hl_tree_tests;
  typedef class hl_ber_tests;
  typedef class hl_limit_tests;
  typedef class hl_coupled_tests;
  typedef class hl_stress_tests;
  typedef class hl_hazard_tests;
  typedef class hl_edge_tests;
  typedef class hl_sinr_tests;
  typedef class hl_corner_tests;
  typedef class hl_meet_tests;
  typedef class hl_flight_tests;
  typedef class hl_channel_tests;

  class hl_tests;

    hl_env env;
    int    bank_tones;
    int    max_streams;
    int    max_rx;
    int    gap_pct;
    int    gap_max = 4;

    function new(hl_env env);
      this.env          = env;
      bank_tones        = env.bank_tones;
      max_streams       = env.max_streams;
      max_rx            = env.max_rx;
      hl_mode::ksel_top = env.k_max / 4 - 1;
    endfunction

    // TONE LISTS
    function int_q tone_range(int lo, int n);
      int_q q;
      for (int i = 0; i < n; i++) q.push_back(lo + i);
      return q;
    endfunction

    function int_q tone_pick(int n, int lo, int hi);
      int_q q;
      bit   used[int];
      int   t;
      if (n > hi - lo + 1) n = hi - lo + 1;
      while (q.size() < n) begin
        t = urange(lo, hi);
        if (!used.exists(t)) begin
          used[t] = 1;
          q.push_back(t);
        end
      end
      return q;
    endfunction

    // symbol tones from a set, now and then a tone the set did not write
    function int_q symbol_tones(hl_channel_set s, int n, int foreign_pct = 0);
      int_q q;
      for (int i = 0; i < n; i++)
        q.push_back(chance(foreign_pct) ? urange(0, bank_tones - 1) : s.tones[urange(0, s.tones.size() - 1)]);
      return q;
    endfunction

    // CHANNEL SETS
    task load(hl_channel_set s, bit discard = 0);
      hl_gen::set_beats(s, env.csi_q, discard, gap_pct, gap_max);
    endtask

    function hl_channel_set random_set(int id, int ntones, int kind_pct = 0);
      int nss;
      int nrx;
      nss = urange(1, max_streams);
      nrx = urange(nss, max_rx);
      return hl_gen::make_set(id, nss, nrx, tone_pick(ntones, 0, bank_tones - 1), kind_pct);
    endfunction

    // SIGMA CLAMP
    // Clamp flag of a tone by the normalization rule: N = M << (20 + 2e - E) is 2^34 or more, with
    // e the tone exponent of the used entries.
    static function bit sigma_clamps(hl_tone_channel h, bit [15:0] code, int nss, int nrx);
      int     peak;
      int     e;
      int     v;
      longint n;
      peak = 0;
      for (int r = 0; r < nrx; r++)
        for (int c = 0; c < nss; c++) begin
          v    = (h.hr[r][c] < -32767) ? 32767 : (h.hr[r][c] < 0 ? -h.hr[r][c] : h.hr[r][c]);
          peak = (v > peak) ? v : peak;
          v    = (h.hi[r][c] < -32767) ? 32767 : (h.hi[r][c] < 0 ? -h.hi[r][c] : h.hi[r][c]);
          peak = (v > peak) ? v : peak;
        end
      e = 15;
      if (peak != 0) begin
        e = 0;
        while ((peak << e) < (1 << 14)) e++;
      end
      n = longint'(code[11:0]) << (20 + 2 * e - int'(code[15:12]));
      return n >= (longint'(1) << 34);
    endfunction

    // H with every entry at +-(32767 >> shift), all zero from shift 15 on
    static function hl_tone_channel scaled_channel(int shift);
      hl_tone_channel h;
      int             v;
      h = new;
      v = (shift >= 15) ? 0 : 32767 >> shift;
      for (int r = 0; r < 4; r++)
        for (int c = 0; c < 4; c++) begin
          h.hr[r][c] = chance(50) ? v : -v;
          h.hi[r][c] = chance(50) ? v : -v;
        end
      return h;
    endfunction

    // Eight tones from first on with full-scale noise on channels from half scale down, and the
    // boundaries of the clamp: e = 1 with M = 4095 stays below 2^34, e = 2 reaches it from M = 1024.
    function void add_clamp_tones(hl_channel_set s, int first);
      int        shifts[8];
      bit [15:0] codes[8];
      shifts = '{1, 2, 2, 2, 3, 8, 15, 0};
      codes  = '{16'h0FFF, 16'h0FFF, 16'h0400, 16'h03FF, 16'h1FFF, 16'h0FFF, 16'h0FFF, 16'h8FFF};
      foreach (shifts[i]) begin
        s.tones.push_back(first + i);
        s.h[first+i]    = scaled_channel(shifts[i]);
        s.code[first+i] = codes[i];
      end
    endfunction

    // CSI_CLAMP and SIGMA_CLAMP after a set that was loaded with both cleared
    task expect_clamps(hl_channel_set s, string label, output int seen);
      bit [31:0] count;
      bit [31:0] status;
      int        want;
      want = 0;
      foreach (s.tones[i])
        if (s.tones[i] < bank_tones && s.nss <= max_streams && s.nrx <= max_rx &&
            sigma_clamps(s.h[s.tones[i]], s.code[s.tones[i]], s.nss, s.nrx))
          want++;
      env.read(`HL_REG_CNT_CLAMP, count, 1);
      env.read(`HL_REG_STATUS, status, 1);
      $display("INFO %s: CSI_CLAMP %0d, SIGMA_CLAMP %0d, %0d written tones clamp by the normalization rule", label,
               count, status[`HL_ST_SIGMA_CLAMP], want);
      if (count != want)
        fail($sformatf("CLAMP %s: CSI_CLAMP reads %0d, %0d written tones clamp", label, count, want));
      if (status[`HL_ST_SIGMA_CLAMP] != (want != 0))
        fail($sformatf("CLAMP %s: SIGMA_CLAMP reads %0d with %0d clamped tones", label, status[`HL_ST_SIGMA_CLAMP],
                       want));
      seen = int'(count);
    endtask

    task clear_clamps();
      env.write_ok(`HL_REG_CNT_CLAMP, 0);
      env.write_ok(`HL_REG_STATUS, 32'(1 << `HL_ST_SIGMA_CLAMP));
    endtask

    // MODES
    task wait_disarmed();
      bit [31:0] d;
      longint    start;
      start = env.cycle;
      forever begin
        env.read(`HL_REG_CTRL, d);
        if (!d[0]) break;
        if (env.cycle - start > 100000) begin
          fail("TIMEOUT pending mode set never taken by a sop beat");
          env.finish_now();
        end
        env.clocks(8);
      end
    endtask

    task commit(hl_mode m);
      wait_disarmed();
      env.write_ok(`HL_REG_MODE, m.mode_word());
      env.write_ok(`HL_REG_MODULATION, m.mod_word());
      env.write_ok(`HL_REG_LLR, m.llr_word());
      env.write_ok(`HL_REG_CTRL, 1);
    endtask

    // PACKETS
    task symbol(hl_channel_set s, int id, int_q tones, hl_mode m, bit sop, bit swap, int sat_pct = 0,
                output hl_rx_item first);
      int at;
      at = env.rx_q.size();
      hl_gen::symbol(s, id, tones, m.modulation, sop, swap, env.rx_q, gap_pct, gap_max, sat_pct);
      first = env.rx_q[at];
    endtask

    // full-rate symbols of up to 52 tones from tone 0, a packet every 520 vectors
    task stream(hl_channel_set s, hl_mode m, int vectors);
      hl_rx_item first;
      int        sent;
      int        n;
      sent = 0;
      while (sent < vectors) begin
        if (env.rx_q.size() < 128) begin
          n = (vectors - sent < 52) ? vectors - sent : 52;
          symbol(s, s.id, tone_range(0, n), m, sent % 520 == 0, sent == 0, 0, first);
          sent += n;
        end else
          env.clocks(16);
      end
    endtask

    task packet(hl_channel_set s, int id, int nsym, int ntones, hl_mode m, int foreign_pct = 0,
                int sat_pct = 0, output hl_rx_item first);
      hl_rx_item f;
      for (int k = 0; k < nsym; k++) begin
        symbol(s, id, symbol_tones(s, ntones, foreign_pct), m, k == 0, k == 0, sat_pct, f);
        if (k == 0) first = f;
      end
    endtask

    // DISPATCH
    task run(string name);
      bit found;
      case (name)
        "smoke":                 smoke();
        "random_linear":         random_linear();
        "latency":               latency();
        "stall_release":         stall_release();
        "mode_swap_b2b":         mode_swap_b2b();
        "two_sets":              two_sets();
        "reset_mid":             reset_mid();
        "malformed_csi":         malformed_csi();
        "unwritten":             unwritten();
        "missing_tlast":         missing_tlast();
        "unused_set":            unused_set();
        "corners":               corners();
        "regs":                  regs();
        "reset_csi_then_packet": reset_csi_then_packet();
        "discard":               discard();
        "sop_truncated":         sop_truncated();
        "drain_busy":            drain_busy();
        default: begin
          hl_cover_tests::run(this, name, found);
          if (!found) hl_tree_tests::run(this, name, found);
          if (!found) hl_ber_tests::run(this, name, found);
          if (!found) hl_limit_tests::run(this, name, found);
          if (!found) hl_coupled_tests::run(this, name, found);
          if (!found) hl_stress_tests::run(this, name, found);
          if (!found) hl_hazard_tests::run(this, name, found);
          if (!found) hl_edge_tests::run(this, name, found);
          if (!found) hl_sinr_tests::run(this, name, found);
          if (!found) hl_corner_tests::run(this, name, found);
          if (!found) hl_meet_tests::run(this, name, found);
          if (!found) hl_flight_tests::run(this, name, found);
          if (!found) hl_channel_tests::run(this, name, found);
          if (!found) begin
            fail($sformatf("unknown test '%s'", name));
            env.finish_now();
          end
        end
      endcase
    endtask

    // TESTS

    task smoke();
      hl_channel_set s;
      hl_mode        m;
      hl_rx_item     first;
      m = hl_mode::make(`HL_DET_MMSE, 2, 2, 2, 2);
      s = hl_gen::make_set(1, max_streams, max_rx, tone_range(0, 16), 0, 25.0);
      load(s);
      commit(m);
      env.wait_bank(1);
      for (int k = 0; k < 2; k++) symbol(s, 1, tone_range(0, 16), m, k == 0, k == 0, 0, first);
      env.finish_test();
    endtask

    task random_linear();
      hl_channel_set s;
      hl_mode        m;
      hl_rx_item     first;
      int            sets;
      sets = 10;
      void'($value$plusargs("SETS=%d", sets));
      gap_pct             = 20;
      env.stall_pct       = 10;
      env.burst_per_mille = 3;
      for (int k = 0; k < sets; k++) begin
        s = random_set((k + 1) % 16, urange(4, 40), 3);
        load(s);
        m = hl_mode::random();
        commit(m);
        packet(s, s.id, urange(1, 5), urange(4, 24), m, 3, 1, first);
      end
      env.finish_test();
    endtask

    task latency();
      hl_channel_set s;
      hl_mode        m;
      int            vectors;
      vectors = 100000;
      void'($value$plusargs("VECTORS=%d", vectors));
      m = hl_mode::make(`HL_DET_MMSE, 2, 3, 1, 4);
      s = hl_gen::make_set(3, max_streams, max_rx, tone_range(0, 52), 0, 20.0);
      load(s);
      commit(m);
      env.wait_bank(3);
      env.meas_on = 1;
      stream(s, m, vectors);
      env.wait_rx_sent();
      if (env.clean_count != vectors)
        fail($sformatf("LATENCY %0d of %0d vectors left with m_llr_tready high throughout", env.clean_count,
                       vectors));
      env.figure("latency_mmse", $sformatf("%0d", env.clean_max), "at most 48 cycles, specified 44");
      env.figure("latency_mmse_min", $sformatf("%0d", env.clean_min), "equal to the maximum, specified 44");
      env.figure("throughput", $sformatf("%.4f", real'(env.meas_count - 1) / real'(env.meas_last - env.meas_first)),
                 "0.5 vectors per cycle");
      env.finish_test();
    endtask

    task stall_release();
      hl_channel_set s;
      hl_mode        m;
      hl_rx_item     first;
      m = hl_mode::make(`HL_DET_SIC, 1, 2, 3, 0);
      s = hl_gen::make_set(6, max_streams, max_rx, tone_range(100, 24), 0, 22.0);
      load(s);
      commit(m);
      env.wait_bank(6);
      env.force_stall = 1;
      packet(s, 6, 8, 24, m, 0, 0, first);
      env.wait_rx_quiet(300);
      env.figure("held_at_stall", $sformatf("%0d", env.outstanding), "32 vectors (linear admission limit)");
      if (env.outstanding != `HL_LIMIT_LIN)
        fail($sformatf("STALL admission stopped with %0d vectors held, expected %0d", env.outstanding,
                       `HL_LIMIT_LIN));
      env.force_stall = 0;
      env.wait_rx_sent();
      if (env.clean_count < 100)
        fail($sformatf("STALL only %0d vectors left with m_llr_tready high throughout", env.clean_count));
      env.figure("latency_after_release", $sformatf("%0d", env.clean_max), "44 cycles");
      env.finish_test();
    endtask

    task mode_swap_b2b();
      hl_channel_set s;
      hl_channel_set next;
      hl_mode        m;
      hl_mode        next_mode;
      hl_rx_item     first;
      int            ntones;
      gap_pct             = 0;
      env.stall_pct       = 25;
      env.burst_per_mille = 6;
      ntones              = 20;
      s                   = random_set(1, ntones);
      m                   = hl_mode::random();
      load(s);
      commit(m);
      env.wait_bank(1);
      for (int k = 0; k < 7; k++) symbol(s, 1, symbol_tones(s, ntones), m, k == 0, k == 0, 0, first);
      for (int p = 1; p < 6; p++) begin
        next      = random_set(p + 1, ntones);
        next_mode = hl_mode::random();
        next_mode.det = m.det ^ 1;
        load(next);
        env.wait_bank(p + 1);
        commit(next_mode);
        symbol(s, s.id, symbol_tones(s, ntones), m, 0, 0, 0, first);
        for (int k = 0; k < 7; k++)
          symbol(next, next.id, symbol_tones(next, ntones), next_mode, k == 0, k == 0, 0, first);
        s = next;
        m = next_mode;
      end
      symbol(s, s.id, symbol_tones(s, ntones), m, 0, 0, 0, first);
      env.finish_test();
    endtask

    task two_sets();
      hl_channel_set first_set;
      hl_channel_set second_set;
      hl_rx_item     first;
      hl_mode        m;
      first_set  = hl_gen::make_set(3, max_streams, max_rx, tone_range(0, 12), 0, 25.0);
      second_set = hl_gen::make_set(4, max_streams / 2, max_rx - 1, tone_range(6, 12), 0, 25.0);
      load(first_set);
      load(second_set);
      env.wait_bank(3);
      env.wait_bank(4);
      m = hl_mode::make(`HL_DET_MMSE, 3, 2, 1, 1);
      commit(m);
      for (int k = 0; k < 2; k++) symbol(second_set, 4, second_set.tones, m, k == 0, k == 0, 0, first);
      m = hl_mode::make(`HL_DET_SIC, 2, 2, 4, 1);
      commit(m);
      for (int k = 0; k < 2; k++) symbol(first_set, 3, first_set.tones, m, k == 0, k == 0, 0, first);
      env.finish_test();
    endtask

    task reset_mid();
      hl_channel_set s;
      hl_mode        m;
      hl_rx_item     first;
      hl_rx_item     held;
      hl_csi_item    csi_held;
      hl_apb_item    apb_held;
      longint        rise;
      m = hl_mode::make(`HL_DET_MMSE, 2, 2, 2, 2);
      s = hl_gen::make_set(2, max_streams, max_rx, tone_range(0, 16), 0, 25.0);
      load(s);
      commit(m);
      env.wait_bank(2);
      packet(s, 2, 6, 16, m, 0, 0, first);
      while (env.rx_count < 40 || env.first_of_symbol || env.rx_cur == null) env.clocks(1);

      // upstream keeps presenting through the reset
      env.reset_left = 2;
      load(s);
      apb_held       = new;
      apb_held.write = 1;
      apb_held.addr  = `HL_REG_SWAP_WAIT;
      apb_held.wdata = 32'd77;
      env.apb_q.push_back(apb_held);
      while (env.sys_vif.rst_n) env.clocks(1);
      held     = env.rx_cur;
      csi_held = env.csi_cur;
      while (!env.sys_vif.rst_n) env.clocks(1);
      env.clocks(4);
      rise = env.reset_rise;
      if (held == null) fail("RESET no s_rx beat presented through the reset");
      else if (!held.accepted || held.xfer_cycle != rise + 1)
        fail($sformatf("RESET s_rx beat held through reset not accepted in the first accepting cycle %0d",
                       rise + 1));
      if (csi_held == null || !csi_held.accepted || csi_held.xfer_cycle != rise + 1)
        fail($sformatf("RESET s_csi beat held through reset not accepted in cycle %0d", rise + 1));
      if (!apb_held.done || apb_held.done_cycle != rise + 1)
        fail($sformatf("RESET APB access held through reset completed at %0d, expected %0d", apb_held.done_cycle,
                       rise + 1));

      env.wait_rx_sent();
      env.wait_bank(2);
      m = hl_mode::make(`HL_DET_SIC, 3, 1, 2, 0);
      commit(m);
      packet(s, 2, 2, 16, m, 0, 0, first);
      env.finish_test();
    endtask

    task malformed_csi();
      hl_channel_set s;
      hl_mode        m;
      hl_rx_item     first;
      int            at;
      if (bank_tones > 1024) begin
        fail("malformed_csi needs a build with BANK_TONES below 2048");
        env.finish_now();
      end
      m = hl_mode::make(`HL_DET_MMSE, 1, 2, 1, 2);

      // tone out of range on the tlast beat
      s = hl_gen::make_set(1, 2, 2, tone_range(0, 8), 0, 25.0);
      at = env.csi_q.size();
      load(s);
      env.csi_q[$].user[`HL_CSI_TONE_LSB+:`HL_TONE_W] = 11'(bank_tones + 44);
      env.wait_bank(1);
      commit(m);
      packet(s, 1, 2, 8, m, 0, 0, first);

      // good set afterwards
      s = hl_gen::make_set(2, 3, 4, tone_range(20, 10), 0, 25.0);
      load(s);
      env.wait_bank(2);
      commit(m);
      packet(s, 2, 2, 10, m, 0, 0, first);

      // tone index changes inside a tone
      s  = hl_gen::make_set(3, 3, 3, tone_range(40, 8), 0, 25.0);
      at = env.csi_q.size();
      load(s);
      env.csi_q[at + 3 * 2 + 1].user[`HL_CSI_TONE_LSB+:`HL_TONE_W] = 11'd43;
      env.wait_bank(3);
      commit(m);
      packet(s, 3, 2, 8, m, 0, 0, first);

      // nss, nrx and set id change inside a set
      s  = hl_gen::make_set(4, 2, 4, tone_range(60, 8), 0, 25.0);
      at = env.csi_q.size();
      load(s);
      env.csi_q[at + 4].user[`HL_CSI_NSS_LSB+:2]             = 2'd3;
      env.csi_q[at + 7].user[`HL_CSI_NRX_LSB+:2]             = 2'd1;
      env.csi_q[at + 10].user[`HL_CSI_SET_LSB+:`HL_SET_ID_W] = 4'd9;
      env.wait_bank(4);
      commit(m);
      packet(s, 4, 2, 8, m, 0, 0, first);

      // tlast on the first column of the last tone
      s  = hl_gen::make_set(5, 2, 2, tone_range(80, 6), 0, 25.0);
      at = env.csi_q.size();
      load(s);
      void'(env.csi_q.pop_back());
      env.csi_q[$].last = 1;
      env.wait_bank(5);
      commit(m);
      packet(s, 5, 2, 6, m, 0, 0, first);

      // nrx below nss
      s = hl_gen::make_set(6, 3, 2, tone_range(90, 8), 0, 25.0);
      load(s);
      env.wait_bank(6);
      m = hl_mode::make(`HL_DET_SIC, 1, 2, 1, 2);
      commit(m);
      packet(s, 6, 2, 8, m, 0, 0, first);
      env.finish_test();
    endtask

    task unwritten();
      hl_channel_set s;
      hl_mode        m;
      hl_rx_item     first;
      int_q          all;
      int            top;
      top = (bank_tones < 64) ? bank_tones : 64;
      all = tone_range(0, top);
      all.push_back(bank_tones - 1);
      if (bank_tones < 2048) all.push_back(bank_tones + 3);
      m = hl_mode::make(`HL_DET_MMSE, 1, 2, 2, 1);

      s = hl_gen::make_set(1, 4, 4, tone_range(0, top), 0, 25.0);
      load(s);
      env.wait_bank(1);
      commit(m);
      for (int k = 0; k < 2; k++) symbol(s, 1, all, m, k == 0, k == 0, 0, first);

      s = hl_gen::make_set(2, 2, 2, tone_range(0, 16), 0, 25.0);
      load(s);
      env.wait_bank(2);
      commit(m);
      symbol(s, 2, all, m, 1, 1, 0, first);

      s = hl_gen::make_set(3, 1, 1, tone_range(32, 9), 0, 25.0);
      load(s);
      env.wait_bank(3);
      m = hl_mode::make(`HL_DET_SIC, 3, 2, 2, 1);
      commit(m);
      symbol(s, 3, all, m, 1, 1, 0, first);
      env.wait_rx_sent();

      env.pulse_reset(3);
      s = hl_gen::make_set(4, 2, 3, tone_range(5, 5), 0, 25.0);
      load(s);
      env.wait_bank(4);
      commit(m);
      symbol(s, 4, all, m, 1, 1, 0, first);
      env.finish_test();
    endtask

    task missing_tlast();
      hl_channel_set s;
      hl_channel_set joined;
      hl_mode        m;
      hl_rx_item     first;
      int            at;
      m = hl_mode::make(`HL_DET_MMSE, 2, 1, 3, 1);
      s = hl_gen::make_set(1, max_streams - 1, max_rx, tone_range(0, 10), 0, 25.0);
      load(s);
      env.wait_bank(1);
      commit(m);
      symbol(s, 1, s.tones, m, 1, 1, 0, first);
      at = env.rx_q.size();
      symbol(s, 1, s.tones, m, 0, 0, 0, first);
      env.rx_q[$].last = 0;
      symbol(s, 1, s.tones, m, 0, 1, 0, first);
      symbol(s, 1, s.tones, m, 0, 0, 0, first);
      env.wait_rx_sent();

      // set without tlast runs into the next one
      joined = hl_gen::make_set(2, 2, 2, tone_range(20, 6), 0, 25.0);
      s      = hl_gen::make_set(3, 2, 2, tone_range(30, 6), 0, 25.0);
      load(joined);
      env.csi_q[$].last = 0;
      load(s);
      foreach (s.tones[i]) begin
        joined.tones.push_back(s.tones[i]);
        joined.h[s.tones[i]]    = s.h[s.tones[i]];
        joined.code[s.tones[i]] = s.code[s.tones[i]];
      end
      env.wait_bank(2);
      commit(m);
      symbol(joined, 2, joined.tones, m, 1, 1, 0, first);
      env.write_ok(`HL_REG_SWAP_WAIT, 100);
      symbol(s, 3, s.tones, m, 1, 1, 0, first);
      env.finish_test();
    endtask

    task unused_set();
      hl_channel_set unused;
      hl_channel_set used;
      hl_channel_set late;
      hl_mode        m;
      hl_rx_item     first;
      m      = hl_mode::make(`HL_DET_SIC, 2, 2, 2, 2);
      unused = hl_gen::make_set(1, 2, 2, tone_range(0, 8), 0, 25.0);
      used   = hl_gen::make_set(2, max_streams, max_rx, tone_range(0, 8), 0, 25.0);
      late   = hl_gen::make_set(3, max_streams - 1, max_rx, tone_range(0, 8), 0, 25.0);
      load(unused);
      load(used);
      env.wait_bank(1);
      env.wait_bank(2);
      commit(m);
      packet(used, 2, 2, 8, m, 0, 0, first);
      load(late);
      env.wait_rx_sent();
      env.clocks(200);
      if (env.bank_with(1, `HL_BANK_READY) < 0) fail("BANK unused set 1 left the ready state early");
      if (env.csi_count != unused.tones.size() * unused.nss + used.tones.size() * used.nss)
        fail("BANK set 3 claimed a bank while none was free");
      commit(m);
      packet(late, 3, 2, 8, m, 0, 0, first);
      env.finish_test();
    endtask

    task corners();
      hl_channel_set s;
      hl_mode        m;
      hl_rx_item     first;
      int            clamped;
      bit [15:0]     codes[4];
      codes = '{16'h0000, 16'h0FFF, 16'hF001, 16'h0800};

      // degenerate channels and extreme noise codes
      s = hl_gen::make_set(1, 4, 4, tone_range(0, 24), 100, 20.0);
      foreach (s.tones[i]) s.code[s.tones[i]] = chance(60) ? codes[urange(0, 3)] : 16'($urandom);
      load(s);
      env.wait_bank(1);
      m = hl_mode::make(`HL_DET_MMSE, 1, 2, 3, 6);
      commit(m);
      packet(s, 1, 2, 24, m, 0, 2, first);
      m = hl_mode::make(`HL_DET_SIC, 6, 5, 4, 0);
      commit(m);
      packet(s, 1, 2, 24, m, 0, 2, first);

      // single stream BPSK with saturated samples
      for (int nrx = 1; nrx <= 4; nrx++) begin
        s = hl_gen::make_set(1 + nrx, 1, nrx, tone_range(10 * nrx, 8), 20, 10.0);
        load(s);
        env.wait_bank(1 + nrx);
        m = hl_mode::make(nrx % 2, 0, 1, 1, 1);
        m.scale = 255;
        commit(m);
        packet(s, 1 + nrx, 2, 8, m, 0, 40, first);
      end

      // Full-scale channel with full-scale noise. A full-scale H has e = 0 and cannot clamp, so
      // eight tones with smaller H and the same noise follow, most of which clamp.
      s = hl_gen::make_set(7, 2, 4, tone_range(200, 8), 100, 0.0);
      foreach (s.tones[i]) begin
        s.h[s.tones[i]]    = hl_gen::channel(2, 4, 0.1);
        s.code[s.tones[i]] = 16'h0FFF;
      end
      add_clamp_tones(s, 208);
      env.wait_idle();
      clear_clamps();
      load(s);
      env.wait_bank(7);
      expect_clamps(s, "corners full-scale noise", clamped);
      if (clamped == 0) fail("CLAMP corners: no sigma clamped under full-scale noise");
      m = hl_mode::make(`HL_DET_MMSE, 3, 3, 0, 0);
      commit(m);
      packet(s, 7, 2, 8, m, 0, 10, first);
      packet(s, 7, 1, 16, m, 0, 10, first);
      env.finish_test();
    endtask

    task expect_read(bit [11:0] addr, bit [31:0] value);
      bit [31:0] d;
      env.read(addr, d, 1);
      if (d != value) fail($sformatf("REGS 0x%03x reads %08x, specified %08x", addr, d, value));
    endtask

    task expect_slverr(bit write, bit [11:0] addr, bit [31:0] data = 0, bit [3:0] strb = 4'hF);
      hl_apb_item it;
      it       = new;
      it.write = write;
      it.addr  = addr;
      it.wdata = data;
      it.strb  = strb;
      env.apb(it);
      if (!it.slverr)
        fail($sformatf("REGS %s 0x%03x data %08x completed without PSLVERR", write ? "write" : "read", addr,
                       data));
    endtask

    task expect_irq_after(hl_apb_item it, bit was, bit now);
      env.clocks(4);
      if (env.irq_at(it.done_cycle + 1) !== was || env.irq_at(it.done_cycle + 2) !== now)
        fail($sformatf("IRQ after access at cycle %0d: %0d then %0d, expected %0d then %0d", it.done_cycle,
                       env.irq_at(it.done_cycle + 1), env.irq_at(it.done_cycle + 2), was, now));
    endtask

    task regs();
      hl_channel_set s;
      hl_mode        m;
      hl_rx_item     first;
      hl_apb_item    it;
      bit [31:0]     d;
      bit            e;
      int            log2_tones;
      bit [11:0]     unmapped[7];
      bit [11:0]     read_only[6];
      unmapped   = '{12'h008, 12'h00C, 12'h02C, 12'h058, 12'h05C, 12'h100, 12'hFFC};
      read_only  = '{`HL_REG_ID, `HL_REG_CONFIG, `HL_REG_ACT_MODE, `HL_REG_ACT_MODUL, `HL_REG_ACT_LLR, `HL_REG_BANK};
      log2_tones = $clog2(bank_tones);

      // reset values
      expect_read(`HL_REG_ID, `HL_ID_VALUE);
      expect_read(`HL_REG_CONFIG, 32'(max_streams | (max_rx << 3) | (env.k_max << 6) | (log2_tones << 11)));
      expect_read(`HL_REG_CTRL, 0);
      expect_read(`HL_REG_MODE, `HL_MODE_RESET);
      expect_read(`HL_REG_MODULATION, `HL_MODUL_RESET);
      expect_read(`HL_REG_LLR, `HL_LLR_RESET);
      expect_read(`HL_REG_ACT_MODE, `HL_MODE_RESET);
      expect_read(`HL_REG_ACT_MODUL, `HL_MODUL_RESET);
      expect_read(`HL_REG_ACT_LLR, `HL_LLR_RESET);
      expect_read(`HL_REG_STATUS, 0);
      expect_read(`HL_REG_IRQ_ENABLE, 0);
      expect_read(`HL_REG_BANK, 0);
      expect_read(`HL_REG_SWAP_WAIT, 0);
      for (int a = `HL_REG_CNT_SAT_IN; a <= `HL_REG_CNT_ERR_VEC; a += 4) expect_read(12'(a), 0);

      // unmapped and read-only
      foreach (unmapped[i]) begin
        expect_slverr(0, unmapped[i]);
        expect_slverr(1, unmapped[i], 32'hFFFF_FFFF);
      end
      foreach (read_only[i]) expect_slverr(1, read_only[i], 32'h0000_0001);
      expect_read(`HL_REG_ID, `HL_ID_VALUE);
      expect_read(`HL_REG_BANK, 0);
      env.read(12'h012, d);

      // illegal field values
      expect_slverr(1, `HL_REG_MODE, 32'h3);
      expect_slverr(1, `HL_REG_MODE, 32'h1F);
      expect_slverr(1, `HL_REG_MODE, 32'h0000_0307, 4'b0001);
      expect_slverr(1, `HL_REG_MODULATION, 32'h0000_0E49);
      expect_slverr(1, `HL_REG_MODULATION, 32'h0000_0007);
      expect_slverr(1, `HL_REG_LLR, 32'h0000_0010);
      expect_read(`HL_REG_MODE, `HL_MODE_RESET);
      expect_read(`HL_REG_MODULATION, `HL_MODUL_RESET);
      expect_read(`HL_REG_LLR, `HL_LLR_RESET);

      // K-best fields, kept whatever DET is
      env.write_ok(`HL_REG_MODE, 32'h1E);
      expect_read(`HL_REG_MODE, 32'h1E);
      env.write_ok(`HL_REG_MODE, 32'h19);
      expect_read(`HL_REG_MODE, 32'h19);
      env.write_ok(`HL_REG_MODE, 32'hFFFF_FFE6);
      expect_read(`HL_REG_MODE, 32'h06);
      env.write(`HL_REG_MODE, 32'h0000_00F0, 4'b0010, e);
      expect_read(`HL_REG_MODE, 32'h06);
      env.write_ok(`HL_REG_MODE, `HL_MODE_RESET);

      // byte strobes
      env.write(`HL_REG_LLR, 32'h0000_3320, 4'b0001, e);
      expect_read(`HL_REG_LLR, 32'h0000_7F20);
      env.write(`HL_REG_LLR, 32'h0000_3344, 4'b0010, e);
      expect_read(`HL_REG_LLR, 32'h0000_3320);
      env.write(`HL_REG_LLR, 32'hFFFF_FFFF, 4'b1100, e);
      env.read(`HL_REG_LLR, d);
      env.write(`HL_REG_MODULATION, 32'h0000_0FB6, 4'b0010, e);
      env.read(`HL_REG_MODULATION, d);
      env.write(`HL_REG_MODULATION, 32'h0000_0000, 4'b0000, e);
      env.read(`HL_REG_MODULATION, d);
      env.write(`HL_REG_SWAP_WAIT, 32'h0001_2345, 4'hF, e);
      expect_read(`HL_REG_SWAP_WAIT, 32'h0000_2345);
      env.write(`HL_REG_SWAP_WAIT, 32'h0000_AA00, 4'b0010, e);
      expect_read(`HL_REG_SWAP_WAIT, 32'h0000_AA45);
      env.write_ok(`HL_REG_SWAP_WAIT, 0);
      env.write(`HL_REG_IRQ_ENABLE, 32'hFFFF_FFFF, 4'hF, e);
      expect_read(`HL_REG_IRQ_ENABLE, 32'((1 << `HL_STATUS_W) - 1));
      env.write_ok(`HL_REG_IRQ_ENABLE, 0);

      // commit and cancel
      env.write_ok(`HL_REG_MODE, 32'h1);
      env.write_ok(`HL_REG_CTRL, 32'h1);
      expect_read(`HL_REG_CTRL, 32'h1);
      expect_slverr(1, `HL_REG_MODE, 32'h0);
      expect_slverr(1, `HL_REG_MODULATION, 32'h0);
      expect_slverr(1, `HL_REG_LLR, 32'h7F10);
      expect_read(`HL_REG_MODE, 32'h1);
      env.write_ok(`HL_REG_CTRL, 32'h2);
      expect_read(`HL_REG_CTRL, 32'h0);
      expect_read(`HL_REG_ACT_MODE, `HL_MODE_RESET);
      m = hl_mode::make(`HL_DET_SIC, 2, 1, 4, 3);
      m.scale = 24;
      m.clip  = 90;
      commit(m);
      s = hl_gen::make_set(5, 4, 4, tone_range(0, 8), 0, 25.0);
      load(s);
      env.wait_bank(5);
      packet(s, 5, 1, 8, m, 0, 0, first);
      env.wait_rx_sent();
      expect_read(`HL_REG_CTRL, 0);
      expect_read(`HL_REG_ACT_MODE, m.mode_word());
      expect_read(`HL_REG_ACT_MODUL, m.mod_word());
      expect_read(`HL_REG_ACT_LLR, m.llr_word());

      // status, counters and irq
      env.wait_idle();
      env.check_regs();
      symbol(s, 11, tone_range(0, 6), m, 1, 0, 0, first);
      env.wait_rx_sent();
      env.clocks(20);
      expect_read(`HL_REG_CNT_ERR_VEC, 6);
      env.read(`HL_REG_STATUS, d, 1);
      if (!d[`HL_ST_RX_ERR_VEC]) fail("REGS RX_ERR_VEC not set after error vectors");
      it       = new;
      it.write = 1;
      it.addr  = `HL_REG_IRQ_ENABLE;
      it.wdata = 32'(1 << `HL_ST_RX_ERR_VEC);
      env.apb(it);
      expect_irq_after(it, 0, 1);
      it       = new;
      it.write = 1;
      it.addr  = `HL_REG_STATUS;
      it.wdata = 32'(1 << `HL_ST_RX_ERR_VEC);
      env.apb(it);
      expect_irq_after(it, 1, 0);
      expect_read(`HL_REG_STATUS, d & ~32'(1 << `HL_ST_RX_ERR_VEC));
      env.write(`HL_REG_CNT_ERR_VEC, 32'h0, 4'h0, e);
      if (e) fail("REGS counter clear refused");
      expect_read(`HL_REG_CNT_ERR_VEC, 0);
      env.write(`HL_REG_STATUS, 32'h0, 4'hF, e);
      env.write(`HL_REG_STATUS, 32'hFFFF_FFFF, 4'hF, e);
      expect_read(`HL_REG_STATUS, 0);

      // sop on a beat that does not follow tlast
      env.write_ok(`HL_REG_IRQ_ENABLE, 32'h7FF);
      symbol(s, 5, tone_range(0, 4), m, 0, 0, 0, first);
      env.rx_q[$].last = 0;
      symbol(s, 5, tone_range(0, 4), m, 1, 0, 0, first);
      env.wait_rx_sent();
      env.clocks(10);
      if (!env.sys_vif.irq) fail("IRQ low with RX_FLAG set and enabled");
      env.finish_test();
    endtask

    task reset_csi_then_packet();
      hl_channel_set s;
      hl_channel_set newer;
      hl_mode        m;
      hl_rx_item     first;
      longint        ready_at;
      m = hl_mode::make(`HL_DET_MMSE, 1, 1, 1, 1);
      s = hl_gen::make_set(1, 2, 4, tone_range(0, 12), 0, 25.0);
      load(s);
      env.wait_bank(1);
      env.pulse_reset(3);
      env.clocks(2);
      packet(s, 1, 2, 12, m, 0, 0, first);
      env.clocks(300);
      if (first.accepted) fail("RULE3 swap beat admitted with no set loaded after reset");
      load(s);
      env.wait_bank(1);
      ready_at = env.cycle;
      env.wait_accepted(first);
      env.wait_rx_sent();

      // a newer set ends the wait
      newer = hl_gen::make_set(3, 3, 3, tone_range(0, 12), 0, 25.0);
      symbol(s, 2, tone_range(0, 6), m, 1, 1, 0, first);
      env.clocks(200);
      if (first.accepted) fail("RULE3 swap beat for set 2 admitted before any newer set");
      load(newer);
      env.wait_accepted(first);
      env.wait_rx_sent();
      m = hl_mode::make(`HL_DET_SIC, 2, 1, 2, 1);
      commit(m);
      packet(newer, 3, 2, 12, m, 0, 0, first);
      env.finish_test();
    endtask

    task discard();
      hl_channel_set current;
      hl_channel_set idle_set;
      hl_channel_set fresh;
      hl_mode        m;
      hl_rx_item     first;
      m        = hl_mode::make(`HL_DET_MMSE, 2, 2, 1, 3);
      current  = hl_gen::make_set(1, 4, 4, tone_range(0, 16), 0, 25.0);
      idle_set = hl_gen::make_set(2, 2, 2, tone_range(0, 16), 0, 25.0);
      fresh    = hl_gen::make_set(3, 3, 4, tone_range(0, 16), 0, 25.0);
      load(current);
      env.wait_bank(1);
      commit(m);
      env.stall_pct = 50;
      packet(current, 1, 10, 16, m, 0, 0, first);
      env.wait_accepted(first);
      load(idle_set);
      env.wait_bank(2);
      load(fresh, 1);
      env.wait_bank(3);
      if (env.bank_with(2, `HL_BANK_READY) >= 0) fail("DISCARD set 2 still ready after a discard set");
      if (env.bank_with(1, `HL_BANK_READING) < 0) fail("DISCARD reading set 1 was freed by a discard set");
      m = hl_mode::make(`HL_DET_SIC, 1, 3, 2, 2);
      commit(m);
      packet(fresh, 3, 2, 16, m, 0, 0, first);
      env.write_ok(`HL_REG_SWAP_WAIT, 60);
      packet(idle_set, 2, 1, 8, m, 0, 0, first);
      env.finish_test();
    endtask

    task sop_truncated();
      hl_channel_set one;
      hl_channel_set two;
      hl_mode        m;
      hl_rx_item     first;
      int_q          half;
      one = hl_gen::make_set(1, 2, 2, tone_range(0, 10), 0, 25.0);
      two = hl_gen::make_set(2, 4, 4, tone_range(0, 10), 0, 25.0);
      load(one);
      load(two);
      env.wait_bank(1);
      env.wait_bank(2);
      m = hl_mode::make(`HL_DET_MMSE, 3, 3, 1, 1);
      commit(m);
      symbol(one, 1, one.tones, m, 1, 1, 0, first);
      half = tone_range(0, 5);
      symbol(one, 1, half, m, 0, 0, 0, first);
      env.rx_q[$].last = 0;
      m = hl_mode::make(`HL_DET_SIC, 2, 4, 1, 5);
      m.clip = 60;
      commit(m);
      for (int k = 0; k < 2; k++) symbol(two, 2, two.tones, m, k == 0, k == 0, 0, first);
      env.finish_test();
    endtask

    task drain_busy();
      hl_channel_set old_set;
      hl_channel_set new_set;
      hl_channel_set waiting;
      hl_mode        m;
      hl_rx_item     first;
      hl_rx_item     second;
      longint        last_old;
      int            old_bank;
      old_set = hl_gen::make_set(1, 3, 4, tone_range(0, 10), 0, 25.0);
      new_set = hl_gen::make_set(2, 4, 4, tone_range(0, 10), 0, 25.0);
      waiting = hl_gen::make_set(3, 2, 2, tone_range(0, 10), 0, 25.0);
      load(old_set);
      load(new_set);
      env.wait_bank(1);
      env.wait_bank(2);
      old_bank = env.bank_with(1, `HL_BANK_READY);
      m = hl_mode::make(`HL_DET_MMSE, 2, 2, 2, 2);
      commit(m);
      env.force_stall = 1;
      for (int k = 0; k < 2; k++) symbol(old_set, 1, old_set.tones, m, k == 0, k == 0, 0, first);
      m = hl_mode::make(`HL_DET_SIC, 1, 1, 1, 1);
      commit(m);
      for (int k = 0; k < 2; k++) symbol(new_set, 2, new_set.tones, m, k == 0, k == 0, 0, second);
      env.wait_accepted(second);
      load(waiting);
      env.clocks(400);
      if (env.bank_state_of(env.bank_reg(), old_bank) != `HL_BANK_DRAINING)
        fail($sformatf("DRAIN bank %0d not draining while its vectors are held, BANK %04x", old_bank,
                       env.bank_reg()));
      if (env.csi_count != 10 * 3 + 10 * 4) fail("DRAIN waiting set claimed a bank with vectors in flight");
      env.force_stall = 0;
      while (env.llr_count < 20) env.clocks(1);
      last_old = env.llr_cycles[19];
      env.wait_bank(3);
      if (env.first_csi_after(10 * 3 + 10 * 4) <= last_old)
        fail($sformatf("DRAIN waiting set claimed bank in cycle %0d, last vector of the old set left in %0d",
                       env.first_csi_after(10 * 3 + 10 * 4), last_old));
      commit(m);
      packet(waiting, 3, 2, 10, m, 0, 0, first);
      env.finish_test();
    endtask

  endclass

  // RUN FOLDER FILES
  // Stimulus and results of the tests with a pre and post step; the label names the test in the message.
  function automatic int open_run_file(string dir, string name, string how, string label);
    int fd;
    fd = $fopen({dir, "/", name}, how);
    if (fd == 0) fail($sformatf("%s cannot open %s in the run folder", label, name));
    return fd;
  endfunction

  // COVERAGE TESTS
  `include "dv/tb/hl_tests_cover.sv"

  // TREE SEARCH TESTS
  `include "dv/tb/hl_tests_tree.sv"

  // ACCURACY TESTS
  `include "dv/tb/hl_tests_ber.sv"

  // BUILD LIMIT TESTS
  `include "dv/tb/hl_tests_limits.sv"

  // COUPLED CHANNEL TESTS
  `include "dv/tb/hl_tests_coupled.sv"

  // STRESS AND ERROR-PATH TESTS
  `include "dv/tb/hl_tests_stress.sv"

  // READ-AFTER-WRITE TESTS
  `include "dv/tb/hl_tests_hazard.sv"

  // CONSTELLATION EDGE TESTS
  `include "dv/tb/hl_tests_edges.sv"

  // SINR CAP TESTS
  `include "dv/tb/hl_tests_sinr.sv"

  // OUTPUT BUFFER AND BANK READ CORNER TESTS
  `include "dv/tb/hl_tests_corners.sv"

  // TESTS OF REQUESTS THAT MEET
  `include "dv/tb/hl_tests_meet.sv"

  // RESETS AND PACKET BOUNDARIES WITH TRAFFIC IN FLIGHT
  `include "dv/tb/hl_tests_flight.sv"

  // CHANNEL CORNERS AT THE BUILD SIZE
  `include "dv/tb/hl_tests_channel.sv"

endpackage
