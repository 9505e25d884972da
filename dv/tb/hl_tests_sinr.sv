// Included inside hl_test_pkg after class hl_tests.

class hl_sinr_tests;

  // DISPATCH
  static task run(hl_tests t, string name, output bit found);
    found = 1;
    case (name)
      "sinr_cap": sinr_cap(t);
      default:    found = 0;
    endcase
  endtask

  // LLR ACCURACY AGAINST FLOAT MAX-LOG
  // The pre step writes one channel, noise code and received vector per tone, and a list of
  // packets, each with its mode (detector, KSEL, PRESEL, SCALE, modulations) and run of vectors
  // within one set. Every m_llr beat goes back to the post step whole, with its packet index.
  static task sinr_cap(hl_tests t);
    hl_env          env;
    string          dir;
    int             fd;
    int             out;
    int             nss;
    int             modulation[4];
    int             vectors;
    int             set_tones;
    int             ksel;
    int             presel;
    int             packets;
    int             det;
    int             scale;
    int             first;
    int             length;
    int             set_index;
    bit [15:0]      code;
    bit [127:0]     column;
    bit [127:0]     rx[$];
    hl_channel_set  sets[$];
    hl_channel_set  s;
    hl_tone_channel tone;
    hl_mode         m;
    hl_rx_item      it;
    int             expect_packet[$];
    int             expect_vector[$];

    env = t.env;
    if (!$value$plusargs("BUILD=%s", dir)) dir = ".";
    fd = open_run_file(dir, "sinr_setup.txt", "r", "SINR");
    if (fd == 0) env.finish_now();
    if ($fscanf(fd, "%d %d %d %d", nss, vectors, set_tones, packets) != 4) begin
      fail("SINR sinr_setup.txt does not hold four numbers");
      env.finish_now();
    end
    $fclose(fd);
    if (nss > env.max_streams || set_tones > env.bank_tones) begin
      fail($sformatf("SINR stimulus for %0d streams and %0d tones per set does not fit the build", nss, set_tones));
      env.finish_now();
    end

    // CHANNEL SETS AND VECTORS
    fd = open_run_file(dir, "sinr_vectors.txt", "r", "SINR");
    if (fd == 0) env.finish_now();
    for (int n = 0; n < vectors; n++) begin
      if (n % set_tones == 0) begin
        s = new(sets.size() % 15 + 1, nss, nss);
        sets.push_back(s);
      end
      tone = new;
      if ($fscanf(fd, "%h", code) != 1) begin
        fail($sformatf("SINR sinr_vectors.txt ends at vector %0d of %0d", n, vectors));
        env.finish_now();
      end
      for (int c = 0; c < nss; c++) begin
        void'($fscanf(fd, "%h", column));
        for (int r = 0; r < 4; r++) begin
          tone.hr[r][c] = int'(signed'(column[32*r+:16]));
          tone.hi[r][c] = int'(signed'(column[32*r+16+:16]));
        end
      end
      void'($fscanf(fd, "%h", column));
      rx.push_back(column);
      s.tones.push_back(n % set_tones);
      s.h[n % set_tones]    = tone;
      s.code[n % set_tones] = code;
    end
    $fclose(fd);
    $display("INFO SINR %0d vectors in %0d sets, nss %0d, %0d packets", vectors, sets.size(), nss, packets);

    // BEAT MONITOR
    out = open_run_file(dir, "sinr_llrs.txt", "w", "SINR");
    if (out == 0) env.finish_now();
    fork
      forever begin
        @(negedge env.sys_vif.clk);
        if (env.sys_vif.rst_n && env.llr_vif.tvalid && env.llr_vif.tready) begin
          if (expect_packet.size() == 0) fail("SINR beat on m_llr with no vector sent");
          else begin
            if (int'(env.llr_vif.tuser[`HL_OUT_TONE_LSB+:`HL_TONE_W]) != expect_vector[0] % set_tones)
              fail($sformatf("SINR beat for vector %0d carries tone %0d", expect_vector[0],
                             env.llr_vif.tuser[`HL_OUT_TONE_LSB+:`HL_TONE_W]));
            $fdisplay(out, "%0d %0d %096h %0d", expect_packet.pop_front(), expect_vector.pop_front(),
                      env.llr_vif.tdata, env.llr_vif.tuser[`HL_OUT_ERR_BIT]);
          end
        end
      end
    join_none

    // PACKETS
    // Every set is queued at once; a set waits on s_csi until the set before the last one has drained.
    foreach (sets[k]) t.load(sets[k]);
    fd = open_run_file(dir, "sinr_packets.txt", "r", "SINR");
    if (fd == 0) env.finish_now();
    for (int p = 0; p < packets; p++) begin
      if ($fscanf(fd, "%d %d %d %d %d %d %d %d %d %d", det, ksel, presel, scale, modulation[0], modulation[1],
                  modulation[2], modulation[3], first, length) != 10 || length < 1 || ksel > hl_mode::ksel_top ||
          first / set_tones != (first + length - 1) / set_tones || first + length > vectors) begin
        fail($sformatf("SINR packet %0d of sinr_packets.txt cannot be sent", p));
        env.finish_now();
      end
      set_index = first / set_tones;
      m         = hl_mode::make(det, modulation[0], modulation[1], modulation[2], modulation[3]);
      m.ksel    = ksel;
      m.presel  = presel[0];
      m.scale   = scale;
      m.clip    = 127;
      t.commit(m);
      for (int n = first; n < first + length; n++) begin
        it      = new;
        it.data = rx[n];
        it.user = hl_gen::rx_user(n % set_tones, n == first, n == first, sets[set_index].id);
        it.last = n == first + length - 1;
        env.rx_q.push_back(it);
        expect_packet.push_back(p);
        expect_vector.push_back(n);
      end
    end
    $fclose(fd);

    env.wait_idle();
    if (expect_packet.size() != 0) fail($sformatf("SINR %0d vectors never left on m_llr", expect_packet.size()));
    $fclose(out);
    env.finish_test();
  endtask

endclass
