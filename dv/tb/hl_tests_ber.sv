// Included inside hl_test_pkg after class hl_tests.

class hl_ber_tests;

  // DISPATCH
  static task run(hl_tests t, string name, output bit found);
    found = 1;
    case (name)
      "ber":   ber(t);
      default: found = 0;
    endcase
  endtask

  // DETECTORS OF A POINT
  // Index 0 and 1 are the K-best search at K = 16 without and with preselection.
  static function hl_mode detector(int index, int modulation);
    hl_mode m;
    m        = hl_mode::make(index == 3 ? `HL_DET_SIC : index == 2 ? `HL_DET_MMSE : `HL_DET_KBEST, modulation,
                             modulation, modulation, modulation);
    m.ksel   = 3;
    m.presel = index == 1;
    m.scale  = 128;
    m.clip   = 127;
    return m;
  endfunction

  // ACCURACY POINT
  // The stimulus comes from the pre step in the run folder. Every channel set is sent once per
  // detector, and the signs of the LLR lanes go back to the post step.
  static task ber(hl_tests t);
    hl_env          env;
    string          dir;
    string          modes;
    int             fd;
    int             out;
    int             nss;
    int             modulation;
    int             vectors;
    int             set_tones;
    bit [15:0]      code;
    bit [127:0]     column;
    bit [127:0]     rx[$];
    hl_channel_set  sets[$];
    hl_channel_set  s;
    hl_tone_channel tone;
    hl_rx_item      it;
    int             expect_mode[$];
    int             expect_vector[$];
    int             base;
    int             missing;

    env   = t.env;
    modes = "0123";
    void'($value$plusargs("MODES=%s", modes));
    if (!$value$plusargs("BUILD=%s", dir)) dir = ".";
    fd = open_run_file(dir, "ber_setup.txt", "r", "BER");
    if (fd == 0) env.finish_now();
    void'($fscanf(fd, "%d %d %d %d", nss, modulation, vectors, set_tones));
    $fclose(fd);
    if (set_tones > env.bank_tones) set_tones = env.bank_tones;

    // CHANNEL SETS
    fd = open_run_file(dir, "ber_csi.txt", "r", "BER");
    if (fd == 0) env.finish_now();
    for (int n = 0; n < vectors; n++) begin
      if (n % set_tones == 0) begin
        s = new(sets.size() % 15 + 1, nss, nss);
        sets.push_back(s);
      end
      tone = new;
      void'($fscanf(fd, "%h", code));
      for (int c = 0; c < nss; c++) begin
        void'($fscanf(fd, "%h", column));
        for (int r = 0; r < 4; r++) begin
          tone.hr[r][c] = int'(signed'(column[32*r+:16]));
          tone.hi[r][c] = int'(signed'(column[32*r+16+:16]));
        end
      end
      s.tones.push_back(n % set_tones);
      s.h[n % set_tones]    = tone;
      s.code[n % set_tones] = code;
    end
    $fclose(fd);

    fd = open_run_file(dir, "ber_rx.txt", "r", "BER");
    if (fd == 0) env.finish_now();
    for (int n = 0; n < vectors; n++) begin
      void'($fscanf(fd, "%h", column));
      rx.push_back(column);
    end
    $fclose(fd);
    $display("INFO BER %0d vectors in %0d sets, nss %0d modulation %0d, detectors %s", vectors, sets.size(), nss,
             modulation, modes);

    // DECISION MONITOR
    // A zero lane is written as such; the post step counts it as a wrong bit.
    out = open_run_file(dir, "ber_decisions.txt", "w", "BER");
    if (out == 0) env.finish_now();
    fork
      forever begin
        bit [47:0] ones;
        bit [47:0] zeros;
        byte       llr;
        @(negedge env.sys_vif.clk);
        if (env.sys_vif.rst_n && env.llr_vif.tvalid && env.llr_vif.tready) begin
          for (int l = 0; l < `HL_LLR_LANES; l++) begin
            llr      = env.llr_vif.tdata[8*l+:8];
            ones[l]  = llr < 0;
            zeros[l] = llr == 0;
          end
          if (expect_mode.size() == 0) fail("BER beat on m_llr with no vector sent");
          else begin
            if (int'(env.llr_vif.tuser[`HL_OUT_TONE_LSB+:`HL_TONE_W]) != expect_vector[0] % set_tones)
              fail($sformatf("BER beat for vector %0d carries tone %0d", expect_vector[0],
                             env.llr_vif.tuser[`HL_OUT_TONE_LSB+:`HL_TONE_W]));
            $fdisplay(out, "%0d %0d %012h %012h %0d", expect_mode.pop_front(), expect_vector.pop_front(), ones,
                      zeros, env.llr_vif.tuser[`HL_OUT_ERR_BIT]);
          end
        end
      end
    join_none

    // PACKETS
    // Every set is queued at once; a set waits on s_csi until the set before the last one has drained.
    foreach (sets[k]) t.load(sets[k]);
    foreach (sets[k]) begin
      base = k * set_tones;
      for (int d = 0; d < modes.len(); d++) begin
        t.commit(detector(int'(modes[d]) - 48, modulation));
        foreach (sets[k].tones[i]) begin
          it      = new;
          it.data = rx[base+i];
          it.user = hl_gen::rx_user(i, i == 0, i == 0, sets[k].id);
          it.last = i == sets[k].tones.size() - 1;
          env.rx_q.push_back(it);
          expect_mode.push_back(int'(modes[d]) - 48);
          expect_vector.push_back(base + i);
        end
      end
    end

    env.wait_idle();
    missing = expect_mode.size();
    if (missing != 0) fail($sformatf("BER %0d vectors never left on m_llr", missing));
    $fclose(out);
    env.finish_test();
  endtask

endclass
