// Included inside hl_test_pkg after class hl_tests.

class hl_coupled_tests;

  // DISPATCH
  static task run(hl_tests t, string name, output bit found);
    found = 1;
    case (name)
      "coupled": coupled(t);
      default:   found = 0;
    endcase
  endtask

  // ORTHONORMAL COLUMNS
  // Gram-Schmidt on complex Gaussian columns; rows at or above n stay zero.
  static function void orthonormal(int n, int cols, ref real re[4][4], ref real im[4][4]);
    real pr;
    real pi;
    real norm;
    for (int r = 0; r < 4; r++)
      for (int c = 0; c < 4; c++) begin
        re[r][c] = (r < n && c < cols) ? gauss() : 0.0;
        im[r][c] = (r < n && c < cols) ? gauss() : 0.0;
      end
    for (int c = 0; c < cols; c++) begin
      for (int j = 0; j < c; j++) begin
        pr = 0.0;
        pi = 0.0;
        for (int r = 0; r < n; r++) begin
          pr += re[r][j] * re[r][c] + im[r][j] * im[r][c];
          pi += re[r][j] * im[r][c] - im[r][j] * re[r][c];
        end
        for (int r = 0; r < n; r++) begin
          re[r][c] -= pr * re[r][j] - pi * im[r][j];
          im[r][c] -= pr * im[r][j] + pi * re[r][j];
        end
      end
      norm = 0.0;
      for (int r = 0; r < n; r++) norm += re[r][c] * re[r][c] + im[r][c] * im[r][c];
      norm = $sqrt(norm);
      for (int r = 0; r < n; r++) begin
        re[r][c] /= norm;
        im[r][c] /= norm;
      end
    end
  endfunction

  // H = U diag(sv) V^H with singular values spread evenly in decibels from 1 down to 1 / cond.
  // Lanes and columns outside nrx by nss keep random values, which the block must ignore.
  static function hl_tone_channel coupled_channel(int nss, int nrx, real cond, real power);
    hl_tone_channel h;
    real            ur[4][4];
    real            ui[4][4];
    real            vr[4][4];
    real            vi[4][4];
    real            sv[4];
    real            total;
    real            scale;
    real            xr;
    real            xi;
    h = hl_gen::channel(nss, 0, power);
    orthonormal(nrx, nss, ur, ui);
    orthonormal(nss, nss, vr, vi);
    total = 0.0;
    for (int k = 0; k < nss; k++) begin
      sv[k] = $pow(cond, -real'(k) / real'(nss - 1));
      total += sv[k] * sv[k];
    end
    scale = $sqrt(power * real'(nrx * nss) / total);
    for (int r = 0; r < nrx; r++)
      for (int c = 0; c < nss; c++) begin
        xr = 0.0;
        xi = 0.0;
        for (int k = 0; k < nss; k++) begin
          xr += sv[k] * (ur[r][k] * vr[c][k] + ui[r][k] * vi[c][k]);
          xi += sv[k] * (ui[r][k] * vr[c][k] - ur[r][k] * vi[c][k]);
        end
        h.hr[r][c] = quantize(scale * xr);
        h.hi[r][c] = quantize(scale * xi);
      end
    return h;
  endfunction

  // TESTS

  // Channels with condition numbers from 100 to 1000, each set read by MMSE, MMSE-SIC and K-best
  static task coupled(hl_tests t);
    hl_channel_set s;
    hl_mode        m;
    hl_rx_item     first;
    int            sets;
    int            nss;
    int            nrx;
    real           cond;
    real           low;
    real           high;
    bit [31:0]     rank_count;
    sets = 12;
    void'($value$plusargs("SETS=%d", sets));
    t.gap_pct             = 10;
    low                   = 1.0e9;
    high                  = 0.0;
    for (int k = 0; k < sets; k++) begin
      t.env.stall_pct       = 5;
      t.env.burst_per_mille = 2;
      nss = 2 + k % (t.max_streams - 1);
      nrx = urange(nss, t.max_rx);
      s   = hl_gen::make_set((k + 1) % 16, nss, nrx, t.tone_pick(urange(8, 20), 0, t.bank_tones - 1), 0,
                             real'(urange(25, 50)));
      foreach (s.tones[i]) begin
        cond = $pow(10.0, 2.0 + real'($urandom % 1001) / 1000.0);
        if (cond < low) low = cond;
        if (cond > high) high = cond;
        s.h[s.tones[i]] = coupled_channel(nss, nrx, cond, 0.12 / real'(nss));
      end
      t.load(s);
      for (int det = 0; det < 3; det++) begin
        m = hl_mode::random(det);
        if (det == `HL_DET_KBEST && k % 3 == 0) m.ksel = hl_mode::ksel_top;
        t.commit(m);
        t.packet(s, s.id, urange(1, 3), urange(4, 16), m, 0, 1, first);
      end

      // status and counters against the model after every set
      t.env.wait_idle();
      t.env.check_regs();
    end
    t.env.wait_rx_sent();
    t.env.read(`HL_REG_CNT_RANK, rank_count, 1);
    t.env.figure("coupled_condition", $sformatf("%.0f to %.0f", low, high), "100 to 1000");
    t.env.figure("coupled_rank_tones", $sformatf("%0d", rank_count), "tones with a pivot at or below 16");
    t.env.finish_test();
  endtask

endclass
