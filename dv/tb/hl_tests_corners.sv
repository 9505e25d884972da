// Included inside hl_test_pkg after class hl_tests.

class hl_corner_tests;

  static hl_channel_set channel;
  static hl_mode        lin;
  static hl_mode        tree;
  static hl_mode        active;   // mode the next beat carries without a sop
  static bit            reading;  // shared set taken by a swap

  // DISPATCH
  static task run(hl_tests t, string name, output bit found);
    found = 1;
    case (name)
      "out_ready_edges":   out_ready_edges(t);
      "out_fill_levels":   out_fill_levels(t);
      "out_class_change":  out_class_change(t);
      "out_latency_hold":  out_latency_hold(t);
      "bank_read_corners": bank_read_corners(t);
      default:             found = 0;
    endcase
  endtask

  // HELPERS

  static function int latency_of(bit is_tree);
    return is_tree ? `HL_LAT_TREE : `HL_LAT_LIN;
  endfunction

  static function int limit_of(bit is_tree);
    return is_tree ? `HL_LIMIT_TREE : `HL_LIMIT_LIN;
  endfunction

  static function string class_name(bit is_tree);
    return is_tree ? "tree" : "linear";
  endfunction

  static function bit ready(hl_tests t, longint c);
    return t.env.ready_log.exists(c) && t.env.ready_log[c];
  endfunction

  // one set of 52 tones, read by an MMSE mode and a K-best mode at the largest K of the build
  static task setup(hl_tests t);
    t.gap_pct        = 0;
    t.env.keep_adm   = 1;
    t.env.keep_ready = 1;
    lin              = hl_mode::make(`HL_DET_MMSE, 2, 3, 2, 1);
    tree             = hl_mode::make(`HL_DET_KBEST, 2, 1, 2, 3);
    tree.ksel        = hl_mode::ksel_top;
    channel          = hl_gen::make_set(1, t.max_streams, t.max_rx, t.tone_range(0, 52), 0, 25.0);
    active           = null;
    reading          = 0;
    t.load(channel);
    t.env.wait_bank(1);
  endtask

  // n vectors of mode m, spacing cycles apart at best; a new mode is committed and taken by a sop
  static task send(hl_tests t, hl_mode m, int n, int spacing, output hl_rx_item first);
    hl_rx_item item;
    bit        change;
    int        at;
    int        k;
    change = m != active;
    if (change) begin
      t.commit(m);
      active = m;
    end
    at = t.env.rx_q.size();
    for (int sent = 0; sent < n; sent += k) begin
      k = (n - sent < 52) ? n - sent : 52;
      t.symbol(channel, channel.id, t.tone_range(0, k), m, change && sent == 0, !reading && sent == 0, 0, item);
      if (sent == 0) first = item;
    end
    reading = 1;
    for (int i = at + 1; i < t.env.rx_q.size(); i++) t.env.rx_q[i].gap = spacing - 1;
  endtask

  // the queued beat with index i from at on
  static function hl_rx_item queued(hl_tests t, int at, int i);
    return t.env.rx_q[at + i];
  endfunction

  // nothing queued or in flight, the sink ready and the class gap passed
  static task quiesce(hl_tests t);
    t.env.force_stall = 0;
    t.env.ready_at.delete();
    t.env.wait_rx_sent();
    t.env.clocks(`HL_GAP_TREE_LIN);
  endtask

  // returns at the start of cycle c, so that the caller's changes apply from c
  static task wait_cycle(hl_tests t, longint c, string label);
    if (t.env.cycle > c) fail($sformatf("CORNER %s: cycle %0d already passed at %0d", label, c, t.env.cycle));
    while (t.env.cycle < c) t.env.clocks(1);
  endtask

  static function void plan(hl_tests t, longint from, int n, bit value);
    for (longint c = from; c < from + n; c++) t.env.ready_at[c] = value;
  endfunction

  // vectors due by cycle c and not left before it, from admission a and beat b on
  static function int held_at(hl_tests t, int a, int b, longint c);
    int n;
    n = 0;
    for (int i = a; i < t.env.adm_cycles.size(); i++)
      if (t.env.adm_cycles[i] + latency_of(t.env.adm_tree[i]) <= c) n++;
    for (int j = b; j < t.env.llr_cycles.size(); j++)
      if (t.env.llr_cycles[j] < c) n--;
    return n;
  endfunction

  // Every vector from admission a on must leave in the first ready cycle at or after its due cycle
  // and after the vector before. Beat b is that of admission a. Needs the ready log and no reset.
  static function void check_departures(hl_tests t, int a, int b, string label);
    longint leave;
    longint prev;
    int     n;
    n = t.env.adm_cycles.size() - a;
    if (t.env.llr_cycles.size() - b != n) begin
      fail($sformatf("CORNER %s: %0d vectors admitted, %0d beats left", label, n, t.env.llr_cycles.size() - b));
      return;
    end
    prev = -1;
    for (int i = 0; i < n; i++) begin
      leave = t.env.adm_cycles[a + i] + latency_of(t.env.adm_tree[a + i]);
      if (leave <= prev) leave = prev + 1;
      while (!ready(t, leave) && leave < t.env.cycle) leave++;
      if (t.env.llr_cycles[b + i] != leave) begin
        fail($sformatf("CORNER %s: %s vector %0d admitted in %0d left in %0d, expected %0d", label,
                       class_name(t.env.adm_tree[a + i]), i, t.env.adm_cycles[a + i], t.env.llr_cycles[b + i],
                       leave));
        return;
      end
      prev = leave;
    end
  endfunction

  // Vectors from admission a on with m_llr_tready high from their admission to their due cycle must
  // leave exactly then. Counts them by class with their latency range.
  static function void count_held(hl_tests t, int a, int b, string label, ref int held[2], ref int lat_min[2],
                                  ref int lat_max[2]);
    longint due;
    bit     high;
    bit     is_tree;
    int     lat;
    for (int i = 0; a + i < t.env.adm_cycles.size() && b + i < t.env.llr_cycles.size(); i++) begin
      is_tree = t.env.adm_tree[a + i];
      due     = t.env.adm_cycles[a + i] + latency_of(is_tree);
      high    = 1;
      for (longint c = t.env.adm_cycles[a + i]; c <= due && high; c++) high = ready(t, c);
      if (!high) continue;
      lat = int'(t.env.llr_cycles[b + i] - t.env.adm_cycles[a + i]);
      held[is_tree]++;
      if (lat < lat_min[is_tree]) lat_min[is_tree] = lat;
      if (lat > lat_max[is_tree]) lat_max[is_tree] = lat;
      if (lat != latency_of(is_tree))
        fail($sformatf("CORNER %s: %s vector admitted in %0d with m_llr_tready high since took %0d cycles", label,
                       class_name(is_tree), t.env.adm_cycles[a + i], lat));
    end
  endfunction

  // TESTS

  // Ready patterns on an output buffer that is empty or nearly so, for both classes: the sink low
  // in exactly the cycle the first vector arrives, one-cycle ready pulses of several periods and
  // phases, ready toggling every cycle under full-rate input, and one-cycle pulses before, at and
  // after the arrival of a single vector. Each departure is checked against the ready log.
  static task out_ready_edges(hl_tests t);
    hl_mode        m;
    hl_rx_item     first;
    int            a;
    int            b;
    longint        due;
    longint        leave;
    string         label;
    int            sizes[4];
    int            periods[3];
    bit [6:0]      pulses[8];
    int            arrival_stalls;
    int            late;
    int            pulse_cases;
    sizes          = '{1, 2, 3, 6};
    periods        = '{2, 3, 5};
    pulses         = '{7'b0001000, 7'b0010000, 7'b0100000, 7'b0010100, 7'b0001010, 7'b0001100, 7'b0100001,
                       7'b0111000};
    arrival_stalls = 0;
    late           = 0;
    pulse_cases    = 0;
    setup(t);
    for (int c = 0; c < 2; c++) begin
      m = c ? tree : lin;

      // sink low when the first vector reaches the empty buffer
      foreach (sizes[i])
        for (int spacing = 2; spacing <= 3; spacing++)
          for (int low = 1; low <= 2; low++) begin
            label = $sformatf("%s arrival stall, %0d vectors %0d apart, low %0d", class_name(c), sizes[i],
                              spacing, low);
            quiesce(t);
            a = t.env.adm_cycles.size();
            b = t.env.llr_cycles.size();
            send(t, m, sizes[i], spacing, first);
            t.env.wait_accepted(first);
            due = first.xfer_cycle + latency_of(c);
            if (t.env.outstanding != 1) fail($sformatf("CORNER %s: buffer not empty", label));
            plan(t, due, low, 0);
            t.env.wait_rx_sent();
            check_departures(t, a, b, label);
            if (held_at(t, a, b, due) == 1 && !ready(t, due) && t.env.llr_cycles[b] == due + low) arrival_stalls++;
          end

      // one-cycle ready pulses, period 2 being a toggle every cycle
      foreach (periods[i])
        for (int phase = 0; phase < 2; phase++)
          for (int spacing = 2; spacing <= 3; spacing++) begin
            label = $sformatf("%s pulses every %0d cycles, phase %0d, input %0d apart", class_name(c), periods[i],
                              phase, spacing);
            quiesce(t);
            a = t.env.adm_cycles.size();
            b = t.env.llr_cycles.size();
            send(t, m, 40, spacing, first);
            t.env.wait_accepted(first);
            due = first.xfer_cycle + latency_of(c);
            for (int k = -3; k < 40 * periods[i] + 2 * latency_of(c) + 40; k++)
              t.env.ready_at[due + k] = (k + 3 * periods[i]) % periods[i] == phase;
            t.env.wait_rx_sent();
            check_departures(t, a, b, label);
            for (int j = 0; j < 40 && b + j < t.env.llr_cycles.size(); j++)
              if (t.env.llr_cycles[b + j] > t.env.adm_cycles[a + j] + latency_of(c)) late++;
          end

      // a single vector and one-cycle pulses around its arrival
      foreach (pulses[i]) begin
        label = $sformatf("%s single vector, pulses %07b", class_name(c), pulses[i]);
        quiesce(t);
        a = t.env.adm_cycles.size();
        b = t.env.llr_cycles.size();
        t.env.force_stall = 1;
        send(t, m, 1, 2, first);
        t.env.wait_accepted(first);
        due   = first.xfer_cycle + latency_of(c);
        leave = -1;
        for (int d = -3; d <= 3; d++)
          if (pulses[i][d+3]) begin
            t.env.ready_at[due + d] = 1;
            if (d >= 0 && leave < 0) leave = due + d;
          end
        wait_cycle(t, due + 6, label);
        t.env.force_stall = 0;
        t.env.wait_rx_sent();
        check_departures(t, a, b, label);
        if (t.env.llr_cycles.size() == b + 1 && t.env.llr_cycles[b] == leave) pulse_cases++;
      end
    end
    t.env.figure("out_ready_edges",
                 $sformatf("%0d arrival stalls, %0d late beats under pulses, %0d single-vector pulse cases",
                           arrival_stalls, late, pulse_cases),
                 "32 arrival stalls, some late beats, 16 single-vector cases");
    if (arrival_stalls != 32 || pulse_cases != 16 || late == 0)
      fail($sformatf("CORNER %0d of 32 arrival stalls, %0d late beats and %0d of 16 single-vector cases met",
                     arrival_stalls, late, pulse_cases));
    t.env.finish_test();
  endtask

  // The sink stays low until the buffer holds 1, 2, limit - 1 and limit vectors of one class and
  // then opens for good, in the cycle the last of them arrives or in the one after. Admission must
  // stop at the class limit, and every vector admitted after the release must leave at exactly
  // its latency.
  static task out_fill_levels(hl_tests t);
    hl_mode    m;
    hl_rx_item first;
    hl_rx_item nth;
    int        levels[4];
    int        limit;
    int        a;
    int        b;
    int        at;
    int        after;
    int        open_at;
    int        held_open;
    longint    full;
    longint    open;
    string     label;
    int        held[2];
    int        lat_min[2];
    int        lat_max[2];
    int        cases;
    setup(t);
    cases = 0;
    for (int c = 0; c < 2; c++) begin
      m      = c ? tree : lin;
      limit  = limit_of(c);
      levels = '{1, 2, limit - 1, limit};
      foreach (levels[i])
        for (int offset = 0; offset < 2; offset++) begin
          label = $sformatf("%s buffer at %0d, open %0d after", class_name(c), levels[i], offset);
          quiesce(t);
          a                 = t.env.adm_cycles.size();
          b                 = t.env.llr_cycles.size();
          t.env.force_stall = 1;
          at                = t.env.rx_q.size();
          send(t, m, limit + 32, 2, first);
          nth = queued(t, at, levels[i] - 1);
          t.env.wait_accepted(nth);
          full = nth.xfer_cycle + latency_of(c);
          open = full + offset;
          wait_cycle(t, open, label);
          t.env.force_stall = 0;
          if (held_at(t, a, b, full) != levels[i] || t.env.llr_cycles.size() != b)
            fail($sformatf("CORNER %s: buffer held %0d at cycle %0d", label, held_at(t, a, b, full), full));
          if (levels[i] >= limit - 1 && t.env.outstanding != limit)
            fail($sformatf("CORNER %s: admission stopped at %0d outstanding, limit %0d", label, t.env.outstanding,
                           limit));
          open_at   = t.env.adm_cycles.size();
          held_open = t.env.outstanding;
          t.env.wait_rx_sent();
          check_departures(t, a, b, label);
          held    = '{0, 0};
          lat_min = '{1 << 30, 1 << 30};
          lat_max = '{0, 0};
          after   = t.env.adm_cycles.size() - open_at;
          count_held(t, open_at, b + open_at - a, label, held, lat_min, lat_max);
          if (held[c] != after || after < 20)
            fail($sformatf("CORNER %s: %0d of %0d vectors admitted after the release left at their latency",
                           label, held[c], after));
          else cases++;
          $display("INFO %s: %0d outstanding at release, %0d admitted after it at latency %0d", label,
                   held_open, after, lat_max[c]);
        end
    end
    t.env.figure("out_fill_levels", $sformatf("%0d of 16 fill levels released with constant latency after", cases),
                 "16");
    t.env.finish_test();
  endtask

  // Class changes while the sink is low. A tree packet past the tree limit with a linear packet
  // behind it, released when the buffer is full or later, at full rate or with pulses. A short
  // tree burst with a linear packet admitted behind it during the stall, released when the buffer
  // holds the tree vectors and none, one, two or five linear ones, ready high or toggling. A linear
  // packet with a tree packet behind it, released with one and three tree vectors in the buffer.
  static task out_class_change(hl_tests t);
    hl_rx_item first;
    hl_rx_item second;
    hl_rx_item target;
    int        a;
    int        b;
    int        at;
    int        linear_held[4];
    int        tree_held[2];
    int        step;
    int        boundaries;
    longint    open;
    string     label;
    linear_held = '{0, 1, 2, 5};
    tree_held   = '{1, 3};
    boundaries  = 0;
    setup(t);

    // long tree packet, linear packet waiting for credits and the class gap
    for (int k = 0; k < 4; k++) begin
      label = $sformatf("tree to linear past the limit, case %0d", k);
      quiesce(t);
      a                 = t.env.adm_cycles.size();
      b                 = t.env.llr_cycles.size();
      t.env.force_stall = 1;
      at                = t.env.rx_q.size();
      send(t, tree, `HL_LIMIT_TREE + 16, 2, first);
      target = queued(t, at, `HL_LIMIT_TREE - 1);
      t.env.wait_accepted(first);
      send(t, lin, 40, 2, second);
      t.env.wait_accepted(target);
      open = target.xfer_cycle + `HL_LAT_TREE + 1 + (k / 2) * 100;
      if (k % 2) for (int j = 0; j < 400; j++) t.env.ready_at[open + j] = j % 3 == 0;
      wait_cycle(t, open, label);
      t.env.force_stall = 0;
      t.env.wait_rx_sent();
      check_departures(t, a, b, label);
      if (second.xfer_cycle - t.env.adm_cycles[a + `HL_LIMIT_TREE + 15] < `HL_GAP_TREE_LIN)
        fail($sformatf("CORNER %s: linear sop admitted %0d cycles after the last tree beat", label,
                       second.xfer_cycle - t.env.adm_cycles[a + `HL_LIMIT_TREE + 15]));
    end

    // short tree burst, linear vectors join it in the stalled buffer
    foreach (linear_held[i])
      for (int toggle = 0; toggle < 2; toggle++) begin
        label = $sformatf("tree to linear with %0d linear held, toggle %0d", linear_held[i], toggle);
        quiesce(t);
        a                 = t.env.adm_cycles.size();
        b                 = t.env.llr_cycles.size();
        t.env.force_stall = 1;
        send(t, tree, 6, 2, first);
        t.env.wait_accepted(first);
        at = t.env.rx_q.size();
        send(t, lin, 20, 2, second);
        target = (linear_held[i] == 0) ? null : queued(t, at, linear_held[i] - 1);
        if (target == null) begin
          while (t.env.adm_cycles.size() < a + 6) t.env.clocks(1);
          open = t.env.adm_cycles[a + 5] + `HL_LAT_TREE + 1;
        end else begin
          t.env.wait_accepted(target);
          open = target.xfer_cycle + `HL_LAT_LIN + 1;
        end
        if (toggle) for (int j = 0; j < 200; j++) t.env.ready_at[open + j] = j % 2 == 0;
        wait_cycle(t, open, label);
        t.env.force_stall = 0;
        t.env.wait_rx_sent();
        check_departures(t, a, b, label);
        step = toggle ? 2 : 1;
        if (linear_held[i] > 0) begin
          if (t.env.llr_cycles[b + 6] - t.env.llr_cycles[b + 5] != step)
            fail($sformatf("CORNER %s: first linear beat left %0d cycles after the last tree beat", label,
                           t.env.llr_cycles[b + 6] - t.env.llr_cycles[b + 5]));
          else boundaries++;
        end
      end

    // linear packet, tree vectors join it in the stalled buffer
    foreach (tree_held[i]) begin
      label = $sformatf("linear to tree with %0d tree held", tree_held[i]);
      quiesce(t);
      a                 = t.env.adm_cycles.size();
      b                 = t.env.llr_cycles.size();
      t.env.force_stall = 1;
      send(t, lin, 20, 2, first);
      t.env.wait_accepted(first);
      at = t.env.rx_q.size();
      send(t, tree, 30, 2, second);
      target = queued(t, at, tree_held[i] - 1);
      t.env.wait_accepted(target);
      open = target.xfer_cycle + `HL_LAT_TREE + 1;
      wait_cycle(t, open, label);
      t.env.force_stall = 0;
      t.env.wait_rx_sent();
      check_departures(t, a, b, label);
      if (t.env.llr_cycles[b + 20] - t.env.llr_cycles[b + 19] != 1)
        fail($sformatf("CORNER %s: first tree beat left %0d cycles after the last linear beat", label,
                       t.env.llr_cycles[b + 20] - t.env.llr_cycles[b + 19]));
      else boundaries++;
    end
    t.env.figure("out_class_change", $sformatf("%0d class boundaries crossed in consecutive ready cycles", boundaries),
                 "8");
    t.env.finish_test();
  endtask

  // Random sink bursts of 1 to 90 low cycles over mixed linear and tree packets at full rate.
  // Every vector whose m_llr_tready stayed high from its admission to its due cycle must leave at
  // exactly its latency.
  static task out_latency_hold(hl_tests t);
    hl_rx_item first;
    int        vectors;
    int        sent;
    int        n;
    int        held[2];
    int        lat_min[2];
    int        lat_max[2];
    int        need;
    vectors = 4000;
    void'($value$plusargs("VECTORS=%d", vectors));
    setup(t);
    t.env.burst_per_mille = 5;
    t.env.burst_min       = 1;
    t.env.burst_max       = 90;
    sent                  = 0;
    while (sent < vectors) begin
      while (t.env.rx_q.size() > 64) t.env.clocks(8);
      n = urange(20, 150);
      send(t, chance(50) ? tree : lin, n, chance(25) ? 3 : 2, first);
      sent += n;
    end
    t.env.wait_rx_sent();
    check_departures(t, 0, 0, "latency hold");
    held    = '{0, 0};
    lat_min = '{1 << 30, 1 << 30};
    lat_max = '{0, 0};
    count_held(t, 0, 0, "latency hold", held, lat_min, lat_max);
    need = vectors / 20;
    t.env.figure("latency_hold",
                 $sformatf("%0d linear vectors at %0d to %0d cycles, %0d tree vectors at %0d to %0d cycles", held[0],
                           lat_min[0], lat_max[0], held[1], lat_min[1], lat_max[1]),
                 $sformatf("exactly %0d and %0d cycles, at least %0d of each", `HL_LAT_LIN, `HL_LAT_TREE, need));
    if (held[0] < need || held[1] < need)
      fail($sformatf("CORNER only %0d linear and %0d tree vectors kept m_llr_tready high to their due cycle",
                     held[0], held[1]));
    t.env.finish_test();
  endtask

  // Reads of a channel bank at its edges. Each round first leaves vectors in the output buffer or in
  // flight, then resets. A beat is presented in the first cycle after the reset and becomes an error
  // vector, a set is presented in the same cycle, and the swap beat to that set, whose first tone is
  // the last record the set writes, is held back until the first cycle BANK shows it ready. Then
  // two ready sets are read by back-to-back symbols that each swap, and a chain of further sets is
  // read by symbols that each swap to the next set and wait for it under rule 3 or are held back
  // until it is ready, some with a decoy record of the last tone.
  static task bank_read_corners(hl_tests t);
    hl_channel_set sets[$];
    hl_channel_set s;
    hl_mode        modes[3];
    hl_mode        m;
    hl_mode        plain;
    hl_rx_item     first;
    hl_rx_item     error_beat;
    hl_rx_item     swaps[$];
    hl_csi_item    beats[$];
    hl_csi_item    csi_first;
    int_q          tones;
    int_q          decoy_tones;
    int_q          stray;
    int            rounds;
    int            chain;
    int            id;
    int            at;
    int            nss;
    int            nrx;
    longint        rise;
    longint        ready_at;
    string         label;
    int            after_reset;
    int            first_ready;
    int            back_to_back;
    int            chained;
    int            in_gap;
    rounds = 6;
    chain  = 8;
    void'($value$plusargs("ROUNDS=%d", rounds));
    t.gap_pct        = 0;
    t.env.keep_bank  = 1;
    t.env.keep_ready = 1;
    modes[0]         = hl_mode::make(`HL_DET_MMSE, 2, 1, 3, 2);
    modes[1]         = hl_mode::make(`HL_DET_SIC, 1, 2, 2, 4);
    modes[2]         = hl_mode::make(`HL_DET_KBEST, 2, 2, 1, 1);
    modes[2].ksel    = hl_mode::ksel_top;
    plain            = hl_mode::make(`HL_DET_MMSE, 1, 1, 1, 1);
    after_reset      = 0;
    first_ready      = 0;
    back_to_back     = 0;
    chained          = 0;
    in_gap           = 0;
    id               = 0;
    for (int r = 0; r < rounds; r++) begin
      m = modes[r % 3];

      // traffic left in the output buffer or in flight when the reset comes
      id = id % 15 + 1;
      s  = hl_gen::make_set(id, t.max_streams, t.max_rx, t.tone_range(0, 52), 0, 25.0);
      t.load(s);
      t.env.wait_bank(id);
      t.commit(m);
      t.env.force_stall = 1;
      t.packet(s, id, 2, 52, m, 0, 0, first);
      t.env.wait_accepted(first);
      // an even tree round resets inside the tree-to-linear gap, which the reset ends
      if (m.det == `HL_DET_KBEST && r % 2 == 0) begin
        t.env.clocks(urange(2, 40));
        in_gap++;
      end else if (r % 2 || m.det == `HL_DET_KBEST) t.env.wait_rx_quiet(`HL_GAP_TREE_LIN + 10);
      else t.env.clocks(urange(10, 200));
      $display("INFO round %0d: reset with %0d outstanding, %0d queued", r, t.env.outstanding, t.env.rx_q.size());
      t.env.rx_q.delete();
      t.env.csi_q.delete();
      t.env.rx_cur      = null;
      t.env.csi_cur     = null;
      t.env.force_stall = 0;
      t.env.pulse_reset(urange(1, 3));

      // a beat and a set in the first cycle after the reset, then the swap to that set
      id    = id % 15 + 1;
      nss   = urange(1, t.max_streams);
      nrx   = urange(nss, t.max_rx);
      tones = hl_hazard_tests::set_tones(t, urange(1, 6), r % 5);
      s     = hl_gen::make_set(id, nss, nrx, tones, 3);
      at    = t.env.bank_log_value.size();
      stray = '{urange(0, t.bank_tones - 1)};
      t.symbol(s, id, stray, plain, 1, 0, 0, error_beat);
      t.load(s);
      csi_first = t.env.csi_q[0];
      rise      = t.env.reset_rise;
      plan(t, rise + 1 + `HL_LAT_LIN, 1, 0);
      tones = t.symbol_tones(s, urange(0, 3));
      tones.push_front(s.tones[$]);
      tones.push_back(s.tones[$]);
      t.symbol(s, id, tones, plain, 1, 1, 0, first);
      first.hold_set = id;
      t.env.wait_accepted(first);
      ready_at = hl_hazard_tests::ready_cycle(t, at, id);
      label    = $sformatf("round %0d", r);
      if (!error_beat.accepted || error_beat.xfer_cycle != rise + 1 || !csi_first.accepted ||
          csi_first.xfer_cycle != rise + 1)
        fail($sformatf("CORNER %s: s_rx beat in %0d and s_csi beat in %0d, reset ended in %0d", label,
                       error_beat.xfer_cycle, csi_first.xfer_cycle, rise));
      else after_reset++;
      if (ready_at < 0 || first.xfer_cycle != ready_at)
        fail($sformatf("CORNER %s: swap to set %0d admitted in %0d, set ready from %0d", label, id, first.xfer_cycle,
                       ready_at));
      else first_ready++;
      t.env.wait_rx_sent();

      // two ready sets, each taken by a swap, the second right behind the first
      t.env.pulse_reset(urange(1, 3));
      t.env.clocks(urange(0, 3));
      sets.delete();
      swaps.delete();
      at = t.env.bank_log_value.size();
      for (int k = 0; k < chain; k++) begin
        id    = id % 15 + 1;
        nss   = urange(1, t.max_streams);
        nrx   = urange(nss, t.max_rx);
        tones = hl_hazard_tests::set_tones(t, urange(1, 5), k % 5);
        s     = hl_gen::make_set(id, nss, nrx, tones, 3);
        sets.push_back(s);
        beats.delete();
        hl_gen::set_beats(s, beats, 0, 0, 4);
        if (k % 3 == 2) begin
          decoy_tones = '{tones[$]};
          hl_gen::prepend_decoy(s, decoy_tones, beats);
        end
        foreach (beats[j]) t.env.csi_q.push_back(beats[j]);
      end
      t.env.wait_bank(sets[0].id);
      t.env.wait_bank(sets[1].id);
      t.commit(m);
      t.env.stall_pct       = 20;
      t.env.burst_per_mille = 10;
      t.env.burst_min       = 5;
      t.env.burst_max       = 60;
      foreach (sets[k]) begin
        tones = t.symbol_tones(sets[k], k < 2 ? urange(0, 2) : urange(0, 4));
        tones.push_front(sets[k].tones[$]);
        t.symbol(sets[k], sets[k].id, tones, m, k == 0, 1, 0, first);
        if (k >= 2 && k % 2) first.hold_set = sets[k].id;
        swaps.push_back(first);
      end
      t.env.wait_rx_sent();
      t.env.stall_pct       = 0;
      t.env.burst_per_mille = 0;
      if (swaps[1].xfer_cycle != swaps[1].present_cycle + 1 || swaps[0].xfer_cycle != swaps[0].present_cycle)
        fail($sformatf("CORNER round %0d: swaps to two ready sets admitted in %0d and %0d, presented in %0d and %0d",
                       r, swaps[0].xfer_cycle, swaps[1].xfer_cycle, swaps[0].present_cycle,
                       swaps[1].present_cycle));
      else back_to_back++;
      for (int k = 2; k < chain; k++) begin
        ready_at = hl_hazard_tests::ready_cycle(t, at, sets[k].id);
        if (ready_at < 0 || swaps[k].xfer_cycle != ready_at)
          fail($sformatf("CORNER round %0d: swap %0d to set %0d presented in %0d, admitted in %0d, set ready from %0d",
                         r, k, sets[k].id, swaps[k].present_cycle, swaps[k].xfer_cycle, ready_at));
        else chained++;
      end
      t.env.wait_idle();
    end
    if (rounds >= 3 && in_gap == 0) fail("CORNER no reset inside the tree-to-linear gap");
    t.env.figure("bank_read_corners",
                 $sformatf("%0d transfers in the first cycle after reset (%0d inside the tree-to-linear gap), %0d swaps in the first ready cycle after reset, %0d back-to-back swap pairs, %0d chained swaps in the first ready cycle",
                           after_reset, in_gap, first_ready, back_to_back, chained),
                 $sformatf("%0d, %0d, %0d and %0d", rounds, rounds, rounds, rounds * (chain - 2)));
    t.env.finish_test();
  endtask

endclass
