`include "hl_defs.vh"

module tb_model;
  import hl_model_pkg::*;

  int failures = 0;
  int checks = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      failures++;
      if (failures <= 40) $display("ERROR %s", what);
    end
  endfunction

  function automatic void check_eq(longint got, longint want, string what);
    check(got == want, $sformatf("%s: got %0d, expected %0d", what, got, want));
  endfunction

  function automatic void check_near(longint got, longint want, longint tol, string what);
    longint diff = got - want;
    if (diff < 0) diff = -diff;
    check(diff <= tol, $sformatf("%s: got %0d, expected %0d +- %0d", what, got, want, tol));
  endfunction

  // BEAT BUILDERS
  function automatic bit [127:0] lanes4(int re[4], int im[4]);
    bit [127:0] d;
    for (int r = 0; r < 4; r++) begin
      d[32*r +: 16] = 16'(re[r]);
      d[32*r + 16 +: 16] = 16'(im[r]);
    end
    return d;
  endfunction

  function automatic bit [35:0] csi_user(int tone, bit [15:0] nvar, int nss, int nrx, int id, bit discard);
    bit [35:0] u = '0;
    u[`HL_CSI_TONE_LSB +: 11] = 11'(tone);
    u[`HL_CSI_NVAR_LSB +: 16] = nvar;
    u[`HL_CSI_NSS_LSB +: 2] = 2'(nss - 1);
    u[`HL_CSI_NRX_LSB +: 2] = 2'(nrx - 1);
    u[`HL_CSI_SET_LSB +: 4] = 4'(id);
    u[`HL_CSI_DISCARD_BIT] = discard;
    return u;
  endfunction

  function automatic bit [16:0] rx_user(int tone, bit sop, bit swap, int id);
    bit [16:0] u = '0;
    u[`HL_RX_TONE_LSB +: 11] = 11'(tone);
    u[`HL_RX_SOP_BIT] = sop;
    u[`HL_RX_SWAP_BIT] = swap;
    u[`HL_RX_SET_LSB +: 4] = 4'(id);
    return u;
  endfunction

  function automatic bit [15:0] bank_reg(int st0, int id0, int st1, int id1);
    return {4'(id1), 1'b0, 3'(st1), 4'(id0), 1'b0, 3'(st0)};
  endfunction

  function automatic longint sext(bit [63:0] v, int w);
    longint x = longint'(v & ((64'd1 << w) - 1));
    if (v[w-1]) x -= longint'(1) <<< w;
    return x;
  endfunction

  function automatic bit [31:0] rd(hl_model m, bit [11:0] addr);
    bit [31:0] d;
    bit err;
    m.apb_read(addr, d, err);
    return d;
  endfunction

  function automatic bit wr(hl_model m, bit [11:0] addr, bit [31:0] d, bit [3:0] strb = 4'hF);
    bit err;
    m.apb_write(addr, d, strb, err);
    return err;
  endfunction

  function automatic int llr_lane(bit [383:0] d, int l);
    return int'($signed(d[8*l +: 8]));
  endfunction

  // NOTATION OPERATORS
  task automatic test_operators();
    check_eq(rnd(5, 1), 3, "rnd(5,1)");
    check_eq(rnd(-5, 1), -2, "rnd(-5,1)");
    check_eq(rnd(-6, 2), -1, "rnd(-6,2)");
    check_eq(sat(200, 8), 127, "sat high");
    check_eq(sat(-200, 8), -127, "sat low");
    check_eq(sat(-128, 8), -127, "sat most negative");
    check_eq(usat(-3, 4), 0, "usat low");
    check_eq(usat(20, 4), 15, "usat high");
    check_eq(rcp(32, 65536, 24), 65536, "rcp one");
    check_eq(rcp(32, 0, 24), 16777215, "rcp zero");
    check_eq(rcp(32, 100, 24), 16777215, "rcp clamp");
    check_eq(rcp(32, 3, 24), 16777215, "rcp reduced");
    check_eq(rcp(32, 300, 24), 14316557, "rcp 300");
    check_eq(isqrt(99), 9, "isqrt 99");
    check_eq(isqrt(100), 10, "isqrt 100");
    check_eq(isqrt((longint'(1) << 34) - 1), 131071, "isqrt top");
    check_eq(decide(512, 4), 1, "decide 0.5");
    check_eq(decide(-1, 4), -1, "decide just below 0");
    check_eq(decide(9000, 4), 3, "decide clamp");
    check_eq(decide(-2560, 16), -3, "decide -2.5");
  endtask

  // CORDIC
  task automatic test_cordic();
    longint x;
    longint y;
    longint u;
    longint v;
    bit flip;
    bit [17:0] dirs;
    // Values are assigned here rather than in the declarations, which some C++
    // optimization levels of the Verilator build did not honour.
    x = 3 <<< 20;
    y = 4 <<< 20;
    u = 1 <<< 22;
    v = 0;
    cordic_vector(x, y, flip, dirs);
    check_near(x, 5 <<< 20, 4, "vectoring magnitude");
    check_eq(flip, 0, "vectoring flip");
    cordic_rotate(u, v, flip, dirs);
    check_near(u, 2516582, 32, "rotation cosine");
    check_near(v, -3355443, 32, "rotation sine");
    x = -(3 <<< 20);
    y = 4 <<< 20;
    cordic_vector(x, y, flip, dirs);
    check_eq(flip, 1, "vectoring pre-flip");
    check_near(x, 5 <<< 20, 4, "flipped magnitude");
  endtask

  // NORMALIZATION
  task automatic test_normalize(hl_model m);
    bit [511:0] h = '0, hn;
    bit [3:0]   e;
    bit [16:0]  sigma, sn;
    bit [3:0]   nshift;
    bit         clamp;

    h[0 +: 16] = 16'h1000;
    h[16 +: 16] = 16'hF800;
    h[(4*1 + 0)*32 +: 16] = 16'h7FFF;
    h[(4*0 + 1)*32 +: 16] = 16'h7FFF;
    m.tone_normalize(h, {4'd0, 12'd2}, 1, 1, hn, e, sigma, clamp, nshift, sn);
    check_eq(e, 2, "exponent of 0x1000");
    check_eq(sext(hn[0 +: 16], 16), 16384, "normalized entry");
    check_eq(sext(hn[16 +: 16], 16), -8192, "normalized imaginary");
    check_eq(hn[(4*1 + 0)*32 +: 32], 0, "unused column zero");
    check_eq(hn[(4*0 + 1)*32 +: 32], 0, "unused lane zero");
    check_eq(sigma, 5792, "sigma of M=2 e=2");
    check_eq(clamp, 0, "no clamp");
    check_eq(nshift, 4, "noise shift of N = 2^25");
    check_eq(sn, 92681, "sn of N = 2^25");

    m.tone_normalize(h, {4'd0, 12'd4095}, 1, 1, hn, e, sigma, clamp, nshift, sn);
    check_eq(sigma, 131071, "clamped sigma");
    check_eq(clamp, 1, "clamp flag");
    check_eq(nshift, 0, "clamped noise shift");
    check_eq(sn, 131071, "clamped sn");

    // N = 4095 << 22 just below 2^34 keeps n = 0, N = 4095 << 20 takes n = 1
    h[0 +: 16] = 16'h2000;
    m.tone_normalize(h, {4'd0, 12'd4095}, 1, 1, hn, e, sigma, clamp, nshift, sn);
    check_eq(e, 1, "exponent of 0x2000");
    check_eq(clamp, 0, "N just below 2^34 not clamped");
    check_eq(nshift, 0, "noise shift of N just below 2^34");
    check_eq(sigma, 131055, "sigma just below the clamp");
    check_eq(sn, 131055, "sn equals sigma at n = 0");
    h[0 +: 16] = 16'h4000;
    m.tone_normalize(h, {4'd0, 12'd4095}, 1, 1, hn, e, sigma, clamp, nshift, sn);
    check_eq(nshift, 1, "noise shift of N = 4095 << 20");
    check_eq(sigma, 65527, "sigma of N = 4095 << 20");
    check_eq(sn, 131055, "sn of N = 4095 << 20");

    h = '0;
    h[(4*1 + 1)*32 + 16 +: 16] = 16'h8000;
    m.tone_normalize(h, {4'd12, 12'd1}, 2, 2, hn, e, sigma, clamp, nshift, sn);
    check_eq(e, 0, "exponent of full scale");
    check_eq(sext(hn[(4*1 + 1)*32 + 16 +: 16], 16), -32767, "most negative clamped");
    check_eq(sigma, 16, "sigma of M=1 E=12");
    check_eq(nshift, 12, "noise shift at its cap");
    check_eq(sn, 65536, "sn of N = 2^8 at the cap");
    m.tone_normalize(h, {4'd15, 12'd1}, 2, 2, hn, e, sigma, clamp, nshift, sn);
    check_eq(sigma, 5, "sigma of N = 32");
    check_eq(nshift, 12, "noise shift of N = 32");
    check_eq(sn, 23170, "sn below 2^16 under the cap");

    h = '0;
    m.tone_normalize(h, {4'd15, 12'd0}, 4, 4, hn, e, sigma, clamp, nshift, sn);
    check_eq(e, 15, "exponent of zero tone");
    check_eq(sigma, 0, "zero noise");
    check_eq(nshift, 12, "zero noise takes the cap");
    check_eq(sn, 0, "zero noise sn");
    m.tone_normalize(h, {4'd15, 12'd1}, 4, 4, hn, e, sigma, clamp, nshift, sn);
    check_eq(clamp, 1, "zero tone clamps any noise");
    check_eq(nshift, 0, "zero tone noise shift");
  endtask

  // DIAGONAL CHANNEL WITH SIGMA 0
  task automatic test_diagonal(hl_model m);
    int diag[4] = '{16'h4000, 16'h6000, 16'h5000, 16'h7000};
    int perm_want[4] = '{0, 2, 1, 3};
    bit [511:0] h = '0;
    bit [`HL_QGRP_W-1:0] q;
    bit [`HL_RGRP_W-1:0] g;

    for (int c = 0; c < 4; c++) h[(4*c + c)*32 +: 16] = 16'(diag[c]);
    foreach (perm_want[n]) begin
      // n = 7 puts rdiag at the scale of h, n = 12 at 32 times it
      int nshift = (n % 2 == 0) ? 12 : 7;
      m.qr_record(h, 17'd0, 4'(nshift), 17'd0, 4'd5, 4, 1'b0, q, g);
      for (int i = 0; i < 4; i++) begin
        longint rd_value = longint'(g[`HL_RGRP_RDIAG_LSB + `HL_RDIAG_W*i +: `HL_RDIAG_W]);
        longint rinv = longint'(g[`HL_RGRP_RINV_LSB + 28*i +: 28]);
        check_eq(g[`HL_RGRP_PERM_LSB + 2*i +: 2], perm_want[i], $sformatf("diag perm[%0d]", i));
        check_near(rd_value, longint'(diag[perm_want[i]]) << (nshift - 7), 1 << (nshift - 7),
                   $sformatf("diag rdiag[%0d] at n %0d", i, nshift));
        check_near(rinv, rcp(32, 2 * diag[perm_want[i]], 28), rinv / 20000 + 1, $sformatf("diag rinv[%0d]", i));
        check_eq(g[`HL_RGRP_RANK_LSB + i], 0, $sformatf("diag rank[%0d]", i));
        check_eq(g[`HL_RGRP_SINRM_LSB + `HL_SINR_W*i +: `HL_SINR_W], 33'h1_FFFF_FFFF, $sformatf("diag sinr_m[%0d]", i));
        check_eq(g[`HL_RGRP_SINRS_LSB + `HL_SINR_W*i +: `HL_SINR_W], 33'h1_FFFF_FFFF, $sformatf("diag sinr_s[%0d]", i));
        check_eq(g[`HL_RGRP_UNBM_LSB + 24*i +: 24], 65536, $sformatf("diag unb_m[%0d]", i));
        check_eq(g[`HL_RGRP_UNBS_LSB + 24*i +: 24], 65536, $sformatf("diag unb_s[%0d]", i));
        for (int r = 0; r < 4; r++) begin
          longint qre = sext(q[(4*i + r)*36 +: 18], 18);
          longint qim = sext(q[(4*i + r)*36 + 18 +: 18], 18);
          check_near(qre, (r == perm_want[i]) ? 65536 : 0, 2, $sformatf("diag qh[%0d][%0d] re", i, r));
          check_near(qim, 0, 2, $sformatf("diag qh[%0d][%0d] im", i, r));
        end
      end
      for (int k = 0; k < 6; k++) begin
        check_near(sext(g[`HL_RGRP_RTIL_LSB + 54*k +: 27], 27), 0, 4, $sformatf("diag rtil %0d re", k));
        check_near(sext(g[`HL_RGRP_RTIL_LSB + 54*k + 27 +: 27], 27), 0, 4, $sformatf("diag rtil %0d im", k));
        check_near(sext(g[`HL_RGRP_ROFF_LSB + 48*k +: 24], 24), 0, 2 << (nshift - 7), $sformatf("diag roff %0d re", k));
        check_near(sext(g[`HL_RGRP_ROFF_LSB + 48*k + 24 +: 24], 24), 0, 2 << (nshift - 7),
                   $sformatf("diag roff %0d im", k));
      end
      check_eq(g[`HL_RGRP_NINV_LSB +: `HL_NINV_W], 65536, "diag ninv of sn 0");
      check_eq(g[`HL_RGRP_SIGMA_LSB +: 17], 0, "diag sigma");
      check_eq(g[`HL_RGRP_CLAMP_BIT], 0, "diag clamp");
      check_eq(q[`HL_QGRP_EXP_LSB +: 4], 5, "diag exponent");
      check_eq(q[`HL_QGRP_NSHIFT_LSB +: 4], nshift, "diag noise shift");
    end
  endtask

  // NOISE FIELDS OF ONE RECORD
  // sn on its own gives ninv, the sigma field and, with the 2n shift, SINR
  // and unbias of a diagonal channel.
  task automatic test_noise_fields(hl_model m);
    bit [511:0] h = '0;
    bit [`HL_QGRP_W-1:0] q;
    bit [`HL_RGRP_W-1:0] g;
    longint sn_list[5] = '{65536, 92681, 131071, 23170, 70000};
    int     n_list[5] = '{12, 4, 0, 12, 3};

    for (int c = 0; c < 4; c++) h[(4*c + c)*32 +: 16] = 16'h4000;
    foreach (sn_list[t]) begin
      longint sn = sn_list[t];
      int     n = n_list[t];
      longint rinv, s_diag, w, sinr_want, unb_want;
      m.qr_record(h, 17'(sn >> n), 4'(n), 17'(sn), 4'd0, 4, 1'b0, q, g);
      check_eq(g[`HL_RGRP_NINV_LSB +: `HL_NINV_W], rcp(48, max64(sn * sn, longint'(1) << 32), 17),
               $sformatf("ninv of sn %0d", sn));
      check_eq(g[`HL_RGRP_SIGMA_LSB +: `HL_SIGMA_W], sn, $sformatf("sigma field holds sn %0d", sn));
      rinv = longint'(g[`HL_RGRP_RINV_LSB +: 28]);
      s_diag = rnd(sn * rinv, 16);
      w = min64(longint'(1) << (24 + 2 * n), (s_diag * s_diag) >>> 8);
      sinr_want = min64((longint'(1) << 33) - 1, rcp(34 + 2 * n, w, 34) - 1024);
      unb_want = rcp(40, (longint'(1) << 24) - (w >>> (2 * n)), 24);
      check_eq(g[`HL_RGRP_SINRS_LSB +: `HL_SINR_W], sinr_want, $sformatf("sinr_s of sn %0d n %0d", sn, n));
      check_eq(g[`HL_RGRP_UNBS_LSB +: 24], unb_want, $sformatf("unb_s of sn %0d n %0d", sn, n));
    end
    check_eq(g[`HL_RGRP_NINV_LSB +: `HL_NINV_W] != 0, 1, "ninv not zero");
    m.qr_record(h, 17'h1FFFF, 4'd0, 17'h1FFFF, 4'd0, 4, 1'b1, q, g);
    check_eq(g[`HL_RGRP_NINV_LSB +: `HL_NINV_W], 16384, "ninv of the clamped sn");
  endtask

  // CRAFTED RECORD FOR LLR CASES
  function automatic hl_record unit_record(longint sinr);
    hl_record rec = new();
    for (int i = 0; i < 4; i++) begin
      for (int r = 0; r < 4; r++) begin
        rec.qh_re[i][r] = (i == r) ? 65536 : 0;
        rec.qh_im[i][r] = 0;
        rec.rtil_re[i][r] = 0;
        rec.rtil_im[i][r] = 0;
      end
      rec.rdiag[i] = 256;
      rec.rinv[i] = 65536;
      rec.rank[i] = 0;
      rec.sinr_m[i] = sinr;
      rec.sinr_s[i] = sinr;
      rec.unb_m[i] = 65536;
      rec.unb_s[i] = 65536;
      rec.perm[i] = i;
    end
    rec.exp_value = 0;
    rec.nshift = 0;
    rec.ninv = 65536;
    rec.sigma = 0;
    rec.clamp = 0;
    return rec;
  endfunction

  task automatic test_llrs();
    hl_record rec = unit_record(10240);
    int re[4] = '{16384, 5182, 0, 0};
    int im[4] = '{0, -25906, 0, 0};
    bit [383:0] lanes;
    bit sat_in, sat_rot, sat_llr;

    // BPSK at 0.5 with SINR 10
    detect_vector(rec, lanes4(re, im), 1, 1, 2'd0, 12'o0000, 8'h10, 7'd127, lanes, sat_in, sat_rot, sat_llr);
    check_eq(llr_lane(lanes, 0), -20, "BPSK llr at +0.5");
    check_eq(lanes[383:8], 0, "BPSK unused lanes");
    check_eq(sat_llr, 0, "BPSK no clip");

    // BPSK clipped
    detect_vector(rec, lanes4(re, im), 1, 1, 2'd0, 12'o0000, 8'h10, 7'd15, lanes, sat_in, sat_rot, sat_llr);
    check_eq(llr_lane(lanes, 0), -15, "BPSK clipped llr");
    check_eq(sat_llr, 1, "BPSK clip counted");

    // 16-QAM on stream 1 at (0.5, -2.5) in lattice units
    rec.perm[0] = 1;
    rec.perm[1] = 0;
    re[0] = 0;
    re[1] = 16384;
    im[1] = 0;
    re[0] = 5182;
    im[0] = -25906;
    detect_vector(rec, lanes4(re, im), 2, 2, 2'd0, 12'o0020, 8'h10, 7'd127, lanes, sat_in, sat_rot, sat_llr);
    check_eq(llr_lane(lanes, 0), -20, "stream 0 BPSK first");
    check_eq(llr_lane(lanes, 1), -2, "16-QAM I msb");
    check_eq(llr_lane(lanes, 2), -6, "16-QAM I lsb");
    check_eq(llr_lane(lanes, 3), 12, "16-QAM Q msb");
    check_eq(llr_lane(lanes, 4), 2, "16-QAM Q lsb");
    check_eq(lanes[383:40], 0, "16-QAM unused lanes");
    check_eq(sat_in, 0, "no input saturation");

    // saturated input sample
    re[0] = -32768;
    detect_vector(rec, lanes4(re, im), 2, 2, 2'd0, 12'o0020, 8'h10, 7'd127, lanes, sat_in, sat_rot, sat_llr);
    check_eq(sat_in, 1, "input saturation");
    re[0] = 5182;
    re[2] = 32767;
    detect_vector(rec, lanes4(re, im), 2, 2, 2'd0, 12'o0020, 8'h10, 7'd127, lanes, sat_in, sat_rot, sat_llr);
    check_eq(sat_in, 0, "lane above nrx ignored");
  endtask

  // REGISTERS
  task automatic test_registers();
    hl_model m = new(256);
    bit err;
    bit [31:0] d;

    check_eq(rd(m, `HL_REG_ID), 32'h484C4D01, "ID");
    check_eq(rd(m, `HL_REG_CONFIG), (8 << 11) | (16 << 6) | (4 << 3) | 4, "CONFIG 256 tones");
    check_eq(rd(m, `HL_REG_MODE), 0, "MODE reset");
    check_eq(rd(m, `HL_REG_MODULATION), 12'h249, "MODULATION reset");
    check_eq(rd(m, `HL_REG_LLR), 16'h7F10, "LLR reset");
    check_eq(rd(m, `HL_REG_ACT_LLR), 16'h7F10, "ACT_LLR reset");
    check_eq(rd(m, `HL_REG_ACT_MODUL), 12'h249, "ACT_MODULATION reset");
    check_eq(rd(m, `HL_REG_BANK), 0, "BANK reset");

    check_eq(wr(m, `HL_REG_ID, 0), 1, "ID write refused");
    check_eq(wr(m, `HL_REG_BANK, 0), 1, "BANK write refused");
    check_eq(wr(m, `HL_REG_ACT_MODE, 1), 1, "ACT_MODE write refused");
    check_eq(wr(m, 12'h008, 0), 1, "unmapped write");
    m.apb_read(12'h058, d, err);
    check(err && d == 0, "unmapped read");
    m.apb_read(12'h015, d, err);
    check_eq(err, 1, "unaligned read");

    check_eq(wr(m, `HL_REG_MODE, 3), 1, "DET 3 illegal");
    check_eq(rd(m, `HL_REG_MODE), 0, "MODE unchanged");
    check_eq(wr(m, `HL_REG_MODE, 32'h1E), 0, "K-best with K 16 under K_MAX 16");
    check_eq(rd(m, `HL_REG_MODE), 5'h1E, "K-best mode read");
    check_eq(wr(m, `HL_REG_MODE, 0), 0, "MODE back to MMSE");
    begin
      hl_model narrow = new(256, 8);
      check_eq(rd(narrow, `HL_REG_CONFIG), (8 << 11) | (8 << 6) | (4 << 3) | 4, "CONFIG K_MAX 8");
      check_eq(wr(narrow, `HL_REG_MODE, 32'h06), 0, "K 8 under K_MAX 8");
      check_eq(wr(narrow, `HL_REG_MODE, 32'h0A), 1, "K 12 above K_MAX 8");
      check_eq(wr(narrow, `HL_REG_MODE, 32'h18), 1, "KSEL checked under MMSE");
      check_eq(wr(narrow, `HL_REG_MODE, 32'h10, 4'b0000), 0, "no strobes keep a legal KSEL");
      check_eq(rd(narrow, `HL_REG_MODE), 5'h06, "MODE kept after refusals");
    end
    check_eq(wr(m, `HL_REG_MODE, 32'hFFFF_FF1D), 0, "MODE write");
    check_eq(rd(m, `HL_REG_MODE), 5'h1D, "MODE reserved bits");
    check_eq(wr(m, `HL_REG_MODE, 32'h0000_0002, 4'b0000), 0, "MODE write without strobes");
    check_eq(rd(m, `HL_REG_MODE), 5'h1D, "MODE kept without strobes");
    check_eq(wr(m, `HL_REG_MODULATION, 12'o7000), 1, "modulation 7 illegal");
    check_eq(wr(m, `HL_REG_MODULATION, 32'h0000_0E00, 4'b0010), 1, "modulation 7 through strobe");
    check_eq(wr(m, `HL_REG_MODULATION, 12'o6543), 0, "modulation write");
    check_eq(rd(m, `HL_REG_MODULATION), 12'o6543, "modulation read");
    check_eq(wr(m, `HL_REG_LLR, 32'h0000_0020), 1, "CLIP 0 illegal");
    check_eq(wr(m, `HL_REG_LLR, 32'h0000_0020, 4'b0001), 0, "SCALE byte write");
    check_eq(rd(m, `HL_REG_LLR), 16'h7F20, "SCALE byte read");

    check_eq(wr(m, `HL_REG_CTRL, 1), 0, "COMMIT");
    check_eq(rd(m, `HL_REG_CTRL), 1, "armed reads 1");
    check_eq(wr(m, `HL_REG_MODE, 0), 1, "MODE refused while armed");
    check_eq(wr(m, `HL_REG_LLR, 16'h7F10), 1, "LLR refused while armed");
    check_eq(wr(m, `HL_REG_MODULATION, 0, 4'b0000), 1, "MODULATION refused while armed");
    check_eq(m.rx_is_tree(rx_user(0, 1, 0, 0)), 0, "linear class");
    check_eq(wr(m, `HL_REG_CTRL, 2), 0, "CANCEL");
    check_eq(rd(m, `HL_REG_CTRL), 0, "disarmed");
    check_eq(wr(m, `HL_REG_CTRL, 3), 0, "COMMIT with CANCEL");
    check_eq(rd(m, `HL_REG_CTRL), 0, "CANCEL wins");
    check_eq(rd(m, `HL_REG_ACT_MODE), 0, "active mode untouched");

    check_eq(wr(m, `HL_REG_IRQ_ENABLE, 32'hFFFF_FFFF), 0, "IRQ_ENABLE write");
    check_eq(rd(m, `HL_REG_IRQ_ENABLE), 32'hFFF, "IRQ_ENABLE width");
    check_eq(wr(m, `HL_REG_SWAP_WAIT, 32'h1234_5678, 4'b0010), 0, "SWAP_WAIT byte write");
    check_eq(rd(m, `HL_REG_SWAP_WAIT), 32'h5600, "SWAP_WAIT byte read");

    // STATUS AND COUNTERS THROUGH ERROR VECTORS
    m.rx_beat('0, rx_user(3, 1, 0, 2), 1'b1, bank_reg(0, 0, 0, 0));
    m.rx_beat('0, rx_user(300, 0, 0, 2), 1'b0, bank_reg(0, 0, 0, 0));
    check_eq(rd(m, `HL_REG_CNT_ERR_VEC), 2, "ERR_VEC count");
    check_eq(rd(m, `HL_REG_STATUS), 32'h10, "RX_ERR_VEC status");
    check_eq(wr(m, `HL_REG_STATUS, 32'h10, 4'b0010), 0, "STATUS write wrong byte");
    check_eq(rd(m, `HL_REG_STATUS), 32'h10, "STATUS kept");
    check_eq(wr(m, `HL_REG_STATUS, 32'h10), 0, "STATUS clear");
    check_eq(rd(m, `HL_REG_STATUS), 0, "STATUS cleared");
    check_eq(wr(m, `HL_REG_CNT_ERR_VEC, 32'h0, 4'b0000), 0, "counter clear");
    check_eq(rd(m, `HL_REG_CNT_ERR_VEC), 0, "counter cleared");
    check_eq(m.expected_count(), 2, "two error vectors expected");

    // ARMED SET TAKEN AT SOP
    void'(wr(m, `HL_REG_MODE, 1));
    void'(wr(m, `HL_REG_MODULATION, 12'o0022));
    void'(wr(m, `HL_REG_CTRL, 1));
    m.rx_beat('0, rx_user(1, 0, 0, 2), 1'b1, bank_reg(0, 0, 0, 0));
    check_eq(rd(m, `HL_REG_ACT_MODE), 0, "no sop, active kept");
    m.rx_beat('0, rx_user(1, 1, 0, 2), 1'b0, bank_reg(0, 0, 0, 0));
    check_eq(rd(m, `HL_REG_ACT_MODE), 1, "sop applies armed MODE");
    check_eq(rd(m, `HL_REG_ACT_MODUL), 12'o0022, "sop applies armed MODULATION");
    check_eq(rd(m, `HL_REG_ACT_LLR), 16'h7F20, "sop applies armed LLR");
    check_eq(rd(m, `HL_REG_CTRL), 0, "sop disarms");
    check_eq(rd(m, `HL_REG_STATUS), 32'h10, "sop after tlast raises no flag");
    m.rx_beat('0, rx_user(2, 1, 0, 2), 1'b0, bank_reg(0, 0, 0, 0));
    check_eq(rd(m, `HL_REG_STATUS), 32'h50, "sop inside a symbol raises RX_FLAG");

    m.reset();
    check_eq(rd(m, `HL_REG_ACT_MODE), 0, "reset active mode");
    check_eq(rd(m, `HL_REG_SWAP_WAIT), 0, "reset SWAP_WAIT");
    check_eq(m.expected_count(), 0, "reset drops vectors");
  endtask

  // PENDING SET AGAINST SOP
  // Pending MODE, MODULATION, LLR, then the active three, then CTRL.
  function automatic void check_sets(hl_model m, bit [31:0] expected[7], string what);
    bit [11:0] addr[7] = '{`HL_REG_MODE, `HL_REG_MODULATION, `HL_REG_LLR, `HL_REG_ACT_MODE, `HL_REG_ACT_MODUL,
                           `HL_REG_ACT_LLR, `HL_REG_CTRL};
    string name[7] = '{"MODE", "MODULATION", "LLR", "ACT_MODE", "ACT_MODULATION", "ACT_LLR", "CTRL"};
    foreach (addr[i]) check_eq(rd(m, addr[i]), expected[i], $sformatf("%s: %s", what, name[i]));
  endfunction

  // One cycle with only a register write.
  function automatic bit write_cycle(hl_model m, bit [11:0] addr, bit [31:0] d, bit [3:0] strb = 4'hF);
    m.begin_cycle();
    return wr(m, addr, d, strb);
  endfunction

  // Free banks, so every beat is an error vector, which still takes the armed set.
  function automatic void sop_beat(hl_model m);
    m.rx_beat('0, rx_user(5, 1, 0, 3), 1'b1, bank_reg(0, 0, 0, 0));
  endfunction

  task automatic test_pending_set();
    bit [11:0] addr[3] = '{`HL_REG_MODE, `HL_REG_MODULATION, `HL_REG_LLR};
    bit [31:0] first[3] = '{32'h01, 12'o0022, 16'h7F20};
    bit [31:0] second[3] = '{32'h1E, 12'o6543, 16'h3F08};
    hl_model m;

    // write while armed, no sop
    m = new(256);
    foreach (addr[i]) check_eq(write_cycle(m, addr[i], first[i]), 0, "pending write");
    check_eq(write_cycle(m, `HL_REG_CTRL, 1), 0, "COMMIT");
    foreach (addr[i]) begin
      check_eq(write_cycle(m, addr[i], second[i]), 1, "write while armed");
      check_eq(write_cycle(m, addr[i], second[i], 4'b0000), 1, "write while armed, no strobes");
    end
    check_sets(m, '{first[0], first[1], first[2], 0, 12'h249, 16'h7F10, 1}, "armed, no sop");

    // write in the cycle of a sop that takes the set, either order of calls
    foreach (addr[i])
      for (int write_first = 0; write_first < 2; write_first++) begin
        bit err;
        m = new(256);
        foreach (addr[j]) void'(write_cycle(m, addr[j], first[j]));
        void'(write_cycle(m, `HL_REG_CTRL, 1));
        m.begin_cycle();
        if (write_first) err = wr(m, addr[i], second[i]);
        sop_beat(m);
        if (!write_first) err = wr(m, addr[i], second[i]);
        check_eq(err, 1, $sformatf("write 0x%03x in the sop cycle", addr[i]));
        check_sets(m, '{first[0], first[1], first[2], first[0], first[1], first[2], 0}, "sop cycle write refused");

        check_eq(write_cycle(m, addr[i], second[i]), 0, "write in the cycle after the sop");
        check_eq(rd(m, addr[i]), second[i], "write after the sop taken");
        check_eq(rd(m, addr[i] + 12'h00C), first[i], "active kept after the sop");
        check_eq(m.inconsistencies, 0, "sop cycle bank story");
      end

    // write in a sop cycle with the set disarmed at its start
    m = new(256);
    foreach (addr[i]) begin
      m.begin_cycle();
      sop_beat(m);
      check_eq(wr(m, addr[i], first[i]), 0, "write in a sop cycle, disarmed");
    end
    check_sets(m, '{first[0], first[1], first[2], 0, 12'h249, 16'h7F10, 0}, "disarmed sop cycle");

    // COMMIT in the cycle of a sop, set disarmed at its start
    m = new(256);
    void'(write_cycle(m, `HL_REG_MODE, 32'h02));
    m.begin_cycle();
    check_eq(m.rx_is_tree(rx_user(5, 1, 0, 3)), 0, "sop class from the active mode");
    sop_beat(m);
    check_eq(wr(m, `HL_REG_CTRL, 1), 0, "COMMIT in a sop cycle");
    check_sets(m, '{2, 12'h249, 16'h7F10, 0, 12'h249, 16'h7F10, 1}, "COMMIT arms for the next sop");
    m.begin_cycle();
    check_eq(m.rx_is_tree(rx_user(5, 1, 0, 3)), 1, "sop class from the armed mode");
    sop_beat(m);
    check_sets(m, '{2, 12'h249, 16'h7F10, 2, 12'h249, 16'h7F10, 0}, "next sop takes the set");

    // COMMIT in the cycle of a sop, set armed at its start
    m = new(256);
    foreach (addr[i]) void'(write_cycle(m, addr[i], first[i]));
    void'(write_cycle(m, `HL_REG_CTRL, 1));
    m.begin_cycle();
    sop_beat(m);
    check_eq(wr(m, `HL_REG_CTRL, 1), 0, "COMMIT in the sop cycle");
    check_sets(m, '{first[0], first[1], first[2], first[0], first[1], first[2], 1}, "sop takes, COMMIT rearms");
    check_eq(write_cycle(m, `HL_REG_MODE, second[0]), 1, "rearmed set refuses writes");
    m.begin_cycle();
    sop_beat(m);
    check_sets(m, '{first[0], first[1], first[2], first[0], first[1], first[2], 0}, "second sop disarms");

    // CANCEL, alone or with COMMIT, in the cycle of a sop that takes the set
    for (int both = 0; both < 2; both++) begin
      m = new(256);
      foreach (addr[i]) void'(write_cycle(m, addr[i], first[i]));
      void'(write_cycle(m, `HL_REG_CTRL, 1));
      m.begin_cycle();
      sop_beat(m);
      check_eq(wr(m, `HL_REG_CTRL, both ? 3 : 2), 0, "CANCEL in the sop cycle");
      check_sets(m, '{first[0], first[1], first[2], first[0], first[1], first[2], 0}, "sop takes, CANCEL disarms");
    end

    // caller without begin_cycle, every call a cycle of its own
    m = new(256);
    foreach (addr[i]) void'(wr(m, addr[i], first[i]));
    void'(wr(m, `HL_REG_CTRL, 1));
    check_eq(wr(m, `HL_REG_MODE, second[0]), 1, "write while armed, no cycles");
    sop_beat(m);
    foreach (addr[i]) check_eq(wr(m, addr[i], second[i]), 0, "write after the sop, no cycles");
    check_sets(m, '{second[0], second[1], second[2], first[0], first[1], first[2], 0}, "no cycles");
    void'(wr(m, `HL_REG_CTRL, 1));
    sop_beat(m);
    check_eq(wr(m, `HL_REG_CTRL, 1), 0, "COMMIT after the sop, no cycles");
    check_sets(m, '{second[0], second[1], second[2], second[0], second[1], second[2], 1}, "COMMIT after the sop");
  endtask

  // CHANNEL SET WITH ONE STREAM
  task automatic send_siso(hl_model m, int id, int tones[$], bit discard, bit [15:0] breg);
    int re[4] = '{16384, 0, 0, 0};
    int im[4] = '{0, 0, 0, 0};
    int b = (breg[2:0] == 0) ? 0 : 1;
    foreach (tones[t]) begin
      m.csi_beat(lanes4(re, im), csi_user(tones[t], 16'h4FFF, 1, 1, id, discard && t == 0),
                 t == tones.size() - 1, breg);
      breg[8*b +: 8] = {4'(id), 4'd1};
    end
  endtask

  task automatic expect_beat(hl_model m, bit err, bit sop, int tone, bit last, string what);
    bit [383:0] d;
    bit [12:0]  u;
    bit         l;
    check(m.pop_expected(d, u, l), {what, ": beat present"});
    check_eq(u[12], err, {what, ": err"});
    check_eq(u[11], sop, {what, ": sop"});
    check_eq(u[10:0], tone, {what, ": tone"});
    check_eq(l, last, {what, ": last"});
    if (err) check_eq(d == 0, 1, {what, ": error lanes zero"});
    else check(d != 0, {what, ": lanes carry LLRs"});
  endtask

  // BANK RULES
  task automatic test_banks();
    hl_model m = new();
    int y[4] = '{8000, 0, 0, 0};
    int z[4] = '{0, 0, 0, 0};
    bit [127:0] data = lanes4(y, z);

    send_siso(m, 3, '{0, 1}, 0, bank_reg(0, 0, 0, 0));
    check_eq(rd(m, `HL_REG_BANK), bank_reg(2, 3, 0, 0), "set 3 ready in bank 0");

    // rule 2, rule 1, unwritten tone, rule 4
    m.rx_beat(data, rx_user(0, 1, 1, 3), 1'b0, bank_reg(2, 3, 0, 0));
    m.rx_beat(data, rx_user(2, 0, 0, 3), 1'b0, bank_reg(3, 3, 0, 0));
    m.rx_beat(data, rx_user(1, 0, 1, 3), 1'b1, bank_reg(3, 3, 0, 0));
    m.rx_beat(data, rx_user(0, 0, 0, 5), 1'b1, bank_reg(3, 3, 0, 0));
    expect_beat(m, 0, 1, 0, 0, "rule 2");
    expect_beat(m, 1, 0, 2, 0, "unwritten tone");
    expect_beat(m, 0, 0, 1, 1, "rule 1");
    expect_beat(m, 1, 0, 0, 1, "rule 4");
    check_eq(rd(m, `HL_REG_STATUS), (1 << `HL_ST_RX_ERR_VEC) | (1 << `HL_ST_RX_FLAG), "swap inside symbol");
    check_eq(rd(m, `HL_REG_CNT_ERR_VEC), 2, "two error vectors");
    check_eq(rd(m, `HL_REG_BANK), bank_reg(3, 3, 0, 0), "bank 0 reading");
    void'(wr(m, `HL_REG_STATUS, 32'h7FF));

    // second set into bank 1, swap drains bank 0
    send_siso(m, 4, '{0}, 0, bank_reg(3, 3, 0, 0));
    m.rx_beat(data, rx_user(0, 0, 0, 4), 1'b1, bank_reg(3, 3, 2, 4));
    check_eq(rd(m, `HL_REG_BANK), bank_reg(0, 3, 3, 4), "bank 1 reading, bank 0 drained");
    expect_beat(m, 0, 0, 0, 1, "rule 2 without swap flag");

    // older ready set freed during a rule-3 wait that gives up on time
    void'(wr(m, `HL_REG_SWAP_WAIT, 5));
    send_siso(m, 6, '{0}, 0, bank_reg(0, 3, 3, 4));
    m.rx_beat(data, rx_user(0, 1, 1, 7), 1'b1, bank_reg(2, 6, 3, 4));
    expect_beat(m, 1, 1, 0, 1, "rule 3 gives up");
    check_eq(rd(m, `HL_REG_STATUS),
             (1 << `HL_ST_RX_ERR_VEC) | (1 << `HL_ST_SET_DISCARD) | (1 << `HL_ST_SWAP_GIVEUP), "rule 3 status");
    check_eq(rd(m, `HL_REG_BANK), bank_reg(0, 6, 3, 4), "older set freed");
    check_eq(m.inconsistencies, 0, "bank story consistent");
    void'(wr(m, `HL_REG_STATUS, 32'h7FF));

    // discard frees the ready set, not the one swapped in this cycle
    send_siso(m, 8, '{0}, 0, bank_reg(0, 6, 3, 4));
    m.rx_beat(data, rx_user(0, 1, 0, 8), 1'b1, bank_reg(2, 8, 3, 4));
    m.quiet = 1;
    send_siso(m, 9, '{0}, 1, bank_reg(2, 8, 3, 4));
    check_eq(m.inconsistencies, 1, "claim without a free bank noticed");
    m.inconsistencies = 0;
    check_eq(rd(m, `HL_REG_STATUS), 0, "swap in the discard cycle keeps its bank");
    m.reset();

    send_siso(m, 1, '{0}, 0, bank_reg(0, 0, 0, 0));
    m.rx_beat(data, rx_user(0, 1, 0, 1), 1'b1, bank_reg(2, 1, 0, 0));
    send_siso(m, 2, '{0}, 0, bank_reg(3, 1, 0, 0));
    send_siso(m, 3, '{5}, 1, bank_reg(3, 1, 2, 2));
    check_eq(m.inconsistencies, 1, "no free bank for set 3");
    m.inconsistencies = 0;
    m.quiet = 0;
    m.reset();

    send_siso(m, 1, '{0}, 0, bank_reg(0, 0, 0, 0));
    send_siso(m, 2, '{0}, 0, bank_reg(2, 1, 0, 0));
    m.rx_beat(data, rx_user(0, 1, 1, 1), 1'b1, bank_reg(2, 1, 2, 2));
    send_siso(m, 5, '{0}, 1, bank_reg(3, 1, 0, 2));
    check_eq(rd(m, `HL_REG_STATUS), 1 << `HL_ST_SET_DISCARD, "ready set freed while discard waited");
    check_eq(rd(m, `HL_REG_BANK), bank_reg(3, 1, 2, 5), "set 5 in bank 1");
    check_eq(m.inconsistencies, 0, "discard story consistent");
    m.reset();

    // discard in the cycle of a swap
    send_siso(m, 1, '{0}, 0, bank_reg(0, 0, 0, 0));
    m.rx_beat(data, rx_user(0, 1, 1, 1), 1'b1, bank_reg(2, 1, 0, 0));
    send_siso(m, 2, '{0}, 1, bank_reg(2, 1, 0, 0));
    check_eq(rd(m, `HL_REG_STATUS), 0, "no ready set left to discard");
    check_eq(rd(m, `HL_REG_BANK), bank_reg(3, 1, 2, 2), "swap kept bank 0");
    check_eq(m.inconsistencies, 0, "same-cycle story consistent");
  endtask

  // CHANNEL FRAMING
  task automatic test_framing();
    hl_model m = new(256);
    int re[4] = '{12000, 0, 0, 0};
    int im[4] = '{0, 0, 0, 0};
    bit [127:0] d = lanes4(re, im);
    bit [15:0] breg = bank_reg(0, 0, 0, 0);
    int written[$];

    // nss 2, nrx 1: CSI_NRX on the set
    m.csi_beat(d, csi_user(0, 16'h1, 2, 1, 7, 0), 0, breg);
    breg = bank_reg(1, 7, 0, 0);
    m.csi_beat(d, csi_user(0, 16'h1, 2, 1, 7, 0), 0, breg);
    status_then_clear(m, 1 << `HL_ST_CSI_NRX, "nrx below nss");

    // tone index changes before the tone is complete
    m.csi_beat(d, csi_user(1, 16'h1, 2, 1, 7, 0), 0, breg);
    m.csi_beat(d, csi_user(2, 16'h1, 2, 1, 7, 0), 0, breg);
    m.csi_beat(d, csi_user(2, 16'h1, 2, 1, 7, 0), 0, breg);
    status_then_clear(m, 1 << `HL_ST_CSI_TONE, "tone change");

    // geometry change inside the set, taken with the set's values
    m.csi_beat(d, csi_user(3, 16'h1, 1, 4, 7, 0), 0, breg);
    m.csi_beat(d, csi_user(3, 16'h1, 3, 2, 9, 0), 0, breg);
    status_then_clear(m, 1 << `HL_ST_CSI_FRAME, "geometry change");

    // out-of-range tone, then tlast inside a tone
    m.csi_beat(d, csi_user(300, 16'h1, 2, 1, 7, 0), 0, breg);
    m.csi_beat(d, csi_user(300, 16'h1, 2, 1, 7, 0), 0, breg);
    m.csi_beat(d, csi_user(4, 16'h1, 2, 1, 7, 0), 1, breg);
    check_eq(rd(m, `HL_REG_STATUS), (1 << `HL_ST_CSI_RANGE) | (1 << `HL_ST_CSI_FRAME), "range and tlast");
    check_eq(rd(m, `HL_REG_BANK), bank_reg(2, 7, 0, 0), "set closed");

    // tones 0, 2 and 3 written; 1, 4 and 300 not
    for (int t = 0; t < 6; t++)
      m.rx_beat(d, rx_user((t == 5) ? 300 : t, t == 0, 0, 7), 1'b0, bank_reg((t == 0) ? 2 : 3, 7, 0, 0));
    expect_beat(m, 0, 1, 0, 0, "tone 0 written");
    expect_beat(m, 1, 0, 1, 0, "tone 1 dropped");
    expect_beat(m, 0, 0, 2, 0, "tone 2 written");
    expect_beat(m, 0, 0, 3, 0, "tone 3 written");
    expect_beat(m, 1, 0, 4, 0, "tone 4 dropped");
    expect_beat(m, 1, 0, 300, 0, "tone 300 out of range");
    check_eq(m.inconsistencies, 0, "framing bank story");
  endtask

  // REDUCED BUILD
  task automatic send_set(hl_model m, int id, int nss, int nrx, int tones[$], bit [15:0] breg, int seed,
                          int cut = -1);
    int b = (breg[2:0] == 0) ? 0 : 1;
    int beats = tones.size() * nss;
    for (int n = 0; n < beats; n++) begin
      int re[4], im[4];
      for (int r = 0; r < 4; r++) begin
        re[r] = ((seed * 7919 + n * 104729 + r * 1299709) % 24001) - 12000;
        im[r] = ((seed * 6271 + n * 7561 + r * 3571) % 24001) - 12000;
      end
      m.csi_beat(lanes4(re, im), csi_user(tones[n / nss], 16'h7100, nss, nrx, id, 0),
                 n == beats - 1 || n == cut, breg);
      breg[8*b +: 8] = {4'(id), 4'd1};
      if (n == cut) break;
    end
  endtask

  // STATUS as expected, then every status bit cleared.
  function automatic void status_then_clear(hl_model m, longint expected, string what);
    check_eq(rd(m, `HL_REG_STATUS), expected, what);
    void'(wr(m, `HL_REG_STATUS, 32'h7FF));
  endfunction

  // The same detector det, modulation 12'o0032 and enable on both models.
  function automatic void enable_both(hl_model a, hl_model b, int det);
    void'(wr(a, `HL_REG_MODE, det));
    void'(wr(b, `HL_REG_MODE, det));
    void'(wr(a, `HL_REG_MODULATION, 12'o0032));
    void'(wr(b, `HL_REG_MODULATION, 12'o0032));
    void'(wr(a, `HL_REG_CTRL, 1));
    void'(wr(b, `HL_REG_CTRL, 1));
  endfunction

  task automatic test_build_sizes();
    hl_model reduced = new(256, 4, 2, 2);
    hl_model full = new(256, 4);
    int y[4] = '{9000, -7000, 3000, 500};
    int z[4] = '{-2000, 4000, 11000, -6000};
    bit [127:0] data = lanes4(y, z);
    bit [383:0] d_reduced, d_full;
    bit [12:0]  u_reduced, u_full;
    bit         l_reduced, l_full;
    bit [15:0]  geom = 1 << `HL_ST_CSI_GEOM;

    check_eq(rd(reduced, `HL_REG_CONFIG), (8 << 11) | (4 << 6) | (2 << 3) | 2, "reduced CONFIG");
    check_eq(wr(reduced, `HL_REG_MODE, 32'h02), 0, "reduced K 4 legal");
    check_eq(wr(reduced, `HL_REG_MODE, 32'h06), 1, "reduced K 8 above K_MAX");
    check_eq(rd(reduced, `HL_REG_MODE), 2, "reduced MODE kept");
    void'(wr(reduced, `HL_REG_MODE, 0));
    begin
      hl_model three = new(2048, 16, 3, 4);
      check_eq(rd(three, `HL_REG_CONFIG), (11 << 11) | (16 << 6) | (4 << 3) | 3, "CONFIG of three streams");
      check_eq(three.inconsistencies, 0, "three streams, four lanes is a legal build");
    end

    // nss 3 above MAX_STREAMS: framed, bank ready, nothing written
    send_set(reduced, 5, 3, 3, '{10, 11}, bank_reg(0, 0, 0, 0), 1);
    check_eq(rd(reduced, `HL_REG_STATUS), geom, "nss 3 sets CSI_GEOM");
    check_eq(rd(reduced, `HL_REG_BANK), bank_reg(2, 5, 0, 0), "geometry set ready in bank 0");
    check_eq(reduced.banks[0].q.num(), 0, "geometry set writes no tone");
    check_eq(rd(reduced, `HL_REG_CNT_RANK) + rd(reduced, `HL_REG_CNT_CLAMP), 0, "unwritten tones not counted");
    send_set(full, 5, 3, 3, '{10, 11}, bank_reg(0, 0, 0, 0), 1);
    check_eq(rd(full, `HL_REG_STATUS), 0, "nss 3 legal at full size");
    check_eq(full.banks[0].q.num(), 2, "full size writes both tones");

    // every vector reading it is an error vector
    reduced.rx_beat(data, rx_user(10, 1, 1, 5), 1'b0, bank_reg(2, 5, 0, 0));
    reduced.rx_beat(data, rx_user(11, 0, 0, 5), 1'b1, bank_reg(3, 5, 0, 0));
    expect_beat(reduced, 1, 1, 10, 0, "geometry set tone 10");
    expect_beat(reduced, 1, 0, 11, 1, "geometry set tone 11");
    check_eq(rd(reduced, `HL_REG_CNT_ERR_VEC), 2, "geometry error vectors counted");
    check_eq(rd(reduced, `HL_REG_STATUS), geom | (1 << `HL_ST_RX_ERR_VEC), "geometry error vector status");
    check_eq(rd(reduced, `HL_REG_BANK), bank_reg(3, 5, 0, 0), "geometry set reading");
    void'(wr(reduced, `HL_REG_STATUS, 32'hFFF));

    // nrx 3 alone, with tone framing by the set's own nss
    send_set(reduced, 6, 2, 3, '{20, 21, 22}, bank_reg(3, 5, 0, 0), 2, 4);
    check_eq(rd(reduced, `HL_REG_STATUS), geom | (1 << `HL_ST_CSI_FRAME), "nrx 3 sets CSI_GEOM, tlast in tone");
    check_eq(rd(reduced, `HL_REG_BANK), bank_reg(3, 5, 2, 6), "cut geometry set ready in bank 1");
    check_eq(reduced.banks[1].q.num(), 0, "cut geometry set writes no tone");
    reduced.rx_beat(data, rx_user(20, 1, 0, 6), 1'b1, bank_reg(3, 5, 2, 6));
    expect_beat(reduced, 1, 1, 20, 1, "nrx geometry set tone 20");
    check_eq(rd(reduced, `HL_REG_BANK), bank_reg(0, 5, 3, 6), "swap to the geometry set");
    void'(wr(reduced, `HL_REG_STATUS, 32'hFFF));

    // nss 4 with nrx 1 and an out-of-range tone: all checks still apply
    send_set(reduced, 7, 4, 1, '{300, 30}, bank_reg(0, 5, 3, 6), 3);
    check_eq(rd(reduced, `HL_REG_STATUS),
             geom | (1 << `HL_ST_CSI_NRX) | (1 << `HL_ST_CSI_RANGE), "geometry, nrx and range together");
    check_eq(reduced.banks[0].q.num(), 0, "nss 4 set writes no tone");
    void'(wr(reduced, `HL_REG_STATUS, 32'hFFF));
    check_eq(reduced.inconsistencies, 0, "reduced bank story");

    // within the limits both builds give the same beats
    reduced.reset();
    full.reset();
    for (int det = 0; det < 3; det++) begin
      enable_both(reduced, full, det);
      for (int nrx = 1; nrx <= 2; nrx++) begin
        int id = 2 * det + nrx;
        send_set(reduced, id, 2, nrx, '{1, 2, 255}, bank_reg(0, 0, 0, 0), id);
        send_set(full, id, 2, nrx, '{1, 2, 255}, bank_reg(0, 0, 0, 0), id);
        foreach (y[k]) begin
          int tone = (k == 3) ? 255 : 1 + (k % 2);
          reduced.rx_beat(lanes4(y, z) >> (8 * k), rx_user(tone, k == 0, k == 0, id), k == 3,
                        bank_reg((k == 0) ? 2 : 3, id, 0, 0));
          full.rx_beat(lanes4(y, z) >> (8 * k), rx_user(tone, k == 0, k == 0, id), k == 3,
                       bank_reg((k == 0) ? 2 : 3, id, 0, 0));
        end
        while (reduced.pop_expected(d_reduced, u_reduced, l_reduced)) begin
          check(full.pop_expected(d_full, u_full, l_full), "full build has the beat");
          check(d_reduced == d_full && u_reduced == u_full && l_reduced == l_full,
                $sformatf("reduced beat equals full beat, det %0d nrx %0d", det, nrx));
          check_eq(u_reduced[12], 0, "in-limit vector detected");
        end
        check_eq(full.expected_count(), 0, "no extra full-size beat");
        reduced.reset();
        full.reset();
        enable_both(reduced, full, det);
      end
    end
    check_eq(rd(reduced, `HL_REG_STATUS) & geom, 0, "no CSI_GEOM within the limits");
    check_eq(reduced.inconsistencies + full.inconsistencies, 0, "in-limit bank story");
  endtask

  // QR RECONSTRUCTION
  task automatic test_reconstruction(int trials);
    hl_model m = new();
    int worst = 0;
    real worst_err = 0.0, worst_q = 0.0;
    for (int t = 0; t < trials; t++) begin
      bit [511:0] h_raw, h_norm;
      bit [3:0]   e, nshift;
      bit [16:0]  sigma, sn;
      bit         clamp;
      bit [`HL_QGRP_W-1:0] q;
      bit [`HL_RGRP_W-1:0] g;
      int         nss = 1 + $urandom_range(0, 3);
      int         nrx = 1 + $urandom_range(0, 3);
      int         amp = (t % 7 == 0) ? 400 : 32767;
      hl_qr_work  qr = new();

      for (int k = 0; k < 32; k++) h_raw[16*k +: 16] = 16'($signed($urandom_range(0, 2 * amp)) - amp);
      m.tone_normalize(h_raw, {4'($urandom_range(0, 15)), 12'($urandom_range(0, 4095))}, nss, nrx,
                       h_norm, e, sigma, clamp, nshift, sn);
      if (t % 3 == 0) begin
        sigma = 0;
        sn = 0;
        nshift = `HL_NSHIFT_MAX;
      end
      if (t % 5 == 0) begin
        nss = 4;
        for (int k = 0; k < 32; k++) h_norm[16*k +: 16] = $urandom_range(0, 1) ? 16'sd32767 : -16'sd32767;
        sigma = 17'h1FFFF;
        sn = 17'h1FFFF;
        nshift = 0;
      end
      qr.run(h_norm, longint'(sigma), nss);
      m.qr_record(h_norm, sigma, nshift, sn, e, nss, clamp, q, g);

      for (int i = 0; i < 4; i++) begin
        check_eq(g[`HL_RGRP_PERM_LSB + 2*i +: 2], qr.perm[i], "record perm");
        check(qr.ar[i][qr.perm[i]] >= 0 && qr.ai[i][qr.perm[i]] == 0, "real non-negative diagonal");
        for (int j = 0; j < i; j++)
          check(qr.ar[i][qr.perm[j]] == 0 && qr.ai[i][qr.perm[j]] == 0, "zero below diagonal");
        if (i < nss) check(qr.perm[i] < nss, "present columns first");
      end

      for (int r = 0; r < 4; r++)
        for (int j = 0; j < 4; j++) begin
          real want_re = $itor(sext(h_norm[(4*qr.perm[j] + r)*32 +: 16], 16)) / 32768.0;
          real want_im = $itor(sext(h_norm[(4*qr.perm[j] + r)*32 + 16 +: 16], 16)) / 32768.0;
          real got_re = 0.0, got_im = 0.0, rec_re = 0.0, rec_im = 0.0, err;
          for (int i = 0; i <= j; i++) begin
            real qre = $itor(qr.br[i][r]) / 4194304.0, qim = $itor(qr.bi[i][r]) / 4194304.0;
            real rre = $itor(qr.ar[i][qr.perm[j]]) / 4194304.0, rim = $itor(qr.ai[i][qr.perm[j]]) / 4194304.0;
            real sre = $itor(sext(q[(4*i + r)*36 +: 18], 18)) / 65536.0;
            real sim = $itor(sext(q[(4*i + r)*36 + 18 +: 18], 18)) / 65536.0;
            got_re += qre * rre + qim * rim;
            got_im += qre * rim - qim * rre;
            rec_re += sre * rre + sim * rim;
            rec_im += sre * rim - sim * rre;
          end
          err = (got_re - want_re) * (got_re - want_re) + (got_im - want_im) * (got_im - want_im);
          if (err > worst_err) worst_err = err;
          err = (rec_re - want_re) * (rec_re - want_re) + (rec_im - want_im) * (rec_im - want_im);
          if (err > worst_q) worst_q = err;
        end
    end
    $display("reconstruction: worst |H P - Q^H R| %e (working), %e (record qh)", $sqrt(worst_err), $sqrt(worst_q));
    check($sqrt(worst_err) < 1.0 / 4096.0, "reconstruction within 2^-12 with working values");
    check($sqrt(worst_q) < 1.0 / 4096.0, "reconstruction within 2^-12 with record qh");
  endtask

  // TREE ARITHMETIC
  task automatic test_tree_arith();
    check_eq(tree_distance(100, 64, 1), 6336, "distance in Q.14");
    check_eq(tree_dq(100, 64, 1), 99, "dq rounds half up");
    check_eq(tree_term(100, 64, 1), 38, "partial term");
    check_eq(tree_dq(longint'(1) << 22, 0, 1), 32767, "dq limited");
    check_eq(tree_term(longint'(1) << 22, 0, 1), 4194048, "largest term below 2^22");
    check_eq(tree_term(-(longint'(1) << 23) + 1, longint'(1) << 28, 63), 4194048, "term of the far corner");
    check_eq(tree_residual(1000, 0), 1000, "root residual is yr");
    check_eq(tree_residual(-5, 31), -5, "residual rounds half up");
    check_eq(tree_residual(-5, 33), -6, "residual rounds down");
    check_eq(tree_residual(0, -(longint'(1) << 29) - 100), (1 << 23) - 1, "residual saturates");
    check_eq(tree_accumulate((1 << 22) - 10, 100), (1 << 22) - 1, "metric limited");
    check_eq(tree_accumulate(1000, 24), 1024, "metric sum");
    check_eq(tree_half_spacing(256, 0), 16384, "g of one noise unit, BPSK");
    check_eq(tree_half_spacing((1 << 23) - 1, 0), (1 << 29) - 64, "largest g");
    check_eq(tree_offdiag(-(1 << 23) + 1, 0), -(1 << 29) + 64, "largest pj");
    check_eq(tree_offdiag(-3, 6), -4, "pj of a small negative roff");
  endtask

  // TREE SEARCH AGAINST EXHAUSTIVE SEARCH
  // Random channel with the scaled noise variance N = noise
  function automatic hl_record random_record(int nss, int nrx, longint noise);
    hl_model    m = new();
    hl_record   rec = new();
    bit [511:0] h_raw, h_norm;
    bit [3:0]   e, unused_shift;
    bit [16:0]  unused_sigma, unused_sn;
    bit         clamp;
    longint     sigma, sn;
    int         nshift;
    bit [`HL_QGRP_W-1:0] q;
    bit [`HL_RGRP_W-1:0] g;
    for (int k = 0; k < 32; k++) h_raw[16*k +: 16] = 16'($urandom_range(0, 40000) - 20000);
    m.tone_normalize(h_raw, 16'h0001, nss, nrx, h_norm, e, unused_sigma, clamp, unused_shift, unused_sn);
    tone_noise(noise, sigma, nshift, sn, clamp);
    m.qr_record(h_norm, 17'(sigma), 4'(nshift), 17'(sn), e, nss, clamp, q, g);
    rec.unpack(q, g);
    return rec;
  endfunction

  function automatic int stream_code(hl_record rec, bit [11:0] modulation, int i);
    return int'(modulation[3*rec.perm[i] +: 3]);
  endfunction

  // yr near the lattice point of the given symbols, with a little noise
  function automatic void lattice_yr(hl_record rec, bit [11:0] modulation, int nss, int mi[4], int mq[4],
                                     int noise, output longint yr_re[4], output longint yr_im[4]);
    for (int l = 0; l < 4; l++) begin
      yr_re[l] = 0;
      yr_im[l] = 0;
    end
    for (int l = 0; l < nss; l++) begin
      longint acc_re = 0, acc_im = 0;
      for (int j = l; j < nss; j++) begin
        int     code = stream_code(rec, modulation, j);
        int     pam = pam_size(code);
        longint s_re = 2 * mi[j] - pam + 1;
        longint s_im = (code == 0) ? 0 : 2 * mq[j] - pam + 1;
        longint r_re = (j == l) ? rec.rdiag[l] : rec.roff_re[l][j];
        longint r_im = (j == l) ? 0 : rec.roff_im[l][j];
        acc_re += (r_re * s_re - r_im * s_im) * const_a(code);
        acc_im += (r_re * s_im + r_im * s_re) * const_a(code);
      end
      yr_re[l] = sat(rnd(acc_re, 16) + $urandom_range(0, 2 * noise) - noise, `HL_YN_W);
      yr_im[l] = sat(rnd(acc_im, 16) + $urandom_range(0, 2 * noise) - noise, `HL_YN_W);
    end
  endfunction

  // Metric of one complete path, summed level by level.
  function automatic longint full_metric(hl_record rec, longint yr_re[4], longint yr_im[4], int nss,
                                         bit [11:0] modulation, int mi[4], int mq[4]);
    longint total = 0;
    for (int l = nss - 1; l >= 0; l--) begin
      int     code = stream_code(rec, modulation, l);
      int     pam = pam_size(code);
      longint g = tree_half_spacing(rec.rdiag[l], code);
      longint acc_re = 0, acc_im = 0, b_re, b_im;
      for (int j = l + 1; j < nss; j++) begin
        int     cj = stream_code(rec, modulation, j);
        longint p_re = tree_offdiag(rec.roff_re[l][j], cj);
        longint p_im = tree_offdiag(rec.roff_im[l][j], cj);
        longint s_re = 2 * mi[j] - pam_size(cj) + 1;
        longint s_im = (cj == 0) ? 0 : 2 * mq[j] - pam_size(cj) + 1;
        acc_re += p_re * s_re - p_im * s_im;
        acc_im += p_re * s_im + p_im * s_re;
      end
      b_re = tree_residual(yr_re[l], acc_re);
      b_im = tree_residual(yr_im[l], acc_im);
      total = tree_accumulate(total, tree_term(b_re, g, 2 * mi[l] - pam + 1) +
                                     tree_term(b_im, g, (code == 0) ? 0 : 2 * mq[l] - pam + 1));
    end
    return total;
  endfunction

  task automatic test_tree_exhaustive(int trials);
    int shapes = 0, entries = 0;
    for (int t = 0; t < trials; t++) begin
      int         shape = t % 6;
      int         nss, k;
      bit         presel;
      bit [11:0]  modulation = 12'o1111;
      bit         sign_re, sign_im;
      hl_record   rec;
      longint     yr_re[4], yr_im[4];
      int         sent_i[4], sent_q[4];
      longint     metric[$];
      int         path_i[$][4], path_q[$][4];
      longint     want[string];
      int         seen[string];
      int         paths;

      want.delete();
      seen.delete();
      paths = 1;

      // shapes whose every path fits in the list
      case (shape)
        0: begin nss = 2; k = 16; presel = 0; modulation = 12'o0011; end
        1: begin nss = 1; k = 16; presel = 0; modulation = 12'o0002; end
        2: begin nss = 2; k = 8;  presel = 0; modulation = 12'o0010; end
        3: begin nss = 3; k = 8;  presel = 0; modulation = 12'o0000; end
        4: begin nss = 2; k = 12; presel = 1; modulation = 12'o0011; end
        default: begin nss = 4; k = 16; presel = 0; modulation = 12'o0000; end
      endcase
      rec = random_record(nss, 4, longint'($urandom_range(0, 20000)) ** 2);
      for (int i = 0; i < 4; i++) begin
        int pam = pam_size(stream_code(rec, modulation, i));
        sent_i[i] = $urandom_range(0, pam - 1);
        sent_q[i] = (stream_code(rec, modulation, i) == 0) ? 0 : $urandom_range(0, pam - 1);
      end
      if (t % 2 == 0) lattice_yr(rec, modulation, nss, sent_i, sent_q, 3000, yr_re, yr_im);
      else
        for (int i = 0; i < 4; i++) begin
          yr_re[i] = (i < nss) ? $urandom_range(0, 8000000) - 4000000 : 0;
          yr_im[i] = (i < nss) ? $urandom_range(0, 8000000) - 4000000 : 0;
        end
      if (t % 10 == 5) begin
        yr_re[nss - 1] = 0;
        yr_im[nss - 1] = (t % 20 == 5) ? 0 : -1;
      end
      sign_re = (yr_re[nss - 1] < 0);
      sign_im = (yr_im[nss - 1] < 0);
      tree_list(rec, yr_re, yr_im, nss, modulation, k, presel, metric, path_i, path_q);

      // every kept path by brute force
      for (int i = 0; i < nss; i++) begin
        int code = stream_code(rec, modulation, i);
        paths *= (code == 0) ? 2 : ((presel && i == nss - 1) ? 3 : 4) * (pam_size(code) / 2) * (pam_size(code) / 2);
      end
      for (int n = 0; n < (1 << (4 * nss)); n++) begin
        int  mi[4] = '{0, 0, 0, 0}, mq[4] = '{0, 0, 0, 0};
        bit  ok = 1;
        string key = "";
        for (int i = 0; i < nss; i++) begin
          int code = stream_code(rec, modulation, i);
          int pam = pam_size(code);
          mi[i] = (n >> (4 * i)) & 3;
          mq[i] = (n >> (4 * i + 2)) & 3;
          if (mi[i] >= pam || mq[i] >= ((code == 0) ? 1 : pam)) ok = 0;
          else if (presel && i == nss - 1 && code != 0 && ((mi[i] < pam / 2) != sign_re) &&
                   ((mq[i] < pam / 2) != sign_im))
            ok = 0;
          key = {key, $sformatf("%0d.%0d ", mi[i], mq[i])};
        end
        if (ok) want[key] = full_metric(rec, yr_re, yr_im, nss, modulation, mi, mq);
      end
      check_eq(want.num(), paths, $sformatf("tree shape %0d path count", shape));
      check_eq(metric.size(), paths, $sformatf("tree shape %0d list holds every path", shape));

      // list is the sorted set of all paths
      for (int e = 0; e < metric.size(); e++) begin
        string key = "";
        for (int i = 0; i < nss; i++) key = {key, $sformatf("%0d.%0d ", path_i[e][i], path_q[e][i])};
        check(want.exists(key), $sformatf("tree shape %0d entry %0d path %s is a kept path", shape, e, key));
        if (want.exists(key)) check_eq(metric[e], want[key], $sformatf("tree shape %0d entry %0d metric", shape, e));
        check(!seen.exists(key), $sformatf("tree shape %0d path %s listed once", shape, key));
        seen[key] = 1;
        if (e > 0) check(metric[e] >= metric[e - 1], $sformatf("tree shape %0d entry %0d in order", shape, e));
        entries++;
      end

      // both hypotheses of every bit
      for (int i = 0; i < nss; i++) begin
        int code = stream_code(rec, modulation, i);
        int pam = pam_size(code);
        for (int axis = 0; axis < ((code == 0) ? 1 : 2); axis++)
          for (int b = 0; b < log2_int(pam); b++) begin
            bit has[2] = '{0, 0};
            for (int e = 0; e < metric.size(); e++) has[tree_label_bit(axis ? path_q[e][i] : path_i[e][i], b)] = 1;
            check(has[0] && has[1], $sformatf("tree shape %0d stream %0d axis %0d bit %0d both hypotheses",
                                              shape, i, axis, b));
          end
      end
      shapes++;
    end
    $display("tree exhaustive: %0d lists, %0d entries", shapes, entries);
  endtask

  // END TO END HARD DECISIONS
  task automatic test_end_to_end(int trials);
    hl_model m = new();
    int pam_of[7] = '{2, 2, 4, 8, 16, 32, 64};
    real a_of[7] = '{1.0, 0.7071068, 0.3162278, 0.1543033, 0.0766965, 0.0382920, 0.0191390};
    int bit_errors = 0, zero_llrs = 0, total = 0, tree_heads = 0;

    for (int t = 0; t < trials; t++) begin
      int nss = 1 + (t % 4);
      int nrx = nss + $urandom_range(0, 4 - nss);
      int det = (t / 4) % 3;
      bit [1:0] ksel = 2'($urandom_range(0, 3));
      bit presel = 1'($urandom_range(0, 1));
      int code[4];
      bit [11:0] modulation = 0;
      real hr[4][4], hi[4][4];
      bit [511:0] h_raw;
      int  sym_re[4], sym_im[4];
      int  re[4], im[4];
      bit [383:0] d;
      bit [12:0] u;
      bit last;
      int lane = 0;

      m.reset();
      for (int s = 0; s < 4; s++) begin
        code[s] = $urandom_range(0, 6);
        modulation[3*s +: 3] = 3'(code[s]);
      end
      void'(wr(m, `HL_REG_MODE, {presel, ksel, 2'(det)}));
      void'(wr(m, `HL_REG_MODULATION, modulation));
      void'(wr(m, `HL_REG_CTRL, 1));

      // channel
      for (int r = 0; r < 4; r++)
        for (int c = 0; c < 4; c++) begin
          hr[r][c] = (r == c) ? 0.4 : ($itor($urandom_range(0, 2000)) / 1000.0 - 1.0) * 0.06;
          hi[r][c] = ($itor($urandom_range(0, 2000)) / 1000.0 - 1.0) * 0.06;
        end
      for (int c = 0; c < nss; c++) begin
        for (int r = 0; r < 4; r++) begin
          re[r] = $rtoi(hr[r][c] * 32768.0);
          im[r] = $rtoi(hi[r][c] * 32768.0);
        end
        h_raw[128*c +: 128] = lanes4(re, im);
        m.csi_beat(lanes4(re, im), csi_user(7, {4'd15, 12'd64}, nss, nrx, 2, 0), c == nss - 1,
                   (c == 0) ? bank_reg(0, 0, 0, 0) : bank_reg(1, 2, 0, 0));
      end

      // symbols
      for (int s = 0; s < nss; s++) begin
        int p = pam_of[code[s]];
        sym_re[s] = 2 * $urandom_range(0, p - 1) - p + 1;
        sym_im[s] = (code[s] == 0) ? 0 : 2 * $urandom_range(0, p - 1) - p + 1;
      end
      for (int r = 0; r < 4; r++) begin
        real yr, yi;
        yr = 0.0;
        yi = 0.0;
        for (int s = 0; s < nss; s++) begin
          real xr, xi;
          xr = a_of[code[s]] * sym_re[s];
          xi = a_of[code[s]] * sym_im[s];
          yr += hr[r][s] * xr - hi[r][s] * xi;
          yi += hr[r][s] * xi + hi[r][s] * xr;
        end
        re[r] = $rtoi(yr * 32768.0);
        im[r] = $rtoi(yi * 32768.0);
        check(re[r] > -32767 && re[r] < 32767 && im[r] > -32767 && im[r] < 32767, "end-to-end input in range");
      end
      m.rx_beat(lanes4(re, im), rx_user(7, 1, 1, 2), 1'b1, bank_reg(2, 2, 0, 0));
      check(m.pop_expected(d, u, last), "end-to-end beat");
      check_eq(u[12], 0, "end-to-end detected");
      check_eq(rd(m, `HL_REG_ACT_MODE), {presel, ksel, 2'(det)}, "end-to-end detector active");

      // bank record equals the record of the tone
      begin
        bit [511:0] h_norm;
        bit [3:0]   e, nshift;
        bit [16:0]  sigma, sn;
        bit         clamp;
        bit [`HL_QGRP_W-1:0] q;
        bit [`HL_RGRP_W-1:0] g;
        m.tone_normalize(h_raw, {4'd15, 12'd64}, nss, nrx, h_norm, e, sigma, clamp, nshift, sn);
        m.qr_record(h_norm, sigma, nshift, sn, e, nss, clamp, q, g);
        check(q == m.banks[0].q[7], "end-to-end bank Q group");
        check(g == m.banks[0].r[7], $sformatf("end-to-end bank R group, case %0d", t));
      end

      // list head of the tree equals the symbols sent
      if (det == 2) begin
        hl_record rec = new();
        longint   yr_re[4], yr_im[4], metric[$];
        int       path_i[$][4], path_q[$][4];
        rec.unpack(m.banks[0].q[7], m.banks[0].r[7]);
        tree_inputs(rec, lanes4(re, im), nss, nrx, yr_re, yr_im);
        tree_list(rec, yr_re, yr_im, nss, modulation, 4 * (ksel + 1), presel, metric, path_i, path_q);
        tree_heads++;
        for (int i = 0; i < nss; i++) begin
          int s = rec.perm[i];
          int p = pam_of[code[s]];
          check_eq(2 * path_i[0][i] - p + 1, sym_re[s], $sformatf("tree head stream %0d I", s));
          check_eq((code[s] == 0) ? 0 : 2 * path_q[0][i] - p + 1, sym_im[s], $sformatf("tree head stream %0d Q", s));
        end
      end

      // compare LLR signs with the labels of the symbols sent
      for (int s = 0; s < nss; s++) begin
        int p = pam_of[code[s]];
        int nb = log2_int(p);
        for (int axis = 0; axis < ((code[s] == 0) ? 1 : 2); axis++) begin
          int level = (axis == 0) ? sym_re[s] : sym_im[s];
          int mi = (level + p - 1) / 2;
          int label = mi ^ (mi >> 1);
          for (int b = nb - 1; b >= 0; b--) begin
            int llr = llr_lane(d, lane);
            bit sent = (label >> b) & 1;
            total++;
            if (llr == 0) zero_llrs++;
            else if ((llr < 0) != sent) bit_errors++;
            lane++;
          end
        end
      end
      check_eq(d >> (8 * lane), 0, "end-to-end unused lanes");
    end
    $display("end to end: %0d bits, %0d wrong, %0d zero, %0d tree heads", total, bit_errors, zero_llrs, tree_heads);
    check_eq(bit_errors, 0, "end-to-end bit errors");
    check_eq(zero_llrs, 0, "end-to-end zero LLRs");
    check_eq(m.inconsistencies, 0, "end-to-end bank story");
  endtask

  // STRONGLY COUPLED CHANNELS
  // Columns come in pairs: a faint column of size 0.9 / ratio on lane 2p and a
  // strong one of size 0.9 nearly parallel to it, so the faint stream has a
  // normalized coupling rtil near ratio and its yt lies far outside +-8.
  function automatic bit [511:0] coupled_channel(int nss, int ratio, output real hr[4][4], output real hi[4][4]);
    bit [511:0] h_raw = '0;
    real faint = 0.9 / $itor(ratio);
    for (int r = 0; r < 4; r++)
      for (int c = 0; c < 4; c++) begin
        hr[r][c] = 0.0;
        hi[r][c] = 0.0;
      end
    for (int c = 0; c < nss; c++) begin
      real phase = $itor($urandom_range(0, 6283)) / 1000.0;
      int  lane = 2 * (c / 2);
      if (c % 2 == 0) begin
        hr[lane][c] = faint * $cos(phase);
        hi[lane][c] = faint * $sin(phase);
      end else begin
        real tilt = $itor($urandom_range(0, 200)) / 1000.0 - 0.1;
        hr[lane][c] = 0.9 * $cos(phase + tilt);
        hi[lane][c] = 0.9 * $sin(phase + tilt);
        hr[lane + 1][c] = faint * $cos(phase);
        hi[lane + 1][c] = -faint * $sin(phase);
      end
    end

    // the vectors are built on the quantized channel
    for (int c = 0; c < 4; c++)
      for (int r = 0; r < 4; r++) begin
        int re = $rtoi(hr[r][c] * 32768.0);
        int im = $rtoi(hi[r][c] * 32768.0);
        h_raw[128*c + 32*r +: 16] = 16'(re);
        h_raw[128*c + 32*r + 16 +: 16] = 16'(im);
        hr[r][c] = $itor(re) / 32768.0;
        hi[r][c] = $itor(im) / 32768.0;
      end
    return h_raw;
  endfunction

  function automatic void channel_reals(bit [511:0] h_raw, output real hr[4][4], output real hi[4][4]);
    for (int r = 0; r < 4; r++)
      for (int c = 0; c < 4; c++) begin
        hr[r][c] = $itor(sext(h_raw[128*c + 32*r +: 16], 16)) / 32768.0;
        hi[r][c] = $itor(sext(h_raw[128*c + 32*r + 16 +: 16], 16)) / 32768.0;
      end
  endfunction

  // y = H A s for random symbols, plus an optional offset on one lane
  function automatic bit [127:0] coupled_vector(real hr[4][4], real hi[4][4], int nss, bit [11:0] modulation,
                                                real offset, int offset_lane, output int sym_re[4],
                                                output int sym_im[4]);
    real a_of[7] = '{1.0, 0.7071068, 0.3162278, 0.1543033, 0.0766965, 0.0382920, 0.0191390};
    int  re[4], im[4];
    for (int s = 0; s < 4; s++) begin
      int code = int'(modulation[3*s +: 3]);
      int p = pam_size(code);
      sym_re[s] = (s < nss) ? 2 * $urandom_range(0, p - 1) - p + 1 : 0;
      sym_im[s] = (s < nss && code != 0) ? 2 * $urandom_range(0, p - 1) - p + 1 : 0;
    end
    for (int r = 0; r < 4; r++) begin
      real yr = (r == offset_lane) ? offset : 0.0;
      real yi = 0.0;
      for (int s = 0; s < nss; s++) begin
        real a = a_of[modulation[3*s +: 3]];
        yr += a * (hr[r][s] * sym_re[s] - hi[r][s] * sym_im[s]);
        yi += a * (hr[r][s] * sym_im[s] + hi[r][s] * sym_re[s]);
      end
      re[r] = $rtoi(yr * 32768.0);
      im[r] = $rtoi(yi * 32768.0);
    end
    return lanes4(re, im);
  endfunction

  // yt from the record in real arithmetic, without any rounding
  function automatic real yt_part(hl_record rec, bit [127:0] y, int i, bit imag);
    real acc_re = 0.0, acc_im = 0.0;
    for (int r = 0; r < 4; r++) begin
      real yn_re = $itor(sext(y[32*r +: 16], 16)) * $itor(2 << rec.exp_value) / 65536.0;
      real yn_im = $itor(sext(y[32*r + 16 +: 16], 16)) * $itor(2 << rec.exp_value) / 65536.0;
      real q_re = $itor(rec.qh_re[i][r]) / 65536.0, q_im = $itor(rec.qh_im[i][r]) / 65536.0;
      acc_re += q_re * yn_re - q_im * yn_im;
      acc_im += q_re * yn_im + q_im * yn_re;
    end
    return (imag ? acc_im : acc_re) * $itor(rec.rinv[i]) / 65536.0;
  endfunction

  task automatic test_wide_yt(int trials);
    hl_model m = new();
    int  bit_errors = 0, zero_llrs = 0, total = 0, wide = 0, root_wide = 0;
    int  detected[3] = '{0, 0, 0};
    real largest = 0.0, worst_error = 0.0;

    for (int t = 0; t < trials; t++) begin
      int         det = t % 3;
      int         nss = (t % 4 < 2) ? 2 : 4;
      int         nrx = (t % 8 < 4) ? 4 : nss;
      int         ratio = $urandom_range(30, 48);
      bit         root_offset = (t % 6 >= 3);
      bit [1:0]   ksel = 2'($urandom_range(0, 3));
      bit         presel = (det == 2) ? 1'b1 : 1'($urandom_range(0, 1));
      bit [11:0]  modulation = 0;
      real        hr[4][4], hi[4][4];
      bit [511:0] h_raw;
      bit [127:0] y;
      int         sym_re[4], sym_im[4];
      bit [383:0] d;
      bit [12:0]  u;
      bit         last;
      int         lane;
      hl_record   rec = new();
      longint     yr_re[4], yr_im[4], yt_re[4], yt_im[4];
      bit         sat_in, sat_rot;
      real        vector_largest;

      lane = 0;
      vector_largest = 0.0;

      // strong columns carry QPSK so that rtil * x stays near the ratio
      for (int s = 0; s < 4; s++) modulation[3*s +: 3] = (s % 2 == 1) ? 3'd1 : 3'($urandom_range(1, 2));
      m.reset();
      void'(wr(m, `HL_REG_MODE, {presel, ksel, 2'(det)}));
      void'(wr(m, `HL_REG_MODULATION, modulation));
      void'(wr(m, `HL_REG_CTRL, 1));
      h_raw = coupled_channel(nss, ratio, hr, hi);
      for (int c = 0; c < nss; c++)
        m.csi_beat(h_raw[128*c +: 128], csi_user(9, {4'd15, 12'd1}, nss, nrx, 4, 0), c == nss - 1,
                   (c == 0) ? bank_reg(0, 0, 0, 0) : bank_reg(1, 4, 0, 0));
      rec.unpack(m.banks[0].q[9], m.banks[0].r[9]);

      // K-best vectors with an offset on the root lane, whose own yt is then wide
      y = coupled_vector(hr, hi, nss, modulation, (det == 2 && root_offset) ? 0.3 : 0.0,
                         (nss == 2) ? 1 : 3, sym_re, sym_im);
      vector_front(rec, y, nss, nrx, yr_re, yr_im, yt_re, yt_im, sat_in, sat_rot);
      check_eq(sat_in, 0, "coupled vector input in range");
      check_eq(sat_rot, 0, $sformatf("wide yt not counted, case %0d", t));
      for (int i = 0; i < nss; i++)
        for (int part = 0; part < 2; part++) begin
          real want = yt_part(rec, y, i, part);
          real got = $itor(part ? yt_im[i] : yt_re[i]) / 65536.0;
          real error = (got > want) ? got - want : want - got;
          if (error > worst_error) worst_error = error;
          if (got > vector_largest) vector_largest = got;
          if (-got > vector_largest) vector_largest = -got;
          check(error < 1.0 / 512.0, $sformatf("yt[%0d] part %0d, case %0d: got %f, expected %f", i, part, t, got,
                                               want));
          if (i == nss - 1 && (got > 8.0 || got < -8.0)) root_wide++;
        end
      if (vector_largest > largest) largest = vector_largest;
      check(vector_largest > 16.0, $sformatf("yt far outside 8, case %0d: largest %f", t, vector_largest));
      if (vector_largest > 16.0) wide++;

      // preselection signs of the K-best root
      // tree yr of the root in range, with the signs of yt
      begin
        int r = nss - 1;
        vector_front(rec, y, nss, nrx, yr_re, yr_im, yt_re, yt_im, sat_in, sat_rot, 1'b1);
        check_eq(sat_rot, 0, $sformatf("tree yr of a coupled vector in range, case %0d", t));
        check_eq(yr_re[r] < 0, yt_part(rec, y, r, 0) < 0.0, $sformatf("root I sign of yr is that of yt, case %0d", t));
        check_eq(yr_im[r] < 0, yt_part(rec, y, r, 1) < 0.0, $sformatf("root Q sign of yr is that of yt, case %0d", t));
      end

      m.rx_beat(y, rx_user(9, 1, 1, 4), 1'b1, bank_reg(2, 4, 0, 0));
      check(m.pop_expected(d, u, last), "coupled beat");
      check_eq(u[12], 0, "coupled vector detected");
      check_eq(rd(m, `HL_REG_CNT_SAT_ROT), 0, $sformatf("SAT_ROT of a wide yt, case %0d", t));

      // LLR signs against the symbols sent, except where the root was pushed away
      if (!(det == 2 && root_offset)) begin
        detected[det]++;
        for (int s = 0; s < nss; s++) begin
          int code = int'(modulation[3*s +: 3]);
          int p = pam_size(code);
          for (int axis = 0; axis < 2; axis++) begin
            int level = (axis == 0) ? sym_re[s] : sym_im[s];
            int mi = (level + p - 1) / 2;
            int label = mi ^ (mi >> 1);
            for (int b = log2_int(p) - 1; b >= 0; b--) begin
              int llr = llr_lane(d, lane);
              total++;
              if (llr == 0) zero_llrs++;
              else if ((llr < 0) != ((label >> b) & 1)) begin
                bit_errors++;
                if (bit_errors <= 5)
                  $display("ERROR coupled case %0d det %0d nss %0d stream %0d axis %0d bit %0d: LLR %0d", t, det,
                           nss, s, axis, b, llr);
              end
              lane++;
            end
          end
        end
      end
      check_eq(m.inconsistencies, 0, "coupled bank story");
    end
    $display("FIGURE model_yt_largest %0.2f over %0d coupled vectors", largest, trials);
    $display("FIGURE model_yt_error %e against real arithmetic", worst_error);
    $display("wide yt: %0d vectors far outside 8, scored %0d MMSE, %0d MMSE-SIC, %0d K-best, %0d wide root parts",
             wide, detected[0], detected[1], detected[2], root_wide);
    $display("wide yt: %0d bits, %0d wrong, %0d zero", total, bit_errors, zero_llrs);
    check_eq(bit_errors, 0, "coupled bit errors");
    check_eq(zero_llrs, 0, "coupled zero LLRs");
    check(root_wide > 0, "a K-best root with a wide yt");
  endtask

  // VECTORS FOR THE INDEPENDENT CHECK IN POST.PY
  task automatic dump_vectors(string path, int tones, int vectors, int children);
    hl_model m = new();
    int fd = $fopen(path, "w");
    bit [`HL_QGRP_W-1:0] q_list[$];
    bit [`HL_RGRP_W-1:0] r_list[$];
    int nss_list[$], nrx_list[$];
    bit [511:0] h_list[$];
    int coupled_list[$];

    check(fd != 0, {"cannot open ", path});
    if (fd == 0) return;

    for (int t = 0; t < tones; t++) begin
      bit [511:0] h_raw, h_norm;
      bit [15:0]  nvar = 16'($urandom);
      bit [3:0]   e, nshift;
      bit [16:0]  sigma, sn;
      bit         clamp;
      bit [`HL_QGRP_W-1:0] q;
      bit [`HL_RGRP_W-1:0] g;
      int         nss = 1 + $urandom_range(0, 3);
      int         nrx = 1 + $urandom_range(0, 3);
      int         amp = (t % 4 == 0) ? 32768 : (1 << $urandom_range(4, 15));

      for (int k = 0; k < 32; k++)
        h_raw[16*k +: 16] = (amp == 32768) ? 16'($urandom) : 16'($urandom_range(0, 2 * amp) - amp);
      if (t % 9 == 0) h_raw = '0;
      if (t % 7 == 0) nvar[15:12] = 4'd15;

      // Column 1 a few codes from column 0 gives a tiny pivot, so rtil runs wide or saturates.
      if (t % 6 == 3) begin
        int spread = 1 << $urandom_range(0, 7);
        nss = 2 + $urandom_range(0, 2);
        nrx = nss + $urandom_range(0, 4 - nss);
        for (int k = 0; k < 8; k++)
          h_raw[128 + 16*k +: 16] = 16'($signed(h_raw[16*k +: 16]) / 2 + int'($urandom_range(0, 2 * spread)) - spread);
        for (int k = 0; k < 8; k++) h_raw[16*k +: 16] = 16'($signed(h_raw[16*k +: 16]) / 2);
      end

      // strongly coupled tones at the end take the vectors with a wide yt
      if (t >= tones - 24) begin
        real hr[4][4], hi[4][4];
        nss = (t % 2 == 0) ? 2 : 4;
        nrx = nss + $urandom_range(0, 4 - nss);
        nvar = (t % 4 < 2) ? {4'd15, 12'd1} : {4'd7, 12'($urandom_range(1, 4095))};
        h_raw = coupled_channel(nss, $urandom_range(20, 60), hr, hi);
        coupled_list.push_back(t);
      end
      m.tone_normalize(h_raw, nvar, nss, nrx, h_norm, e, sigma, clamp, nshift, sn);

      // every third tone draws its noise until it has the noise shift it is given
      if (t % 3 == 2 && t < tones - 24)
        for (int tries = 0; tries < 1000 && nshift != (t / 3) % 13; tries++) begin
          nvar = 16'($urandom);
          m.tone_normalize(h_raw, nvar, nss, nrx, h_norm, e, sigma, clamp, nshift, sn);
        end
      $fdisplay(fd, "N %0d %0d %h %h %h %0d %0d %0d %0d %0d", nss, nrx, nvar, h_raw, h_norm, e, sigma, clamp, nshift,
                sn);

      // a small noise of its own, so that SINR and rtil run wide
      if ((t % 5 == 1 || t % 6 == 3) && t < tones - 24) begin
        longint noise = longint'($urandom_range(0, (t % 6 == 3) ? 40 : 300)) ** 2 + $urandom_range(0, 99);
        longint sigma_value, sn_value;
        int     n;
        tone_noise(noise, sigma_value, n, sn_value, clamp);
        sigma = 17'(sigma_value);
        nshift = 4'(n);
        sn = 17'(sn_value);
      end
      m.qr_record(h_norm, sigma, nshift, sn, e, nss, clamp, q, g);
      $fdisplay(fd, "Q %0d %0d %0d %0d %0d %0d %h %h %h", nss, sigma, nshift, sn, e, clamp, h_norm, q, g);
      q_list.push_back(q);
      r_list.push_back(g);
      nss_list.push_back(nss);
      nrx_list.push_back(nrx);
      h_list.push_back(h_raw);
    end

    for (int v = 0; v < vectors; v++) begin
      int k = (v % 8 == 7) ? coupled_list[$urandom_range(0, coupled_list.size() - 1)] : $urandom_range(0, tones - 1);
      hl_record rec = new();
      bit [127:0] y;
      bit [1:0] det = 2'($urandom_range(0, 2));
      bit [1:0] ksel = 2'($urandom_range(0, 3));
      bit presel = 1'($urandom_range(0, 1));
      bit [11:0] modulation;
      bit [7:0] scale = (v % 3 == 0) ? 8'h10 : 8'($urandom);
      bit [6:0] clip = 7'($urandom_range(1, 127));
      bit [383:0] lanes;
      bit sat_in, sat_rot, sat_llr;
      int shift = $urandom_range(0, 15);

      // Large constellations only now and then on the tree, for run time.
      for (int s = 0; s < 4; s++)
        modulation[3*s +: 3] = 3'($urandom_range(0, (det == 2 && v % 25 != 0) ? 3 : 6));
      for (int w = 0; w < 8; w++) y[16*w +: 16] = 16'($signed(16'($urandom)) >>> shift);
      if (v % 20 == 0) y[16*$urandom_range(0, 7) +: 16] = 16'h8000;
      if (v % 8 == 7) begin
        real hr[4][4], hi[4][4];
        int  sym_re[4], sym_im[4];
        channel_reals(h_list[k], hr, hi);
        y = coupled_vector(hr, hi, nss_list[k], modulation, (v % 16 == 15) ? 0.3 : 0.0, $urandom_range(0, 3), sym_re,
                           sym_im);
      end
      rec.unpack(q_list[k], r_list[k]);
      detect_vector(rec, y, nss_list[k], nrx_list[k], det, modulation, scale, clip, lanes, sat_in, sat_rot,
                    sat_llr, ksel, presel);
      $fdisplay(fd, "D %0d %0d %0d %0d %0d %h %h %h %h %h %h %h %0d %0d %0d", nss_list[k], nrx_list[k], det, ksel,
                presel, modulation, scale, clip, q_list[k], r_list[k], y, lanes, sat_in, sat_rot, sat_llr);

      // list of a tree vector, with its LLRs
      if (det == 2) begin
        longint yr_re[4], yr_im[4], metric[$];
        int     path_i[$][4], path_q[$][4];
        bit [383:0] list_lanes;
        bit list_sat;
        string line;
        tree_inputs(rec, y, nss_list[k], nrx_list[k], yr_re, yr_im);
        tree_list(rec, yr_re, yr_im, nss_list[k], modulation, 4 * (ksel + 1), presel, metric, path_i, path_q);
        tree_llrs(rec, nss_list[k], modulation, scale, clip, metric, path_i, path_q, list_lanes, list_sat);
        check(list_lanes == lanes && list_sat == sat_llr, "tree LLRs of the list equal those of the vector");
        line = $sformatf("T %0d %h %0d %0d %h %h %h", nss_list[k], modulation, 4 * (ksel + 1), presel, scale, clip,
                         r_list[k]);
        for (int i = 0; i < 4; i++) line = {line, $sformatf(" %0d %0d", yr_re[i], yr_im[i])};
        line = {line, $sformatf(" %h %0d %0d", list_lanes, list_sat, metric.size())};
        for (int e = 0; e < metric.size(); e++) begin
          line = {line, $sformatf(" %0d", metric[e])};
          for (int i = 0; i < 4; i++) line = {line, $sformatf(":%0d:%0d", path_i[e][i], path_q[e][i])};
        end
        $fdisplay(fd, "%s", line);
      end
    end

    // CHILD ORDER OF SINGLE PARENTS
    for (int n = 0; n < children; n++) begin
      int     code = (n % 10 == 0) ? $urandom_range(0, 6) : $urandom_range(0, 4);
      int     pam = pam_size(code);
      int     counts[5] = '{4, 8, 12, 16, 10000};
      int     count = counts[$urandom_range(0, 4)];
      bit     presel = 1'($urandom_range(0, 1));
      bit     q_re = 1'($urandom_range(0, 1));
      bit     q_im = 1'($urandom_range(0, 1));
      longint g, b_re, b_im;
      longint part[$];
      int     m_i[$], m_q[$];
      string  line;

      case (n % 4)
        0: g = $urandom_range(0, (1 << `HL_G_W) - 1);
        1: g = $urandom_range(0, 1 << 21);
        2: g = (n % 40 == 2) ? 0 : $urandom_range(0, 2048);
        default: g = 1 << $urandom_range(8, `HL_G_W - 1);
      endcase
      if (n % 3 == 0) begin
        b_re = $urandom_range(0, (1 << `HL_B_W) - 2) - ((1 << (`HL_B_W - 1)) - 1);
        b_im = $urandom_range(0, (1 << `HL_B_W) - 2) - ((1 << (`HL_B_W - 1)) - 1);
      end else if (n % 3 == 1) begin
        b_re = sat(rnd(g * (2 * $urandom_range(0, pam - 1) - pam + 1) + $urandom_range(0, 2 * g) - g, 6), `HL_B_W);
        b_im = sat(rnd(g * (2 * $urandom_range(0, pam - 1) - pam + 1) + $urandom_range(0, 2 * g) - g, 6), `HL_B_W);
      end else begin
        // midway between levels, so that distances tie; g a multiple of 32 puts the midpoint on the b grid
        g = g & ~longint'(31);
        b_re = sat((g * 2 * (int'($urandom_range(0, pam)) - pam / 2)) >>> 6, `HL_B_W);
        b_im = sat((g * 2 * (int'($urandom_range(0, pam)) - pam / 2)) >>> 6, `HL_B_W);
      end
      tree_children(b_re, b_im, g, code, presel, q_re, q_im, count, part, m_i, m_q);
      line = $sformatf("C %0d %0d %0d %0d %0d %0d %0d %0d %0d", b_re, b_im, g, code, presel, q_re, q_im, count,
                       part.size());
      for (int c = 0; c < part.size(); c++) line = {line, $sformatf(" %0d:%0d:%0d", part[c], m_i[c], m_q[c])};
      $fdisplay(fd, "%s", line);
    end
    $fclose(fd);
  endtask

  initial begin
    string build;
    hl_model m;
    void'($urandom(20240601));
    m = new();

    test_operators();
    test_cordic();
    test_normalize(m);
    test_diagonal(m);
    test_noise_fields(m);
    test_llrs();
    test_registers();
    test_pending_set();
    test_banks();
    test_framing();
    test_build_sizes();
    test_tree_arith();
    test_reconstruction(1000);
    test_tree_exhaustive(300);
    test_end_to_end(300);
    test_wide_yt(96);
    if ($value$plusargs("BUILD=%s", build)) dump_vectors({build, "/model_vectors.txt"}, 400, 3000, 3000);
    else check(0, "no +BUILD directory for the vector dump");
    check_eq(range_errors, 0, "model range guard");
    check_eq(m.inconsistencies, 0, "model bank story");

    $display("checks: %0d, failures: %0d", checks, failures);
    if (failures == 0) $display("RESULT: PASS");
    else $display("RESULT: FAIL %0d of %0d checks", failures, checks);
    $finish;
  end

endmodule
