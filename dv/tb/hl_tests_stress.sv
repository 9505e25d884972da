// Included inside hl_test_pkg after class hl_tests.

typedef class hl_set_chain;

class hl_stress_tests;

  // DISPATCH
  static task run(hl_tests t, string name, output bit found);
    found = 1;
    case (name)
      "stress":      stress(t);
      "mode_race":   mode_race(t);
      "sigma_range": sigma_range(t);
      "csi_b2b":     csi_b2b(t);
      "err_mix":     err_mix(t);
      "write_meets_sop": write_meets_sop(t);
      "discard_swap":    discard_swap(t);
      "reset_stress":    reset_stress(t);
      "age_window":      age_window(t);
      default: found = 0;
    endcase
  endtask

  // HELPERS

  // A set of any geometry. With geom_pct a reduced build also gets sets above its size, and with
  // nrx_pct nrx may be below nss.
  static function hl_channel_set any_set(hl_tests t, int id, int ntones, int geom_pct, int nrx_pct,
                                         int kind_pct);
    int nss;
    int nrx;
    if ((t.max_streams < 4 || t.max_rx < 4) && chance(geom_pct)) begin
      do begin
        nss = urange(1, 4);
        nrx = urange(1, 4);
      end while (!(nss > t.max_streams || nrx > t.max_rx));
    end else begin
      nss = urange(1, t.max_streams);
      nrx = (nss > 1 && chance(nrx_pct)) ? urange(1, nss - 1) : urange(nss, t.max_rx);
    end
    return hl_gen::make_set(id, nss, nrx, t.tone_pick(ntones, 0, t.bank_tones - 1), kind_pct);
  endfunction

  // illegal pending-set writes
  static task illegal_writes(hl_tests t, int pct);
    bit        slverr;
    bit [31:0] word;
    if (hl_mode::ksel_top < 3 && chance(pct)) begin
      word = {27'd0, 1'(urange(0, 1)), 2'(urange(hl_mode::ksel_top + 1, 3)), 2'(urange(0, 2))};
      t.env.write(`HL_REG_MODE, word, 4'hF, slverr);
      if (!slverr) fail($sformatf("STRESS MODE write %08x with KSEL above K_MAX %0d accepted", word, t.env.k_max));
    end
    if (chance(pct / 3)) begin
      word = {27'd0, 1'(urange(0, 1)), 2'(urange(0, hl_mode::ksel_top)), 2'd3};
      t.env.write(`HL_REG_MODE, word, 4'hF, slverr);
      if (!slverr) fail($sformatf("STRESS MODE write %08x with DET 3 accepted", word));
    end
    if (chance(pct / 3)) begin
      word = 32'(urange(0, 4095)) | (32'd7 << (3 * urange(0, 3)));
      t.env.write(`HL_REG_MODULATION, word, 4'hF, slverr);
      if (!slverr) fail($sformatf("STRESS MODULATION write %08x with code 7 accepted", word));
    end
    if (chance(pct / 3)) begin
      word = 32'(urange(0, 255));
      t.env.write(`HL_REG_LLR, word, 4'hF, slverr);
      if (!slverr) fail($sformatf("STRESS LLR write %08x with CLIP 0 accepted", word));
    end
  endtask

  static task commit_checked(hl_tests t, hl_mode m, int illegal_pct);
    t.wait_disarmed();
    illegal_writes(t, illegal_pct);
    t.env.write_ok(`HL_REG_MODE, m.mode_word());
    t.env.write_ok(`HL_REG_MODULATION, m.mod_word());
    t.env.write_ok(`HL_REG_LLR, m.llr_word());
    t.env.write_ok(`HL_REG_CTRL, 1);
  endtask

  // tones at or above BANK_TONES in the beats queued from index at
  static function void out_of_range_tones(hl_tests t, int at, int pct);
    if (t.bank_tones >= 2048) return;
    for (int i = at; i < t.env.rx_q.size(); i++)
      if (chance(pct)) t.env.rx_q[i].user[`HL_RX_TONE_LSB+:`HL_TONE_W] = 11'(urange(t.bank_tones, 2047));
  endfunction

  // set beats, now and then with one framing error
  static function void load_framed(hl_tests t, hl_channel_set s, bit discard, int pct);
    hl_csi_item beats[$];
    int         n;
    int         i;
    hl_gen::set_beats(s, beats, discard, t.gap_pct, t.gap_max);
    n = beats.size();
    if (chance(pct))
      case (urange(0, 3))
        0: if (s.nss > 1 && n > 2 * s.nss) begin
          i = s.nss * urange(0, n / s.nss - 2) + urange(1, s.nss - 1);
          beats[i].user[`HL_CSI_TONE_LSB+:`HL_TONE_W] = 11'(urange(0, t.bank_tones - 1));
        end
        1: if (s.nss > 1) begin
          void'(beats.pop_back());
          beats[$].last = 1;
        end
        2: if (n > 1) begin
          i = urange(1, n - 1);
          case (urange(0, 2))
            0:       beats[i].user[`HL_CSI_NSS_LSB+:2] = 2'($urandom);
            1:       beats[i].user[`HL_CSI_NRX_LSB+:2] = 2'($urandom);
            default: beats[i].user[`HL_CSI_SET_LSB+:`HL_SET_ID_W] = 4'($urandom);
          endcase
        end
        default: if (t.bank_tones < 2048) begin
          i = urange(0, n - 1);
          i = i - i % s.nss;
          for (int c = 0; c < s.nss; c++)
            beats[i + c].user[`HL_CSI_TONE_LSB+:`HL_TONE_W] = 11'(t.bank_tones + 7);
        end
      endcase
    foreach (beats[k]) t.env.csi_q.push_back(beats[k]);
  endfunction

  static function void random_sink(hl_tests t);
    case (urange(0, 3))
      0: begin
        t.env.stall_pct       = 0;
        t.env.burst_per_mille = 0;
      end
      1: begin
        t.env.stall_pct       = 10;
        t.env.burst_per_mille = 3;
      end
      2: begin
        t.env.stall_pct       = 40;
        t.env.burst_per_mille = 0;
      end
      default: begin
        t.env.stall_pct       = 5;
        t.env.burst_per_mille = 10;
      end
    endcase
  endfunction

  // IRQ_ENABLE changed during traffic
  static task random_irq(hl_tests t, int pct);
    if (chance(pct))
      t.env.write_ok(`HL_REG_IRQ_ENABLE, chance(20) ? 32'((1 << `HL_STATUS_W) - 1) :
                                         chance(20) ? 32'd0 : 32'(urange(1, (1 << `HL_STATUS_W) - 1)));
  endtask

  static function string latency_range(string class_name, int low, int high, longint count);
    if (count == 0) return {class_name, " none"};
    return $sformatf("%s %0d to %0d over %0d", class_name, low, high, count);
  endfunction

  static function void summary(hl_tests t, string name);
    t.env.figure({name, "_vectors"}, $sformatf("%0d (%0d tree, %0d error vectors, %0d csi beats)", t.env.rx_count,
                                                t.env.tree_count, t.env.llr_err_count, t.env.csi_count),
                 "every m_llr beat equal to hl_model");
    t.env.figure({name, "_clean_latency"},
                 {latency_range("linear", t.env.clean_min, t.env.clean_max, t.env.clean_count), ", ",
                  latency_range("tree", t.env.clean_tree_min, t.env.clean_tree_max, t.env.clean_tree_count)},
                 $sformatf("constant %0d and %0d cycles", `HL_LAT_LIN, `HL_LAT_TREE));
  endfunction

  // TESTS

  // Set ids run in order, so a rule-3 wait frees an unused older set and never waits without end.
  static task stress(hl_tests t);
    hl_set_chain   chain;
    hl_mode        m;
    hl_rx_item     first;
    int            sets;
    int            geom_pct;
    int            at;
    bit            early;
    sets     = 60;
    geom_pct = 15;
    void'($value$plusargs("SETS=%d", sets));
    void'($value$plusargs("GEOM_PCT=%d", geom_pct));
    t.gap_pct = 15;
    chain     = new(t, 2, 24, geom_pct, 5, 3);
    chain.start();
    for (int k = 0; k < sets; k++) begin
      chain.step();
      void'(chain.make());
      early = chance(60);
      if (early) load_framed(t, chain.next, chance(5), 10);
      for (int p = chance(10) ? 0 : urange(1, 3); p > 0; p--) begin
        m = hl_mode::random_any(50);
        if (chance(20)) m.ksel = hl_mode::ksel_top;
        commit_checked(t, m, 30);
        at = t.env.rx_q.size();
        t.packet(chain.s, chain.s.id, urange(1, 3), urange(1, 12), m, 4, 1, first);
        out_of_range_tones(t, at, 2);
      end
      if (!early) load_framed(t, chain.next, chance(5), 10);
    end
    // A set that is never read holds its bank until a later swap.
    chain.last_packet(4);
    summary(t, "stress");
    t.env.finish_test();
  endtask

  // Set Y ready, a swap to X = Y + delta with SWAP_WAIT 40. Y is freed for delta 1 to 8 and kept
  // for delta 9 to 15, and the beat gives up in both cases.
  static task age_window(hl_tests t);
    hl_channel_set s;
    hl_mode        m;
    hl_rx_item     first;
    int            y;
    int            x;
    bit [31:0]     status;
    longint        shown;
    m = hl_mode::make(`HL_DET_SIC, 1, 2, 0, 0);
    for (int delta = 1; delta <= 15; delta++) begin
      t.env.wait_idle();
      t.env.pulse_reset(2);
      t.env.clocks(2);
      t.env.write_ok(`HL_REG_SWAP_WAIT, 40);
      t.env.write_ok(`HL_REG_IRQ_ENABLE, delta % 2 ? 32'(1 << `HL_ST_SET_DISCARD) : 32'(1 << `HL_ST_SWAP_GIVEUP));
      y = urange(0, 15);
      x = (y + delta) & 15;
      s = hl_gen::make_set(y, 1, 1, t.tone_range(0, 4), 0, 25.0);
      t.load(s);
      t.env.wait_bank(y);
      t.env.wait_csi_sent();
      t.env.clocks(50);
      t.commit(m);
      t.symbol(s, x, t.tone_range(0, 4), m, 1, 1, 0, first);
      shown = t.env.cycle;
      t.env.wait_accepted(first);
      t.env.wait_rx_sent();
      t.env.read(`HL_REG_STATUS, status, 1);
      $display("INFO delta %0d: set %0d ready, swap to set %0d admitted %0d cycles after it was queued, BANK %04x, STATUS %08x",
               delta, y, x, first.xfer_cycle - shown, t.env.bank_reg(), status);
      if ((t.env.bank_with(y, `HL_BANK_READY) >= 0) != (delta >= 9))
        fail($sformatf("AGE delta %0d: ready set %0d %s after a rule-3 wait for set %0d, BANK %04x", delta, y,
                       delta >= 9 ? "freed" : "not freed", x, t.env.bank_reg()));
      if (status[`HL_ST_SET_DISCARD] != (delta <= 8))
        fail($sformatf("AGE delta %0d: SET_DISCARD %0d", delta, status[`HL_ST_SET_DISCARD]));
      if (!status[`HL_ST_SWAP_GIVEUP]) fail($sformatf("AGE delta %0d: SWAP_GIVEUP not set", delta));
    end
    t.env.figure("age_window_deltas", "15", "set ids 1 to 8 older and freed, 9 to 15 newer and kept");
    t.env.finish_test();
  endtask

  // The upstream drops its queued and presented beats at a reset, as tvalid may fall while rst_n is
  // low, and goes on with a new set.
  static task reset_stress(hl_tests t);
    hl_set_chain   chain;
    hl_mode        m;
    hl_rx_item     first;
    int            sets;
    int            resets;
    sets   = 60;
    resets = 0;
    void'($value$plusargs("SETS=%d", sets));
    t.gap_pct = 10;
    chain     = new(t, 2, 24, 10, 0, 3);
    chain.start();
    for (int k = 0; k < sets; k++) begin
      chain.step();
      void'(chain.make());
      for (int p = urange(1, 2); p > 0; p--) begin
        m = hl_mode::random_any(50);
        commit_checked(t, m, 0);
        t.packet(chain.s, chain.s.id, urange(1, 3), urange(1, 12), m, 3, 1, first);
      end
      t.load(chain.next);
      if (chance(25)) begin
        // reset, after a random delay or at once
        if (chance(80)) t.env.clocks(urange(1, 1500));
        $display("INFO reset %0d at cycle %0d: %0d beats queued, %0d outstanding, BANK %04x", resets, t.env.cycle,
                 t.env.rx_q.size(), t.env.outstanding, t.env.bank_reg());
        t.env.rx_q.delete();
        t.env.csi_q.delete();
        t.env.rx_cur  = null;
        t.env.csi_cur = null;
        t.env.pulse_reset(urange(1, 3));
        t.env.clocks(urange(0, 3));
        resets++;
        chain.skip();
      end
    end
    chain.last_packet(3);
    t.env.figure("reset_stress_resets", $sformatf("%0d", resets), "resets with traffic in flight");
    summary(t, "reset_stress");
    t.env.finish_test();
  endtask

  // Register accesses are issued without waiting for the pending set to be taken, so commits and
  // pending-set writes fall before, in and after sop cycles.
  static task mode_race(hl_tests t);
    hl_channel_set s;
    hl_channel_set next;
    hl_mode        m;
    hl_rx_item     first;
    hl_apb_item    access;
    int            ops;
    int            id;
    int            pick;
    bit            swap_next;
    bit [11:0]     reads[6];
    bit            no_write_race;
    ops           = 4000;
    no_write_race = $test$plusargs("NO_WRITE_RACE");
    void'($value$plusargs("OPS=%d", ops));
    reads = '{`HL_REG_CTRL, `HL_REG_ACT_MODE, `HL_REG_ACT_MODUL, `HL_REG_ACT_LLR, `HL_REG_MODE, `HL_REG_STATUS};
    t.gap_pct = 10;
    id        = 1;
    s         = any_set(t, id, urange(8, 24), 0, 0, 2);
    t.load(s);
    t.env.wait_bank(id);
    m         = hl_mode::random_any(50);
    swap_next = 1;
    for (int k = 0; k < ops; k++) begin
      if (k % 400 == 0) begin
        random_sink(t);
        random_irq(t, 70);
      end

      // new set, taken by the next packet
      if (k % 300 == 299) begin
        id   = id % 15 + 1;
        next = any_set(t, id, urange(8, 24), 0, 0, 2);
        t.load(next);
        s         = next;
        swap_next = 1;
      end

      // short packets, some without tlast
      if (t.env.rx_q.size() < 24) begin
        for (int sym = urange(1, 2); sym > 0; sym--)
          t.symbol(s, s.id, t.symbol_tones(s, urange(1, 6), 2), m, 1, swap_next, 0, first);
        swap_next = 0;
        if (chance(5)) t.env.rx_q[$].last = 0;
      end

      access       = new;
      access.strb  = chance(85) ? 4'hF : 4'($urandom);
      access.write = 1;
      pick         = urange(0, 99);
      if (pick < 25) begin
        access.addr  = `HL_REG_MODE;
        m            = hl_mode::random_any(50);
        access.wdata = chance(90) ? m.mode_word() : $urandom;
      end else if (pick < 40) begin
        access.addr  = `HL_REG_MODULATION;
        m            = hl_mode::random_any(50);
        access.wdata = chance(90) ? m.mod_word() : $urandom;
      end else if (pick < 52) begin
        access.addr  = `HL_REG_LLR;
        m            = hl_mode::random_any(50);
        access.wdata = chance(90) ? m.llr_word() : $urandom;
      end else if (pick < 80) begin
        access.addr  = `HL_REG_CTRL;
        access.wdata = chance(75) ? 32'd1 : (chance(50) ? 32'd2 : (chance(50) ? 32'd3 : $urandom));
      end else begin
        access.write = 0;
        access.addr  = reads[urange(0, 5)];
      end
      // With +NO_WRITE_RACE a pending-set write is turned into a read while the set is armed, so it
      // never meets a sop that takes the set.
      if (no_write_race && access.write && access.addr != `HL_REG_CTRL && t.env.model.armed) access.write = 0;
      if (!access.write) access.strb = 4'hF;
      t.env.apb(access);
      if (chance(30)) t.env.clocks(urange(1, 12));
    end
    summary(t, "mode_race");
    t.env.finish_test();
  endtask

  // A pending-set write a few cycles before, in and after the cycle of a sop that takes the armed
  // set. The set counts as armed until the end of the sop cycle, so a write up to and in that cycle
  // is refused. Beats go without gaps, so that one offset per register lands in the sop cycle.
  static task write_meets_sop(hl_tests t);
    hl_channel_set s;
    hl_mode        m;
    hl_mode        written;
    hl_rx_item     first;
    hl_apb_item    access;
    bit [11:0]     addrs[3];
    bit [31:0]     readback;
    bit [31:0]     old_word;
    bit [31:0]     new_word;
    bit            refused;
    int            met;
    int            met_refused;
    int            met_register[3];
    addrs     = '{`HL_REG_MODE, `HL_REG_MODULATION, `HL_REG_LLR};
    t.gap_pct = 0;
    // the writes go to set offsets from the sop, where a BANK read of the environment must not delay them
    t.env.bank_reads = 0;
    m     = hl_mode::make(`HL_DET_MMSE, 2, 2, 2, 2);
    s     = hl_gen::make_set(1, t.max_streams, t.max_rx, t.tone_range(0, 8), 0, 25.0);
    t.load(s);
    t.commit(m);
    t.env.wait_bank(1);
    t.packet(s, 1, 1, 8, m, 0, 0, first);
    t.env.wait_rx_sent();
    met         = 0;
    met_refused = 0;
    foreach (addrs[a])
      for (int offset = -3; offset < 4; offset++) begin
        written       = hl_mode::make(`HL_DET_SIC, 1, 3, 4, 2);
        written.scale = 40;
        written.clip  = 50;
        t.commit(m);
        t.env.clocks(4);
        access       = new;
        access.write = 1;
        access.addr  = addrs[a];
        access.wdata = (a == 0) ? written.mode_word() : (a == 1) ? written.mod_word() : written.llr_word();
        old_word = (a == 0) ? m.mode_word() : (a == 1) ? m.mod_word() : m.llr_word();
        new_word = access.wdata;
        if (offset < 0) begin
          t.env.apb_q.push_back(access);
          t.env.clocks(-offset);
          t.symbol(s, 1, t.tone_range(0, 4), m, 1, 0, 0, first);
        end else begin
          t.symbol(s, 1, t.tone_range(0, 4), m, 1, 0, 0, first);
          t.env.clocks(offset);
          t.env.apb_q.push_back(access);
        end
        while (!access.done || !first.accepted) t.env.clocks(1);
        refused = access.done_cycle <= first.xfer_cycle;
        $display("INFO write 0x%03x data %08x in cycle %0d, sop admitted in cycle %0d: PSLVERR %0d, model %0d",
                 access.addr, access.wdata, access.done_cycle, first.xfer_cycle, access.slverr, access.model_slverr);
        if (access.done_cycle == first.xfer_cycle) begin
          met++;
          met_register[a]++;
          if (access.slverr) met_refused++;
        end
        if (access.slverr != refused)
          fail($sformatf("WRITE 0x%03x in cycle %0d, sop taking the armed set in cycle %0d: PSLVERR %0d, expected %0d",
                         access.addr, access.done_cycle, first.xfer_cycle, access.slverr, refused));
        t.env.wait_rx_sent();
        t.env.read(addrs[a], readback, 1);
        if (readback != (refused ? old_word : new_word))
          fail($sformatf("WRITE 0x%03x reads %08x after a write %s, expected %08x", addrs[a], readback,
                         refused ? "refused" : "taken", refused ? old_word : new_word));
        t.env.read(`HL_REG_ACT_MODE, readback, 1);
        if (readback != m.mode_word()) fail($sformatf("WRITE ACT_MODE %08x after the sop, expected %08x", readback, m.mode_word()));
        t.env.read(`HL_REG_ACT_MODUL, readback, 1);
        if (readback != m.mod_word()) fail($sformatf("WRITE ACT_MODULATION %08x after the sop, expected %08x", readback, m.mod_word()));
        t.env.read(`HL_REG_ACT_LLR, readback, 1);
        if (readback != m.llr_word()) fail($sformatf("WRITE ACT_LLR %08x after the sop, expected %08x", readback, m.llr_word()));
        // restore the pending set
        t.env.write_ok(`HL_REG_MODE, m.mode_word());
        t.env.write_ok(`HL_REG_MODULATION, m.mod_word());
        t.env.write_ok(`HL_REG_LLR, m.llr_word());
      end
    t.env.figure("write_meets_sop_cases", $sformatf("%0d of 21, %0d refused", met, met_refused),
                 "writes whose access cycle is a sop admission, every one refused");
    foreach (met_register[a])
      if (met_register[a] == 0) fail($sformatf("WRITE no write to 0x%03x met a sop admission", addrs[a]));
    t.env.finish_test();
  endtask

  // Sets 1 and 2 ready after a reset, and set 3 with discard on its first beat at offsets -4 to 4
  // cycles from a swap to set 1. A swap admitted before or with the first presentation of the
  // discard beat keeps set 1, and set 2 is freed in every case. With both banks ready the discard
  // beat is accepted one cycle after it is first presented, so a meeting shows as a swap one cycle
  // before that acceptance.
  static task discard_swap(hl_tests t);
    hl_channel_set swap_set;
    hl_channel_set free_set;
    hl_channel_set discard_set;
    hl_mode        m;
    hl_rx_item     first;
    hl_csi_item    beats[$];
    int            met;
    m         = hl_mode::make(`HL_DET_MMSE, 2, 1, 3, 0);
    met       = 0;
    t.gap_pct = 0;
    for (int offset = -4; offset <= 4; offset++) begin
      t.env.wait_idle();
      t.env.pulse_reset(2);
      t.env.clocks(2);
      t.env.write_ok(`HL_REG_IRQ_ENABLE, 32'(1 << `HL_ST_SET_DISCARD));
      swap_set    = hl_gen::make_set(1, t.max_streams, t.max_rx, t.tone_range(0, 6), 0, 25.0);
      free_set    = hl_gen::make_set(2, 1, t.max_rx, t.tone_range(0, 6), 0, 25.0);
      discard_set = hl_gen::make_set(3, 2, t.max_rx, t.tone_range(0, 6), 0, 25.0);
      t.load(swap_set);
      t.load(free_set);
      t.env.wait_bank(1);
      t.env.wait_bank(2);
      t.env.wait_csi_sent();
      t.env.clocks(200);
      t.commit(m);
      beats.delete();
      hl_gen::set_beats(discard_set, beats, 1, 0, 4);
      if (offset < 0) begin
        foreach (beats[i]) t.env.csi_q.push_back(beats[i]);
        t.env.clocks(-offset);
        t.symbol(swap_set, 1, swap_set.tones, m, 1, 1, 0, first);
      end else begin
        t.symbol(swap_set, 1, swap_set.tones, m, 1, 1, 0, first);
        t.env.clocks(offset);
        foreach (beats[i]) t.env.csi_q.push_back(beats[i]);
      end
      t.env.wait_accepted(first);
      t.env.wait_csi_sent();
      t.env.wait_bank(3);
      if (beats[0].xfer_cycle - first.xfer_cycle == 1) met++;
      $display("INFO offset %0d: swap admitted in %0d, discard beat accepted in %0d, BANK %04x", offset,
               first.xfer_cycle, beats[0].xfer_cycle, t.env.bank_reg());
      if (t.env.bank_with(2, `HL_BANK_READY) >= 0)
        fail($sformatf("DISCARD offset %0d: set 2 still ready after a discard, BANK %04x", offset, t.env.bank_reg()));
      t.packet(discard_set, 3, 1, 6, m, 0, 0, first);
    end
    t.env.figure("discard_swap_offsets", $sformatf("%0d of 9 with the swap one cycle before the discard beat is accepted", met),
                 "every m_llr beat equal to hl_model, set 2 freed in every case");
    if (met == 0) fail("DISCARD no swap met the first presentation of the discard beat");
    t.env.finish_test();
  endtask

  // Noise variance codes: zero (M = 0 with any E), the smallest (M = 1, E = 15), full scale and
  // codes that clamp sigma.
  static task sigma_range(hl_tests t);
    hl_channel_set s;
    hl_mode        m;
    hl_rx_item     first;
    int            sets;
    int            nss;
    int            nrx;
    int            shift;
    int            column;
    int            column_shift;
    real           power;
    bit [15:0]     codes[8];
    bit [31:0]     clamp_count;
    bit [31:0]     rank_count;
    int            detectors[3];
    codes = '{16'h0000, 16'h8000, 16'hF001, 16'h0001, 16'h0FFF, 16'hFFFF, 16'h7FFF, 16'h0800};
    sets  = 16;
    void'($value$plusargs("SETS=%d", sets));
    t.gap_pct = 10;
    for (int k = 0; k < sets; k++) begin
      random_sink(t);
      random_irq(t, 50);
      nss = urange(1, t.max_streams);
      nrx = urange(nss, t.max_rx);
      s   = hl_gen::make_set(k % 15 + 1, nss, nrx, t.tone_pick(urange(8, 20), 0, t.bank_tones - 1), 10);
      foreach (s.tones[i]) begin
        shift = chance(30) ? urange(0, 2) : urange(0, 16);
        power = 0.12 / real'(nss) / hl_tb_pkg::pow2(2 * shift);
        s.h[s.tones[i]] = hl_gen::channel(nss, chance(10) ? urange(1, 3) : 0, power);
        if (nss > 1 && chance(30)) begin
          column       = urange(0, nss - 1);
          column_shift = urange(1, 12);
          for (int r = 0; r < 4; r++) begin
            s.h[s.tones[i]].hr[r][column] = s.h[s.tones[i]].hr[r][column] >>> column_shift;
            s.h[s.tones[i]].hi[r][column] = s.h[s.tones[i]].hi[r][column] >>> column_shift;
          end
        end
        case (urange(0, 3))
          0, 1:    s.code[s.tones[i]] = codes[urange(0, 7)];
          2:       s.code[s.tones[i]] = 16'($urandom);
          default: s.code[s.tones[i]] = hl_tb_pkg::nvar_code(power * $pow(10.0, -real'(urange(0, 60)) / 10.0));
        endcase
      end
      t.load(s);
      t.env.wait_bank(s.id);
      detectors = '{0, 1, 2};
      detectors.shuffle();
      foreach (detectors[i]) begin
        m = hl_mode::random(detectors[i]);
        t.commit(m);
        t.packet(s, s.id, 1, urange(4, 16), m, 0, 3, first);
      end
      t.env.wait_idle();
      t.env.check_regs();
      // clear status while idle, so irq falls and rises again
      if (chance(60)) t.env.write_ok(`HL_REG_STATUS, chance(50) ? 32'hFFFF_FFFF : $urandom);
    end
    t.env.read(`HL_REG_CNT_CLAMP, clamp_count, 1);
    t.env.read(`HL_REG_CNT_RANK, rank_count, 1);
    t.env.figure("sigma_range_clamp_tones", $sformatf("%0d", clamp_count), "equal to hl_model");
    t.env.figure("sigma_range_rank_tones", $sformatf("%0d", rank_count), "equal to hl_model");
    summary(t, "sigma_range");
    t.env.finish_test();
  endtask

  // Some sets first write decoy records of their tones, which the real records overwrite.
  static task csi_b2b(hl_tests t);
    hl_channel_set sets_q[$];
    hl_channel_set s;
    hl_mode        m;
    hl_rx_item     first;
    hl_csi_item    beats[$];
    int            sets;
    int            column;
    int_q          decoy_tones;
    bit            tone_first[$];
    bit            tone_done[$];
    bit            set_first[$];
    longint        last_first;
    longint        last_done;
    longint        span;
    int            gaps;
    sets = 24;
    void'($value$plusargs("SETS=%d", sets));
    t.gap_pct = 0;
    for (int k = 0; k < sets; k++) begin
      s = any_set(t, k % 15 + 1, urange(2, 20), 0, 0, 2);
      sets_q.push_back(s);
      beats.delete();
      hl_gen::set_beats(s, beats, chance(5), 0, 4);
      if (chance(40)) begin
        decoy_tones.delete();
        for (int d = urange(1, 3); d > 0; d--) decoy_tones.push_back(s.tones[urange(0, s.tones.size() - 1)]);
        hl_gen::prepend_decoy(s, decoy_tones, beats);
      end

      // noise variance and discard on later beats, both ignored
      column = 0;
      foreach (beats[i]) begin
        if (column != 0 && chance(30)) beats[i].user[`HL_CSI_NVAR_LSB+:`HL_CSI_NVAR_W] = 16'($urandom);
        if (i != 0 && chance(10)) beats[i].user[`HL_CSI_DISCARD_BIT] = 1;
        tone_first.push_back(column == 0);
        tone_done.push_back(column == s.nss - 1 || beats[i].last);
        set_first.push_back(i == 0);
        column = (column + 1) % s.nss;
        t.env.csi_q.push_back(beats[i]);
      end
    end
    foreach (sets_q[k]) begin
      random_sink(t);
      random_irq(t, 30);
      s = sets_q[k];
      m = hl_mode::random_any(40);
      t.commit(m);
      t.packet(s, s.id, urange(1, 3), urange(2, 16), m, 2, 1, first);
    end

    // s_csi pacing
    t.env.wait_csi_sent();
    last_first = -100;
    last_done  = -100;
    gaps       = 0;
    span       = 0;
    foreach (tone_first[i]) begin
      if (i >= t.env.csi_cycles.size()) break;
      if (tone_first[i]) begin
        if (t.env.csi_cycles[i] - last_first < 4)
          fail($sformatf("CSIRATE beat %0d, first of a tone, accepted %0d cycles after the first beat of the tone before",
                         i, t.env.csi_cycles[i] - last_first));
        if (!set_first[i] && last_first >= 0) begin
          gaps++;
          span += t.env.csi_cycles[i] - last_first;
        end
        last_first = t.env.csi_cycles[i];
      end
      if (tone_done[i]) begin
        if (t.env.csi_cycles[i] - last_done < 4)
          fail($sformatf("CSIRATE beat %0d, completing a tone, accepted %0d cycles after the one before", i,
                         t.env.csi_cycles[i] - last_done));
        last_done = t.env.csi_cycles[i];
      end
    end
    t.env.figure("csi_b2b_tone_spacing", $sformatf("%.2f cycles over %0d tones", gaps ? real'(span) / gaps : 0.0, gaps),
                 "at least 4, 4.00 at the full rate");
    summary(t, "csi_b2b");
    t.env.finish_test();
  endtask

  static task err_mix(hl_tests t);
    hl_set_chain   chain;
    hl_channel_set s;
    hl_mode        m;
    hl_rx_item     first;
    hl_rx_item     bogus;
    int            sets;
    int            x;
    int            at;
    int            giveups;
    longint        start;
    sets = 30;
    void'($value$plusargs("SETS=%d", sets));
    t.gap_pct = 10;
    giveups   = 0;
    chain     = new(t, 4, 20, 0, 0, 2);
    chain.start();
    for (int k = 0; k < sets; k++) begin
      chain.step();
      s = chain.s;
      m = hl_mode::random_any(50);
      commit_checked(t, m, 10);
      at = t.env.rx_q.size();
      t.packet(s, s.id, urange(1, 3), urange(2, 12), m, 8, 1, first);
      out_of_range_tones(t, at, 3);
      // Set x is 3 to 7 ids older than the next set, so every ready set is newer than x. A wait for x
      // then frees no set and gives up at once while a set is ready.
      x = (chain.id - urange(3, 7)) & 15;
      for (int i = at + 1; i < t.env.rx_q.size(); i++) begin
        if (chance(5)) t.env.rx_q[i].user[`HL_RX_SET_LSB+:`HL_SET_ID_W] = 4'(x);
        if (chance(3)) t.env.rx_q[i].user[`HL_RX_SOP_BIT] = 1;
        if (chance(3)) t.env.rx_q[i].user[`HL_RX_SWAP_BIT] = 1;
        if (t.env.rx_q[i].last && i != t.env.rx_q.size() - 1 && chance(5)) t.env.rx_q[i].last = 0;
      end

      // rule-3 wait ended by SWAP_WAIT
      if (chance(25)) begin
        start = t.env.cycle;
        while (t.env.bank_with(s.id, `HL_BANK_READING) < 0 && t.env.cycle - start < 40000) t.env.clocks(1);
        if (t.env.bank_with(s.id, `HL_BANK_READING) >= 0 &&
            t.env.bank_state_of(t.env.bank_reg(), 0) != `HL_BANK_READY &&
            t.env.bank_state_of(t.env.bank_reg(), 1) != `HL_BANK_READY) begin
          t.env.write_ok(`HL_REG_SWAP_WAIT, urange(1, 80));
          if (chance(50)) commit_checked(t, hl_mode::random_any(50), 0);
          t.symbol(s, x, t.symbol_tones(s, urange(1, 4)), m, 1, 1, 20, bogus);
          t.env.wait_accepted(bogus);
          t.env.write_ok(`HL_REG_SWAP_WAIT, 0);
          giveups++;
        end
      end

      t.load(chain.make());
      // rule-3 wait ended by a newer set, or a rule-4 symbol
      if (chance(30)) begin
        t.env.wait_bank(chain.next.id);
        t.symbol(s, x, t.symbol_tones(s, urange(1, 4)), m, chance(70), chance(60), 20, bogus);
      end
    end
    t.env.figure("err_mix_swap_wait_giveups", $sformatf("%0d", giveups), "rule-3 waits ended by SWAP_WAIT");
    summary(t, "err_mix");
    t.env.finish_test();
  endtask

endclass

// Sets read one after another, with set ids 1 to 15 in turn. The next set is made while the
// current one is read.
class hl_set_chain;

  hl_tests       t;
  hl_channel_set s;     // set being read
  hl_channel_set next;
  int            id;    // id of the next set
  int            tones_min;
  int            tones_max;
  int            geom_pct;
  int            nrx_pct;
  int            kind_pct;

  function new(hl_tests t, int tones_min, int tones_max, int geom_pct, int nrx_pct, int kind_pct);
    this.t         = t;
    this.tones_min = tones_min;
    this.tones_max = tones_max;
    this.geom_pct  = geom_pct;
    this.nrx_pct   = nrx_pct;
    this.kind_pct  = kind_pct;
  endfunction

  function hl_channel_set make();
    next = hl_stress_tests::any_set(t, id, urange(tones_min, tones_max), geom_pct, nrx_pct, kind_pct);
    return next;
  endfunction

  task start();
    id = 1;
    t.load(make());
  endtask

  // the next set becomes the one read, with a new sink profile and IRQ_ENABLE
  task step();
    s  = next;
    id = id % 15 + 1;
    hl_stress_tests::random_sink(t);
    hl_stress_tests::random_irq(t, 30);
  endtask

  // a new next set, with the next id, in place of one lost
  task skip();
    id = id % 15 + 1;
    t.load(make());
  endtask

  // one packet for the next set, which otherwise would not be read
  task last_packet(int foreign_pct);
    hl_mode    m;
    hl_rx_item first;
    m = hl_mode::random_any(50);
    hl_stress_tests::commit_checked(t, m, 0);
    t.packet(next, next.id, 1, urange(1, 12), m, foreign_pct, 1, first);
  endtask

endclass
