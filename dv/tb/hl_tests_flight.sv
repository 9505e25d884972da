// Included inside hl_test_pkg after class hl_tests.

class hl_flight_tests;

  // DISPATCH
  static task run(hl_tests t, string name, output bit found);
    found = 1;
    case (name)
      "reset_flight": reset_flight(t);
      "swap_stall":   swap_stall(t);
      default:        found = 0;
    endcase
  endtask

  // HELPERS

  static function int limit_of(hl_mode m);
    return m.det == `HL_DET_KBEST ? `HL_LIMIT_TREE : `HL_LIMIT_LIN;
  endfunction

  // beats on m_llr before cycle c
  static function int sent_before(hl_tests t, longint c);
    int n;
    n = 0;
    foreach (t.env.llr_cycles[i]) if (t.env.llr_cycles[i] < c) n++;
    return n;
  endfunction

  // first cycle from bank log entry at on in which bank shows state, -1 when none
  static function longint state_cycle(hl_tests t, int at, int bank, int state);
    for (int i = at; i < t.env.bank_log_value.size(); i++)
      if (hl_env::bank_state_of(t.env.bank_log_value[i], bank) == state) return t.env.bank_log_cycle[i];
    return -1;
  endfunction

  // whether bank is free at the start of cycle from and in every later BANK log entry
  static function bit stays_free(hl_tests t, int bank, longint from);
    if (hl_meet_tests::state_at(t, bank, from) != `HL_BANK_FREE) return 0;
    foreach (t.env.bank_log_cycle[i])
      if (t.env.bank_log_cycle[i] > from && hl_env::bank_state_of(t.env.bank_log_value[i], bank) != `HL_BANK_FREE)
        return 0;
    return 1;
  endfunction

  // index of the first BANK log entry after cycle c
  static function int log_after(hl_tests t, longint c);
    foreach (t.env.bank_log_cycle[i]) if (t.env.bank_log_cycle[i] > c) return i;
    return t.env.bank_log_cycle.size();
  endfunction

  // TESTS

  // Resets while a channel set is in flight: during its input, in the QR pipeline, while its records
  // land, in the last cycle before it is ready and in the first ready cycle. Every point runs once
  // alone and once with a stalled packet of another set filling the output buffer, which puts the
  // set in flight in the other bank. Through the reset the upstream presents the first beat of a new
  // set with the same id, a received vector and an APB write, and each must complete in the first
  // accepting cycle. Nothing of the dropped set may reach a bank afterwards: its tones that the new
  // set does not write leave as error vectors, the new set is ready no earlier than its own last
  // beat, and the other bank stays free.
  static task reset_flight(hl_tests t);
    hl_channel_set busy;
    hl_channel_set old_set;
    hl_channel_set new_set;
    hl_mode        modes[3];
    hl_mode        m;
    hl_mode        plain;
    hl_rx_item     first;
    hl_rx_item     held_rx;
    hl_rx_item     swap;
    hl_csi_item    beats[$];
    hl_csi_item    new_beats[$];
    hl_apb_item    held_apb;
    int_q          tones;
    int_q          new_tones;
    int_q          read_tones;
    bit            written[int];
    string         points[5];
    string         label;
    int            rounds;
    int            point;
    int            id;
    int            nss;
    int            nrx;
    int            at;
    int            beat;
    int            errors;
    int            want_errors;
    longint        delay;
    longint        reset_at;
    longint        rise;
    longint        ready_at;
    longint        writing_at;
    bit [`HL_LLR_TUSER_W-1:0] user;
    int            passed;
    points           = '{"input", "QR pipeline", "records landing", "last writing cycle", "first ready cycle"};
    rounds           = 11;
    t.gap_pct        = 0;
    t.env.keep_bank  = 1;
    t.env.keep_llr   = 1;
    modes[0]         = hl_mode::make(`HL_DET_MMSE, 2, 3, 1, 4);
    modes[1]         = hl_mode::make(`HL_DET_SIC, 1, 2, 4, 2);
    modes[2]         = hl_mode::make(`HL_DET_KBEST, 2, 2, 3, 1);
    modes[2].ksel    = hl_mode::ksel_top;
    modes[2].presel  = 1;
    plain            = hl_mode::make(`HL_DET_MMSE, 1, 1, 1, 1);
    delay            = -1;
    passed           = 0;
    for (int r = 0; r < rounds; r++) begin
      t.env.wait_idle();
      t.env.pulse_reset(2);
      t.env.clocks(2);
      m     = modes[r % 3];
      point = (r - 1) / 2;
      id    = r + 1;

      // a stalled packet of another set in bank 0
      if (r > 0 && r % 2 == 0) begin
        busy = hl_gen::make_set(15, t.max_streams, t.max_rx, t.tone_range(0, 16), 0, 25.0);
        t.load(busy);
        t.env.wait_bank(15);
        t.commit(m);
        t.env.force_stall = 1;
        t.packet(busy, 15, 5, 16, m, 0, 0, first);
        t.env.wait_accepted(first);
      end

      // the set in flight at the reset
      nss     = urange(1, t.max_streams);
      nrx     = urange(nss, t.max_rx);
      tones   = t.tone_pick(24, 0, t.bank_tones - 1);
      old_set = hl_gen::make_set(id, nss, nrx, tones, 3);
      beats.delete();
      hl_gen::set_beats(old_set, beats, 0, 0, 4);
      at = t.env.bank_log_value.size();
      foreach (beats[i]) t.env.csi_q.push_back(beats[i]);

      // the first round measures the cycles from the last beat of a set to its first ready cycle
      if (r == 0) begin
        t.env.wait_bank(id);
        delay = hl_hazard_tests::ready_cycle(t, at, id) - beats[$].xfer_cycle;
        $display("INFO a set is ready %0d cycles after its last beat", delay);
        if (delay < 150) fail($sformatf("RESETFLIGHT set ready %0d cycles after its last beat", delay));
        t.commit(m);
        t.symbol(old_set, id, tones, m, 1, 1, 0, first);
        t.env.wait_rx_sent();
        continue;
      end
      case (point)
        0: begin
          while (!beats[0].accepted) t.env.clocks(1);
          reset_at = beats[0].xfer_cycle + 30;
        end
        1: begin
          while (!beats[$].accepted) t.env.clocks(1);
          reset_at = beats[$].xfer_cycle + 40;
        end
        default: begin
          while (!beats[$].accepted) t.env.clocks(1);
          reset_at = beats[$].xfer_cycle + delay - (point == 2 ? 48 : 4 - point);
        end
      endcase
      label = $sformatf("round %0d, reset %s", r, points[point]);
      if (r % 2 == 0) label = {label, " with a stalled packet"};
      hl_corner_tests::wait_cycle(t, reset_at, label);
      writing_at = state_cycle(t, at, r % 2 ? 0 : 1, `HL_BANK_WRITING);
      if (writing_at < 0) fail($sformatf("RESETFLIGHT %s: set %0d never written", label, id));

      // upstream drops its queues and presents a new set, a vector and an APB write through the reset
      t.env.rx_q.delete();
      t.env.csi_q.delete();
      t.env.rx_cur      = null;
      t.env.csi_cur     = null;
      t.env.rx_wait     = -1;
      t.env.csi_wait    = -1;
      t.env.force_stall = 0;
      new_tones = tones[0:11];
      foreach (new_tones[i]) written[new_tones[i]] = 1;
      while (new_tones.size() < 16) begin
        beat = urange(0, t.bank_tones - 1);
        if (!old_set.has_tone(beat) && !written.exists(beat)) begin
          new_tones.push_back(beat);
          written[beat] = 1;
        end
      end
      new_tones.shuffle();
      nss     = urange(1, t.max_streams);
      new_set = hl_gen::make_set(id, nss, urange(nss, t.max_rx), new_tones, 3);
      new_beats.delete();
      hl_gen::set_beats(new_set, new_beats, 0, 0, 4);
      foreach (new_beats[i]) t.env.csi_q.push_back(new_beats[i]);
      read_tones = '{tones[$]};
      t.symbol(new_set, id, read_tones, plain, 1, 0, 0, held_rx);
      held_apb       = new;
      held_apb.write = 1;
      held_apb.addr  = `HL_REG_MODE;
      held_apb.wdata = m.mode_word();
      t.env.apb_q.push_back(held_apb);
      t.env.reset_left = urange(1, 3);
      while (t.env.sys_vif.rst_n !== 1'b0) t.env.clocks(1);
      while (!held_rx.accepted || !new_beats[0].accepted || !held_apb.done) t.env.clocks(1);
      rise = t.env.reset_rise;
      if (held_rx.xfer_cycle != rise + 1 || new_beats[0].xfer_cycle != rise + 1 || held_apb.done_cycle != rise + 1)
        fail($sformatf("RESETFLIGHT %s: s_rx in %0d, s_csi in %0d and APB in %0d, reset ended in %0d", label,
                       held_rx.xfer_cycle, new_beats[0].xfer_cycle, held_apb.done_cycle, rise));

      // the swap's first tone is the last record of the new set, then every tone of both sets
      t.env.wait_rx_sent();
      t.commit(m);
      read_tones = '{new_tones[$]};
      foreach (tones[i]) read_tones.push_back(tones[i]);
      foreach (new_tones[i]) if (!old_set.has_tone(new_tones[i])) read_tones.push_back(new_tones[i]);
      beat = t.env.llr_user_log.size();
      t.symbol(new_set, id, read_tones, m, 1, 1, 0, swap);
      swap.hold_set = id;
      t.env.wait_rx_sent();

      // checks from the specification, besides the scoreboard
      ready_at    = hl_hazard_tests::ready_cycle(t, log_after(t, reset_at), id);
      errors      = 0;
      want_errors = 0;
      foreach (read_tones[i]) begin
        if (!new_set.has_tone(read_tones[i])) want_errors++;
        if (beat + i < t.env.llr_user_log.size()) begin
          user = t.env.llr_user_log[beat + i];
          if (user[`HL_OUT_ERR_BIT]) errors++;
          if (user[`HL_OUT_ERR_BIT] == new_set.has_tone(read_tones[i]))
            fail($sformatf("RESETFLIGHT %s: tone %0d left with err %0d", label, read_tones[i], user[`HL_OUT_ERR_BIT]));
        end
      end
      $display("INFO %s: reset in %0d, set written from %0d, new set ready in %0d after its last beat in %0d, %0d error vectors of %0d",
               label, reset_at, writing_at, ready_at, new_beats[$].xfer_cycle, errors, read_tones.size());
      if (t.env.llr_user_log.size() != beat + read_tones.size())
        fail($sformatf("RESETFLIGHT %s: %0d beats for %0d vectors", label, t.env.llr_user_log.size() - beat,
                       read_tones.size()));
      else if (errors != want_errors)
        fail($sformatf("RESETFLIGHT %s: %0d error vectors, %0d tones not written by the new set", label, errors,
                       want_errors));
      if (ready_at <= new_beats[$].xfer_cycle)
        fail($sformatf("RESETFLIGHT %s: new set ready in %0d, its last beat came in %0d", label, ready_at,
                       new_beats[$].xfer_cycle));
      if (!stays_free(t, 1, reset_at + 1))
        fail($sformatf("RESETFLIGHT %s: bank 1 left the free state after the reset", label));
      else if (errors == want_errors && ready_at > new_beats[$].xfer_cycle) passed++;
      written.delete();
    end
    t.env.figure("reset_flight", $sformatf("%0d of %0d resets with a set in flight", passed, rounds - 1),
                 "transfers in the first accepting cycle, no record of the dropped set afterwards");
    t.env.finish_test();
  endtask

  // Back-to-back packets, each with a new mode and a swap to a new set, with the sink low from just
  // before the boundary. The old packet's last symbol fills the credits of its class, so the sop
  // beat of the new packet comes while the decoder stalls and the old bank has vectors in flight.
  // The sink opens 0 to 150 cycles after the sop beat is presented, for good, toggling every cycle
  // or with random stalls. Every class change appears, and two boundaries load their set only at
  // the boundary, so that the swap also waits under rule 3. Checks besides the scoreboard: the sop
  // beat is presented with the sink low, the old bank drains and is free only after its last
  // vector has left.
  static task swap_stall(hl_tests t);
    hl_channel_set s;
    hl_channel_set next;
    hl_mode        m;
    hl_mode        next_mode;
    hl_rx_item     first;
    hl_rx_item     sop;
    int            dets[$];
    int            holds[$];
    string         label;
    int            old_bank;
    int            old_count;
    int            at;
    int            boundaries;
    bit            late;
    longint        drained;
    longint        free_at;
    longint        ready_at;
    dets                = '{0, 2, 2, 1, 0, 2, 1, 1, 2, 0};
    holds               = '{0, 150, 1, 40, 2, 7, 90, 0, 20};
    boundaries          = 0;
    t.gap_pct           = 0;
    t.env.keep_bank     = 1;
    t.env.keep_ready    = 1;
    s                   = hl_tree_tests::tree_set(t, 1, urange(1, t.max_streams), urange(4, 16), 2);
    m                   = hl_mode::random(dets[0]);
    t.load(s);
    t.commit(m);
    t.env.wait_bank(1);
    t.symbol(s, 1, t.symbol_tones(s, 12), m, 1, 1, 0, first);
    for (int p = 1; p < dets.size(); p++) begin
      late      = p == 3 || p == 7;
      next      = hl_tree_tests::tree_set(t, p + 1, urange(1, t.max_streams), urange(4, 16), 2);
      next_mode = hl_mode::random(dets[p]);
      if (next_mode.det == `HL_DET_KBEST && p % 2) next_mode.ksel = hl_mode::ksel_top;
      label     = $sformatf("boundary %0d, %s to %s, hold %0d", p, m.name(), next_mode.name(), holds[p-1]);
      if (late) label = {label, ", set loaded at the boundary"};
      t.env.wait_rx_sent();
      t.env.stall_pct = 0;
      if (!late) begin
        t.load(next);
        t.env.wait_bank(next.id);
      end
      t.commit(next_mode);
      old_bank = t.env.bank_with(s.id, `HL_BANK_READING);

      // sink low, the old symbol fills the credits and the new packet follows at once
      t.env.force_stall = 1;
      at                = t.env.bank_log_value.size();
      old_count         = t.env.rx_count + limit_of(m);
      t.symbol(s, s.id, t.symbol_tones(s, limit_of(m)), m, 0, 0, 0, first);
      t.symbol(next, next.id, t.symbol_tones(next, 12), next_mode, 1, 1, 0, sop);
      for (int k = 0; k < 2; k++) t.symbol(next, next.id, t.symbol_tones(next, 12), next_mode, 0, 0, 0, first);
      if (late) t.load(next);
      while (sop.present_cycle < 0) t.env.clocks(1);
      if (late) t.env.wait_bank(next.id);
      t.env.clocks(holds[p-1]);

      // release
      case (p % 3)
        0: t.env.force_stall = 0;
        1: begin
          for (int j = 0; j < 300; j++) t.env.ready_at[t.env.cycle + j] = j % 2;
          t.env.force_stall = 0;
        end
        default: begin
          t.env.stall_pct   = 30;
          t.env.force_stall = 0;
        end
      endcase
      t.env.wait_accepted(sop);
      while (t.env.llr_count < old_count) t.env.clocks(1);
      drained = t.env.llr_cycles[old_count - 1];
      t.env.clocks(4);
      free_at  = state_cycle(t, at, old_bank, `HL_BANK_FREE);
      ready_at = hl_hazard_tests::ready_cycle(t, at, next.id);
      $display("INFO %s: sop presented in %0d and admitted in %0d, %0d old vectors outstanding then, old bank %0d free in %0d after its last vector left in %0d",
               label, sop.present_cycle, sop.xfer_cycle, old_count - sent_before(t, sop.xfer_cycle), old_bank,
               free_at, drained);
      if (old_bank < 0) fail($sformatf("SWAPSTALL %s: set %0d not reading before the boundary", label, s.id));
      else if (hl_corner_tests::ready(t, sop.present_cycle))
        fail($sformatf("SWAPSTALL %s: sop beat presented in %0d with the sink ready", label, sop.present_cycle));
      else if (sent_before(t, sop.xfer_cycle) >= old_count)
        fail($sformatf("SWAPSTALL %s: every old vector left before the sop beat was admitted", label));
      else if (state_cycle(t, at, old_bank, `HL_BANK_DRAINING) != sop.xfer_cycle + 1)
        fail($sformatf("SWAPSTALL %s: old bank draining from %0d, swap admitted in %0d", label,
                       state_cycle(t, at, old_bank, `HL_BANK_DRAINING), sop.xfer_cycle));
      else if (free_at <= drained)
        fail($sformatf("SWAPSTALL %s: old bank free in %0d, its last vector left in %0d", label, free_at, drained));
      else if (late && !(sop.present_cycle < ready_at && sop.xfer_cycle >= ready_at))
        fail($sformatf("SWAPSTALL %s: sop presented in %0d and admitted in %0d, set ready from %0d", label,
                       sop.present_cycle, sop.xfer_cycle, ready_at));
      else boundaries++;
      s = next;
      m = next_mode;
    end
    t.symbol(s, s.id, t.symbol_tones(s, 12), m, 0, 0, 0, first);
    t.env.figure("swap_stall", $sformatf("%0d of %0d boundaries met with the sink low", boundaries, dets.size() - 1),
                 "every m_llr beat equal to hl_model, old bank free only after its last vector");
    t.env.finish_test();
  endtask

endclass
