// Included inside hl_test_pkg after class hl_tests.

class hl_channel_tests;

  // DISPATCH
  static task run(hl_tests t, string name, output bit found);
    found = 1;
    case (name)
      "corner_channels": corner_channels(t);
      "range_clamp":     range_clamp(t);
      default:           found = 0;
    endcase
  endtask

  // TESTS

  // The channel corners at the size of the build. Every stream count gets rank-deficient H, a zero
  // column, all-zero H, full-scale H and Gaussian H, with noise variance codes at zero (with and
  // without exponent), the smallest, full scale and random, and each set is read by MMSE, MMSE-SIC
  // and K-best at K = 4 and K_MAX with and without preselection. Single-stream BPSK with saturated
  // samples runs on every receive chain count under each detector. One 4096-QAM stream at K = 4 and
  // SCALE 0 gives lanes that are zero unless their bit has no counter-hypothesis in the list, and
  // those must carry the clip value with the sign of the sent bit. Fails when CSI_CLAMP, RANK,
  // SAT_IN or SAT_LLR never counts.
  static task corner_channels(hl_tests t);
    hl_channel_set s;
    hl_mode        m;
    hl_mode        reads[4];
    hl_rx_item     first;
    hl_rx_item     items[$];
    bit [15:0]     codes[7];
    int_q          tones;
    int            id;
    int            nrx;
    int            at;
    int            beat;
    bit [31:0]     counts[4];
    bit [11:0]     counters[4];
    string         names[4];
    codes     = '{16'h0000, 16'h8000, 16'h0FFF, 16'hF001, 16'hFFFF, 16'h0800, 16'h0001};
    counters  = '{`HL_REG_CNT_CLAMP, `HL_REG_CNT_RANK, `HL_REG_CNT_SAT_IN, `HL_REG_CNT_SAT_LLR};
    names     = '{"CSI_CLAMP", "RANK", "SAT_IN", "SAT_LLR"};
    t.gap_pct = 10;
    id        = 0;

    // degenerate channels and extreme noise codes, every detector
    for (int nss = 1; nss <= t.max_streams; nss++) begin
      id    = id % 15 + 1;
      nrx   = (nss % 2) ? t.max_rx : nss;
      tones = t.tone_pick(20, 0, t.bank_tones - 1);
      s     = hl_gen::make_set(id, nss, nrx, tones, 0, 20.0);
      foreach (tones[i]) begin
        s.h[tones[i]]    = hl_gen::channel(nss, i % 5, 0.12 / real'(nss));
        s.code[tones[i]] = (i < 14) ? codes[i % 7] : 16'($urandom);
      end
      t.load(s);
      t.env.wait_bank(id);
      reads[0]        = hl_mode::random(`HL_DET_MMSE);
      reads[1]        = hl_mode::random(`HL_DET_SIC);
      reads[2]        = hl_mode::random(`HL_DET_KBEST);
      reads[2].ksel   = 0;
      reads[2].presel = 0;
      reads[3]        = hl_mode::random(`HL_DET_KBEST);
      reads[3].ksel   = hl_mode::ksel_top;
      reads[3].presel = 1;
      foreach (reads[k]) begin
        t.commit(reads[k]);
        t.packet(s, id, 1, 20, reads[k], 0, 3, first);
      end
      t.env.wait_idle();
      t.env.check_regs();
    end

    // single-stream BPSK with saturated samples
    for (nrx = 1; nrx <= t.max_rx; nrx++) begin
      id = id % 15 + 1;
      s  = hl_gen::make_set(id, 1, nrx, t.tone_range(10 * nrx, 8), 20, 10.0);
      t.load(s);
      t.env.wait_bank(id);
      for (int det = 0; det < 3; det++) begin
        m          = hl_mode::make(det, 0, urange(0, 6), urange(0, 6), urange(0, 6));
        m.scale    = 255;
        m.ksel     = urange(0, hl_mode::ksel_top);
        m.presel   = det == nrx % 3;
        t.commit(m);
        t.packet(s, id, 2, 8, m, 0, 40, first);
      end
    end

    // no counter-hypothesis at K = 4
    t.env.wait_rx_sent();
    t.env.keep_llr = 1;
    id             = id % 15 + 1;
    s              = hl_gen::make_set(id, 1, t.max_rx, t.tone_range(40, 16), 0, 60.0);
    foreach (s.tones[i]) s.h[s.tones[i]] = hl_tree_tests::bounded_channel(1);
    t.load(s);
    t.env.wait_bank(id);
    m        = hl_mode::make(`HL_DET_KBEST, 6, 6, 6, 6);
    m.scale  = 0;
    m.clip   = 45;
    m.ksel   = 0;
    m.presel = 0;
    t.commit(m);
    beat = t.env.llr_data_log.size();
    at   = t.env.rx_q.size();
    t.packet(s, id, 2, 16, m, 0, 0, first);
    hl_tree_tests::collect(t, at, items);
    t.env.wait_rx_sent();
    hl_tree_tests::check_labels(t, items, beat, m, 1, 1, 8, $sformatf("1x%0d K=4 clip %0d", t.max_rx, m.clip));

    // every corner counted
    t.env.wait_idle();
    foreach (counters[c]) begin
      t.env.read(counters[c], counts[c], 1);
      if (counts[c] == 0) fail($sformatf("CORNERS %s never counted", names[c]));
    end
    t.env.figure("corner_channels", $sformatf("CSI_CLAMP %0d, RANK %0d, SAT_IN %0d, SAT_LLR %0d", counts[0],
                                               counts[1], counts[2], counts[3]), "each above zero and equal to hl_model");
    t.env.finish_test();
  endtask

  // Tones at or above BANK_TONES whose sigma clamps are framed but not written, so they count in
  // neither CSI_CLAMP nor RANK and leave SIGMA_CLAMP clear. Each set is loaded with the counter and
  // the status bit cleared: out-of-range tones alone (one of them on the tlast beat), out-of-range
  // tones among written ones that clamp and ones that do not, and on a build with fewer than four
  // streams a set above the build size, whose tones are not written either. Every set is then read,
  // its out-of-range tones as error vectors.
  static task range_clamp(hl_tests t);
    hl_channel_set s;
    hl_mode        m;
    hl_rx_item     first;
    int_q          tones;
    int_q          high;
    bit [31:0]     d;
    string         label;
    int            id;
    int            nss;
    int            nrx;
    int            clamped;
    int            cases;
    int            outside;
    if (t.bank_tones >= 2048) begin
      fail("range_clamp needs a build with BANK_TONES below 2048");
      t.env.finish_now();
    end
    t.gap_pct = 0;
    id        = 0;
    cases     = 0;
    outside   = 0;
    for (int k = 0; k < 4; k++) begin
      if (k == 3 && t.max_streams == 4) break;
      id   = id % 15 + 1;
      high = t.tone_pick(5, t.bank_tones, 2047);
      case (k)
        0: begin
          label = "out-of-range tones only";
          tones = '{urange(0, t.bank_tones - 1)};
          foreach (high[i]) tones.push_back(high[i]);
          nss = 1;
          nrx = 1;
        end
        1: begin
          label = "out-of-range tones among written ones";
          tones = t.tone_pick(6, 0, t.bank_tones - 1);
          foreach (high[i]) tones.insert(urange(0, tones.size()), high[i]);
          nss = t.max_streams;
          nrx = t.max_rx;
        end
        2: begin
          label = "out-of-range tones on the first and last beats";
          tones = t.tone_pick(4, 0, t.bank_tones - 1);
          tones.push_front(high[0]);
          tones.push_back(high[1]);
          nss = urange(1, t.max_streams);
          nrx = urange(nss, t.max_rx);
        end
        default: begin
          label = "set above the build size";
          tones = t.tone_pick(4, 0, t.bank_tones - 1);
          tones.push_back(high[0]);
          nss = t.max_streams + 1;
          nrx = nss;
        end
      endcase
      s = hl_gen::make_set(id, nss, nrx, tones, 0, 20.0);

      // full-scale noise on H at a quarter of full scale or less clamps every out-of-range tone and
      // every second written one
      foreach (tones[i]) begin
        if (tones[i] >= t.bank_tones || i % 2) begin
          s.h[tones[i]]    = hl_tests::scaled_channel(tones[i] >= t.bank_tones ? urange(2, 15) : urange(3, 15));
          s.code[tones[i]] = 16'h0FFF;
        end
        if (tones[i] >= t.bank_tones) begin
          outside++;
          if (!hl_tests::sigma_clamps(s.h[tones[i]], s.code[tones[i]], nss, nrx))
            fail($sformatf("CLAMP %s: out-of-range tone %0d built without a clamp", label, tones[i]));
        end
      end

      t.env.wait_idle();
      t.clear_clamps();
      t.env.write_ok(`HL_REG_STATUS, 32'(1 << `HL_ST_CSI_RANGE));
      t.load(s);
      t.env.wait_bank(id);
      t.expect_clamps(s, label, clamped);
      t.env.read(`HL_REG_STATUS, d, 1);
      if (!d[`HL_ST_CSI_RANGE]) fail($sformatf("CLAMP %s: CSI_RANGE clear after out-of-range tones", label));
      cases++;

      m = hl_mode::random(k % 3);
      t.commit(m);
      t.symbol(s, id, tones, m, 1, 1, 0, first);
    end
    t.env.figure("range_clamp", $sformatf("%0d sets, %0d clamping tones at or above BANK_TONES", cases, outside),
                 "CSI_CLAMP counts only written tones, SIGMA_CLAMP only with such a count");
    t.env.finish_test();
  endtask

endclass
