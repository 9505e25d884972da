// NORMALIZATION
function automatic longint clamp_sample(bit [15:0] raw);
  longint v = longint'($signed(raw));
  return (v == -32768) ? -32767 : v;
endfunction

// Noise shift n and noise-unit sigma sn of a scaled noise variance N
function automatic void tone_noise(input longint noise, output longint sigma, output int nshift,
                                   output longint sn, output bit clamp);
  if (noise < 0) range_error("negative noise variance");
  if (noise >= pow2(34)) begin
    sigma = `HL_SIGMA_MAX;
    sn = `HL_SIGMA_MAX;
    nshift = 0;
    clamp = 1'b1;
    return;
  end
  clamp = 1'b0;
  sigma = isqrt(noise);
  nshift = 0;
  while (nshift < int'(`HL_NSHIFT_MAX) && (noise << (2 * nshift + 2)) < pow2(34)) nshift++;
  sn = isqrt(noise << (2 * nshift));
endfunction

function automatic void normalize_tone(input bit [511:0] h_raw, input bit [15:0] nvar, input int nss,
                                       input int nrx, output bit [511:0] h_norm, output int exp_value,
                                       output longint sigma, output bit clamp, output int nshift,
                                       output longint sn);
  longint v[32];
  longint largest = 0;
  int shift;

  for (int c = 0; c < 4; c++)
    for (int r = 0; r < 4; r++)
      for (int part = 0; part < 2; part++) begin
        int k = (4 * c + r) * 2 + part;
        v[k] = (c < nss && r < nrx) ? clamp_sample(h_raw[k*16 +: 16]) : 0;
        largest = max64(largest, (v[k] < 0) ? -v[k] : v[k]);
      end

  if (largest == 0) exp_value = 15;
  else begin
    exp_value = 0;
    while ((largest << exp_value) < pow2(14)) exp_value++;
  end

  for (int k = 0; k < 32; k++) h_norm[k*16 +: 16] = 16'(v[k] <<< exp_value);

  shift = 20 + 2 * exp_value - int'(nvar[15:12]);
  tone_noise(fit(longint'(nvar[11:0]) <<< shift), sigma, nshift, sn, clamp);
endfunction

// SORTED CORDIC QR
class hl_qr_work;
  longint ar[8][4], ai[8][4];  // extended matrix A
  longint br[8][4], bi[8][4];  // augmented block B
  longint norm[4];
  int     perm[4];

  function void phase_step(int row, int pivot, bit remaining[4]);
    bit flip;
    bit [CORDIC_ITER-1:0] dirs;
    cordic_vector(ar[row][pivot], ai[row][pivot], flip, dirs);
    for (int c = 0; c < 4; c++)
      if (remaining[c] && c != pivot) cordic_rotate(ar[row][c], ai[row][c], flip, dirs);
    for (int c = 0; c < 4; c++) cordic_rotate(br[row][c], bi[row][c], flip, dirs);
  endfunction

  function void givens_step(int k, int row, int pivot, bit remaining[4]);
    bit flip;
    bit [CORDIC_ITER-1:0] dirs;
    if (ai[k][pivot] != 0 || ai[row][pivot] != 0) range_error("complex Givens pivot");
    cordic_vector(ar[k][pivot], ar[row][pivot], flip, dirs);
    ai[k][pivot] = 0;
    ai[row][pivot] = 0;
    for (int c = 0; c < 4; c++)
      if (remaining[c] && c != pivot) begin
        cordic_rotate(ar[k][c], ar[row][c], flip, dirs);
        cordic_rotate(ai[k][c], ai[row][c], flip, dirs);
      end
    for (int c = 0; c < 4; c++) begin
      cordic_rotate(br[k][c], br[row][c], flip, dirs);
      cordic_rotate(bi[k][c], bi[row][c], flip, dirs);
    end
  endfunction

  static function longint sq(longint v);
    return mul(v, v) >>> 16;
  endfunction

  function void run(bit [511:0] h_norm, longint sigma, int nss);
    bit remaining[4];
    longint sigma_work = sigma <<< 6;

    // INITIAL VALUES
    for (int r = 0; r < 8; r++)
      for (int c = 0; c < 4; c++) begin
        ar[r][c] = 0;
        ai[r][c] = 0;
        br[r][c] = 0;
        bi[r][c] = 0;
      end
    for (int r = 0; r < 4; r++)
      for (int c = 0; c < 4; c++) begin
        ar[r][c] = sample_value(h_norm[(4*c + r)*32 +: 16]) <<< 7;
        ai[r][c] = sample_value(h_norm[(4*c + r)*32 + 16 +: 16]) <<< 7;
      end
    for (int c = 0; c < 4; c++) ar[4 + c][c] = sigma_work;
    for (int r = 0; r < 4; r++) br[r][r] = pow2(`HL_QR_F);

    for (int c = 0; c < 4; c++) begin
      norm[c] = sq(sigma_work);
      for (int r = 0; r < 4; r++) norm[c] += sq(ar[r][c]) + sq(ai[r][c]);
      norm[c] = fit(norm[c], `HL_NORM_W);
      remaining[c] = 1'b1;
    end

    for (int k = 0; k < 4; k++) begin
      int pivot = -1;

      // PIVOT CHOICE
      for (int c = 0; c < nss; c++)
        if (remaining[c] && (pivot < 0 || norm[c] < norm[pivot])) pivot = c;
      if (pivot < 0)
        for (int c = 3; c >= 0; c--)
          if (remaining[c]) pivot = c;
      perm[k] = pivot;

      // PHASE STEPS
      // Rows never interact in a phase step, so applying them in turn gives
      // the same values as starting all of them together.
      for (int r = k; r < 4; r++) phase_step(r, pivot, remaining);
      for (int j = 0; j < k; j++) phase_step(4 + perm[j], pivot, remaining);

      // GIVENS STEPS
      for (int r = k + 1; r < 4; r++) givens_step(k, r, pivot, remaining);
      for (int j = 0; j <= k; j++) givens_step(k, 4 + perm[j], pivot, remaining);

      // NORM UPDATE
      remaining[pivot] = 1'b0;
      for (int c = 0; c < 4; c++)
        if (remaining[c]) norm[c] = fit(norm[c] - sq(ar[k][c]) - sq(ai[k][c]), `HL_NORM_W);
    end
  endfunction

  static function longint sample_value(bit [15:0] raw);
    return longint'($signed(raw));
  endfunction
endclass

// CHANNEL RECORD
class hl_record;
  longint qh_re[4][4], qh_im[4][4];
  int     exp_value;
  int     nshift;
  longint rdiag[4], rinv[4];          // rdiag in noise units, Q15.8
  bit     rank[4];
  longint rtil_re[4][4], rtil_im[4][4];
  longint roff_re[4][4], roff_im[4][4];  // noise units, Q16.8
  longint sinr_m[4], unb_m[4], sinr_s[4], unb_s[4];
  longint ninv;
  longint sigma;                      // noise-unit sigma sn
  int     perm[4];
  bit     clamp;

  static function longint sinr_of(longint w, int nshift);
    return min64(pow2(`HL_SINR_W) - 1, rcp(34 + 2 * nshift, w, 34) - 1024);
  endfunction

  static function longint unb_of(longint w, int nshift);
    return rcp(40, pow2(24) - (w >>> (2 * nshift)), `HL_UNB_W);
  endfunction

  function void build(hl_qr_work qr, int nshift_in, longint sn, int exp_in, int nss, bit clamp_in);
    longint s_re[4][4], s_im[4][4];
    longint rd[4];
    longint rr, ri, acc_re, acc_im, wm, ws, w_top;

    nshift = nshift_in;
    sigma = sn;
    exp_value = exp_in;
    clamp = clamp_in;
    for (int i = 0; i < 4; i++) perm[i] = qr.perm[i];

    // Q GROUP
    for (int i = 0; i < 4; i++)
      for (int r = 0; r < 4; r++) begin
        qh_re[i][r] = sat(rnd(qr.br[i][r], 6), `HL_QH_W);
        qh_im[i][r] = sat(rnd(qr.bi[i][r], 6), `HL_QH_W);
      end

    // DIAGONAL
    for (int i = 0; i < 4; i++) begin
      if (qr.ai[i][perm[i]] != 0) range_error("complex diagonal");
      rd[i] = usat(rnd(qr.ar[i][perm[i]], 6), 19);
      rdiag[i] = usat(rnd(qr.ar[i][perm[i]] <<< nshift, 14), `HL_RDIAG_W);
      rinv[i] = rcp(32, rd[i], `HL_RINV_W);
      rank[i] = (rd[i] <= longint'(`HL_RANK_THRESHOLD));
    end

    // NORMALIZED OFF-DIAGONAL
    for (int i = 0; i < 4; i++)
      for (int j = 0; j < 4; j++) begin
        rtil_re[i][j] = 0;
        rtil_im[i][j] = 0;
        roff_re[i][j] = 0;
        roff_im[i][j] = 0;
        if (j > i) begin
          rr = sat(rnd(qr.ar[i][perm[j]], 6), `HL_R_W);
          ri = sat(rnd(qr.ai[i][perm[j]], 6), `HL_R_W);
          roff_re[i][j] = sat(rnd(qr.ar[i][perm[j]] <<< nshift, 14), `HL_ROFF_W);
          roff_im[i][j] = sat(rnd(qr.ai[i][perm[j]] <<< nshift, 14), `HL_ROFF_W);
          rtil_re[i][j] = sat(rnd(mul(rr, rinv[i]), 16), `HL_RTIL_W);
          rtil_im[i][j] = sat(rnd(mul(ri, rinv[i]), 16), `HL_RTIL_W);
        end
      end

    ninv = rcp(48, max64(mul(sn, sn), pow2(32)), `HL_NINV_W);

    // S = SN R^-1
    for (int i = 0; i < 4; i++)
      for (int j = 0; j < 4; j++) begin
        s_re[i][j] = 0;
        s_im[i][j] = 0;
      end
    for (int i = 0; i < 4; i++) s_re[i][i] = sat(rnd(mul(sn, rinv[i]), 16), `HL_S_W);
    for (int j = 1; j < 4; j++)
      for (int i = j - 1; i >= 0; i--) begin
        acc_re = 0;
        acc_im = 0;
        for (int k = i + 1; k <= j; k++) begin
          acc_re += mul(rtil_re[i][k], s_re[k][j]) - mul(rtil_im[i][k], s_im[k][j]);
          acc_im += mul(rtil_re[i][k], s_im[k][j]) + mul(rtil_im[i][k], s_re[k][j]);
        end
        s_re[i][j] = sat(-rnd(fit(acc_re), 16), `HL_S_W);
        s_im[i][j] = sat(-rnd(fit(acc_im), 16), `HL_S_W);
      end

    // SINR AND UNBIAS
    w_top = pow2(24 + 2 * nshift);
    for (int i = 0; i < 4; i++) begin
      acc_re = 0;
      for (int j = i; j < nss; j++) acc_re += mul(s_re[i][j], s_re[i][j]) + mul(s_im[i][j], s_im[i][j]);
      wm = min64(w_top, fit(acc_re) >>> 8);
      ws = min64(w_top, mul(s_re[i][i], s_re[i][i]) >>> 8);
      sinr_m[i] = sinr_of(wm, nshift);
      unb_m[i] = unb_of(wm, nshift);
      sinr_s[i] = sinr_of(ws, nshift);
      unb_s[i] = unb_of(ws, nshift);
    end
  endfunction

  function bit [`HL_QGRP_W-1:0] pack_q();
    bit [`HL_QGRP_W-1:0] q = '0;
    for (int i = 0; i < 4; i++)
      for (int r = 0; r < 4; r++) begin
        q[`HL_QGRP_QH_LSB + (4*i + r)*36 +: `HL_QH_W] = `HL_QH_W'(qh_re[i][r]);
        q[`HL_QGRP_QH_LSB + (4*i + r)*36 + `HL_QH_W +: `HL_QH_W] = `HL_QH_W'(qh_im[i][r]);
      end
    q[`HL_QGRP_EXP_LSB +: `HL_EXP_W] = `HL_EXP_W'(exp_value);
    q[`HL_QGRP_NSHIFT_LSB +: `HL_NSHIFT_W] = `HL_NSHIFT_W'(nshift);
    return q;
  endfunction

  function bit [`HL_RGRP_W-1:0] pack_r();
    bit [`HL_RGRP_W-1:0] g = '0;
    int n = 0;
    for (int i = 0; i < 4; i++) begin
      g[`HL_RGRP_RDIAG_LSB + `HL_RDIAG_W*i +: `HL_RDIAG_W] = `HL_RDIAG_W'(rdiag[i]);
      g[`HL_RGRP_RINV_LSB + `HL_RINV_W*i +: `HL_RINV_W] = `HL_RINV_W'(rinv[i]);
      g[`HL_RGRP_SINRM_LSB + `HL_SINR_W*i +: `HL_SINR_W] = `HL_SINR_W'(sinr_m[i]);
      g[`HL_RGRP_UNBM_LSB + `HL_UNB_W*i +: `HL_UNB_W] = `HL_UNB_W'(unb_m[i]);
      g[`HL_RGRP_SINRS_LSB + `HL_SINR_W*i +: `HL_SINR_W] = `HL_SINR_W'(sinr_s[i]);
      g[`HL_RGRP_UNBS_LSB + `HL_UNB_W*i +: `HL_UNB_W] = `HL_UNB_W'(unb_s[i]);
      g[`HL_RGRP_PERM_LSB + 2*i +: 2] = 2'(perm[i]);
      g[`HL_RGRP_RANK_LSB + i] = rank[i];
    end
    for (int i = 0; i < 4; i++)
      for (int j = i + 1; j < 4; j++) begin
        g[`HL_RGRP_RTIL_LSB + 2*`HL_RTIL_W*n +: `HL_RTIL_W] = `HL_RTIL_W'(rtil_re[i][j]);
        g[`HL_RGRP_RTIL_LSB + 2*`HL_RTIL_W*n + `HL_RTIL_W +: `HL_RTIL_W] = `HL_RTIL_W'(rtil_im[i][j]);
        g[`HL_RGRP_ROFF_LSB + 2*`HL_ROFF_W*n +: `HL_ROFF_W] = `HL_ROFF_W'(roff_re[i][j]);
        g[`HL_RGRP_ROFF_LSB + 2*`HL_ROFF_W*n + `HL_ROFF_W +: `HL_ROFF_W] = `HL_ROFF_W'(roff_im[i][j]);
        n++;
      end
    g[`HL_RGRP_NINV_LSB +: `HL_NINV_W] = `HL_NINV_W'(ninv);
    g[`HL_RGRP_SIGMA_LSB +: `HL_SIGMA_W] = `HL_SIGMA_W'(sigma);
    g[`HL_RGRP_CLAMP_BIT] = clamp;
    return g;
  endfunction

  function void unpack(bit [`HL_QGRP_W-1:0] q, bit [`HL_RGRP_W-1:0] g);
    int n = 0;
    for (int i = 0; i < 4; i++)
      for (int r = 0; r < 4; r++) begin
        qh_re[i][r] = longint'($signed(q[`HL_QGRP_QH_LSB + (4*i + r)*36 +: `HL_QH_W]));
        qh_im[i][r] = longint'($signed(q[`HL_QGRP_QH_LSB + (4*i + r)*36 + `HL_QH_W +: `HL_QH_W]));
      end
    exp_value = int'(q[`HL_QGRP_EXP_LSB +: `HL_EXP_W]);
    nshift = int'(q[`HL_QGRP_NSHIFT_LSB +: `HL_NSHIFT_W]);
    for (int i = 0; i < 4; i++) begin
      rdiag[i] = longint'(g[`HL_RGRP_RDIAG_LSB + `HL_RDIAG_W*i +: `HL_RDIAG_W]);
      rinv[i] = longint'(g[`HL_RGRP_RINV_LSB + `HL_RINV_W*i +: `HL_RINV_W]);
      sinr_m[i] = longint'(g[`HL_RGRP_SINRM_LSB + `HL_SINR_W*i +: `HL_SINR_W]);
      unb_m[i] = longint'(g[`HL_RGRP_UNBM_LSB + `HL_UNB_W*i +: `HL_UNB_W]);
      sinr_s[i] = longint'(g[`HL_RGRP_SINRS_LSB + `HL_SINR_W*i +: `HL_SINR_W]);
      unb_s[i] = longint'(g[`HL_RGRP_UNBS_LSB + `HL_UNB_W*i +: `HL_UNB_W]);
      perm[i] = int'(g[`HL_RGRP_PERM_LSB + 2*i +: 2]);
      rank[i] = g[`HL_RGRP_RANK_LSB + i];
      for (int j = 0; j < 4; j++) begin
        rtil_re[i][j] = 0;
        rtil_im[i][j] = 0;
        roff_re[i][j] = 0;
        roff_im[i][j] = 0;
      end
    end
    for (int i = 0; i < 4; i++)
      for (int j = i + 1; j < 4; j++) begin
        rtil_re[i][j] = longint'($signed(g[`HL_RGRP_RTIL_LSB + 2*`HL_RTIL_W*n +: `HL_RTIL_W]));
        rtil_im[i][j] = longint'($signed(g[`HL_RGRP_RTIL_LSB + 2*`HL_RTIL_W*n + `HL_RTIL_W +: `HL_RTIL_W]));
        roff_re[i][j] = longint'($signed(g[`HL_RGRP_ROFF_LSB + 2*`HL_ROFF_W*n +: `HL_ROFF_W]));
        roff_im[i][j] = longint'($signed(g[`HL_RGRP_ROFF_LSB + 2*`HL_ROFF_W*n + `HL_ROFF_W +: `HL_ROFF_W]));
        n++;
      end
    ninv = longint'(g[`HL_RGRP_NINV_LSB +: `HL_NINV_W]);
    sigma = longint'(g[`HL_RGRP_SIGMA_LSB +: `HL_SIGMA_W]);
    clamp = g[`HL_RGRP_CLAMP_BIT];
  endfunction
endclass
