// Included inside hl_test_pkg after class hl_tests.

class hl_tree_tests;

  // DISPATCH
  static task run(hl_tests t, string name, output bit found);
    found = 1;
    case (name)
      "random_tree":     random_tree(t);
      "random_mixed":    random_mixed(t);
      "latency_tree":    latency_tree(t);
      "throughput_tree": throughput_tree(t);
      "stall_tree":      stall_tree(t);
      "no_counter":      no_counter(t);
      "mode_swap_tree":  mode_swap_tree(t);
      "corners_tree":    corners_tree(t);
      default: found = 0;
    endcase
  endtask

  // HELPERS
  static function int bits_per_axis(int modulation);
    case (modulation)
      0, 1:    return 1;
      2:       return 2;
      3:       return 3;
      4:       return 4;
      5:       return 5;
      default: return 6;
    endcase
  endfunction

  static function hl_channel_set tree_set(hl_tests t, int id, int nss, int ntones, int kind_pct = 3);
    return hl_gen::make_set(id, nss, urange(nss, t.max_rx), t.tone_pick(ntones, 0, t.bank_tones - 1), kind_pct);
  endfunction

  // Channel whose received samples stay below full scale for every 4096-QAM point, so that the
  // transmitted point is the nearest one at high SNR.
  static function hl_tone_channel bounded_channel(int nss);
    hl_tone_channel h;
    real            reach;
    bit             ok;
    do begin
      h  = hl_gen::channel(nss, 0, 0.12 / real'(nss));
      ok = 1;
      for (int r = 0; r < 4; r++) begin
        reach = 0.0;
        for (int c = 0; c < nss; c++) reach += real'(magnitude(h.hr[r][c]) + magnitude(h.hi[r][c])) / 32768.0 * 1.21;
        if (reach > 0.92) ok = 0;
      end
    end while (!ok);
    return h;
  endfunction

  static function int magnitude(int v);
    return v < 0 ? -v : v;
  endfunction

  // items queued on s_rx from index at onwards
  static function void collect(hl_tests t, int at, ref hl_rx_item q[$]);
    for (int i = at; i < t.env.rx_q.size(); i++) q.push_back(t.env.rx_q[i]);
  endfunction

  // Checks the m_llr beats logged for items, and the model's prediction of them, against the
  // transmitted labels. A lane is 0 or the clip value with the sign of the transmitted bit when exact
  // is set (SCALE 0, so only a bit without counter-hypothesis can be nonzero); otherwise a nonzero
  // lane only needs that sign.
  static function void check_labels(hl_tests t, hl_rx_item items[$], int first_beat, hl_mode m, int nss,
                                    bit exact, int min_clipped, string what);
    check_lanes(t, items, first_beat, m, nss, exact, min_clipped, {what, " design"}, 0);
    check_lanes(t, items, first_beat, m, nss, exact, min_clipped, {what, " model"}, 1);
  endfunction

  static function void check_lanes(hl_tests t, hl_rx_item items[$], int first_beat, hl_mode m, int nss,
                                   bit exact, int min_clipped, string what, bit model);
    bit [`HL_LLR_DATA_W-1:0]  data;
    bit [`HL_LLR_TUSER_W-1:0] user;
    int                       lane;
    int                       clipped;
    int                       nbits;
    int                       level;
    int                       label;
    int                       value;
    bit                       bit_one;
    int                       worst;
    worst = 1 << 30;
    foreach (items[v]) begin
      if (first_beat + v >= t.env.llr_data_log.size()) begin
        fail($sformatf("NOCOUNTER %s: beat %0d never logged", what, v));
        return;
      end
      data    = model ? t.env.model_data_log[first_beat + v] : t.env.llr_data_log[first_beat + v];
      user    = t.env.llr_user_log[first_beat + v];
      lane    = 0;
      clipped = 0;
      if (user[`HL_OUT_ERR_BIT]) begin
        fail($sformatf("NOCOUNTER %s: vector %0d tone %0d left as an error vector", what, v, user[10:0]));
        continue;
      end
      for (int s = 0; s < nss; s++)
        for (int axis = 0; axis < 2; axis++) begin
          if (axis == 1 && m.modulation[s] == 0) continue;
          nbits = bits_per_axis(m.modulation[s]);
          level = axis ? items[v].level_q[s] : items[v].level_i[s];
          label = level ^ (level >> 1);
          for (int b = nbits - 1; b >= 0; b--) begin
            bit_one = (label >> b) & 1;
            value   = int'($signed(data[8*lane+:8]));
            if (value != 0 && (value > 0) == bit_one)
              fail($sformatf("NOCOUNTER %s: tone %0d lane %0d (stream %0d %s bit %0d) is %0d, sent bit %0d",
                             what, user[10:0], lane, s, axis ? "Q" : "I", b, value, bit_one));
            else if (exact && value != 0 && value != (bit_one ? -m.clip : m.clip))
              fail($sformatf("NOCOUNTER %s: tone %0d lane %0d is %0d, expected 0 or the clip value %0d",
                             what, user[10:0], lane, value, bit_one ? -m.clip : m.clip));
            if (value == m.clip || value == -m.clip) clipped++;
            lane++;
          end
        end
      if (clipped < worst) worst = clipped;
      if (clipped < min_clipped)
        fail($sformatf("NOCOUNTER %s: tone %0d has %0d lanes at the clip value, at least %0d expected", what,
                       user[10:0], clipped, min_clipped));
    end
    $display("INFO %s: %0d vectors, at least %0d lanes at the clip value in each", what, items.size(), worst);
  endfunction

  // TESTS

  // every K with and without preselection, one to four streams, all seven modulations
  static task random_tree(hl_tests t);
    hl_channel_set s;
    hl_mode        m;
    hl_rx_item     first;
    int            sets;
    int            nss;
    sets = 16;
    void'($value$plusargs("SETS=%d", sets));
    t.gap_pct = 20;
    for (int k = 0; k < sets; k++) begin
      // Every other packet runs without decoder stalls so that its vectors
      // show the constant latency.
      t.env.stall_pct       = (k % 2 == 0) ? 10 : 0;
      t.env.burst_per_mille = (k % 2 == 0) ? 3 : 0;
      nss = (k + k / 4) % t.max_streams + 1;
      s   = tree_set(t, (k + 1) % 16, nss, urange(4, 24));
      t.load(s);
      m        = hl_mode::random(`HL_DET_KBEST);
      m.ksel   = k % (hl_mode::ksel_top + 1);
      m.presel = ((k >> 1) ^ (k >> 3)) & 1;
      t.commit(m);
      t.packet(s, s.id, urange(1, 3), urange(4, 16), m, 3, 1, first);
    end
    t.env.wait_rx_sent();
    if (t.env.clean_tree_count < 20)
      fail($sformatf("LATENCY only %0d tree vectors left with m_llr_tready high throughout",
                     t.env.clean_tree_count));
    t.env.figure("latency_tree_random", $sformatf("%0d to %0d over %0d vectors", t.env.clean_tree_min,
                 t.env.clean_tree_max, t.env.clean_tree_count), $sformatf("constant %0d cycles", `HL_LAT_TREE));
    t.env.finish_test();
  endtask

  // linear and tree packets with bank swaps and mode changes in between
  static task random_mixed(hl_tests t);
    hl_channel_set s;
    hl_channel_set next;
    hl_mode        m;
    hl_rx_item     first;
    int            sets;
    bit            loaded;
    sets = 14;
    void'($value$plusargs("SETS=%d", sets));
    t.gap_pct             = 15;
    t.env.stall_pct       = 10;
    t.env.burst_per_mille = 3;
    next = t.random_set(1, urange(4, 24), 3);
    t.load(next);
    for (int k = 0; k < sets; k++) begin
      s = next;

      // the next set is often loaded while this one is read
      next   = t.random_set((k + 2) % 16, urange(4, 24), 3);
      loaded = chance(60);
      if (loaded) t.load(next);
      for (int p = urange(1, 3); p > 0; p--) begin
        m = hl_mode::random_any(50);
        t.commit(m);
        t.packet(s, s.id, urange(1, 3), urange(4, 12), m, 3, 1, first);
      end
      if (!loaded) t.load(next);
    end
    t.env.finish_test();
  endtask

  // 4x4, 4096-QAM, K = 16 with m_llr ready throughout
  static task latency_tree(hl_tests t);
    hl_channel_set s;
    hl_mode        m;
    int            vectors;
    vectors = 100000;
    void'($value$plusargs("VECTORS=%d", vectors));
    m        = hl_mode::make(`HL_DET_KBEST, 6, 6, 6, 6);
    m.ksel   = hl_mode::ksel_top;
    m.presel = 0;
    s        = hl_gen::make_set(3, t.max_streams, t.max_rx, t.tone_range(0, 52), 0, 30.0);
    t.load(s);
    t.commit(m);
    t.env.wait_bank(3);
    t.env.meas_on = 1;
    t.stream(s, m, vectors);
    t.env.wait_rx_sent(400000);
    if (t.env.clean_tree_count != vectors)
      fail($sformatf("LATENCY %0d of %0d tree vectors left with m_llr_tready high throughout",
                     t.env.clean_tree_count, vectors));
    if (t.env.clean_tree_max > `HL_LAT_TREE || t.env.clean_tree_min != t.env.clean_tree_max)
      fail($sformatf("LATENCY tree latency %0d to %0d cycles, constant %0d expected", t.env.clean_tree_min,
                     t.env.clean_tree_max, `HL_LAT_TREE));
    t.env.figure("latency_tree", $sformatf("%0d", t.env.clean_tree_max),
                 $sformatf("at most 128 cycles, specified %0d, K = %0d, %0dx%0d 4096-QAM, %0d vectors", `HL_LAT_TREE,
                           m.k(), t.max_rx, t.max_streams, vectors));
    t.env.figure("latency_tree_min", $sformatf("%0d", t.env.clean_tree_min), "equal to the maximum");
    t.env.figure("throughput_tree_latency_run", $sformatf("%.4f",
                 real'(t.env.meas_count - 1) / real'(t.env.meas_last - t.env.meas_first)), "0.5 vectors per cycle");
    t.env.finish_test();
  endtask

  // Admission rate in tree mode and across a change from a linear to a tree packet, with m_llr ready.
  // A second tree packet with another K follows, and the change back to linear waits for the class
  // gap, which is measured as well.
  static task throughput_tree(hl_tests t);
    hl_channel_set s;
    hl_mode        lin;
    hl_mode        tree;
    hl_mode        narrow;
    hl_rx_item     first;
    int            lin_symbols;
    int            tree_symbols;
    int            change;
    int            back;
    int            span;
    longint        worst;
    real           rate;
    lin_symbols  = 4;
    tree_symbols = 40;
    void'($value$plusargs("SYMBOLS=%d", tree_symbols));
    lin         = hl_mode::make(`HL_DET_MMSE, 2, 3, 1, 4);
    tree        = hl_mode::make(`HL_DET_KBEST, 2, 3, 1, 4);
    tree.ksel   = 3;
    tree.presel = 1;
    narrow      = hl_mode::make(`HL_DET_KBEST, 4, 2, 3, 0);
    narrow.ksel = 0;
    s           = hl_gen::make_set(4, 4, 4, t.tone_range(0, 52), 0, 20.0);
    t.load(s);
    t.commit(lin);
    t.env.wait_bank(4);
    t.env.keep_adm = 1;

    // linear, two tree and a linear packet back to back
    for (int k = 0; k < lin_symbols; k++) t.symbol(s, 4, s.tones, lin, k == 0, 0, 0, first);
    t.commit(tree);
    for (int k = 0; k < tree_symbols; k++) t.symbol(s, 4, s.tones, tree, k == 0, 0, 0, first);
    t.commit(narrow);
    for (int k = 0; k < 2; k++) t.symbol(s, 4, s.tones, narrow, k == 0, 0, 0, first);
    t.commit(lin);
    for (int k = 0; k < 2; k++) t.symbol(s, 4, s.tones, lin, k == 0, 0, 0, first);
    t.env.wait_rx_sent(400000);

    change = lin_symbols * 52;
    back   = change + tree_symbols * 52 + 2 * 52;
    if (t.env.adm_cycles.size() != back + 2 * 52) begin
      fail($sformatf("THROUGHPUT %0d admissions logged, %0d expected", t.env.adm_cycles.size(), back + 104));
      t.env.finish_test();
      return;
    end

    // The last 64 linear and the first 64 tree vectors; the 65th tree vector meets the tree limit.
    worst = 0;
    for (int i = change - 64; i < change + 63; i++)
      if (t.env.adm_cycles[i + 1] - t.env.adm_cycles[i] > worst) worst = t.env.adm_cycles[i + 1] - t.env.adm_cycles[i];
    span = int'(t.env.adm_cycles[change + 63] - t.env.adm_cycles[change - 64]);
    t.env.figure("throughput_linear_to_tree", $sformatf("%.4f", 127.0 / real'(span)),
                 "0.5 vectors per cycle, 64 vectors either side of the change");
    if (worst != 2)
      fail($sformatf("THROUGHPUT admissions up to %0d cycles apart across the linear-to-tree change", worst));

    // both tree packets
    rate = real'(back - change - 1) / real'(t.env.adm_cycles[back - 1] - t.env.adm_cycles[change]);
    t.env.figure("throughput_tree", $sformatf("%.4f", rate),
                 $sformatf("0.5 vectors per cycle, %0d vectors at K = 16 and K = 4", back - change));
    if (rate < 0.4999)
      fail($sformatf("THROUGHPUT tree mode %.4f vectors per cycle over %0d vectors, 0.5 required", rate,
                     back - change));

    // the class gap back to linear
    t.env.figure("gap_tree_to_linear", $sformatf("%0d", t.env.adm_cycles[back] - t.env.adm_cycles[back - 1]),
                 $sformatf("%0d cycles", `HL_GAP_TREE_LIN));
    t.env.finish_test();
  endtask

  // the decoder stalls until tree admission stops at 64 outstanding vectors, then releases
  static task stall_tree(hl_tests t);
    hl_channel_set s;
    hl_mode        m;
    hl_rx_item     first;
    m        = hl_mode::make(`HL_DET_KBEST, 1, 2, 3, 0);
    m.ksel   = (hl_mode::ksel_top < 1) ? hl_mode::ksel_top : 1;
    m.presel = 1;
    s        = hl_gen::make_set(6, t.max_streams, t.max_rx, t.tone_range(100, 24), 0, 22.0);
    t.load(s);
    t.commit(m);
    t.env.wait_bank(6);
    t.env.force_stall = 1;
    t.packet(s, 6, 6, 24, m, 0, 0, first);
    t.env.wait_rx_quiet(400);
    t.env.figure("held_at_stall_tree", $sformatf("%0d", t.env.outstanding), "64 vectors (tree admission limit)");
    if (t.env.outstanding != `HL_LIMIT_TREE)
      fail($sformatf("STALL tree admission stopped with %0d vectors held, expected %0d", t.env.outstanding,
                     `HL_LIMIT_TREE));
    t.env.force_stall = 0;
    t.env.wait_rx_sent();
    if (t.env.clean_tree_count < 40)
      fail($sformatf("STALL only %0d tree vectors left with m_llr_tready high throughout",
                     t.env.clean_tree_count));
    t.env.figure("latency_tree_after_release", $sformatf("%0d", t.env.clean_tree_max), $sformatf("%0d cycles", `HL_LAT_TREE));
    t.env.finish_test();
  endtask

  // K = 4 on high-order streams at high SNR: most label bits have no counter-hypothesis in the list
  static task no_counter(hl_tests t);
    hl_channel_set s;
    hl_mode        m;
    hl_rx_item     first;
    hl_rx_item     items[$];
    int            at;
    int            beat;
    bit [31:0]     d;
    int            clips[3];
    clips = '{127, 45, 1};
    t.env.keep_llr = 1;

    // one 4096-QAM stream with SCALE 0, so every lane is 0 unless its bit has no counter-hypothesis
    s = hl_gen::make_set(1, 1, 4, t.tone_range(0, 16), 0, 60.0);
    foreach (s.tones[i]) s.h[s.tones[i]] = bounded_channel(1);
    t.load(s);
    t.env.wait_bank(1);
    foreach (clips[c]) begin
      m        = hl_mode::make(`HL_DET_KBEST, 6, 6, 6, 6);
      m.scale  = 0;
      m.clip   = clips[c];
      m.presel = c == 1;
      t.commit(m);
      t.env.write_ok(`HL_REG_CNT_SAT_LLR, 0);
      beat = t.env.llr_data_log.size();
      at   = t.env.rx_q.size();
      items.delete();
      t.packet(s, 1, 2, 16, m, 0, 0, first);
      collect(t, at, items);
      t.env.wait_rx_sent();
      check_labels(t, items, beat, m, 1, 1, m.presel ? 1 : 8, $sformatf("1x4 K=4 clip %0d", m.clip));
      t.env.clocks(10);
      t.env.read(`HL_REG_CNT_SAT_LLR, d);
      if (d != 0) fail($sformatf("NOCOUNTER SAT_LLR counted %0d vectors with SCALE 0", d));
    end

    // two streams, 4096-QAM and 256-QAM, K = 4, SCALE 0 and then a normal scale
    s = hl_gen::make_set(2, 2, 4, t.tone_range(40, 16), 0, 60.0);
    foreach (s.tones[i]) s.h[s.tones[i]] = bounded_channel(2);
    t.load(s);
    t.env.wait_bank(2);
    for (int k = 0; k < 2; k++) begin
      m        = hl_mode::make(`HL_DET_KBEST, 6, 4, 0, 0);
      m.scale  = k ? 16 : 0;
      m.clip   = k ? 100 : 60;
      m.presel = k;
      t.commit(m);
      beat = t.env.llr_data_log.size();
      at   = t.env.rx_q.size();
      items.delete();
      t.packet(s, 2, 2, 16, m, 0, 0, first);
      collect(t, at, items);
      t.env.wait_rx_sent();
      check_labels(t, items, beat, m, 2, k == 0, 1, $sformatf("2x4 K=4 scale %0d", m.scale));
    end
    t.env.finish_test();
  endtask

  // mode changes and bank swaps at back-to-back packet boundaries while the decoder stalls
  static task mode_swap_tree(hl_tests t);
    hl_channel_set s;
    hl_channel_set next;
    hl_mode        m;
    hl_mode        next_mode;
    hl_rx_item     first;
    int            ntones;
    int            dets[$];
    bit            swap;
    dets                  = '{2, 2, 0, 2, 1, 2, 2, 0, 1, 2, 2};
    t.gap_pct             = 0;
    t.env.stall_pct       = 25;
    t.env.burst_per_mille = 6;
    ntones                = 12;
    s                     = tree_set(t, 1, urange(1, t.max_streams), ntones, 0);
    m                     = hl_mode::random(dets[0]);
    t.load(s);
    t.commit(m);
    t.env.wait_bank(1);
    for (int k = 0; k < 5; k++) t.symbol(s, 1, t.symbol_tones(s, ntones), m, k == 0, k == 0, 0, first);
    for (int p = 1; p < dets.size(); p++) begin
      swap      = p % 3 != 2;
      next_mode = hl_mode::random(dets[p]);
      if (swap) begin
        next = tree_set(t, (p + 1) % 16, urange(1, t.max_streams), ntones, 0);
        t.load(next);
        t.env.wait_bank(next.id);
      end else
        next = s;
      t.commit(next_mode);
      t.symbol(s, s.id, t.symbol_tones(s, ntones), m, 0, 0, 0, first);
      for (int k = 0; k < 5; k++)
        t.symbol(next, next.id, t.symbol_tones(next, ntones), next_mode, k == 0, swap && k == 0, 0, first);
      s = next;
      m = next_mode;
    end
    t.symbol(s, s.id, t.symbol_tones(s, ntones), m, 0, 0, 0, first);
    t.env.finish_test();
  endtask

  // rank-deficient H, zero columns, noise variance zero and full scale, saturated single-stream BPSK
  static task corners_tree(hl_tests t);
    hl_channel_set s;
    hl_mode        m;
    hl_rx_item     first;
    int            clamped;
    bit [15:0]     codes[4];
    codes = '{16'h0000, 16'h0FFF, 16'hF001, 16'h0800};

    // degenerate channels and extreme noise codes
    s = hl_gen::make_set(1, 4, 4, t.tone_range(0, 24), 100, 20.0);
    foreach (s.tones[i]) s.code[s.tones[i]] = chance(60) ? codes[urange(0, 3)] : 16'($urandom);
    t.load(s);
    t.env.wait_bank(1);
    m      = hl_mode::make(`HL_DET_KBEST, 1, 2, 3, 6);
    m.ksel = 3;
    t.commit(m);
    t.packet(s, 1, 2, 24, m, 0, 2, first);
    m        = hl_mode::make(`HL_DET_KBEST, 6, 5, 4, 0);
    m.ksel   = 0;
    m.presel = 1;
    t.commit(m);
    t.packet(s, 1, 2, 24, m, 0, 2, first);

    // two streams, every tone degenerate, zero noise
    s = hl_gen::make_set(2, 2, 3, t.tone_range(30, 12), 100, 20.0);
    foreach (s.tones[i]) s.code[s.tones[i]] = 16'h0000;
    t.load(s);
    t.env.wait_bank(2);
    m      = hl_mode::make(`HL_DET_KBEST, 4, 6, 0, 0);
    m.ksel = 1;
    t.commit(m);
    t.packet(s, 2, 2, 12, m, 0, 5, first);

    // single stream BPSK with saturated samples
    for (int nrx = 1; nrx <= 4; nrx++) begin
      s = hl_gen::make_set(2 + nrx, 1, nrx, t.tone_range(10 * nrx, 8), 20, 10.0);
      t.load(s);
      t.env.wait_bank(2 + nrx);
      m        = hl_mode::make(`HL_DET_KBEST, 0, 1, 1, 1);
      m.scale  = 255;
      m.ksel   = nrx - 1;
      m.presel = nrx % 2;
      t.commit(m);
      t.packet(s, 2 + nrx, 2, 8, m, 0, 40, first);
    end

    // Full-scale channel with full-scale noise. A full-scale H has e = 0 and cannot clamp, so
    // eight tones with smaller H and the same noise follow, most of which clamp.
    s = hl_gen::make_set(8, 2, 4, t.tone_range(200, 8), 100, 0.0);
    foreach (s.tones[i]) begin
      s.h[s.tones[i]]    = hl_gen::channel(2, 4, 0.1);
      s.code[s.tones[i]] = 16'h0FFF;
    end
    t.add_clamp_tones(s, 208);
    t.env.wait_idle();
    t.clear_clamps();
    t.load(s);
    t.env.wait_bank(8);
    t.expect_clamps(s, "corners_tree full-scale noise", clamped);
    if (clamped == 0) fail("CLAMP corners_tree: no sigma clamped under full-scale noise");
    m      = hl_mode::make(`HL_DET_KBEST, 3, 3, 0, 0);
    m.ksel = 2;
    t.commit(m);
    t.packet(s, 8, 2, 8, m, 0, 10, first);
    t.packet(s, 8, 1, 16, m, 0, 10, first);
    t.env.finish_test();
  endtask

endclass
