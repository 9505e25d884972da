// K-BEST TREE SEARCH
function automatic longint tree_level(int m, int pam);
  return longint'(2 * m - pam + 1);
endfunction

// d = |(bp << 6) - g L| in Q.14, exact
function automatic longint tree_distance(longint bp, longint g, longint level);
  longint d = (bp <<< 6) - mul(g, level);
  return (d < 0) ? -d : d;
endfunction

// dq = min(rnd(d, 6), 2^15 - 1) in Q7.8
function automatic longint tree_dq(longint bp, longint g, longint level);
  return min64(rnd(tree_distance(bp, g, level), 6), pow2(`HL_DQ_W) - 1);
endfunction

// t = rnd(dq^2, 8) in Q14.8
function automatic longint tree_term(longint bp, longint g, longint level);
  longint dq = tree_dq(bp, g, level);
  return rnd(mul(dq, dq), 8);
endfunction

// Terms of the levels of one axis, and rank[m], the rank of index m by (distance, level)
function automatic void tree_axis(input longint bp, input longint g, input int pam, output longint term[64],
                                  output int rank[64]);
  longint distance[64];
  int     down = -1, up = 0;

  for (int m = 0; m < pam; m++) begin
    longint delta;
    delta = (bp <<< 6) - mul(g, tree_level(m, pam));
    distance[m] = (delta < 0) ? -delta : delta;
    term[m] = tree_term(bp, g, tree_level(m, pam));
    if (delta >= 0) down = m;
  end

  // MERGE BOTH SIDES OF BP
  // The distance falls up to bp and rises after it, so the levels below bp
  // (walked down) and those above it (walked up) are merged. With g = 0 every
  // distance is |bp| and the order is that of the levels.
  if (g == 0) begin
    for (int m = 0; m < pam; m++) rank[m] = m;
    return;
  end
  up = down + 1;
  for (int r = 0; r < pam; r++)
    if (up >= pam || (down >= 0 && distance[down] <= distance[up])) begin
      rank[down] = r;
      down--;
    end else begin
      rank[up] = r;
      up++;
    end
endfunction

// Rectangle of a point: 0 (A) or 1 (B), or -1 when preselection drops it.
function automatic int tree_rectangle(int code, bit presel, bit q_re, bit q_im, longint li, longint lq);
  if (!presel || code == 0 || (li < 0) == q_re) return 0;
  if ((lq < 0) == q_im) return 1;
  return -1;
endfunction

function automatic void tree_children(input longint b_re, input longint b_im, input longint g, input int code,
                                      input bit presel, input bit q_re, input bit q_im, input int count,
                                      output longint part[$], output int m_i[$], output int m_q[$]);
  int     pam = pam_size(code);
  int     q_levels = (code == 0) ? 1 : pam;
  longint term_i[64], term_q[64], key_i[64], key_q[64];
  int     rank_i[64], rank_q[64], index_i[64], index_q[64];
  longint best[$];
  longint limit = pow2(62);  // last key of a full list
  longint low_q;

  part.delete();
  m_i.delete();
  m_q.delete();

  // AXIS TERMS AND RANKS
  tree_axis(b_re, g, pam, term_i, rank_i);
  if (code == 0) begin
    term_q[0] = tree_term(b_im, g, 0);
    rank_q[0] = 0;
  end else tree_axis(b_im, g, pam, term_q, rank_q);
  for (int m = 0; m < pam; m++) index_i[rank_i[m]] = m;
  for (int m = 0; m < q_levels; m++) index_q[rank_q[m]] = m;

  // KEY PARTS
  // key: partial metric, rectangle, I rank, Q rank
  for (int m = 0; m < pam; m++) key_i[m] = (term_i[m] << 13) | (longint'(rank_i[m]) << 6);
  for (int m = 0; m < q_levels; m++) key_q[m] = (term_q[m] << 13) | longint'(rank_q[m]);

  // FIRST CHILDREN
  // Points are visited nearest levels first so that the list fills with good
  // keys early. A row whose key with the smallest Q part is not below the
  // limit is passed over, and the rectangle, which can only raise a key, is
  // looked up only for a key that is already below it.
  low_q = key_q[0];
  for (int m = 1; m < q_levels; m++) low_q = min64(low_q, key_q[m]);
  for (int ri = 0; ri < pam; ri++) begin
    int mi;
    mi = index_i[ri];
    if (key_i[mi] + low_q >= limit) continue;
    for (int rq = 0; rq < q_levels; rq++) begin
      longint key;
      int     mq, rect, pos;
      mq = index_q[rq];
      key = key_i[mi] + key_q[mq];
      if (key >= limit) continue;
      rect = tree_rectangle(code, presel, q_re, q_im, tree_level(mi, pam), (code == 0) ? 0 : tree_level(mq, pam));
      key = key | (longint'(rect) << 12);
      if (rect < 0 || key >= limit) continue;
      pos = best.size();
      while (pos > 0 && best[pos - 1] > key) pos--;
      best.insert(pos, key);
      if (best.size() > count) void'(best.pop_back());
      if (best.size() == count) limit = best[$];
    end
  end

  for (int n = 0; n < best.size(); n++) begin
    part.push_back(best[n] >>> 13);
    m_i.push_back(index_i[int'((best[n] >> 6) & 63)]);
    m_q.push_back(index_q[int'(best[n] & 63)]);
  end
endfunction

// LEVEL CONSTANTS
// g = rnd(rdiag AT, 18) in Q15.14, half the point spacing of a stream
function automatic longint tree_half_spacing(longint rdiag, int code);
  return fit(rnd(mul(rdiag, const_at(code)), 18), `HL_G_W + 1);
endfunction

// pj = rnd(roff AT_j, 18) in Q16.14, one part
function automatic longint tree_offdiag(longint roff, int code);
  return fit(rnd(mul(roff, const_at(code)), 18), `HL_PJ_W);
endfunction

// b = sat(rnd((yr << 6) - sum, 6), 24) in Q16.8, one part, with the exact sum of pj s
function automatic longint tree_residual(longint yr, longint sum);
  return sat(rnd(fit((yr <<< 6) - sum), 6), `HL_B_W);
endfunction

// Accumulated metric, limited to 2^22 - 1
function automatic longint tree_accumulate(longint metric, longint part);
  return min64(metric + part, pow2(`HL_MET_W) - 1);
endfunction

function automatic void tree_list(input hl_record rec, input longint yr_re[4], input longint yr_im[4],
                                  input int nss, input bit [11:0] modulation, input int k, input bit presel,
                                  output longint metric[$], output int path_m_i[$][4], output int path_m_q[$][4]);
  int     code[4], pam[4];
  longint g[4];
  longint pj_re[4][4], pj_im[4][4];
  int     zero_path[4] = '{0, 0, 0, 0};
  bit     sign_re, sign_im;

  // LEVEL CONSTANTS
  for (int l = 0; l < 4; l++) begin
    code[l] = int'(modulation[3*rec.perm[l] +: 3]);
    pam[l] = pam_size(code[l]);
  end
  for (int l = 0; l < nss; l++) begin
    g[l] = tree_half_spacing(rec.rdiag[l], code[l]);
    for (int j = l + 1; j < nss; j++) begin
      pj_re[l][j] = tree_offdiag(rec.roff_re[l][j], code[j]);
      pj_im[l][j] = tree_offdiag(rec.roff_im[l][j], code[j]);
    end
  end

  // PRESELECTION SIGNS
  // The root residual is yr of the root stream, zero counted as positive.
  sign_re = (yr_re[nss - 1] < 0);
  sign_im = (yr_im[nss - 1] < 0);

  // ROOT PARENT
  metric.delete();
  path_m_i.delete();
  path_m_q.delete();
  metric.push_back(0);
  path_m_i.push_back(zero_path);
  path_m_q.push_back(zero_path);

  for (int l = nss - 1; l >= 0; l--) begin
    longint keys[$];
    longint child_metric[$];
    int     child_parent[$], child_i[$], child_q[$];
    longint next_metric[$];
    int     next_i[$][4], next_q[$][4];
    int     count;

    // Locals of a loop body are cleared by hand, because their
    // initializers are not rerun on every pass in every simulator.
    keys.delete();
    child_metric.delete();
    child_parent.delete();
    child_i.delete();
    child_q.delete();
    next_metric.delete();
    next_i.delete();
    next_q.delete();
    count = (l == nss - 1) ? k : `HL_CHILDREN;

    // CHILDREN OF EVERY PARENT
    // key: accumulated metric, then the child number, which follows parent and child rank
    for (int p = 0; p < metric.size(); p++) begin
      longint acc_re, acc_im, b_re, b_im;
      longint part[$];
      int     m_i[$], m_q[$];
      acc_re = 0;
      acc_im = 0;
      for (int j = l + 1; j < nss; j++) begin
        longint s_re, s_im;
        s_re = tree_level(path_m_i[p][j], pam[j]);
        s_im = (code[j] == 0) ? 0 : tree_level(path_m_q[p][j], pam[j]);
        acc_re += mul(pj_re[l][j], s_re) - mul(pj_im[l][j], s_im);
        acc_im += mul(pj_re[l][j], s_im) + mul(pj_im[l][j], s_re);
      end
      b_re = tree_residual(yr_re[l], acc_re);
      b_im = tree_residual(yr_im[l], acc_im);
      tree_children(b_re, b_im, g[l], code[l], presel && l == nss - 1, sign_re, sign_im, count, part, m_i, m_q);
      for (int r = 0; r < part.size(); r++) begin
        longint total, key;
        int     pos;
        total = tree_accumulate(metric[p], part[r]);
        key = (total << 16) | longint'(child_metric.size());
        if (keys.size() < k || key < keys[$]) begin
          pos = keys.size();
          while (pos > 0 && keys[pos - 1] > key) pos--;
          keys.insert(pos, key);
          if (keys.size() > k) void'(keys.pop_back());
        end
        child_metric.push_back(total);
        child_parent.push_back(p);
        child_i.push_back(m_i[r]);
        child_q.push_back(m_q[r]);
      end
    end

    // LIST OF THE LEVEL
    for (int n = 0; n < keys.size(); n++) begin
      int id;
      int pi[4], pq[4];
      id = int'(keys[n] & 16'hFFFF);
      pi = path_m_i[child_parent[id]];
      pq = path_m_q[child_parent[id]];
      pi[l] = child_i[id];
      pq[l] = child_q[id];
      next_metric.push_back(child_metric[id]);
      next_i.push_back(pi);
      next_q.push_back(pq);
    end
    metric = next_metric;
    path_m_i = next_i;
    path_m_q = next_q;
  end
endfunction

// LIST LLRS
function automatic bit tree_label_bit(int m, int b);
  return 1'(((m ^ (m >> 1)) >> b) & 1);
endfunction

function automatic void tree_corrected(input hl_record rec, input int nss, input bit [11:0] modulation,
                                       input longint metric[$], input int path_m_i[$][4],
                                       input int path_m_q[$][4], output longint corrected[$]);
  longint c[4];
  int     code[4], pam[4];

  for (int i = 0; i < nss; i++) begin
    code[i] = int'(modulation[3*rec.perm[i] +: 3]);
    pam[i] = pam_size(code[i]);
    c[i] = rnd(mul(mul(rec.sigma, rec.sigma), const_a2(code[i])), 32);
  end
  corrected.delete();
  for (int e = 0; e < metric.size(); e++) begin
    longint bias, li, lq;
    bias = 0;
    for (int i = 0; i < nss; i++) begin
      li = tree_level(path_m_i[e][i], pam[i]);
      lq = (code[i] == 0) ? 0 : tree_level(path_m_q[e][i], pam[i]);
      bias += mul(c[i], li * li + lq * lq);
    end
    corrected.push_back(fit(metric[e] - fit(rnd(bias, 16), 15), `HL_CM_W));
  end
endfunction

function automatic void tree_llrs(input hl_record rec, input int nss, input bit [11:0] modulation,
                                  input bit [7:0] scale, input bit [6:0] clip, input longint metric[$],
                                  input int path_m_i[$][4], input int path_m_q[$][4],
                                  output bit [`HL_LLR_DATA_W-1:0] lanes, output bit sat_llr);
  longint corrected[$];
  longint gt = fit(rnd(mul(rec.ninv, longint'(scale)), 4), `HL_GT_W + 1);
  longint limit = longint'(clip);
  int     lane = 0;

  lanes = '0;
  sat_llr = 1'b0;
  tree_corrected(rec, nss, modulation, metric, path_m_i, path_m_q, corrected);

  for (int stream = 0; stream < nss; stream++)
    for (int i = 0; i < nss; i++)
      if (rec.perm[i] == stream) begin
        int code, pam;
        longint g;
        code = int'(modulation[3*stream +: 3]);
        pam = pam_size(code);
        g = tree_half_spacing(rec.rdiag[i], code);
        for (int axis = 0; axis < ((code == 0) ? 1 : 2); axis++)
          for (int b = log2_int(pam) - 1; b >= 0; b--) begin
            longint best[2];
            bit     found[2];
            longint llr, v;
            best = '{-1, -1};
            found = '{1'b0, 1'b0};
            for (int e = 0; e < corrected.size(); e++) begin
              bit value;
              value = tree_label_bit((axis == 0) ? path_m_i[e][i] : path_m_q[e][i], b);
              if (!found[value] || corrected[e] < best[value]) begin
                best[value] = corrected[e];
                found[value] = 1'b1;
              end
            end
            if (g == 0) llr = 0;
            else if (!found[1]) llr = limit;
            else if (!found[0]) llr = -limit;
            else begin
              v = rnd(mul(best[1] - best[0], gt), 24);
              if (v > limit || v < -limit) sat_llr = 1'b1;
              llr = min64(limit, max64(-limit, v));
            end
            lanes[8*lane +: 8] = 8'(llr);
            lane++;
          end
      end
endfunction
