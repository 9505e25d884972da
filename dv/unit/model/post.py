import math
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "py"))

from hl_fixed import (NSHIFT_MAX, PAIRS, QGRP_EXP, QGRP_NSHIFT, RDIAG_W, RGRP_NINV, RGRP_PERM, RGRP_RDIAG, RGRP_ROFF,  # noqa: E402
                      RGRP_RINV, RGRP_RTIL, RGRP_SIGMA, RGRP_SINRM, RGRP_SINRS, RGRP_UNBM, RGRP_UNBS, RINV_W, ROFF_W,
                      RTIL_W, SINR_W, UNB_W, noise_shift, record_groups, rnd, sat, usat)
from hl_fixed import sorted_qr as sorted_qr_codes  # noqa: E402

PAM = [2, 2, 4, 8, 16, 32, 64]
CONST_A = [65536, 46341, 20724, 10112, 5026, 2510, 1254]
CONST_IA = [1024, 1448, 3238, 6636, 13351, 26742, 53503]
CONST_A2 = [16777216, 8388608, 1677722, 399458, 98690, 24600, 6146]
GL_W = 32
YN_W = 24
B_W = 24
DQ_W = 15
GT_W = 20
MET_MAX = (1 << 22) - 1


# NOTATION
def field(value, lsb, width, signed=False):
    v = (value >> lsb) & ((1 << width) - 1)
    if signed and v >> (width - 1):
        v -= 1 << width
    return v


def sample(value, index):
    v = field(value, 16 * index, 16, True)
    return -32767 if v == -32768 else v


# NORMALIZATION
def normalize(h_raw, nvar, nss, nrx):
    v = [0] * 32
    for c in range(4):
        for r in range(4):
            for part in range(2):
                k = (4 * c + r) * 2 + part
                v[k] = sample(h_raw, k) if c < nss and r < nrx else 0
    largest = max(abs(x) for x in v)
    if largest == 0:
        e = 15
    else:
        e = 0
        while largest << e < 1 << 14:
            e += 1
    h_norm = 0
    for k in range(32):
        h_norm |= ((v[k] << e) & 0xFFFF) << (16 * k)
    sigma, n, sn, clamp = noise_shift((nvar & 0xFFF) << (20 + 2 * e - (nvar >> 12)))
    return h_norm, e, sigma, clamp, n, sn


# SORTED QR
def sorted_qr(h_norm, sigma, nss):
    h = [[(field(h_norm, (4 * c + r) * 32, 16, True), field(h_norm, (4 * c + r) * 32 + 16, 16, True))
          for c in range(4)] for r in range(4)]
    return sorted_qr_codes(h, sigma, nss)


# CHANNEL RECORD
def record(h_norm, sigma, n, sn, e, nss, clamp):
    a, b, perm = sorted_qr(h_norm, sigma, nss)
    return record_groups(a, b, perm, e, n, sn, nss, clamp)


# DETECTION
def llr(u, pam, b, gl, clip):
    levels = [(2 * m - pam + 1, (m ^ (m >> 1)) >> b & 1) for m in range(pam)]
    l0 = min((l for l, bit in levels if bit == 0), key=lambda l: abs(u - l * 1024))
    l1 = min((l for l, bit in levels if bit == 1), key=lambda l: abs(u - l * 1024))
    v = rnd((l0 - l1) * (2 * u - (l0 + l1) * 1024) * gl, 26)
    return max(-clip, min(clip, v)), abs(v) > clip


def detect(nss, nrx, det, modulation, scale, clip, q, g, y, ksel=0, presel=0):
    flags = [0, 0, 0]

    def satr(x, w):
        if sat(x, w) != x:
            flags[1] = 1
        return sat(x, w)

    e = field(q, QGRP_EXP, 4)
    yn = []
    for r in range(4):
        yr, yi = (sample(y, 2 * r), sample(y, 2 * r + 1)) if r < nrx else (0, 0)
        if r < nrx and 32767 in (abs(yr), abs(yi)):
            flags[0] = 1
        yn.append((satr(yr << (e + 1), 20), satr(yi << (e + 1), 20)))
    qh = [[(field(q, (4 * i + r) * 36, 18, True), field(q, (4 * i + r) * 36 + 18, 18, True)) for r in range(4)]
          for i in range(4)]
    rinv = [field(g, RGRP_RINV + RINV_W * i, RINV_W) for i in range(4)]
    perm = [field(g, RGRP_PERM + 2 * i, 2) for i in range(4)]
    rtil = {}
    for pair, (i, j) in enumerate(PAIRS):
        rtil[i, j] = tuple(field(g, RGRP_RTIL + 2 * RTIL_W * pair + RTIL_W * part, RTIL_W, True) for part in range(2))
    base_sinr, base_unb = (RGRP_SINRS, RGRP_UNBS) if det == 1 else (RGRP_SINRM, RGRP_UNBM)

    # a tree vector takes yr in noise units, Q16.8
    n = field(q, QGRP_NSHIFT, 4)
    shift, width = (24 - n, YN_W) if det == 2 else (16, 20)
    yr, yt, code, gu, gl = [], [], [], [], []
    for i in range(nss):
        re = sum(qh[i][r][0] * yn[r][0] - qh[i][r][1] * yn[r][1] for r in range(4))
        im = sum(qh[i][r][0] * yn[r][1] + qh[i][r][1] * yn[r][0] for r in range(4))
        yr.append((satr(rnd(re, shift), width), satr(rnd(im, shift), width)))
        yt.append((rnd(yr[i][0] * rinv[i], 16), rnd(yr[i][1] * rinv[i], 16)))
        assert det == 2 or all(-(1 << 32) <= part < 1 << 32 for part in yt[i])
        code.append((modulation >> (3 * perm[i])) & 7)
        gu.append(usat(rnd(field(g, base_unb + UNB_W * i, UNB_W) * CONST_IA[code[i]], 10), 26))
        gl.append(usat(rnd(field(g, base_sinr + SINR_W * i, SINR_W) * CONST_A2[code[i]] * scale, 22), GL_W))

    if det == 2:
        found = tree_search(g, nss, modulation, 4 * (ksel + 1), presel, yr)
        word, clipped = list_llrs(g, nss, modulation, scale, clip, found)
        flags[2] = clipped
        return word, flags

    x, u, s = {}, {}, {}
    for i in range(nss - 1, -1, -1):
        if det == 1:
            re = im = 0
            for j in range(i + 1, nss):
                p = [sat(rnd(rtil[i, j][part] * CONST_A[code[j]], 16), 27) for part in range(2)]
                re += p[0] * s[j][0] - p[1] * s[j][1]
                im += p[0] * s[j][1] + p[1] * s[j][0]
            x[i] = (sat(yt[i][0] - re, 20), sat(yt[i][1] - im, 20))
        else:
            re = sum(rtil[i, j][0] * x[j][0] - rtil[i, j][1] * x[j][1] for j in range(i + 1, nss))
            im = sum(rtil[i, j][0] * x[j][1] + rtil[i, j][1] * x[j][0] for j in range(i + 1, nss))
            x[i] = (sat(yt[i][0] - rnd(re, 16), 20), sat(yt[i][1] - rnd(im, 16), 20))
        u[i] = [sat(rnd(x[i][part] * gu[i], 22), 18) for part in range(2)]
        pam = PAM[code[i]]
        decision = [min(pam - 1, max(-(pam - 1), 2 * (u[i][part] >> 11) + 1)) for part in range(2)]
        s[i] = (decision[0], 0 if code[i] == 0 else decision[1])

    lanes = []
    for stream in range(nss):
        i = perm.index(stream)
        pam = PAM[code[i]]
        for part in range(1 if code[i] == 0 else 2):
            for b in range(int(math.log2(pam)) - 1, -1, -1):
                value, clipped = llr(u[i][part], pam, b, gl[i], clip)
                flags[2] |= clipped
                lanes.append(value & 0xFF)
    word = 0
    for n, value in enumerate(lanes):
        word |= value << (8 * n)
    return word, flags


# K-BEST SEARCH
def level(m, pam):
    return 2 * m - pam + 1


def distance(bp, g, lev):
    return abs((bp << 6) - g * lev)


def term(bp, g, lev):
    dq = min(rnd(distance(bp, g, lev), 6), (1 << DQ_W) - 1)
    return rnd(dq * dq, 8)


def ranks(bp, g, levels):
    order = sorted(levels, key=lambda lev: (distance(bp, g, lev), lev))
    return {lev: n for n, lev in enumerate(order)}


def children(b_re, b_im, g, code, presel, q_re, q_im, count):
    pam = PAM[code]
    levels = [level(m, pam) for m in range(pam)]
    q_levels = [0] if code == 0 else levels
    rank_i, rank_q = ranks(b_re, g, levels), ranks(b_im, g, q_levels)
    found = []
    for li in levels:
        for lq in q_levels:
            if not presel or code == 0 or (li < 0) == bool(q_re):
                rect = 0
            elif (lq < 0) == bool(q_im):
                rect = 1
            else:
                continue
            found.append((term(b_re, g, li) + term(b_im, g, lq), rect, rank_i[li], rank_q[lq],
                          (li + pam - 1) // 2, 0 if code == 0 else (lq + pam - 1) // 2))
    found.sort()
    return [(f[0], f[4], f[5]) for f in found[:count]]


def record_fields(g):
    rdiag = [field(g, RGRP_RDIAG + RDIAG_W * i, RDIAG_W) for i in range(4)]
    perm = [field(g, RGRP_PERM + 2 * i, 2) for i in range(4)]
    roff = {}
    for pair, (i, j) in enumerate(PAIRS):
        roff[i, j] = tuple(field(g, RGRP_ROFF + 2 * ROFF_W * pair + ROFF_W * part, ROFF_W, True) for part in range(2))
    return rdiag, perm, roff, field(g, RGRP_SIGMA, 17), field(g, RGRP_NINV, 17)


def tree_search(g, nss, modulation, k, presel, yr):
    rdiag, perm, roff, _, _ = record_fields(g)
    code = [(modulation >> (3 * perm[i])) & 7 for i in range(4)]
    half = [rnd(rdiag[i] * CONST_A[code[i]], 10) for i in range(4)]
    root_re, root_im = yr[nss - 1]

    def point(i, mi, mq):
        return level(mi, PAM[code[i]]), 0 if code[i] == 0 else level(mq, PAM[code[i]])

    found = [(0, {})]
    for lvl in range(nss - 1, -1, -1):
        grown = []
        for parent, (metric, path) in enumerate(found):
            re, im = yr[lvl][0] << 6, yr[lvl][1] << 6
            for j in range(lvl + 1, nss):
                pr, pi = (rnd(roff[lvl, j][part] * CONST_A[code[j]], 10) for part in range(2))
                sr, si = point(j, *path[j])
                re -= pr * sr - pi * si
                im -= pr * si + pi * sr
            b_re, b_im = sat(rnd(re, 6), B_W), sat(rnd(im, 6), B_W)
            best = children(b_re, b_im, half[lvl], code[lvl], presel and lvl == nss - 1, root_re < 0, root_im < 0,
                            k if lvl == nss - 1 else 4)
            for rank, (p, mi, mq) in enumerate(best):
                grown.append((min(metric + p, MET_MAX), parent, rank, {**path, lvl: (mi, mq)}))
        grown.sort(key=lambda c: c[:3])
        found = [(c[0], c[3]) for c in grown[:k]]
    return found


def list_llrs(g, nss, modulation, scale, clip, found):
    rdiag, perm, _, sn, ninv = record_fields(g)
    code = [(modulation >> (3 * perm[i])) & 7 for i in range(4)]
    half = [rnd(rdiag[i] * CONST_A[code[i]], 10) for i in range(4)]
    bias = [rnd(sn * sn * CONST_A2[code[i]], 32) for i in range(4)]
    corrected = []
    for metric, path in found:
        total = 0
        for i in range(nss):
            li = level(path[i][0], PAM[code[i]])
            lq = 0 if code[i] == 0 else level(path[i][1], PAM[code[i]])
            total += bias[i] * (li * li + lq * lq)
        assert rnd(total, 16) < 1 << 14
        corrected.append((metric - rnd(total, 16), path))
    gt = rnd(ninv * scale, 4)
    assert gt < 1 << GT_W
    clipped = 0
    word, lane = 0, 0
    for stream in range(nss):
        i = perm.index(stream)
        pam = PAM[code[i]]
        for axis in range(1 if code[i] == 0 else 2):
            for b in range(int(math.log2(pam)) - 1, -1, -1):
                sets = ([], [])
                for metric, path in corrected:
                    m = path[i][axis]
                    sets[((m ^ (m >> 1)) >> b) & 1].append(metric)
                if half[i] == 0:
                    value = 0
                elif sets[0] and sets[1]:
                    v = rnd((min(sets[1]) - min(sets[0])) * gt, 24)
                    clipped |= abs(v) > clip
                    value = max(-clip, min(clip, v))
                else:
                    value = clip if sets[0] else -clip
                word |= (value & 0xFF) << (8 * lane)
                lane += 1
    return word, int(clipped)


def show(value):
    if isinstance(value, tuple) and all(isinstance(v, int) for v in value):
        return tuple(hex(v) if v > 9 else v for v in value)
    return value


def main():
    path = os.path.join(sys.argv[1], "model_vectors.txt")
    if not os.path.exists(path):
        print("post.py: %s missing" % path)
        return 1
    counts = {"N": 0, "Q": 0, "D": 0, "T": 0, "C": 0}
    mismatches = 0
    tree_vectors, entries = 0, 0
    shifts = {}
    limited = 0
    for line in open(path):
        f = line.split()
        if not f:
            continue
        kind = f[0]
        counts[kind] += 1
        if kind == "N":
            nss, nrx, nvar, h_raw = int(f[1]), int(f[2]), int(f[3], 16), int(f[4], 16)
            want = normalize(h_raw, nvar, nss, nrx)
            got = (int(f[5], 16),) + tuple(int(x) for x in f[6:11])
            shifts[want[4]] = shifts.get(want[4], 0) + 1
        elif kind == "Q":
            nss, sigma, n, sn, e, clamp = (int(x) for x in f[1:7])
            want = record(int(f[7], 16), sigma, n, sn, e, nss, clamp)
            got = (int(f[8], 16), int(f[9], 16))
        elif kind == "D":
            nss, nrx, det, ksel, presel = (int(v) for v in f[1:6])
            modulation, scale, clip = int(f[6], 16), int(f[7], 16), int(f[8], 16)
            q, g, y = int(f[9], 16), int(f[10], 16), int(f[11], 16)
            word, flags = detect(nss, nrx, det, modulation, scale, clip, q, g, y, ksel, presel)
            want = (word, flags[0], flags[1], int(flags[2]))
            got = (int(f[12], 16), int(f[13]), int(f[14]), int(f[15]))
            tree_vectors += det == 2
        elif kind == "T":
            nss, modulation, k, presel = int(f[1]), int(f[2], 16), int(f[3]), int(f[4])
            scale, clip, g = int(f[5], 16), int(f[6], 16), int(f[7], 16)
            yr = [(int(f[8 + 2 * i]), int(f[9 + 2 * i])) for i in range(4)]
            lanes, clipped, size = int(f[16], 16), int(f[17]), int(f[18])
            listed = []
            for entry in f[19:19 + size]:
                v = [int(x) for x in entry.split(":")]
                listed.append((v[0], {i: (v[1 + 2 * i], v[2 + 2 * i]) for i in range(nss)}))
            limited += sum(m == MET_MAX for m, _ in listed)
            searched = tree_search(g, nss, modulation, k, presel, yr)
            want = ([(m, sorted(p.items())) for m, p in searched], list_llrs(g, nss, modulation, scale, clip, listed))
            got = ([(m, sorted(p.items())) for m, p in listed], (lanes, clipped))
            entries += size
        else:
            b_re, b_im, g, code, presel, q_re, q_im, count, size = (int(v) for v in f[1:10])
            want = children(b_re, b_im, g, code, presel, q_re, q_im, count)
            got = [tuple(int(x) for x in entry.split(":")) for entry in f[10:10 + size]]
            if len(got) != size or len(f) != 10 + size:
                got = None
        if want != got:
            mismatches += 1
            if mismatches <= 10:
                print("MISMATCH %s line %d" % (kind, sum(counts.values())))
                print("  model  %s" % (show(got),))
                print("  python %s" % (show(want),))
    print("post.py: %d normalizations, %d records, %d vectors (%d tree), %d lists with %d entries, "
          "%d child orders, %d mismatches" % (counts["N"], counts["Q"], counts["D"], tree_vectors, counts["T"],
                                             entries, counts["C"], mismatches))
    print("post.py: %d list entries at the metric limit" % limited)
    print("post.py: noise shifts of the tones %s" % " ".join("%d:%d" % item for item in sorted(shifts.items())))
    if min(counts.values()) == 0 or tree_vectors == 0:
        return 1
    if len(shifts) <= NSHIFT_MAX:
        print("post.py: not every noise shift from 0 to %d was seen" % NSHIFT_MAX)
        return 1
    return 1 if mismatches else 0


if __name__ == "__main__":
    sys.exit(main())
