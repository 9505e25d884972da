// Included inside hl_test_pkg after class hl_tests.

class hl_meet_tests;

  // DISPATCH
  static task run(hl_tests t, string name, output bit found);
    found = 1;
    // accesses go to planned cycles, where a BANK read of the environment must not delay them
    if (name inside {"commit_meets_sop", "status_meets_event", "claim_after_free", "completion_meets_swap",
                     "drain_meets_claim"})
      t.env.bank_reads = 0;
    case (name)
      "commit_meets_sop":   commit_meets_sop(t);
      "status_meets_event": status_meets_event(t);
      "claim_after_free":   claim_after_free(t);
      "completion_meets_swap": completion_meets_swap(t);
      "drain_meets_claim":     drain_meets_claim(t);
      default:              found = 0;
    endcase
  endtask

  // HELPERS

  static task write_set(hl_tests t, hl_mode m);
    t.env.write_ok(`HL_REG_MODE, m.mode_word());
    t.env.write_ok(`HL_REG_MODULATION, m.mod_word());
    t.env.write_ok(`HL_REG_LLR, m.llr_word());
  endtask

  static task expect_active(hl_tests t, hl_mode m, string label);
    bit [31:0] d;
    t.env.read(`HL_REG_ACT_MODE, d, 1);
    if (d != m.mode_word()) fail($sformatf("MEET %s: ACT_MODE %08x, expected %08x", label, d, m.mode_word()));
    t.env.read(`HL_REG_ACT_MODUL, d, 1);
    if (d != m.mod_word()) fail($sformatf("MEET %s: ACT_MODULATION %08x, expected %08x", label, d, m.mod_word()));
    t.env.read(`HL_REG_ACT_LLR, d, 1);
    if (d != m.llr_word()) fail($sformatf("MEET %s: ACT_LLR %08x, expected %08x", label, d, m.llr_word()));
  endtask

  // Queues the beats of one case at the start of cycle rx_at and the access at the start of cycle
  // apb_at, so that the beat is presented in rx_at and the access phase falls in apb_at + 1.
  static task place(hl_tests t, hl_rx_item beats[$], longint rx_at, hl_apb_item access, longint apb_at,
                    string label);
    longint last;
    last = (rx_at > apb_at) ? rx_at : apb_at;
    if (rx_at <= t.env.cycle || apb_at <= t.env.cycle)
      fail($sformatf("MEET %s: cycles %0d and %0d not ahead of %0d", label, rx_at, apb_at, t.env.cycle));
    while (t.env.cycle <= last) begin
      if (t.env.cycle == rx_at) foreach (beats[i]) t.env.rx_q.push_back(beats[i]);
      if (t.env.cycle == apb_at) t.env.apb_q.push_back(access);
      t.env.clocks(1);
    end
    while (!access.done || !beats[$].accepted) t.env.clocks(1);
  endtask

  // state of a bank at the start of cycle c from the BANK log; -1 before the first entry
  static function int state_at(hl_tests t, int bank, longint c);
    int st;
    st = -1;
    foreach (t.env.bank_log_cycle[i]) begin
      if (t.env.bank_log_cycle[i] > c) break;
      st = hl_env::bank_state_of(t.env.bank_log_value[i], bank);
    end
    return st;
  endfunction

  // TESTS

  // A write to CTRL a few cycles before, in and after the cycle of an admitted sop beat: COMMIT with
  // the set armed at the start of that cycle and without, CANCEL, and COMMIT with CANCEL. The sop
  // takes the set exactly when it was armed at the start of its cycle, a COMMIT in that cycle or
  // later arms for the next sop, and CANCEL leaves the set disarmed. The pending set is a K-best
  // mode in half of the cases, so the class of the sop beat also depends on the armed state. A
  // second sop beat shows whether the set stayed armed.
  static task commit_meets_sop(hl_tests t);
    hl_channel_set s;
    hl_mode        base;
    hl_mode        next;
    hl_mode        active;
    hl_rx_item     first;
    hl_rx_item     beats[$];
    hl_apb_item    access;
    bit [31:0]     ctrl_words[4];
    string         kinds[4];
    string         label;
    bit [31:0]     d;
    longint        start;
    int            at;
    int            skew;
    bit            taken;
    bit            armed_after;
    int            met[4];
    ctrl_words = '{32'h1, 32'h1, 32'h2, 32'h3};
    kinds      = '{"COMMIT armed", "COMMIT idle", "CANCEL armed", "COMMIT and CANCEL armed"};
    met        = '{0, 0, 0, 0};
    t.gap_pct  = 0;
    base       = hl_mode::make(`HL_DET_MMSE, 2, 1, 2, 3);
    s          = hl_gen::make_set(1, t.max_streams, t.max_rx, t.tone_range(0, 8), 0, 25.0);
    t.load(s);
    t.commit(base);
    t.env.wait_bank(1);
    t.packet(s, 1, 1, 8, base, 0, 0, first);
    t.env.wait_rx_sent();
    active = base;
    for (int kind = 0; kind < 4; kind++)
      for (int offset = -3; offset < 4; offset++) begin
        next = ((kind + offset) & 1) ? hl_mode::random(`HL_DET_KBEST) : hl_mode::random(`HL_DET_SIC);

        // base active, next pending, armed unless the kind says otherwise
        if (active != base) begin
          t.commit(base);
          t.symbol(s, 1, t.tone_range(0, 2), base, 1, 0, 0, first);
          t.env.wait_rx_sent();
          active = base;
        end
        t.env.clocks(`HL_GAP_TREE_LIN);
        write_set(t, next);
        if (kind != 1) t.env.write_ok(`HL_REG_CTRL, 1);
        t.env.clocks(4);

        // a CTRL write whose access phase comes offset cycles after the sop admission
        access       = new;
        access.write = 1;
        access.addr  = `HL_REG_CTRL;
        access.wdata = ctrl_words[kind];
        at           = t.env.rx_q.size();
        t.symbol(s, 1, t.tone_range(0, 4), next, 1, 0, 0, first);
        beats.delete();
        while (t.env.rx_q.size() > at) beats.push_front(t.env.rx_q.pop_back());
        start = t.env.cycle + 6;
        label = $sformatf("%s, offset %0d", kinds[kind], offset);
        place(t, beats, start, access, start + offset - 1, label);
        skew = int'(access.done_cycle - first.xfer_cycle);
        if (skew == 0) met[kind]++;

        // rules of the specification
        case (kind)
          0:       taken = 1;
          1:       taken = skew < 0;
          default: taken = skew >= 0;
        endcase
        armed_after = kind <= 1 && skew >= 0;
        $display("INFO %s: CTRL write in cycle %0d, sop admitted in cycle %0d, set taken %0d, armed after %0d", label,
                 access.done_cycle, first.xfer_cycle, taken, armed_after);
        t.env.wait_rx_sent();
        t.env.read(`HL_REG_CTRL, d, 1);
        if (d[0] != armed_after)
          fail($sformatf("MEET %s: CTRL reads %0d after a write %0d cycles from the sop, expected %0d", label, d[0],
                         skew, armed_after));
        active = taken ? next : active;
        expect_active(t, active, label);

        // a second sop takes the set only if it stayed armed
        t.env.clocks(`HL_GAP_TREE_LIN);
        t.symbol(s, 1, t.tone_range(4, 2), next, 1, 0, 0, first);
        t.env.wait_rx_sent();
        if (armed_after) active = next;
        expect_active(t, active, {label, ", second sop"});
        t.expect_read(`HL_REG_CTRL, 0);
      end
    t.env.figure("commit_meets_sop", $sformatf("%0d, %0d, %0d and %0d writes in the sop cycle", met[0], met[1], met[2],
                                                met[3]), "at least one per kind, every m_llr beat equal to hl_model");
    foreach (met[k])
      if (met[k] == 0) fail($sformatf("MEET no %s write landed in the cycle of a sop admission", kinds[k]));
    t.env.finish_test();
  endtask

  // Beats of an event on s_rx, queued in the cycle that presents the first. An error vector
  // (RX_ERR_VEC) is presented at once. A sop beat that does not follow tlast (RX_FLAG) comes two
  // cycles after the beat before it.
  static function void event_beats(hl_channel_set s, hl_mode m, int kind, ref hl_rx_item beats[$]);
    hl_rx_item it;
    int        mods[4];
    mods = m.modulation;
    beats.delete();
    if (kind == 0) begin
      it      = hl_gen::rx_vector(s, 0, mods);
      it.user = hl_gen::rx_user(0, 1, 0, (s.id + 5) & 15);
      it.last = 1;
      beats.push_back(it);
    end else begin
      it      = hl_gen::rx_vector(s, 0, mods);
      it.user = hl_gen::rx_user(0, 0, 0, s.id);
      it.last = 0;
      beats.push_back(it);
      it      = hl_gen::rx_vector(s, 1, mods);
      it.user = hl_gen::rx_user(1, 1, 0, s.id);
      it.last = 1;
      beats.push_back(it);
    end
  endfunction

  // A one-tone set with zero H and full-scale noise, whose sigma clamps (SIGMA_CLAMP). Its first
  // beat carries discard, which frees the set of the case before.
  static function void clamp_beats(hl_tests t, int id, ref hl_csi_item beats[$]);
    hl_channel_set s;
    s                = hl_gen::make_set(id, 1, 1, t.tone_range(3, 1), 0, 25.0);
    s.h[3]           = hl_gen::channel(1, 3, 0.1);
    s.code[3]        = 16'h0FFF;
    beats.delete();
    hl_gen::set_beats(s, beats, 1, 0, 4);
  endfunction

  // One event with a STATUS write of 1 to its bit whose access phase comes offset cycles after the
  // event cycle, that is delta cycles after the reference: the presentation of the event beat on
  // s_rx, or the acceptance of the s_csi beat. Without a write (calibration) irq is enabled for
  // the bit and delta is measured: irq in cycle c shows the register of cycle c - 1, which holds the
  // bit from the cycle after the event, so the event is two cycles before irq rises.
  static task one_event(hl_tests t, hl_channel_set s, hl_mode m, int kind, int status_bit, inout int clamp_id,
                        input bit calibrate, input int offset, inout int delta, output bit kept);
    hl_rx_item  beats[$];
    hl_csi_item csi_beats[$];
    hl_apb_item access;
    longint     ref_cycle;
    longint     rise;
    bit [31:0]  d;
    string      label;
    label = calibrate ? $sformatf("bit %0d, calibration", status_bit) :
                        $sformatf("bit %0d, write offset %0d", status_bit, offset);
    t.env.write_ok(`HL_REG_STATUS, 32'hFFFF_FFFF);
    if (calibrate) t.env.write_ok(`HL_REG_IRQ_ENABLE, 32'(1 << status_bit));
    t.env.clocks(4);
    access       = new;
    access.write = 1;
    access.addr  = `HL_REG_STATUS;
    access.wdata = 32'(1 << status_bit);
    rise = -1;
    if (kind < 2) begin
      event_beats(s, m, kind, beats);
      ref_cycle = t.env.cycle + 8;
      if (calibrate) begin
        hl_corner_tests::wait_cycle(t, ref_cycle - 2 * kind, label);
        foreach (beats[i]) t.env.rx_q.push_back(beats[i]);
      end else place(t, beats, ref_cycle - 2 * kind, access, ref_cycle + delta + offset - 1, label);
    end else begin
      clamp_id = clamp_id % 14 + 2;
      clamp_beats(t, clamp_id, csi_beats);
      foreach (csi_beats[i]) t.env.csi_q.push_back(csi_beats[i]);
      t.env.wait_csi_sent();
      ref_cycle = csi_beats[$].xfer_cycle;
      if (!calibrate) begin
        hl_corner_tests::wait_cycle(t, ref_cycle + delta + offset - 1, label);
        t.env.apb_q.push_back(access);
      end
    end

    // irq is logged for the last 256 cycles only, so it is watched while the event is in flight
    if (calibrate)
      for (int n = 0; n < 2000 && rise < 0; n++) begin
        t.env.clocks(1);
        if (t.env.cycle - 1 >= ref_cycle && t.env.irq_at(t.env.cycle - 1)) rise = t.env.cycle - 1;
      end
    t.env.wait_rx_sent();
    if (kind == 2) t.env.wait_bank(clamp_id);
    t.env.clocks(4);
    if (kind < 2 && beats[$].xfer_cycle != ref_cycle)
      fail($sformatf("MEET %s: event beat admitted in %0d, planned %0d", label, beats[$].xfer_cycle, ref_cycle));
    if (calibrate) begin
      if (rise < 0) fail($sformatf("MEET %s: irq never rose", label));
      delta = int'(rise - 2 - ref_cycle);
      t.env.write_ok(`HL_REG_IRQ_ENABLE, 0);
      kept = 1;
    end else begin
      if (access.done_cycle != ref_cycle + delta + offset)
        fail($sformatf("MEET %s: write in %0d, planned %0d", label, access.done_cycle, ref_cycle + delta + offset));
      t.env.read(`HL_REG_STATUS, d);
      kept = d[status_bit];
    end
    t.env.write_ok(`HL_REG_STATUS, 32'hFFFF_FFFF);
  endtask

  // A STATUS write of 1 one cycle before, in and after the cycle in which an event sets that bit,
  // for an error vector (RX_ERR_VEC), a sop beat that does not follow tlast (RX_FLAG) and a tone
  // whose sigma clamps (SIGMA_CLAMP). Each is an event that sets its bit once. The event cycle is
  // first found from irq and checked again at the end. The bit must stay set when the write comes
  // before or with the event, and be clear when it comes after. The model sets its bits at the
  // transfer and cannot order the two, so the bit is checked here and STATUS is cleared after each
  // case with IRQ_ENABLE at zero.
  static task status_meets_event(hl_tests t);
    hl_channel_set s;
    hl_mode        m;
    hl_rx_item     first;
    int            status_bits[3];
    int            clamp_id;
    int            delta;
    int            again;
    bit            kept;
    int            right;
    status_bits = '{`HL_ST_RX_ERR_VEC, `HL_ST_RX_FLAG, `HL_ST_SIGMA_CLAMP};
    right       = 0;
    clamp_id    = 0;
    t.gap_pct   = 0;
    m           = hl_mode::make(`HL_DET_MMSE, 2, 2, 1, 3);
    s           = hl_gen::make_set(1, t.max_streams, t.max_rx, t.tone_range(0, 8), 0, 25.0);
    t.load(s);
    t.commit(m);
    t.env.wait_bank(1);
    t.packet(s, 1, 1, 8, m, 0, 0, first);
    t.env.wait_rx_sent();
    foreach (status_bits[k]) begin
      one_event(t, s, m, k, status_bits[k], clamp_id, 1, 0, delta, kept);
      $display("INFO STATUS bit %0d set at the end of cycle %0d after its reference", status_bits[k], delta);
      for (int offset = -1; offset <= 1; offset++) begin
        one_event(t, s, m, k, status_bits[k], clamp_id, 0, offset, delta, kept);
        $display("INFO STATUS bit %0d, write %0d cycles from the event: bit %0d", status_bits[k], offset, kept);
        if (kept != (offset <= 0))
          fail($sformatf("MEET STATUS bit %0d with a clearing write %0d cycles from its event reads %0d, expected %0d",
                         status_bits[k], offset, kept, offset <= 0));
        else right++;
      end
      again = delta;
      one_event(t, s, m, k, status_bits[k], clamp_id, 1, 0, again, kept);
      if (again != delta)
        fail($sformatf("MEET STATUS bit %0d: event cycle moved from %0d to %0d", status_bits[k], delta, again));
    end
    t.env.figure("status_meets_event", $sformatf("%0d of 9 clearing writes with the specified outcome", right),
                 "bit kept for a write before or with its event, cleared after");
    t.env.finish_test();
  endtask

  // A rule-3 swap beat frees an older ready set in the cycle it is first presented, while the first
  // beat of a new set waits on s_csi for a free bank. The claim sees the bank states at the start of
  // the cycle, so it may take the freed bank from the next cycle on, never in the cycle of the
  // discard. The new set is the one the swap waits for, and the swap must be admitted in the first
  // cycle it is ready. The s_csi beat is first presented two cycles before to two cycles after the
  // swap beat.
  static task claim_after_free(hl_tests t);
    hl_channel_set reading;
    hl_channel_set older;
    hl_channel_set wanted;
    hl_mode        m;
    hl_rx_item     first;
    hl_rx_item     swap;
    hl_rx_item     beats[$];
    hl_csi_item    csi_beats[$];
    string         label;
    longint        present;
    longint        csi_at;
    longint        ready_at;
    int            log_at;
    int            at;
    int            other;
    int            next_cycle;
    t.gap_pct       = 0;
    t.env.keep_bank = 1;
    next_cycle      = 0;
    for (int offset = -2; offset <= 2; offset++) begin
      label = $sformatf("s_csi offset %0d", offset);
      t.env.wait_idle();
      t.env.pulse_reset(2);
      t.env.clocks(2);

      // bank 0 reading set 1, bank 1 ready with set 2, set 3 next
      m       = hl_mode::random(urange(0, 2));
      reading = hl_gen::make_set(1, urange(1, t.max_streams), t.max_rx, t.tone_pick(6, 0, t.bank_tones - 1), 0, 25.0);
      older   = hl_gen::make_set(2, urange(1, t.max_streams), t.max_rx, t.tone_pick(6, 0, t.bank_tones - 1), 0, 25.0);
      wanted  = hl_gen::make_set(3, urange(1, t.max_streams), t.max_rx, t.tone_pick(6, 0, t.bank_tones - 1), 3);
      t.load(reading);
      t.env.wait_bank(1);
      t.commit(m);
      t.packet(reading, 1, 1, 6, m, 0, 0, first);
      t.env.wait_rx_sent();
      t.load(older);
      t.env.wait_bank(2);
      t.env.wait_csi_sent();
      t.env.clocks(`HL_GAP_TREE_LIN);
      if (t.env.bank_reg() != 16'h2213)
        fail($sformatf("CLAIM %s: BANK %04x before the swap, 2213 expected", label, t.env.bank_reg()));

      // the swap beat to set 3 and the first beat of set 3
      hl_gen::set_beats(wanted, csi_beats, 0, 0, 4);
      at = t.env.rx_q.size();
      t.symbol(wanted, 3, wanted.tones, m, 1, 1, 0, swap);
      beats.delete();
      while (t.env.rx_q.size() > at) beats.push_front(t.env.rx_q.pop_back());
      log_at  = t.env.bank_log_value.size();
      present = t.env.cycle + 4;
      csi_at  = present + offset;
      while (t.env.cycle <= present + 2) begin
        if (t.env.cycle == present) foreach (beats[i]) t.env.rx_q.push_back(beats[i]);
        if (t.env.cycle == csi_at) foreach (csi_beats[i]) t.env.csi_q.push_back(csi_beats[i]);
        t.env.clocks(1);
      end
      t.env.wait_accepted(swap);
      t.env.wait_rx_sent();
      ready_at = hl_hazard_tests::ready_cycle(t, log_at, 3);
      $display("INFO %s: swap presented in %0d, s_csi beat presented in %0d and accepted in %0d, set 3 ready in %0d, swap admitted in %0d",
               label, swap.present_cycle, csi_at, csi_beats[0].xfer_cycle, ready_at, swap.xfer_cycle);

      // the discard in the first cycle of the wait, the claim no earlier than the next
      if (swap.present_cycle != present)
        fail($sformatf("CLAIM %s: swap beat presented in %0d, planned %0d", label, swap.present_cycle, present));
      if (state_at(t, 1, present) != `HL_BANK_READY || state_at(t, 1, present + 1) == `HL_BANK_READY)
        fail($sformatf("CLAIM %s: bank 1 state %0d at the swap and %0d after, the discard belongs to the swap cycle",
                       label, state_at(t, 1, present), state_at(t, 1, present + 1)));
      if (csi_beats[0].xfer_cycle <= present)
        fail($sformatf("CLAIM %s: set 3 claimed in cycle %0d, in or before the discard cycle %0d", label,
                       csi_beats[0].xfer_cycle, present));
      if (ready_at < 0 || swap.xfer_cycle != ready_at)
        fail($sformatf("CLAIM %s: swap admitted in %0d, set 3 ready from %0d", label, swap.xfer_cycle, ready_at));
      other = state_at(t, 0, t.env.cycle);
      if (other != `HL_BANK_FREE)
        fail($sformatf("CLAIM %s: bank 0 in state %0d after its set drained", label, other));
      if (csi_beats[0].xfer_cycle == ((csi_at > present) ? csi_at : present + 1)) next_cycle++;

      // the new set reads as written
      m = hl_mode::random(urange(0, 2));
      t.commit(m);
      t.packet(wanted, 3, 2, 6, m, 0, 0, first);
      t.env.wait_rx_sent();
      csi_beats.delete();
    end
    t.env.figure("claim_after_free", $sformatf("%0d of 5 claims in the first cycle after the discard with the beat presented",
                                                next_cycle),
                 "never in the discard cycle, every m_llr beat equal to hl_model");
    t.env.finish_test();
  endtask

  // A symbol whose first beat names a set without swap, admitted from three cycles before to two
  // cycles after the first cycle the set is ready. In the cycle its set completes and before, the
  // beat sees the bank as writing and is an error vector under rule 4, and from the first ready
  // cycle on rule 2 takes the set. Half of the cases have another set reading. The completion cycle
  // is planned from the delay of a first set from its tlast to its first ready cycle, and the test
  // fails when no case meets it. The first tone of the symbol is the last record of its set.
  static task completion_meets_swap(hl_tests t);
    hl_channel_set reading;
    hl_channel_set s;
    hl_mode        m;
    hl_rx_item     first;
    hl_rx_item     beats[$];
    hl_csi_item    csi_beats[$];
    int            offsets[10];
    int_q          tones;
    int_q          lead;
    string         label;
    longint        delay;
    longint        plan;
    longint        ready_at;
    int            log_at;
    int            beat;
    int            at;
    int            id;
    int            nss;
    int            seen;
    bit            err;
    int            met;
    int            taken;
    offsets         = '{-1, -3, -2, -1, 0, 1, 2, -1, 0, -1};
    t.gap_pct       = 0;
    t.env.keep_bank = 1;
    t.env.keep_llr  = 1;
    met             = 0;
    taken           = 0;
    delay           = -1;
    id              = 1;
    for (int k = -1; k < 10; k++) begin
      t.env.wait_idle();
      t.env.pulse_reset(2);
      t.env.clocks(2);
      m = hl_mode::random(k < 0 ? 0 : k % 3);
      t.commit(m);

      // another set reading in bank 0 for odd cases
      if (k >= 0 && k % 2) begin
        reading = hl_gen::make_set(15, urange(1, t.max_streams), t.max_rx, t.tone_pick(4, 0, t.bank_tones - 1), 0,
                                   25.0);
        t.load(reading);
        t.env.wait_bank(15);
        t.symbol(reading, 15, reading.tones, m, 1, 1, 0, first);
        t.env.wait_rx_sent();
        t.env.clocks(`HL_GAP_TREE_LIN);
      end

      // the set, and the planned completion from its tlast
      id    = id % 14 + 1;
      nss   = urange(1, t.max_streams);
      tones = hl_hazard_tests::set_tones(t, urange(1, 6), k < 0 ? 0 : k % 5);
      s     = hl_gen::make_set(id, nss, urange(nss, t.max_rx), tones, 3);
      csi_beats.delete();
      hl_gen::set_beats(s, csi_beats, 0, 0, 4);
      log_at = t.env.bank_log_value.size();
      foreach (csi_beats[i]) t.env.csi_q.push_back(csi_beats[i]);
      while (!csi_beats[$].accepted) t.env.clocks(1);
      if (k < 0) begin
        t.env.wait_bank(id);
        delay = hl_hazard_tests::ready_cycle(t, log_at, id) - csi_beats[$].xfer_cycle;
        $display("INFO a set is ready %0d cycles after its tlast", delay);
        continue;
      end
      plan  = csi_beats[$].xfer_cycle + delay + offsets[k];
      label = $sformatf("case %0d, planned %0d cycles from the first ready cycle%s", k, offsets[k],
                        k % 2 ? ", another set reading" : "");

      // first beat without swap, with sop in two of three cases, then a symbol that swaps
      at = t.env.rx_q.size();
      lead = '{tones[$], tones[0]};
      t.symbol(s, id, lead, m, k % 3 != 2, 0, 0, first);
      t.symbol(s, id, t.symbol_tones(s, 3), m, 0, 1, 0, first);
      beats.delete();
      while (t.env.rx_q.size() > at) beats.push_front(t.env.rx_q.pop_back());
      beat = t.env.llr_user_log.size();
      hl_corner_tests::wait_cycle(t, plan, label);
      foreach (beats[i]) t.env.rx_q.push_back(beats[i]);
      t.env.wait_rx_sent();
      t.env.wait_bank(id);

      // outcome by the rules, besides the scoreboard
      ready_at = hl_hazard_tests::ready_cycle(t, log_at, id);
      seen     = int'(beats[0].xfer_cycle - ready_at);
      err      = t.env.llr_user_log[beat][`HL_OUT_ERR_BIT];
      $display("INFO %s: set %0d tlast in %0d, ready from %0d, first beat presented in %0d and admitted in %0d, err %0d",
               label, id, csi_beats[$].xfer_cycle, ready_at, beats[0].present_cycle, beats[0].xfer_cycle, err);
      if (ready_at < 0) fail($sformatf("MEET %s: set %0d never shown ready", label, id));
      else if (err != (seen < 0))
        fail($sformatf("MEET %s: first beat admitted %0d cycles from the first ready cycle left with err %0d", label,
                       seen, err));
      else begin
        if (seen == -1) met++;
        if (seen == 0) taken++;
      end
    end
    t.env.figure("completion_meets_swap",
                 $sformatf("%0d rule-4 beats admitted in the completion cycle, %0d rule-2 beats in the first ready cycle",
                           met, taken),
                 "at least one of each, error vector exactly when admitted before the first ready cycle");
    if (met == 0) fail("MEET no rule-4 beat was admitted in the cycle its set completed");
    if (taken == 0) fail("MEET no beat without swap was admitted in the first ready cycle of its set");
    t.env.finish_test();
  endtask

  // The first beat of a new set waits on s_csi while the only bank it can take drains. Bank 0 reads
  // a set whose vectors the sink holds, a swap to the set of bank 1 makes bank 0 draining, and the
  // sink then lets exactly the old vectors go, the last of them in a planned cycle. The first case
  // presents the s_csi beat early and measures the cycles from that last vector to the first free
  // cycle. Later cases present the beat from three cycles before to two after the first free cycle,
  // three of them in the cycle the drain completes. The claim sees the bank states at the start of
  // its cycle, so it may take the bank from the first free cycle and never earlier, and the test
  // fails when no beat is presented in the completion cycle.
  static task drain_meets_claim(hl_tests t);
    hl_channel_set old_set;
    hl_channel_set next;
    hl_channel_set waiting;
    hl_mode        m;
    hl_rx_item     first;
    hl_rx_item     swap;
    hl_csi_item    csi_beats[$];
    int            offsets[7];
    string         label;
    longint        open_at;
    longint        last_old;
    longint        present;
    longint        free_at;
    longint        delay;
    int            old_count;
    int            log_at;
    int            met;
    int            prompt;
    offsets         = '{-20, -1, -3, -1, 0, 1, 2};
    t.gap_pct       = 0;
    t.env.keep_bank = 1;
    met             = 0;
    prompt          = 0;
    delay           = -1;
    foreach (offsets[k]) begin
      t.env.wait_idle();
      t.env.pulse_reset(2);
      t.env.clocks(2);
      m = hl_mode::random(k % 3);
      t.commit(m);

      // bank 0 reading with its vectors held, bank 1 ready
      old_set = hl_gen::make_set(1, urange(1, t.max_streams), t.max_rx, t.tone_pick(8, 0, t.bank_tones - 1), 0,
                                 25.0);
      next    = hl_gen::make_set(2, urange(1, t.max_streams), t.max_rx, t.tone_pick(4, 0, t.bank_tones - 1), 0,
                                 25.0);
      waiting = hl_gen::make_set(3, urange(1, t.max_streams), t.max_rx, t.tone_pick(6, 0, t.bank_tones - 1), 3);
      t.load(old_set);
      t.load(next);
      t.env.wait_bank(1);
      t.env.wait_bank(2);
      t.env.force_stall = 1;
      old_count         = t.env.rx_count + 12;
      t.symbol(old_set, 1, t.symbol_tones(old_set, 12), m, 1, 1, 0, first);
      t.symbol(next, 2, next.tones, m, 0, 1, 0, swap);
      t.env.wait_accepted(swap);

      // exactly the old vectors leave, from the first cycle all are due
      open_at  = swap.xfer_cycle + (m.det == `HL_DET_KBEST ? `HL_LAT_TREE : `HL_LAT_LIN) + 4;
      last_old = open_at + 11;
      hl_corner_tests::plan(t, open_at, 12, 1);
      log_at = t.env.bank_log_value.size();
      hl_gen::set_beats(waiting, csi_beats, 0, 0, 4);
      present = (delay < 0) ? last_old + offsets[k] : last_old + delay + offsets[k];
      label   = $sformatf("case %0d, s_csi beat planned %0d cycles from the first free cycle", k, offsets[k]);
      hl_corner_tests::wait_cycle(t, present, label);
      foreach (csi_beats[i]) t.env.csi_q.push_back(csi_beats[i]);
      t.env.wait_csi_sent();
      t.env.force_stall = 0;
      t.env.wait_rx_sent();

      // drain completion and claim
      free_at = hl_flight_tests::state_cycle(t, log_at, 0, `HL_BANK_FREE);
      $display("INFO %s: old vectors sent in %0d to %0d (planned %0d to %0d), bank 0 free from %0d, s_csi beat presented in %0d, accepted in %0d",
               label, t.env.llr_cycles[old_count - 12], t.env.llr_cycles[old_count - 1], open_at, last_old, free_at,
               present, csi_beats[0].xfer_cycle);
      if (t.env.llr_cycles[old_count - 1] != last_old || t.env.llr_cycles[old_count - 12] != open_at)
        fail($sformatf("MEET %s: old vectors sent in %0d to %0d, planned %0d to %0d", label,
                       t.env.llr_cycles[old_count - 12], t.env.llr_cycles[old_count - 1], open_at, last_old));
      if (free_at < 0) fail($sformatf("MEET %s: bank 0 never free", label));
      else if (csi_beats[0].xfer_cycle < free_at)
        fail($sformatf("MEET %s: set 3 claimed in %0d, bank 0 free from %0d", label, csi_beats[0].xfer_cycle,
                       free_at));
      else begin
        if (delay < 0) begin
          delay = free_at - last_old;
          $display("INFO a drained bank is free %0d cycles after its last vector", delay);
        end
        if (present == free_at - 1) met++;
        if (csi_beats[0].xfer_cycle == ((present > free_at) ? present : free_at)) prompt++;
      end

      // the new set reads as written
      m = hl_mode::random(urange(0, 2));
      t.commit(m);
      t.packet(waiting, 3, 1, 6, m, 0, 0, first);
      t.env.wait_rx_sent();
      csi_beats.delete();
    end
    t.env.figure("drain_meets_claim",
                 $sformatf("%0d s_csi beats presented in the drain completion cycle, %0d of 7 claims in the first cycle possible",
                           met, prompt),
                 "at least one meeting, never a claim before the first free cycle");
    if (met == 0) fail("MEET no s_csi beat was presented in the cycle the drain completed");
    t.env.finish_test();
  endtask

endclass
