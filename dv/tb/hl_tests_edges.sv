// Included inside hl_test_pkg after class hl_tests.

class hl_edge_tests;

  typedef hl_model_pkg::hl_record record_t;

  // Residual classes counted per parent and axis, over the parents of every final list entry
  typedef enum int {
    EDGE_MIDPOINT = 0,  // exactly between two levels
    EDGE_ON_LEVEL,      // exactly on an inner level
    EDGE_OUTERMOST,     // exactly on the outermost level
    EDGE_BEYOND,        // beyond the outermost level
    EDGE_FAR,           // beyond the distance cap (128 noise units)
    EDGE_CAP_SOME,      // the cap reached by some but not every level of the child window
    EDGE_CAP_ALL,       // every level of the child window capped
    EDGE_G_ZERO,        // zero point spacing
    EDGE_TERM_TIE,      // two levels next in rank with one partial term and different distances
    EDGE_CLASSES
  } edge_class_e;

  static string class_names[EDGE_CLASSES] = '{"midpoint", "on level", "outermost", "beyond", "far", "cap some",
                                              "cap all", "g zero", "term tie"};

  // counts by modulation code and class, over the whole test
  static longint counts[7][EDGE_CLASSES];
  static longint aimed[2];  // directed residuals asked for and met exactly
  static longint fine[2];  // the same for records where one code of y moves yr by one code at most
  static longint aligned[2];  // streams of tuned tones, and those whose g is a multiple of 64
  static longint limited;  // vectors with a final metric at the limit
  static longint saturated;  // vectors whose yn or yr saturated (SAT_ROT)
  static longint vectors;

  // DISPATCH
  static task run(hl_tests t, string name, output bit found);
    found = 1;
    case (name)
      "edges_tree_ties": edges_ties(t);
      "edges_tree_far":  edges_far(t);
      default:           found = 0;
    endcase
  endtask

  // RECORD OF A TONE
  // The record is computed with the model's own functions before the set is sent, so that received
  // vectors can be aimed at chosen residuals.
  static function record_t record_of(hl_tests t, hl_channel_set s, int tone);
    bit [511:0]            h_raw;
    bit [511:0]            h_norm;
    bit [3:0]              exp_value;
    bit [16:0]             sigma;
    bit [16:0]             sn;
    bit [3:0]              nshift;
    bit                    clamp;
    bit [`HL_QGRP_W-1:0]   q;
    bit [`HL_RGRP_W-1:0]   r;
    record_t               rec;
    h_raw = '0;
    for (int c = 0; c < s.nss; c++)
      for (int lane = 0; lane < 4; lane++) begin
        h_raw[(4*c+lane)*32+:16]    = 16'(s.h[tone].hr[lane][c]);
        h_raw[(4*c+lane)*32+16+:16] = 16'(s.h[tone].hi[lane][c]);
      end
    t.env.model.tone_normalize(h_raw, s.code[tone], s.nss, s.nrx, h_norm, exp_value, sigma, clamp, nshift, sn);
    t.env.model.qr_record(h_norm, sigma, nshift, sn, exp_value, s.nss, clamp, q, r);
    rec = new();
    rec.unpack(q, r);
    return rec;
  endfunction

  // SPACING ALIGNMENT
  // An exact tie at a level needs (bp << 6) = g L with L odd, so g must be a multiple of 64, which
  // only BPSK gives by itself. Column perm[l] of the tone is scaled at random, one sorted stream after
  // another, until g[l] is a multiple of 64 with the pivot order and the streams before l kept, which
  // do not depend on that column. A stream that needs more tries is left as it is.
  static function bit aligned_at(record_t rec, int code[4], int l);
    longint g;
    g = spacing(rec, code, l);
    return g != 0 && g % 64 == 0;
  endfunction

  static function void align_spacing(hl_tests t, hl_channel_set s, int tone, int code);
    record_t        rec;
    record_t        trial_rec;
    hl_tone_channel base;
    hl_tone_channel trial;
    int             codes[4];
    int             col;
    real            spread;
    real            factor;
    bit             keep;
    codes = '{code, code, code, code};
    rec   = record_of(t, s, tone);
    for (int l = 0; l < s.nss; l++) begin
      for (int n = 0; n < 200 && !aligned_at(rec, codes, l); n++) begin
        base   = s.h[tone];
        col    = rec.perm[l];
        spread = 200.0 / real'(rec.rdiag[l] + 1);
        if (spread > 0.25) spread = 0.25;
        factor = 1.0 + spread * (2.0 * real'($urandom) / 4294967296.0 - 1.0);
        trial  = new;
        trial.hr = base.hr;
        trial.hi = base.hi;
        for (int r = 0; r < 4; r++) begin
          trial.hr[r][col] = clip_sample(real'(base.hr[r][col]) * factor);
          trial.hi[r][col] = clip_sample(real'(base.hi[r][col]) * factor);
        end
        s.h[tone] = trial;
        trial_rec = record_of(t, s, tone);
        keep      = aligned_at(trial_rec, codes, l);
        for (int j = 0; j < s.nss; j++) if (trial_rec.perm[j] != rec.perm[j]) keep = 0;
        for (int j = 0; j < l; j++) if (aligned_at(trial_rec, codes, j) != aligned_at(rec, codes, j)) keep = 0;
        if (keep) rec = trial_rec;
        else s.h[tone] = base;
      end
      aligned[0]++;
      if (aligned_at(rec, codes, l)) aligned[1]++;
    end
  endfunction

  // sorted-level modulation codes of a mode
  static function void level_codes(record_t rec, hl_mode m, output int code[4]);
    for (int l = 0; l < 4; l++) code[l] = m.modulation[rec.perm[l]];
  endfunction

  // g of sorted stream l in Q15.14
  static function longint spacing(record_t rec, int code[4], int l);
    return hl_model_pkg::tree_half_spacing(rec.rdiag[l], code[l]);
  endfunction

  static function int level(int m, int pam);
    return 2 * m - pam + 1;
  endfunction

  // Sum over the levels above l of pj[l][j] s_j for the points of a path, exact in Q.14
  static function void path_sum(record_t rec, int code[4], int nss, int path_i[4], int path_q[4], int l,
                                output longint acc_re, output longint acc_im);
    longint pj_re;
    longint pj_im;
    longint s_re;
    longint s_im;
    int     pam;
    acc_re = 0;
    acc_im = 0;
    for (int j = l + 1; j < nss; j++) begin
      pam   = pam_size(code[j]);
      pj_re = hl_model_pkg::tree_offdiag(rec.roff_re[l][j], code[j]);
      pj_im = hl_model_pkg::tree_offdiag(rec.roff_im[l][j], code[j]);
      s_re  = level(path_i[j], pam);
      s_im  = (code[j] == 0) ? 0 : level(path_q[j], pam);
      acc_re += pj_re * s_re - pj_im * s_im;
      acc_im += pj_re * s_im + pj_im * s_re;
    end
  endfunction

  // Residual of the parent whose points at the levels above l are path_i and path_q (level indices)
  static function void residual(record_t rec, int code[4], int nss, longint yr_re[4], longint yr_im[4],
                                int path_i[4], int path_q[4], int l, output longint b_re, output longint b_im);
    longint acc_re;
    longint acc_im;
    path_sum(rec, code, nss, path_i, path_q, l, acc_re, acc_im);
    b_re = hl_model_pkg::tree_residual(yr_re[l], acc_re);
    b_im = hl_model_pkg::tree_residual(yr_im[l], acc_im);
  endfunction

  // yr of the tree class in Q16.8
  static function void rotate(record_t rec, bit [127:0] data, int nss, int nrx, output longint yr_re[4],
                              output longint yr_im[4]);
    hl_model_pkg::tree_inputs(rec, data, nss, nrx, yr_re, yr_im);
  endfunction

  static function bit rotation_saturates(record_t rec, bit [127:0] data, int nss, int nrx);
    longint yr_re[4];
    longint yr_im[4];
    longint yt_re[4];
    longint yt_im[4];
    bit     sat_in;
    bit     sat_rot;
    hl_model_pkg::vector_front(rec, data, nss, nrx, yr_re, yr_im, yt_re, yt_im, sat_in, sat_rot, 1'b1);
    return sat_rot;
  endfunction

  static function bit [127:0] pack(int y_re[4], int y_im[4], int nrx);
    bit [127:0] data;
    for (int r = 0; r < 4; r++) begin
      data[32*r+:16]    = 16'(y_re[r]);
      data[32*r+16+:16] = 16'(y_im[r]);
      if (r >= nrx) data[32*r+:32] = $urandom;
    end
    return data;
  endfunction

  // CLASSIFICATION
  // One axis of one parent: bp is the residual part in Q16.8, g the half spacing in Q15.14 and window
  // the number of levels that can give a child. The level positions and the midpoints between them
  // are compared with bp << 6, exactly as the search does, so a tie is an exact tie of distances.
  static function void classify_axis(int code, longint bp, longint g, int pam, int window);
    longint term[64];
    int     rank[64];
    int     by_rank[64];
    longint x;
    longint outer;
    longint cap;
    int     capped;
    int     open;
    if (g == 0) begin
      counts[code][EDGE_G_ZERO]++;
      return;
    end
    x     = bp <<< 6;
    outer = g * (pam - 1);
    cap   = hl_model_pkg::pow2(`HL_DQ_W) - 1;
    if (x == outer || x == -outer) counts[code][EDGE_OUTERMOST]++;
    else if (x > outer || x < -outer) counts[code][EDGE_BEYOND]++;
    else if (x % (2 * g) == 0) counts[code][EDGE_MIDPOINT]++;
    else if ((x + g) % (2 * g) == 0) counts[code][EDGE_ON_LEVEL]++;
    if (bp >= cap || bp <= -cap) counts[code][EDGE_FAR]++;
    hl_model_pkg::tree_axis(bp, g, pam, term, rank);
    for (int m = 0; m < pam; m++) by_rank[rank[m]] = m;

    // capped levels of the window
    capped = 0;
    open   = 0;
    for (int m = 0; m < pam; m++)
      if (rank[m] < window) begin
        if (hl_model_pkg::tree_dq(bp, g, level(m, pam)) == cap) capped++;
        else open++;
      end
    if (capped > 0 && open > 0) counts[code][EDGE_CAP_SOME]++;
    if (capped > 0 && open == 0) counts[code][EDGE_CAP_ALL]++;

    // ties of the partial term that only the rank breaks
    for (int r = 0; r + 1 < window && r + 1 < pam; r++)
      if (term[by_rank[r]] == term[by_rank[r+1]] &&
          hl_model_pkg::tree_distance(bp, g, level(by_rank[r], pam)) !=
          hl_model_pkg::tree_distance(bp, g, level(by_rank[r+1], pam)) &&
          hl_model_pkg::tree_dq(bp, g, level(by_rank[r], pam)) != cap) begin
        counts[code][EDGE_TERM_TIE]++;
        break;
      end
  endfunction

  // Runs the model's search for one vector and classifies the residual of every parent of the final
  // list, each parent once.
  static function void classify(record_t rec, bit [127:0] data, int nss, int nrx, hl_mode m);
    longint yr_re[4];
    longint yr_im[4];
    longint metric[$];
    int     path_i[$][4];
    int     path_q[$][4];
    int     code[4];
    bit     seen[string];
    string  key;
    longint b_re;
    longint b_im;
    longint g;
    int     pam;
    int     window;
    vectors++;
    level_codes(rec, m, code);
    rotate(rec, data, nss, nrx, yr_re, yr_im);
    if (rotation_saturates(rec, data, nss, nrx)) saturated++;
    hl_model_pkg::tree_list(rec, yr_re, yr_im, nss, m.mod_word(), m.k(), m.presel, metric, path_i, path_q);
    foreach (metric[e])
      if (metric[e] == hl_model_pkg::pow2(`HL_MET_W) - 1) begin
        limited++;
        break;
      end
    foreach (metric[e])
      for (int l = nss - 1; l >= 0; l--) begin
        key = $sformatf("%0d", l);
        for (int j = nss - 1; j > l; j--) key = {key, $sformatf(":%0d.%0d", path_i[e][j], path_q[e][j])};
        if (seen.exists(key)) continue;
        seen[key] = 1;
        residual(rec, code, nss, yr_re, yr_im, path_i[e], path_q[e], l, b_re, b_im);
        g      = spacing(rec, code, l);
        pam    = pam_size(code[l]);
        window = (l == nss - 1) ? m.k() : `HL_CHILDREN;
        classify_axis(code[l], b_re, g, pam, window);
        if (code[l] != 0) classify_axis(code[l], b_im, g, pam, window);
      end
  endfunction

  // Prints the counts. Fails for a modulation of mods that never met a class of each, or when no
  // modulation met a class of any.
  static function void report(string what, int mods[$], edge_class_e each[$], edge_class_e any[$]);
    string  line;
    longint total;
    foreach (mods[i]) begin
      line = "";
      for (int c = 0; c < EDGE_CLASSES; c++) line = {line, $sformatf(" %s %0d", class_names[c], counts[mods[i]][c])};
      $display("INFO %s modulation %0d parents:%s", what, mods[i], line);
      foreach (each[n])
        if (counts[mods[i]][each[n]] == 0 && !(each[n] == EDGE_ON_LEVEL && pam_size(mods[i]) == 2))
          fail($sformatf("EDGES %s: no parent residual of modulation %0d was %s", what, mods[i],
                         class_names[each[n]]));
    end
    foreach (any[n]) begin
      total = 0;
      foreach (mods[i]) total += counts[mods[i]][any[n]];
      if (total == 0) fail($sformatf("EDGES %s: no parent residual was %s", what, class_names[any[n]]));
    end
    $display("INFO %s: %0d vectors, %0d of %0d aimed vectors met every residual exactly, %0d of %0d at e + n <= 7",
             what, vectors, aimed[1], aimed[0], fine[1], fine[0]);
    $display("INFO %s: %0d of %0d tuned streams with g a multiple of 64, %0d vectors with a metric at the limit",
             what, aligned[1], aligned[0], limited);
    $display("INFO %s: %0d vectors counted in SAT_ROT", what, saturated);
  endfunction

  // AIMING
  // yr is linear in y up to rounding: yr[i] = sum over r of qh[i][r] y[r] 2^(exp+1+n) / 2^24. The
  // minimum-norm y for a wanted yr comes from (M M^H) z = yr, y = M^H z, and a search over the last
  // few codes of y then meets the rounding of the residuals.
  static function bit solve_linear(int n, real a_re[4][4], real a_im[4][4], real v_re[4], real v_im[4],
                            output real z_re[4], output real z_im[4]);
    real m_re[4][5];
    real m_im[4][5];
    real f_re;
    real f_im;
    real d;
    real t_re;
    real t_im;
    int  p;
    for (int i = 0; i < n; i++) begin
      for (int j = 0; j < n; j++) begin
        m_re[i][j] = a_re[i][j];
        m_im[i][j] = a_im[i][j];
      end
      m_re[i][n] = v_re[i];
      m_im[i][n] = v_im[i];
    end
    for (int c = 0; c < n; c++) begin
      p = c;
      for (int i = c + 1; i < n; i++)
        if (m_re[i][c] * m_re[i][c] + m_im[i][c] * m_im[i][c] > m_re[p][c] * m_re[p][c] + m_im[p][c] * m_im[p][c]) p = i;
      if (m_re[p][c] * m_re[p][c] + m_im[p][c] * m_im[p][c] < 1.0e-18) return 0;
      for (int j = 0; j <= n; j++) begin
        t_re = m_re[c][j];
        t_im = m_im[c][j];
        m_re[c][j] = m_re[p][j];
        m_im[c][j] = m_im[p][j];
        m_re[p][j] = t_re;
        m_im[p][j] = t_im;
      end
      for (int i = 0; i < n; i++)
        if (i != c) begin
          d    = m_re[c][c] * m_re[c][c] + m_im[c][c] * m_im[c][c];
          f_re = (m_re[i][c] * m_re[c][c] + m_im[i][c] * m_im[c][c]) / d;
          f_im = (m_im[i][c] * m_re[c][c] - m_re[i][c] * m_im[c][c]) / d;
          for (int j = c; j <= n; j++) begin
            t_re = m_re[c][j];
            t_im = m_im[c][j];
            m_re[i][j] -= f_re * t_re - f_im * t_im;
            m_im[i][j] -= f_re * t_im + f_im * t_re;
          end
        end
    end
    for (int i = 0; i < n; i++) begin
      d       = m_re[i][i] * m_re[i][i] + m_im[i][i] * m_im[i][i];
      z_re[i] = (m_re[i][n] * m_re[i][i] + m_im[i][n] * m_im[i][i]) / d;
      z_im[i] = (m_im[i][n] * m_re[i][i] - m_re[i][n] * m_im[i][i]) / d;
    end
    return 1;
  endfunction

  static function int clip_sample(real v);
    if (v > 32767.0) return 32767;
    if (v < -32767.0) return -32767;
    return int'(v);
  endfunction

  // distance of the residuals of one path from their targets, summed over levels and axes
  static function longint miss(record_t rec, int code[4], int nss, int nrx, int y_re[4], int y_im[4],
                               int path_i[4], int path_q[4], longint want_re[4], longint want_im[4]);
    longint yr_re[4];
    longint yr_im[4];
    longint b_re;
    longint b_im;
    longint total;
    rotate(rec, pack(y_re, y_im, nrx), nss, nrx, yr_re, yr_im);
    total = 0;
    for (int l = 0; l < nss; l++) begin
      residual(rec, code, nss, yr_re, yr_im, path_i, path_q, l, b_re, b_im);
      total += (b_re > want_re[l]) ? b_re - want_re[l] : want_re[l] - b_re;
      if (code[l] != 0) total += (b_im > want_im[l]) ? b_im - want_im[l] : want_im[l] - b_im;
    end
    return total;
  endfunction

  // One code of y moves yr by up to 2^(e+n-7) codes, so above e + n = 7 an exact aim is luck and is
  // left out of the share of exact aims that edges_ties requires.
  static function void count_aim(record_t rec, longint cost);
    aimed[0]++;
    if (cost == 0) aimed[1]++;
    if (rec.exp_value + rec.nshift <= 7) begin
      fine[0]++;
      if (cost == 0) fine[1]++;
    end
  endfunction

  // Received vector whose residual at every level l, for the parent on the path, is want_re[l] +
  // j want_im[l] in Q16.8. cost is what is left of the distance to the targets.
  static function bit [127:0] aim(record_t rec, int code[4], int nss, int nrx, int path_i[4], int path_q[4],
                                  longint want_re[4], longint want_im[4], output longint cost);
    real    m_re[4][4];
    real    m_im[4][4];
    real    a_re[4][4];
    real    a_im[4][4];
    real    v_re[4];
    real    v_im[4];
    real    z_re[4];
    real    z_im[4];
    real    unit;
    longint acc_re;
    longint acc_im;
    int     y_re[4];
    int     y_im[4];
    int     trial_re[4];
    int     trial_im[4];
    longint trial;
    bit     better;

    // wanted yr in Q16.8
    for (int l = 0; l < nss; l++) begin
      path_sum(rec, code, nss, path_i, path_q, l, acc_re, acc_im);
      v_re[l] = real'(want_re[l]) + real'(acc_re) / 64.0;
      v_im[l] = real'(want_im[l]) + real'(acc_im) / 64.0;
    end

    // minimum-norm float solution
    unit = real'(longint'(1) << (rec.exp_value + 1 + rec.nshift)) / 16777216.0;
    for (int i = 0; i < nss; i++)
      for (int r = 0; r < nrx; r++) begin
        m_re[i][r] = real'(rec.qh_re[i][r]) * unit;
        m_im[i][r] = real'(rec.qh_im[i][r]) * unit;
      end
    for (int i = 0; i < nss; i++)
      for (int k = 0; k < nss; k++) begin
        a_re[i][k] = 0.0;
        a_im[i][k] = 0.0;
        for (int r = 0; r < nrx; r++) begin
          a_re[i][k] += m_re[i][r] * m_re[k][r] + m_im[i][r] * m_im[k][r];
          a_im[i][k] += m_im[i][r] * m_re[k][r] - m_re[i][r] * m_im[k][r];
        end
      end
    for (int r = 0; r < 4; r++) begin
      y_re[r] = 0;
      y_im[r] = 0;
    end
    if (solve_linear(nss, a_re, a_im, v_re, v_im, z_re, z_im))
      for (int r = 0; r < nrx; r++) begin
        real sr;
        real si;
        sr = 0.0;
        si = 0.0;
        for (int i = 0; i < nss; i++) begin
          sr += m_re[i][r] * z_re[i] + m_im[i][r] * z_im[i];
          si += m_re[i][r] * z_im[i] - m_im[i][r] * z_re[i];
        end
        y_re[r] = clip_sample(sr);
        y_im[r] = clip_sample(si);
      end

    // search over the last codes
    cost = miss(rec, code, nss, nrx, y_re, y_im, path_i, path_q, want_re, want_im);
    for (int step = 16; step >= 1 && cost != 0; step = step / 2) begin
      better = 1;
      for (int pass = 0; pass < 12 && better && cost != 0; pass++) begin
        better = 0;
        for (int v = 0; v < 2 * nrx && cost != 0; v++)
          for (int sign = -1; sign <= 1; sign += 2) begin
            trial_re = y_re;
            trial_im = y_im;
            if (v < nrx) trial_re[v] = clip_sample(real'(y_re[v] + sign * step));
            else trial_im[v-nrx] = clip_sample(real'(y_im[v-nrx] + sign * step));
            trial = miss(rec, code, nss, nrx, trial_re, trial_im, path_i, path_q, want_re, want_im);
            if (trial < cost) begin
              cost   = trial;
              y_re   = trial_re;
              y_im   = trial_im;
              better = 1;
              break;
            end
          end
      end
    end
    return pack(y_re, y_im, nrx);
  endfunction

  // Largest |yr[l]| in Q16.8 that one axis can take with every sample at the limit of yn
  static function longint rotated_reach(record_t rec, int nrx, int l);
    real yn_top;
    real qh_sum;
    real top;
    yn_top = real'(hl_model_pkg::min64(hl_model_pkg::pow2(`HL_Y_W - 1) - 1, longint'(32767) << (rec.exp_value + 1)));
    qh_sum = 0.0;
    for (int r = 0; r < nrx; r++)
      qh_sum += $sqrt(real'(rec.qh_re[l][r] * rec.qh_re[l][r] + rec.qh_im[l][r] * rec.qh_im[l][r]));
    top = yn_top * qh_sum * real'(longint'(1) << rec.nshift) / 16777216.0;
    if (top > real'(hl_model_pkg::pow2(`HL_YN_W - 1) - 1)) return hl_model_pkg::pow2(`HL_YN_W - 1) - 1;
    return longint'(top);
  endfunction

  // Far targets along a path, from the root down. The root residual is put up to two spacings outside
  // the outermost level on a random side. Below it, the residual of each axis is put on the side away
  // from the sum of the path above, where that sum helps it pass the distance cap (128 noise units):
  // inside the band in which the cap covers only part of the child window, or past it. Every path
  // point is the outermost level on the side of its residual, so that it is the first child of its
  // parent. Positions are worked out in Q.14, the format of g L, and rounded to Q16.8 at the end.
  static function void plan_far(record_t rec, int code[4], int nss, int nrx, int root_window,
                                output int path_i[4], output int path_q[4], output longint want_re[4],
                                output longint want_im[4]);
    longint acc[2];
    longint want[2];
    longint g;
    longint cap;
    longint reach;
    int     pam;
    int     window;
    int     side;
    int     m[2];
    cap = (hl_model_pkg::pow2(`HL_DQ_W) - 1) <<< 6;
    for (int l = 0; l < 4; l++) begin
      path_i[l]  = 0;
      path_q[l]  = 0;
      want_re[l] = 0;
      want_im[l] = 0;
    end
    for (int l = nss - 1; l >= 0; l--) begin
      pam    = pam_size(code[l]);
      g      = spacing(rec, code, l);
      window = (l == nss - 1) ? root_window : `HL_CHILDREN;
      if (window > pam) window = pam;
      path_sum(rec, code, nss, path_i, path_q, l, acc[0], acc[1]);
      for (int axis = 0; axis < 2; axis++) begin
        reach = (rotated_reach(rec, nrx, l) <<< 6) + ((acc[axis] < 0) ? -acc[axis] : acc[axis]) - 4096;
        side  = (acc[axis] == 0) ? (chance(50) ? 1 : -1) : ((acc[axis] < 0) ? 1 : -1);
        if (l == nss - 1) want[axis] = g * (pam - 1 + urange(0, 4));
        else if (chance(50)) want[axis] = cap + g * (pam - 1) - g * urange(1, 2 * (window - 1));
        else want[axis] = cap + g * (pam - 1) + longint'({$urandom, $urandom} % (4 * g + 4097));
        if (want[axis] > reach) want[axis] = reach;
        want[axis] = hl_model_pkg::rnd(want[axis], 6) * side;
        m[axis]    = (side > 0) ? pam - 1 : 0;
      end
      path_i[l]  = m[0];
      want_re[l] = want[0];
      if (code[l] != 0) begin
        path_q[l]  = m[1];
        want_im[l] = want[1];
      end
    end
  endfunction

  // CHANNELS
  // kind 0: well conditioned (condition number 1 to 3), 1: near singular (300 to 3,000),
  // 2: two equal columns, 3: one column 2^-10 of the others (a single column 2^-3)
  static function hl_tone_channel edge_channel(int nss, int nrx, int kind);
    hl_tone_channel h;
    int             a;
    int             b;
    case (kind)
      0: h = (nss == 1) ? hl_gen::channel(1, 0, 0.12) :
                 hl_coupled_tests::coupled_channel(nss, nrx, 1.0 + 2.0 * real'($urandom % 1000) / 1000.0, 0.12 / real'(nss));
      1: h = (nss == 1) ? hl_gen::channel(1, 0, 0.12) :
                 hl_coupled_tests::coupled_channel(nss, nrx, $pow(10.0, 2.5 + real'($urandom % 1000) / 1000.0),
                                                   0.12 / real'(nss));
      default: begin
        h = hl_gen::channel(nss, 0, 0.12 / real'(nss));
        a = urange(0, nss - 1);
        b = (nss > 1) ? (a + urange(1, nss - 1)) % nss : a;
        for (int r = 0; r < 4; r++)
          if (kind == 2 && nss > 1) begin
            h.hr[r][b] = h.hr[r][a];
            h.hi[r][b] = h.hi[r][a];
          end else begin
            h.hr[r][b] = h.hr[r][b] >>> ((nss > 1) ? 10 : 3);
            h.hi[r][b] = h.hi[r][b] >>> ((nss > 1) ? 10 : 3);
          end
      end
    endcase
    return h;
  endfunction

  // Channel entries of a tone are scaled down by 2^-shift, shift min_shift to max_shift, and the noise
  // with them, so that the tone exponent and with it the reach of the rotated vector grow.
  static function hl_channel_set edge_set(hl_tests t, int id, int nss, int nrx, int ntones, bit low_noise,
                                          int min_shift, int max_shift);
    hl_channel_set  s;
    hl_tone_channel h;
    real            snr;
    int             shift;
    s = hl_gen::make_set(id, nss, nrx, t.tone_pick(ntones, 0, t.bank_tones - 1));
    foreach (s.tones[i]) begin
      h     = edge_channel(nss, nrx, i % 4);
      shift = urange(min_shift, max_shift);
      for (int r = 0; r < 4; r++)
        for (int c = 0; c < 4; c++) begin
          h.hr[r][c] = h.hr[r][c] >>> shift;
          h.hi[r][c] = h.hi[r][c] >>> shift;
        end
      snr                = low_noise ? real'(urange(40, 60)) : real'(urange(0, 10));
      s.h[s.tones[i]]    = h;
      s.code[s.tones[i]] = nvar_code(0.12 * $pow(10.0, -snr / 10.0) / real'(1 << (2 * shift)));
    end
    return s;
  endfunction

  static function void push(hl_tests t, int tone, int id, bit sop, bit swap, bit last, bit [127:0] data);
    hl_rx_item it;
    it      = new;
    it.data = data;
    it.user = hl_gen::rx_user(tone, sop, swap, id);
    it.last = last;
    it.gap  = chance(t.gap_pct) ? urange(1, t.gap_max) : 0;
    t.env.rx_q.push_back(it);
  endfunction

  // A mode with one modulation on every stream, or with a mixed set when code is negative
  static function hl_mode edge_mode(int code, int ksel, bit presel);
    hl_mode m;
    m        = hl_mode::make(`HL_DET_KBEST, code, code, code, code);
    if (code < 0) foreach (m.modulation[s]) m.modulation[s] = urange(0, 6);
    m.ksel   = ksel;
    m.presel = presel;
    m.scale  = urange(8, 64);
    m.clip   = chance(20) ? urange(1, 126) : 127;
    return m;
  endfunction

  // Virtual level of one axis around the path point m of a PAM of size pam: target kind 0 between
  // two levels, 1 on an inner level, 2 on the outermost level, 3 half a spacing beyond it, 4 one
  // spacing beyond it, 5 at zero.
  static function void pick_target(int pam, output int m, output int virt);
    int kind;
    bit top;
    kind = urange(0, 5);
    top  = chance(50);
    case (kind)
      0: begin
        m    = urange(0, pam - 1);
        virt = level(m, pam) + ((m == 0 || (m < pam - 1 && chance(50))) ? 1 : -1);
      end
      1: begin
        m    = (pam > 2) ? urange(1, pam - 2) : urange(0, 1);
        virt = level(m, pam);
      end
      2, 3, 4: begin
        m    = top ? pam - 1 : 0;
        virt = level(m, pam) + (top ? 1 : -1) * (kind - 2);
      end
      default: begin
        m    = pam / 2 - (chance(50) ? 1 : 0);
        virt = 0;
      end
    endcase
  endfunction

  // TESTS

  // Received vectors aimed so that, for one path of the tree, the residual at every level lies exactly
  // between two levels, on a level, on the outermost level or just outside it. Every modulation on
  // every stream count of the build, K = 4 and K_MAX, preselection on and off, well-conditioned and
  // near-singular channels, low and high noise. The tones are tuned first so that g is a multiple of 64.
  static task edges_ties(hl_tests t);
    hl_channel_set s;
    hl_mode        m;
    record_t       recs[int];
    int            code[4];
    int            path_i[4];
    int            path_q[4];
    int            virt_re[4];
    int            virt_im[4];
    longint        want_re[4];
    longint        want_im[4];
    longint        cost;
    int            nss;
    int            nrx;
    int            id;
    int            ntones;
    int            nsym;
    int            mods[$];
    int            pam;
    bit [127:0]    data;
    edge_class_e   each[$];
    edge_class_e   any[$];
    ntones         = 8;
    nsym           = 2;
    void'($value$plusargs("TONES=%d", ntones));
    void'($value$plusargs("SYMBOLS=%d", nsym));
    t.gap_pct             = 10;
    t.env.stall_pct       = 5;
    t.env.burst_per_mille = 2;
    id                    = 0;
    for (int c = 0; c <= 6; c++) begin
      mods.push_back(c);
      for (nss = 1; nss <= t.max_streams; nss++) begin
        id  = id % 15 + 1;
        nrx = urange(nss, t.max_rx);
        s   = edge_set(t, id, nss, nrx, ntones, (c + nss) % 2, 0, 2);
        foreach (s.tones[i]) align_spacing(t, s, s.tones[i], c);
        recs.delete();
        foreach (s.tones[i]) recs[s.tones[i]] = record_of(t, s, s.tones[i]);
        t.load(s);
        for (int k = 0; k < 2; k++) begin
          m = edge_mode(c, k ? hl_mode::ksel_top : 0, (c + nss + k) % 2);
          t.commit(m);
          for (int sym = 0; sym < nsym; sym++)
            foreach (s.tones[i]) begin
              level_codes(recs[s.tones[i]], m, code);
              for (int l = 0; l < 4; l++) begin
                pam = pam_size(code[l]);
                pick_target(pam, path_i[l], virt_re[l]);
                if (code[l] == 0) begin
                  path_q[l]  = 0;
                  virt_im[l] = 0;
                end else pick_target(pam, path_q[l], virt_im[l]);
              end
              for (int l = 0; l < nss; l++) begin
                want_re[l] = hl_model_pkg::rnd(spacing(recs[s.tones[i]], code, l) * virt_re[l], 6);
                want_im[l] = hl_model_pkg::rnd(spacing(recs[s.tones[i]], code, l) * virt_im[l], 6);
              end
              data = aim(recs[s.tones[i]], code, nss, nrx, path_i, path_q, want_re, want_im, cost);
              count_aim(recs[s.tones[i]], cost);
              classify(recs[s.tones[i]], data, nss, nrx, m);
              push(t, s.tones[i], id, sym == 0 && i == 0, k == 0 && sym == 0 && i == 0, i == s.tones.size() - 1, data);
            end
        end
      end
    end
    t.env.wait_rx_sent();
    each = '{EDGE_MIDPOINT, EDGE_ON_LEVEL, EDGE_OUTERMOST, EDGE_BEYOND};
    any  = '{EDGE_TERM_TIE};
    report("edges_tree_ties", mods, each, any);
    if (fine[0] == 0 || fine[1] * 4 < fine[0])
      fail($sformatf("EDGES only %0d of %0d aimed vectors at e + n <= 7 met every residual exactly", fine[1],
                     fine[0]));
    t.env.finish_test();
  endtask

  // Received points far beyond the outermost level on either side, full-scale samples and strong
  // coupling, so that residuals pass the distance cap and the child window is partly or wholly capped.
  static task edges_far(hl_tests t);
    hl_channel_set  s;
    hl_mode         m;
    record_t        recs[int];
    hl_tone_channel h;
    int             nss;
    int             nrx;
    int             id;
    int             ntones;
    int             nsym;
    int             mods[$];
    int             pam;
    int             way;
    real            x_re[4];
    real            x_im[4];
    real            amp;
    real            nsd;
    real            acc_re;
    real            acc_im;
    int             y_re[4];
    int             y_im[4];
    int             code[4];
    int             path_i[4];
    int             path_q[4];
    longint         want_re[4];
    longint         want_im[4];
    longint         cost;
    bit [127:0]     data;
    edge_class_e    each[$];
    edge_class_e    any[$];
    ntones         = 8;
    nsym           = 2;
    void'($value$plusargs("TONES=%d", ntones));
    void'($value$plusargs("SYMBOLS=%d", nsym));
    t.gap_pct             = 10;
    t.env.stall_pct       = 5;
    t.env.burst_per_mille = 2;
    id                    = 0;
    for (int c = -1; c <= 6; c++) begin
      if (c >= 0) mods.push_back(c);
      for (nss = 1; nss <= t.max_streams; nss++) begin
        id  = id % 15 + 1;
        nrx = urange(nss, t.max_rx);
        s   = edge_set(t, id, nss, nrx, ntones, (c + nss) % 4 != 0, 3, 6);
        recs.delete();
        foreach (s.tones[i]) recs[s.tones[i]] = record_of(t, s, s.tones[i]);
        t.load(s);
        for (int k = 0; k < 2; k++) begin
          m = edge_mode(c, k ? hl_mode::ksel_top : 0, chance(50));
          t.commit(m);
          for (int sym = 0; sym < nsym; sym++)
            foreach (s.tones[i]) begin
              h   = s.h[s.tones[i]];
              nsd = $sqrt(nvar_value(s.code[s.tones[i]]) / 2.0);
              way = urange(0, 7);
              for (int col = 0; col < 4; col++) begin
                pam       = pam_size(m.modulation[col]);
                amp       = real'(amp_q16(m.modulation[col])) / 65536.0;
                // way 0: every axis outside, 1: one stream outside, 2: opposite edges, 3: full scale,
                // 4 to 7: aimed past the distance cap
                x_re[col] = real'(urange(pam + 1, 3 * pam + 8)) * (chance(50) ? 1.0 : -1.0);
                x_im[col] = (m.modulation[col] == 0) ? 0.0 : real'(urange(pam + 1, 3 * pam + 8)) * (chance(50) ? 1.0 : -1.0);
                if (way == 1 && col != 0) begin
                  x_re[col] = real'(level(urange(0, pam - 1), pam));
                  x_im[col] = (m.modulation[col] == 0) ? 0.0 : real'(level(urange(0, pam - 1), pam));
                end
                if (way == 2) begin
                  x_re[col] = real'((col % 2) ? pam - 1 : 1 - pam) * 1.5;
                  x_im[col] = (m.modulation[col] == 0) ? 0.0 : -x_re[col];
                end
                x_re[col] *= amp;
                x_im[col] *= amp;
              end
              for (int r = 0; r < 4; r++) begin
                acc_re = nsd * gauss();
                acc_im = nsd * gauss();
                for (int col = 0; col < nss; col++) begin
                  acc_re += (real'(h.hr[r][col]) * x_re[col] - real'(h.hi[r][col]) * x_im[col]) / 32768.0;
                  acc_im += (real'(h.hr[r][col]) * x_im[col] + real'(h.hi[r][col]) * x_re[col]) / 32768.0;
                end
                y_re[r] = quantize(acc_re);
                y_im[r] = quantize(acc_im);
                if (way == 3) begin
                  y_re[r] = chance(50) ? 32767 : (chance(50) ? -32768 : -32767);
                  y_im[r] = chance(50) ? 32767 : (chance(50) ? -32768 : -32767);
                end
              end
              data = pack(y_re, y_im, nrx);
              if (way >= 4) begin
                level_codes(recs[s.tones[i]], m, code);
                plan_far(recs[s.tones[i]], code, nss, nrx, m.k(), path_i, path_q, want_re, want_im);
                data = aim(recs[s.tones[i]], code, nss, nrx, path_i, path_q, want_re, want_im, cost);
                count_aim(recs[s.tones[i]], cost);
              end
              classify(recs[s.tones[i]], data, nss, nrx, m);
              push(t, s.tones[i], id, sym == 0 && i == 0, k == 0 && sym == 0 && i == 0, i == s.tones.size() - 1, data);
            end
        end
      end
    end
    t.env.wait_rx_sent();
    each = '{EDGE_BEYOND};
    any  = '{EDGE_FAR, EDGE_CAP_SOME, EDGE_CAP_ALL};
    report("edges_tree_far", mods, each, any);
    if (limited == 0) fail("EDGES edges_tree_far: no final list held a metric at the limit");
    t.env.finish_test();
  endtask

endclass
