// MODULATION CONSTANTS
function automatic int pam_size(int code);
  case (code)
    0, 1:    return 2;
    2:       return 4;
    3:       return 8;
    4:       return 16;
    5:       return 32;
    6:       return 64;
    default: begin
      range_error("modulation code 7");
      return 2;
    end
  endcase
endfunction

function automatic longint const_a(int code);
  case (code)
    0:       return 65536;
    1:       return 46341;
    2:       return 20724;
    3:       return 10112;
    4:       return 5026;
    5:       return 2510;
    default: return 1254;
  endcase
endfunction

function automatic longint const_at(int code);
  case (code)
    0:       return 16777216;
    1:       return 11863283;
    2:       return 5305422;
    3:       return 2588781;
    4:       return 1286754;
    5:       return 642433;
    default: return 321099;
  endcase
endfunction

function automatic longint const_ia(int code);
  case (code)
    0:       return 1024;
    1:       return 1448;
    2:       return 3238;
    3:       return 6636;
    4:       return 13351;
    5:       return 26742;
    default: return 53503;
  endcase
endfunction

function automatic longint const_a2(int code);
  case (code)
    0:       return 16777216;
    1:       return 8388608;
    2:       return 1677722;
    3:       return 399458;
    4:       return 98690;
    5:       return 24600;
    default: return 6146;
  endcase
endfunction

function automatic int log2_int(int v);
  int n = 0;
  while ((1 << n) < v) n++;
  return n;
endfunction

// DECISIONS AND LLRS
function automatic longint decide(longint u, int pam);
  return min64(pam - 1, max64(-(pam - 1), 2 * (u >>> 11) + 1));
endfunction

function automatic longint nearest_level(longint u, int pam, int b, bit value);
  longint best = 0;
  longint best_distance = -1;
  for (int m = 0; m < pam; m++) begin
    int label = m ^ (m >> 1);
    longint level = 2 * m - pam + 1;
    longint distance = u - level * 1024;
    if (distance < 0) distance = -distance;
    if (((label >> b) & 1) == value && (best_distance < 0 || distance < best_distance)) begin
      best = level;
      best_distance = distance;
    end
  end
  return best;
endfunction

function automatic longint llr_bit(longint u, int pam, int b, longint gl, int clip, inout bit clipped);
  longint l0 = nearest_level(u, pam, b, 1'b0);
  longint l1 = nearest_level(u, pam, b, 1'b1);
  longint d = (l0 - l1) * (2 * u - (l0 + l1) * 1024);
  longint v = rnd(mul(d, gl), 26);
  if (v > clip || v < -clip) clipped = 1'b1;
  return min64(clip, max64(-clip, v));
endfunction

function automatic void axis_llrs(longint u, int pam, longint gl, int clip, inout int lane,
                                  inout bit [`HL_LLR_DATA_W-1:0] lanes, inout bit clipped);
  for (int b = log2_int(pam) - 1; b >= 0; b--) begin
    lanes[8*lane +: 8] = 8'(llr_bit(u, pam, b, gl, clip, clipped));
    lane++;
  end
endfunction

// gl = usat(rnd(sinr * A2 * scale, 22), 32), whose product can pass 63 bits
function automatic longint linear_gain(longint sinr, longint a2, longint scale);
  bit [127:0] product;
  if (sinr < 0 || a2 < 0 || scale < 0) range_error("negative linear gain factor");
  product = 128'(sinr) * 128'(a2) * 128'(scale);
  product = (product + (128'd1 << 21)) >> 22;
  return (product > 128'((longint'(1) << `HL_GL_W) - 1)) ? (longint'(1) << `HL_GL_W) - 1 : longint'(product);
endfunction

// RECEIVE FRONT END
localparam int YT_WIDTH = 33;  // Q17.16, never saturated

// yr of the linear class in Q4.16 with yt, or of the tree class in noise units
// (Q16.8), where yt is not formed and left at zero.
function automatic void vector_front(input hl_record rec, input bit [127:0] ydata, input int nss, input int nrx,
                                     output longint yr_re[4], output longint yr_im[4], output longint yt_re[4],
                                     output longint yt_im[4], output bit sat_in, output bit sat_rot,
                                     input bit tree = 1'b0);
  longint yn_re[4], yn_im[4];
  longint acc_re, acc_im;
  int     shift = tree ? 24 - rec.nshift : 16;
  int     width = tree ? `HL_YN_W : `HL_Y_W;

  sat_in = 1'b0;
  sat_rot = 1'b0;
  if (tree && (rec.nshift < 0 || rec.nshift > int'(`HL_NSHIFT_MAX))) range_error("noise shift");

  // INPUT AND NORMALIZATION
  for (int r = 0; r < 4; r++) begin
    longint y_re;
    longint y_im;
    y_re = 0;
    y_im = 0;
    if (r < nrx) begin
      y_re = clamp_sample(ydata[32*r +: 16]);
      y_im = clamp_sample(ydata[32*r + 16 +: 16]);
      if (y_re == 32767 || y_re == -32767 || y_im == 32767 || y_im == -32767) sat_in = 1'b1;
    end
    yn_re[r] = sat_flag(y_re <<< (rec.exp_value + 1), `HL_Y_W, sat_rot);
    yn_im[r] = sat_flag(y_im <<< (rec.exp_value + 1), `HL_Y_W, sat_rot);
  end

  // ROTATION
  for (int i = 0; i < 4; i++) begin
    yr_re[i] = 0;
    yr_im[i] = 0;
    yt_re[i] = 0;
    yt_im[i] = 0;
  end
  for (int i = 0; i < nss; i++) begin
    acc_re = 0;
    acc_im = 0;
    for (int r = 0; r < 4; r++) begin
      acc_re += mul(rec.qh_re[i][r], yn_re[r]) - mul(rec.qh_im[i][r], yn_im[r]);
      acc_im += mul(rec.qh_re[i][r], yn_im[r]) + mul(rec.qh_im[i][r], yn_re[r]);
    end
    yr_re[i] = sat_flag(rnd(acc_re, shift), width, sat_rot);
    yr_im[i] = sat_flag(rnd(acc_im, shift), width, sat_rot);
    if (!tree) begin
      yt_re[i] = fit(rnd(mul(yr_re[i], rec.rinv[i]), 16), YT_WIDTH);
      yt_im[i] = fit(rnd(mul(yr_im[i], rec.rinv[i]), 16), YT_WIDTH);
    end
  end
endfunction

function automatic void mmse_estimate(input hl_record rec, input longint yt_re[4], input longint yt_im[4],
                                      input int nss, output longint x_re[4], output longint x_im[4]);
  longint acc_re, acc_im;
  for (int i = 0; i < 4; i++) begin
    x_re[i] = 0;
    x_im[i] = 0;
  end
  for (int i = nss - 1; i >= 0; i--) begin
    acc_re = 0;
    acc_im = 0;
    for (int j = i + 1; j < nss; j++) begin
      acc_re += mul(rec.rtil_re[i][j], x_re[j]) - mul(rec.rtil_im[i][j], x_im[j]);
      acc_im += mul(rec.rtil_re[i][j], x_im[j]) + mul(rec.rtil_im[i][j], x_re[j]);
    end
    x_re[i] = sat(yt_re[i] - rnd(acc_re, 16), `HL_X_W);
    x_im[i] = sat(yt_im[i] - rnd(acc_im, 16), `HL_X_W);
  end
endfunction

// yr of the tree class as hl_kbest sees it
function automatic void tree_inputs(input hl_record rec, input bit [127:0] ydata, input int nss, input int nrx,
                                    output longint yr_re[4], output longint yr_im[4]);
  longint yt_re[4], yt_im[4];
  bit     sat_in, sat_rot;
  vector_front(rec, ydata, nss, nrx, yr_re, yr_im, yt_re, yt_im, sat_in, sat_rot, 1'b1);
endfunction

// VECTOR DETECTION
function automatic void detect_vector(input hl_record rec, input bit [127:0] ydata, input int nss,
                                      input int nrx, input bit [1:0] det, input bit [11:0] modulation,
                                      input bit [7:0] scale, input bit [6:0] clip,
                                      output bit [`HL_LLR_DATA_W-1:0] lanes, output bit sat_in,
                                      output bit sat_rot, output bit sat_llr, input bit [1:0] ksel = 2'd0,
                                      input bit presel = 1'b0);
  longint yr_re[4], yr_im[4], yt_re[4], yt_im[4];
  longint x_re[4], x_im[4], u_re[4], u_im[4], s_re[4], s_im[4];
  longint gu[4], gl[4], a[4];
  int     code[4], pam[4];
  longint acc_re, acc_im, p_re, p_im;
  int     lane = 0;

  lanes = '0;
  sat_llr = 1'b0;
  if (det == 2'd3) range_error("detector code 3");
  vector_front(rec, ydata, nss, nrx, yr_re, yr_im, yt_re, yt_im, sat_in, sat_rot, det == `HL_DET_KBEST);

  // TREE SEARCH
  if (det == `HL_DET_KBEST) begin
    longint metric[$];
    int     path_m_i[$][4], path_m_q[$][4];
    tree_list(rec, yr_re, yr_im, nss, modulation, 4 * (int'(ksel) + 1), presel, metric, path_m_i, path_m_q);
    tree_llrs(rec, nss, modulation, scale, clip, metric, path_m_i, path_m_q, lanes, sat_llr);
    return;
  end

  // PER-STREAM CONSTANTS
  for (int i = 0; i < nss; i++) begin
    longint unb = (det == `HL_DET_SIC) ? rec.unb_s[i] : rec.unb_m[i];
    longint sinr = (det == `HL_DET_SIC) ? rec.sinr_s[i] : rec.sinr_m[i];
    code[i] = int'(modulation[3*rec.perm[i] +: 3]);
    pam[i] = pam_size(code[i]);
    a[i] = const_a(code[i]);
    gu[i] = usat(rnd(mul(unb, const_ia(code[i])), 10), `HL_GU_W);
    gl[i] = linear_gain(sinr, const_a2(code[i]), longint'(scale));
  end

  // BACK SUBSTITUTION AND DECISIONS
  if (det == `HL_DET_MMSE) mmse_estimate(rec, yt_re, yt_im, nss, x_re, x_im);
  for (int i = nss - 1; i >= 0; i--) begin
    if (det == `HL_DET_SIC) begin
      acc_re = 0;
      acc_im = 0;
      for (int j = i + 1; j < nss; j++) begin
        p_re = sat(rnd(mul(rec.rtil_re[i][j], a[j]), 16), `HL_SICP_W);
        p_im = sat(rnd(mul(rec.rtil_im[i][j], a[j]), 16), `HL_SICP_W);
        acc_re += mul(p_re, s_re[j]) - mul(p_im, s_im[j]);
        acc_im += mul(p_re, s_im[j]) + mul(p_im, s_re[j]);
      end
      x_re[i] = sat(yt_re[i] - acc_re, `HL_X_W);
      x_im[i] = sat(yt_im[i] - acc_im, `HL_X_W);
    end
    u_re[i] = sat(rnd(mul(x_re[i], gu[i]), 22), `HL_U_W);
    u_im[i] = sat(rnd(mul(x_im[i], gu[i]), 22), `HL_U_W);
    s_re[i] = decide(u_re[i], pam[i]);
    s_im[i] = (code[i] == 0) ? 0 : decide(u_im[i], pam[i]);
  end

  // LLRS IN ORIGINAL STREAM ORDER
  for (int stream = 0; stream < nss; stream++)
    for (int i = 0; i < 4; i++)
      if (rec.perm[i] == stream) begin
        axis_llrs(u_re[i], pam[i], gl[i], int'(clip), lane, lanes, sat_llr);
        if (code[i] != 0) axis_llrs(u_im[i], pam[i], gl[i], int'(clip), lane, lanes, sat_llr);
      end
endfunction
