// Included inside hl_test_pkg after class hl_tests.

class hl_limit_tests;

  // DISPATCH
  static task run(hl_tests t, string name, output bit found);
    found = 1;
    case (name)
      "limits": limits(t);
      default:  found = 0;
    endcase
  endtask

  // HELPERS
  static task read_value(hl_tests t, bit [11:0] addr, output bit [31:0] value);
    t.env.read(addr, value, 1);
  endtask

  static task expect_status(hl_tests t, int bit_index, bit value, string what);
    bit [31:0] d;
    t.env.read(`HL_REG_STATUS, d, 1);
    if (d[bit_index] !== value)
      fail($sformatf("LIMITS %s: STATUS %08x, bit %0d expected %0d", what, d, bit_index, value));
  endtask

  // Every m_llr beat logged from first_beat on must be an error vector with zero lanes, in the order
  // of the tones queued.
  static function void check_errors(hl_tests t, int first_beat, int_q tones, string what);
    bit [`HL_LLR_TUSER_W-1:0] user;
    if (t.env.llr_user_log.size() != first_beat + tones.size()) begin
      fail($sformatf("LIMITS %s: %0d beats on m_llr, %0d sent", what, t.env.llr_user_log.size() - first_beat,
                     tones.size()));
      return;
    end
    foreach (tones[v]) begin
      user = t.env.llr_user_log[first_beat + v];
      if (!user[`HL_OUT_ERR_BIT] || t.env.llr_data_log[first_beat + v] != '0 ||
          int'(user[`HL_OUT_TONE_LSB+:`HL_TONE_W]) != tones[v])
        fail($sformatf("LIMITS %s: beat %0d tuser %04x lanes %0s, error vector of tone %0d expected", what, v,
                       user, t.env.llr_data_log[first_beat + v] == '0 ? "zero" : "nonzero", tones[v]));
    end
  endfunction

  // beats from first_beat on are detected vectors, except those whose tone is in bad
  static function void check_detected(hl_tests t, int first_beat, int_q tones, int_q bad, string what);
    bit [`HL_LLR_TUSER_W-1:0] user;
    bit                       want_err;
    if (t.env.llr_user_log.size() != first_beat + tones.size()) begin
      fail($sformatf("LIMITS %s: %0d beats on m_llr, %0d sent", what, t.env.llr_user_log.size() - first_beat,
                     tones.size()));
      return;
    end
    foreach (tones[v]) begin
      user     = t.env.llr_user_log[first_beat + v];
      want_err = 0;
      foreach (bad[b]) if (bad[b] == tones[v]) want_err = 1;
      if (user[`HL_OUT_ERR_BIT] != want_err || int'(user[`HL_OUT_TONE_LSB+:`HL_TONE_W]) != (tones[v] & 11'h7FF))
        fail($sformatf("LIMITS %s: beat %0d tuser %04x, tone %0d with err %0d expected", what, v, user,
                       tones[v] & 11'h7FF, want_err));
    end
  endfunction

  // queues a packet and returns the tones of its beats in order
  static task send(hl_tests t, hl_channel_set s, int id, int nsym, int_q tones, hl_mode m, output int_q sent);
    hl_rx_item first;
    sent.delete();
    for (int k = 0; k < nsym; k++) begin
      t.symbol(s, id, tones, m, k == 0, k == 0, 0, first);
      foreach (tones[i]) sent.push_back(tones[i]);
    end
  endtask

  // TESTS

  // Register limits, channel sets above the build geometry and tones above BANK_TONES on a reduced build
  static task limits(hl_tests t);
    hl_env         env;
    hl_channel_set good;
    hl_channel_set next;
    hl_channel_set geom;
    hl_mode        m;
    hl_mode        tree;
    int_q          tones;
    int_q          sent;
    int_q          bad;
    int            geometry[$][2];
    int            id;
    int            beat;
    int            at;
    bit [31:0]     d;
    bit [31:0]     clamp_count;
    bit [31:0]     rank_count;
    bit [31:0]     err_count;
    bit [31:0]     mode_before;
    bit [31:0]     word;
    bit            e;

    env = t.env;
    if (env.max_streams == 4 && env.max_rx == 4) begin
      fail("limits needs a build with MAX_STREAMS or MAX_RX below 4");
      env.finish_now();
    end
    env.keep_llr = 1;
    tones        = t.tone_range(0, 12);

    // CONFIG
    t.expect_read(`HL_REG_CONFIG, 32'(env.max_streams | (env.max_rx << 3) | (env.k_max << 6) |
                                      ($clog2(env.bank_tones) << 11)));

    // K ABOVE K_MAX
    // Every KSEL above the build is refused whatever DET and PRESEL are, also when it comes from a
    // byte strobe merge, and leaves MODE as it was.
    tree        = hl_mode::make(`HL_DET_KBEST, 2, 3, 1, 1);
    tree.ksel   = hl_mode::ksel_top;
    tree.presel = 1;
    env.write_ok(`HL_REG_MODE, tree.mode_word());
    read_value(t, `HL_REG_MODE, mode_before);
    if (mode_before != tree.mode_word())
      fail($sformatf("LIMITS MODE reads %08x after writing %08x", mode_before, tree.mode_word()));
    for (int ksel = hl_mode::ksel_top + 1; ksel <= 3; ksel++)
      for (int det = 0; det < 3; det++) begin
        word = {27'd0, 1'(det), 2'(ksel), 2'(det)};
        t.expect_slverr(1, `HL_REG_MODE, word);
        t.expect_read(`HL_REG_MODE, mode_before);
      end
    if (hl_mode::ksel_top < 3) begin
      t.expect_slverr(1, `HL_REG_MODE, 32'hFFFF_FF0C, 4'b0001);
      t.expect_read(`HL_REG_MODE, mode_before);
      env.write(`HL_REG_MODE, 32'hFFFF_FF0C, 4'b0010, e);
      if (e) fail("LIMITS MODE write with no strobe on KSEL refused");
      t.expect_read(`HL_REG_MODE, mode_before);
    end
    t.expect_read(`HL_REG_CTRL, 0);
    t.expect_read(`HL_REG_ACT_MODE, `HL_MODE_RESET);

    // GOOD SET BEFORE
    // The first set is detected in the tree mode that survived the refused writes.
    env.write_ok(`HL_REG_MODULATION, tree.mod_word());
    env.write_ok(`HL_REG_CTRL, 1);
    good = hl_gen::make_set(1, env.max_streams, env.max_rx, tones, 0, 25.0);
    t.load(good);
    env.wait_bank(1);
    beat = env.llr_user_log.size();
    send(t, good, 1, 2, tones, tree, sent);
    env.wait_rx_sent();
    check_detected(t, beat, sent, bad, "set before");
    t.expect_read(`HL_REG_ACT_MODE, tree.mode_word());
    expect_status(t, `HL_ST_CSI_GEOM, 0, "set within the build");

    // a second good set on the same tones, so that bank 0 still holds records of them when a
    // geometry set claims it
    m    = hl_mode::make(`HL_DET_MMSE, 2, 1, 3, 1);
    next = hl_gen::make_set(2, 1, env.max_rx, tones, 0, 25.0);
    t.load(next);
    env.wait_bank(2);
    t.commit(m);
    beat = env.llr_user_log.size();
    send(t, next, 2, 2, tones, m, sent);
    env.wait_rx_sent();
    check_detected(t, beat, sent, bad, "second set");

    // GEOMETRY ABOVE THE BUILD
    for (int nss = 1; nss <= 4; nss++)
      for (int nrx = 1; nrx <= 4; nrx++)
        if ((nss > env.max_streams || nrx > env.max_rx) && (nrx >= nss || nrx == env.max_rx))
          geometry.push_back('{nss, nrx});
    id = 3;
    foreach (geometry[g]) begin
      read_value(t, `HL_REG_CNT_CLAMP, clamp_count);
      read_value(t, `HL_REG_CNT_RANK, rank_count);
      read_value(t, `HL_REG_CNT_ERR_VEC, err_count);
      env.write_ok(`HL_REG_STATUS, 32'hFFFF_FFFF);

      // Half of the tones would clamp sigma and a few are rank deficient, but no tone of the set is
      // written, so neither count moves.
      geom = hl_gen::make_set(id, geometry[g][0], geometry[g][1], tones, 30, 25.0);
      foreach (tones[i]) if (i % 2) geom.code[tones[i]] = 16'h0FFF;
      t.load(geom);
      if (g == 0 && env.bank_tones < 2048) env.csi_q[$].user[`HL_CSI_TONE_LSB+:`HL_TONE_W] = 11'(env.bank_tones + 5);
      env.wait_bank(id);
      expect_status(t, `HL_ST_CSI_GEOM, 1, $sformatf("set %0d with nss %0d nrx %0d", id, geometry[g][0],
                                                     geometry[g][1]));
      if (g == 0 && env.bank_tones < 2048) expect_status(t, `HL_ST_CSI_RANGE, 1, "geometry set with a tone out of range");
      expect_status(t, `HL_ST_CSI_NRX, geometry[g][1] < geometry[g][0], "geometry set nrx against nss");
      t.expect_read(`HL_REG_CNT_CLAMP, clamp_count);
      t.expect_read(`HL_REG_CNT_RANK, rank_count);

      m = (g % 2) ? tree : hl_mode::make(g % 4 == 0 ? `HL_DET_MMSE : `HL_DET_SIC, 1, 2, 6, 0);
      t.commit(m);
      beat = env.llr_user_log.size();
      send(t, geom, id, 2, tones, m, sent);
      env.wait_rx_sent();
      check_errors(t, beat, sent, $sformatf("set %0d with nss %0d nrx %0d", id, geometry[g][0], geometry[g][1]));
      env.clocks(10);
      t.expect_read(`HL_REG_CNT_ERR_VEC, err_count + sent.size());
      id++;
    end

    // GOOD SET AFTER
    // A beat inside the set names four streams. The set keeps its first beat's geometry, so this is
    // a framing error and not a geometry error.
    env.write_ok(`HL_REG_STATUS, 32'hFFFF_FFFF);
    good = hl_gen::make_set(id, env.max_streams, env.max_rx, tones, 0, 25.0);
    at   = env.csi_q.size();
    t.load(good);
    env.csi_q[at + env.max_streams].user[`HL_CSI_NSS_LSB+:2] = 2'd3;
    env.wait_bank(id);
    expect_status(t, `HL_ST_CSI_GEOM, 0, "set after with a geometry change inside");
    expect_status(t, `HL_ST_CSI_FRAME, 1, "set after with a geometry change inside");
    m = hl_mode::make(`HL_DET_SIC, 4, 2, 0, 0);
    t.commit(m);
    beat = env.llr_user_log.size();
    send(t, good, id, 2, tones, m, sent);
    env.wait_rx_sent();
    check_detected(t, beat, sent, bad, "set after");

    // tones at and above BANK_TONES are error vectors
    bad.push_back(env.bank_tones);
    bad.push_back(env.bank_tones + 3);
    if (env.bank_tones < 2048) begin
      tones.insert(3, env.bank_tones + 3);
      tones.insert(8, env.bank_tones);
    end else
      bad.delete();
    t.commit(tree);
    beat = env.llr_user_log.size();
    send(t, good, id, 1, tones, tree, sent);
    env.wait_rx_sent();
    check_detected(t, beat, sent, bad, "set after with tones above BANK_TONES");
    expect_status(t, `HL_ST_CSI_GEOM, 0, "set after");
    env.finish_test();
  endtask

endclass
