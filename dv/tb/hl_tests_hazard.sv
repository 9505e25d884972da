// Included inside hl_test_pkg after class hl_tests.

class hl_hazard_tests;

  // DISPATCH
  static task run(hl_tests t, string name, output bit found);
    found = 1;
    case (name)
      "bank_ready_read": bank_ready_read(t);
      "out_buffer_read": out_buffer_read(t);
      default: found = 0;
    endcase
  endtask

  // HELPERS

  // first cycle, from bank log entry at on, in which a bank shows set id ready; -1 when none
  static function longint ready_cycle(hl_tests t, int at, int id);
    bit [15:0] b;
    for (int i = at; i < t.env.bank_log_value.size(); i++) begin
      b = t.env.bank_log_value[i];
      for (int k = 0; k < 2; k++)
        if (hl_env::bank_state_of(b, k) == `HL_BANK_READY && hl_env::bank_set_of(b, k) == id)
          return t.env.bank_log_cycle[i];
    end
    return -1;
  endfunction

  // n distinct tones, the last one at the bottom or top of the bank for some cases
  static function int_q set_tones(hl_tests t, int n, int place);
    int_q q;
    int   last;
    last = (place == 1) ? 0 : (place == 2) ? t.bank_tones - 1 : urange(0, t.bank_tones - 1);
    q    = t.tone_pick(n - 1, 0, t.bank_tones - 1);
    foreach (q[i])
      if (q[i] == last) q[i] = (last + 1 + urange(0, t.bank_tones - 2)) % t.bank_tones;
    q = q.unique();
    q.push_back(last);
    return q;
  endfunction

  static function int latency_of(bit tree);
    return tree ? `HL_LAT_TREE : `HL_LAT_LIN;
  endfunction

  // TESTS

  // A swap beat whose first tone is the last record its set writes. The beat is either presented
  // while the set is written, so that it waits under rule 3, or held back by the driver until the
  // first cycle in which the BANK state shows the set ready, so that rule 2 takes it at once. Every
  // case must be admitted in that first ready cycle. Some sets first write a decoy record of their
  // last tone, which the last record overwrites.
  static task bank_ready_read(hl_tests t);
    hl_channel_set s;
    hl_mode        m;
    hl_rx_item     first;
    hl_csi_item    beats[$];
    int_q          tones;
    int_q          rx_tones;
    int_q          decoy_tones;
    int            cases;
    int            id;
    int            nss;
    int            nrx;
    int            at;
    bit            exact;
    bit            overwrite;
    bit            tree;
    longint        ready_at;
    string         note;
    int            planned[2];
    int            waited;
    int            swapped;
    int            overwritten;
    int            class_hits[2];
    cases = 24;
    void'($value$plusargs("CASES=%d", cases));
    t.gap_pct        = 0;
    t.env.keep_bank  = 1;
    id               = 0;
    planned          = '{0, 0};
    waited           = 0;
    swapped          = 0;
    overwritten      = 0;
    class_hits       = '{0, 0};
    for (int k = 0; k < cases; k++) begin
      exact     = (k / 3) % 2;
      overwrite = k % 8 >= 6;
      id        = id % 15 + 1;
      m         = hl_mode::random(k % 3);
      tree      = m.det == `HL_DET_KBEST;
      planned[exact]++;
      nss   = urange(1, t.max_streams);
      nrx   = urange(nss, t.max_rx);
      tones = set_tones(t, urange(1, 8), k % 5);
      s     = hl_gen::make_set(id, nss, nrx, tones, 3);

      // the whole set, after a decoy record of its last tone
      beats.delete();
      hl_gen::set_beats(s, beats, 0, 0, 4);
      if (overwrite) begin
        decoy_tones = '{tones[$]};
        hl_gen::prepend_decoy(s, decoy_tones, beats);
      end

      // The last tree beat lies 90 cycles back, so the class gap never holds a linear beat, and the
      // banks of earlier sets are reading, draining or free.
      t.env.wait_csi_sent();
      while (t.env.rx_q.size() > 0 || t.env.rx_cur != null) t.env.clocks(1);
      t.env.clocks(90);
      t.commit(m);
      at = t.env.bank_log_value.size();
      foreach (beats[i]) t.env.csi_q.push_back(beats[i]);
      rx_tones = t.symbol_tones(s, urange(0, 5));
      rx_tones.push_front(tones[$]);
      t.symbol(s, id, rx_tones, m, 1, 1, 0, first);
      if (exact) first.hold_set = id;
      t.env.wait_accepted(first);

      ready_at = ready_cycle(t, at, id);
      note     = overwrite ? ", last tone overwritten" : "";
      $display("INFO case %0d: set %0d (%0d tones, nss %0d nrx %0d%s), %s, swap for tone %0d presented in %0d, set ready in %0d, admitted in %0d",
               k, id, tones.size(), nss, nrx, note, m.name(), tones[$], first.present_cycle, ready_at,
               first.xfer_cycle);
      if (ready_at < 0)
        fail($sformatf("READY case %0d: set %0d never shown ready before its swap beat was admitted", k, id));
      else if (first.xfer_cycle != ready_at)
        fail($sformatf("READY case %0d: swap beat for set %0d admitted in cycle %0d, the set was ready from cycle %0d",
                       k, id, first.xfer_cycle, ready_at));
      else if (exact && first.present_cycle != ready_at)
        fail($sformatf("READY case %0d: swap beat presented in cycle %0d, not in the first ready cycle %0d", k,
                       first.present_cycle, ready_at));
      else if (!exact && first.present_cycle >= ready_at)
        fail($sformatf("READY case %0d: swap beat presented in cycle %0d did not wait for set %0d", k,
                       first.present_cycle, id));
      else begin
        if (exact) swapped++;
        else waited++;
        if (overwrite) overwritten++;
        class_hits[tree]++;
      end
    end
    t.env.figure("bank_ready_read_cases",
                 $sformatf("%0d rule-3 waits and %0d rule-2 swaps admitted in the first ready cycle (%0d linear, %0d tree, %0d with an overwritten last tone)",
                           waited, swapped, class_hits[0], class_hits[1], overwritten),
                 $sformatf("%0d and %0d, every m_llr beat equal to hl_model", planned[0], planned[1]));
    if (waited < planned[0] || swapped < planned[1])
      fail($sformatf("READY %0d of %0d waits and %0d of %0d swaps met the first ready cycle", waited, planned[0],
                     swapped, planned[1]));
    t.env.finish_test();
  endtask

  // Output buffer reads right behind its writes. In full-rate traffic a stall of the m_llr sink
  // leaves a backlog, and when ready stays high the last late beat leaves in the cycle before the
  // next vector is due, which then leaves at exactly its latency. Short stall bursts do this for
  // both classes. A tree phase then fills the buffer to 64 vectors and releases one beat every 40
  // to 56 cycles, sometimes two in a row, so that the buffer holds 60 or more while well over 64
  // vectors pass through it. Vectors admitted in the last 127 cycles are not yet in the buffer, so
  // no more than four beats may leave in any 127 cycles, and a pair is followed by a longer pause.
  static task out_buffer_read(hl_tests t);
    hl_channel_set s;
    hl_mode        lin;
    hl_mode        tree;
    hl_mode        m;
    hl_rx_item     first;
    int_q          tones;
    int            bursts[2];
    int            pulses;
    int            need_edge[2];
    int            need_run;
    int            idle;
    int            n;
    int            due_count;
    int            occupancy;
    int            run;
    int            longest;
    int            full_beats;
    int            edges[2];
    longint        due;
    bursts    = '{300, 100};
    pulses    = 150;
    need_edge = '{150, 50};
    need_run  = 129;
    void'($value$plusargs("PULSES=%d", pulses));
    t.gap_pct          = 0;
    t.env.keep_adm     = 1;
    lin                = hl_mode::make(`HL_DET_MMSE, 2, 2, 2, 2);
    tree               = hl_mode::make(`HL_DET_KBEST, 2, 2, 2, 2);
    tree.ksel          = 0;
    s                  = hl_gen::make_set(1, 2, t.max_rx, t.tone_range(0, 52), 0, 25.0);
    tones              = t.tone_range(0, 52);
    t.load(s);
    t.commit(lin);
    t.env.wait_bank(1);

    // stall bursts in linear and then tree traffic
    for (int phase = 0; phase < 2; phase++) begin
      m = phase ? tree : lin;
      if (phase) t.commit(m);
      t.symbol(s, 1, tones, m, 1, phase == 0, 0, first);
      t.env.wait_accepted(first);
      for (int k = 0; k < 3; k++) t.symbol(s, 1, tones, m, 0, 0, 0, first);
      t.env.clocks(latency_of(phase));
      for (int b = 0; b < bursts[phase]; b++) begin
        n = urange(1, 6);
        repeat (n) t.env.ready_plan.push_back(0);
        repeat (2 * n + urange(2, 16)) t.env.ready_plan.push_back(1);
      end
      while (t.env.ready_plan.size() > 0)
        if (t.env.rx_q.size() < 64) t.symbol(s, 1, tones, m, 0, 0, 0, first);
        else t.env.clocks(8);
    end

    // buffer filled to 64, then released one or two beats at a time
    repeat (`HL_LAT_TREE + 2 * `HL_LIMIT_TREE + 60) t.env.ready_plan.push_back(0);
    for (int p = 0; p < pulses; p++) begin
      idle = urange(40, 56);
      repeat (idle - 1) t.env.ready_plan.push_back(0);
      t.env.ready_plan.push_back(1);
      if (chance(20)) begin
        t.env.ready_plan.push_back(1);
        repeat (60) t.env.ready_plan.push_back(0);
      end
    end
    while (t.env.ready_plan.size() > 0)
      if (t.env.rx_q.size() < 80) t.symbol(s, 1, tones, tree, 0, 0, 0, first);
      else t.env.clocks(8);
    t.env.wait_rx_sent();

    // events from the admission and m_llr logs
    if (t.env.adm_cycles.size() != t.env.llr_cycles.size()) begin
      fail($sformatf("OUTBUF %0d admissions and %0d m_llr beats logged", t.env.adm_cycles.size(),
                     t.env.llr_cycles.size()));
      t.env.finish_test();
      return;
    end
    edges      = '{0, 0};
    due_count  = 0;
    run        = 0;
    longest    = 0;
    full_beats = 0;
    foreach (t.env.llr_cycles[i]) begin
      if (t.env.llr_cycles[i] - t.env.adm_cycles[i] == latency_of(t.env.adm_tree[i]) && i > 0 &&
          t.env.llr_cycles[i - 1] == t.env.llr_cycles[i] - 1)
        edges[t.env.adm_tree[i]]++;
      // vectors due by this beat and not yet left, this one included
      while (due_count < t.env.adm_cycles.size()) begin
        due = t.env.adm_cycles[due_count] + latency_of(t.env.adm_tree[due_count]);
        if (due > t.env.llr_cycles[i]) break;
        due_count++;
      end
      occupancy = due_count - i;
      if (occupancy >= 60) begin
        full_beats++;
        run++;
        if (run > longest) longest = run;
      end else
        run = 0;
    end
    t.env.figure("out_buffer_read_edges",
                 $sformatf("%0d linear, %0d tree beats at exactly their latency one cycle after the beat before",
                           edges[0], edges[1]),
                 $sformatf("at least %0d and %0d", need_edge[0], need_edge[1]));
    t.env.figure("out_buffer_read_full",
                 $sformatf("%0d beats left with 60 or more vectors in the buffer, %0d in one run", full_beats,
                           longest),
                 $sformatf("a run of at least %0d", need_run));
    if (edges[0] < need_edge[0] || edges[1] < need_edge[1])
      fail($sformatf("OUTBUF only %0d linear and %0d tree beats left at their latency right behind the beat before",
                     edges[0], edges[1]));
    if (longest < need_run)
      fail($sformatf("OUTBUF only %0d beats in a row left with the buffer at 60 or more", longest));
    t.env.finish_test();
  endtask

endclass
