// Included inside hl_test_pkg after class hl_tests.

class hl_cover_tests;

  // DISPATCH
  static task run(hl_tests t, string name, output bit found);
    found = 1;
    case (name)
      "cover_modes": cover_modes(t);
      "cover_banks": cover_banks(t);
      "wait_long":   wait_long(t);
      default: found = 0;
    endcase
  endtask

  // TESTS

  // every modulation on every stream, both detectors, every nss and nrx
  static task cover_modes(hl_tests t);
    hl_channel_set s;
    hl_mode        m;
    hl_rx_item     first;
    int            id;
    id = 1;
    for (int nss = 1; nss <= t.max_streams; nss++)
      for (int nrx = nss; nrx <= t.max_rx; nrx++) begin
        s = hl_gen::make_set(id, nss, nrx, t.tone_range(8 * id, 8), 0, 25.0);
        t.load(s);
        t.env.wait_bank(id);
        for (int mod = 0; mod < 7; mod++) begin
          m = hl_mode::make((mod + nss) % 2, mod, (mod + 1) % 7, (mod + 2) % 7, (mod + 3) % 7);
          t.commit(m);
          t.packet(s, id, 1, 8, m, 0, 0, first);
        end
        id = id % 15 + 1;
      end
    t.env.finish_test();
  endtask

  // rule-3 waits: an older ready set freed, the set arriving, a newer set; both banks ready with one set
  static task cover_banks(hl_tests t);
    hl_channel_set older;
    hl_channel_set wanted;
    hl_channel_set newer;
    hl_channel_set twin;
    hl_mode        m;
    hl_rx_item     first;
    m      = hl_mode::make(`HL_DET_MMSE, 2, 1, 3, 0);
    older  = hl_gen::make_set(2, 2, 3, t.tone_range(0, 8), 0, 25.0);
    wanted = hl_gen::make_set(5, 3, 3, t.tone_range(0, 8), 0, 25.0);
    newer  = hl_gen::make_set(7, 2, 2, t.tone_range(0, 8), 0, 25.0);
    twin   = hl_gen::make_set(9, 4, 4, t.tone_range(16, 8), 0, 25.0);

    // the wait frees the older ready set, then the wanted set arrives
    t.load(older);
    t.env.wait_bank(2);
    t.commit(m);
    t.packet(wanted, 5, 2, 8, m, 0, 0, first);
    t.env.clocks(200);
    if (first.accepted) fail("COVER rule-3 beat admitted before its set arrived");
    if (t.env.bank_with(2, `HL_BANK_READY) >= 0) fail("COVER older ready set not freed by a rule-3 wait");
    t.load(wanted);
    t.env.wait_accepted(first);
    t.env.wait_rx_sent();

    // a newer ready set ends the wait at once
    t.load(newer);
    t.env.wait_bank(7);
    t.symbol(wanted, 6, t.tone_range(0, 4), m, 1, 1, 0, first);
    t.env.wait_accepted(first);
    t.env.wait_rx_sent();

    // set 8 frees the older ready set 7 and gives up after SWAP_WAIT cycles
    t.env.write_ok(`HL_REG_SWAP_WAIT, 37);
    t.symbol(wanted, 8, t.tone_range(0, 4), m, 1, 1, 0, first);
    t.env.wait_accepted(first);
    if (t.env.bank_with(7, `HL_BANK_READY) >= 0) fail("COVER older ready set 7 not freed by the wait of set 8");
    t.env.wait_rx_sent();
    t.env.write_ok(`HL_REG_SWAP_WAIT, 0);

    // both banks ready with one set id after reset, bank 0 is taken
    t.env.wait_idle();
    t.env.pulse_reset(2);
    t.env.clocks(2);
    t.load(twin);
    t.load(twin);
    t.env.wait_csi_sent();
    t.env.clocks(400);
    if (t.env.bank_reg() != 16'h9292) fail($sformatf("COVER BANK %04x, both banks ready with set 9 expected",
                                                     t.env.bank_reg()));
    t.commit(m);
    t.packet(twin, 9, 2, 8, m, 0, 0, first);
    t.env.finish_test();
  endtask

  // A rule-3 wait longer than the 16-bit count with SWAP_WAIT 0; SWAP_WAIT 0xFFFF written afterwards
  // ends it at once, because the count stops at its top value instead of wrapping.
  static task wait_long(hl_tests t);
    hl_channel_set s;
    hl_mode        m;
    hl_rx_item     first;
    longint        written;
    m = hl_mode::make(`HL_DET_SIC, 1, 2, 0, 0);
    s = hl_gen::make_set(3, 2, 2, t.tone_range(0, 6), 0, 25.0);
    t.env.watchdog = 200000;
    t.commit(m);
    t.symbol(s, 3, t.tone_range(0, 6), m, 1, 1, 0, first);
    t.env.clocks(70000);
    if (first.accepted) fail("WAIT rule-3 beat admitted with SWAP_WAIT 0 and no set");
    t.env.write_ok(`HL_REG_SWAP_WAIT, 32'hFFFF);
    written = t.env.cycle;
    t.env.wait_accepted(first, 100);
    if (first.xfer_cycle > written + 4)
      fail($sformatf("WAIT beat gave up %0d cycles after SWAP_WAIT 0xFFFF was written", first.xfer_cycle - written));
    t.env.wait_rx_sent();
    t.env.write_ok(`HL_REG_SWAP_WAIT, 0);
    t.load(s);
    t.env.wait_bank(3);
    t.packet(s, 3, 2, 6, m, 0, 0, first);
    t.env.finish_test();
  endtask

endclass
