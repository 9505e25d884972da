import math

CORDIC_ITER = 18
CORDIC_GAIN = 10188014
CORDIC_GAIN_SHIFT = 24

SIGMA_MAX = (1 << 17) - 1
NSHIFT_MAX = 12

# RECORD LAYOUT
QH_W, RDIAG_W, RTIL_W, ROFF_W, RINV_W, SINR_W, UNB_W, NINV_W, S_W = 18, 23, 27, 24, 28, 33, 24, 17, 30
QGRP_EXP, QGRP_NSHIFT = 576, 580
RGRP_RDIAG, RGRP_RTIL, RGRP_RINV = 0, 92, 416
RGRP_SINRM, RGRP_UNBM, RGRP_SINRS, RGRP_UNBS = 528, 660, 756, 888
RGRP_NINV, RGRP_SIGMA, RGRP_PERM, RGRP_RANK, RGRP_CLAMP, RGRP_ROFF = 984, 1001, 1018, 1026, 1030, 1031
RANK_THRESHOLD = 16
PAIRS = [(0, 1), (0, 2), (0, 3), (1, 2), (1, 3), (2, 3)]


# FIXED-POINT NOTATION
def rnd(x, s):
    """x / 2^s rounded half up."""
    return (x + (1 << (s - 1))) >> s


def sat(x, w):
    """x clipped to the symmetric range of a w-bit signed field."""
    top = (1 << (w - 1)) - 1
    return max(-top, min(top, x))


def usat(x, w):
    return max(0, min((1 << w) - 1, x))


def rcp(p, x, w):
    """2^p / x truncated and clipped to w bits, all ones for x = 0."""
    top = (1 << w) - 1
    return top if x == 0 else min(top, (1 << p) // x)


def to_bits(x, w):
    return x & ((1 << w) - 1)


# CORDIC
def gain(v):
    return rnd(v * CORDIC_GAIN, CORDIC_GAIN_SHIFT)


def vectoring(x, y, track=None):
    """Compensated magnitude, flip and directions. A track function sees (x, y) after each iteration."""
    flip = x < 0
    if flip:
        x, y = -x, -y
    dirs = []
    for i in range(CORDIC_ITER):
        d = y < 0
        if d:
            x, y = x - (y >> i), y + (x >> i)
        else:
            x, y = x + (y >> i), y - (x >> i)
        if track:
            track(x, y)
        dirs.append(d)
    return gain(x), flip, dirs


def rotation(u, v, flip, dirs, track=None):
    if flip:
        u, v = -u, -v
    for i, d in enumerate(dirs):
        if d:
            u, v = u - (v >> i), v + (u >> i)
        else:
            u, v = u + (v >> i), v - (u >> i)
        if track:
            track(u, v)
    return gain(u), gain(v)


def sorted_qr(h, sigma, nss, track=None, norm_w=None):
    """Sorted QR of [H; sigma I] in the working codes of hl_qrd_core, with h[r][c] = (re, im) in Q1.15.

    Rows 0 to 3 of a hold R and those of b hold Q^H. Given norm_w, every column norm is
    asserted to fit that many signed bits.
    """
    a = [[[0, 0] for _ in range(4)] for _ in range(8)]
    b = [[[0, 0] for _ in range(4)] for _ in range(8)]
    for r in range(4):
        for c in range(4):
            a[r][c] = [h[r][c][0] << 7, h[r][c][1] << 7]
        b[r][r] = [1 << 22, 0]
    for c in range(4):
        a[4 + c][c] = [sigma << 6, 0]

    def sq(v):
        return (v * v) >> 16

    norm = [sum(sq(a[r][c][0]) + sq(a[r][c][1]) for r in range(4)) + sq(sigma << 6) for c in range(4)]
    remaining = [0, 1, 2, 3]
    perm = []
    for k in range(4):
        present = [c for c in remaining if c < nss]
        p = min(present, key=lambda c: (norm[c], c)) if present else remaining[0]
        perm.append(p)
        others = [c for c in remaining if c != p]

        # phase steps
        for r in list(range(k, 4)) + [4 + perm[j] for j in range(k)]:
            x, flip, dirs = vectoring(a[r][p][0], a[r][p][1], track)
            a[r][p] = [x, 0]
            for c in others:
                a[r][c] = list(rotation(a[r][c][0], a[r][c][1], flip, dirs, track))
            for c in range(4):
                b[r][c] = list(rotation(b[r][c][0], b[r][c][1], flip, dirs, track))

        # Givens steps
        for i in list(range(k + 1, 4)) + [4 + perm[j] for j in range(k + 1)]:
            x, flip, dirs = vectoring(a[k][p][0], a[i][p][0], track)
            a[k][p] = [x, 0]
            a[i][p] = [0, 0]
            for mat, cols in ((a, others), (b, range(4))):
                for c in cols:
                    for part in (0, 1):
                        mat[k][c][part], mat[i][c][part] = rotation(mat[k][c][part], mat[i][c][part], flip, dirs,
                                                                    track)

        # norm update
        for c in others:
            norm[c] -= sq(a[k][c][0]) + sq(a[k][c][1])
            if norm_w:
                assert -(1 << (norm_w - 1)) <= norm[c] < (1 << (norm_w - 1))
        remaining = others
    return a, b, perm


# NOISE
def noise_shift(noise):
    """sigma, noise shift n, noise-unit sigma sn and clamp flag of the scaled noise variance N."""
    if noise >= 1 << 34:
        return SIGMA_MAX, 0, SIGMA_MAX, 1
    n = 0
    while n < NSHIFT_MAX and noise << (2 * n + 2) < 1 << 34:
        n += 1
    return math.isqrt(noise), n, math.isqrt(noise << (2 * n)), 0


# CHANNEL RECORD
def record_groups(a, b, perm, e, n, sn, nss, clamp):
    """Q and R group words of a tone from the working values of sorted_qr."""
    q = e << QGRP_EXP | n << QGRP_NSHIFT
    for i in range(4):
        for r in range(4):
            for part in range(2):
                q |= to_bits(sat(rnd(b[i][r][part], 6), QH_W), QH_W) << ((4 * i + r) * 36 + QH_W * part)

    rd = [usat(rnd(a[i][perm[i]][0], 6), 19) for i in range(4)]
    rdiag = [usat(rnd(a[i][perm[i]][0] << n, 14), RDIAG_W) for i in range(4)]
    rinv = [rcp(32, x, RINV_W) for x in rd]
    rtil, roff = {}, {}
    for i, j in PAIRS:
        entry = a[i][perm[j]]
        rtil[i, j] = [sat(rnd(sat(rnd(entry[part], 6), 20) * rinv[i], 16), RTIL_W) for part in range(2)]
        roff[i, j] = [sat(rnd(entry[part] << n, 14), ROFF_W) for part in range(2)]

    # S = sn R^-1 from the last row up
    s = {}
    for i in range(4):
        s[i, i] = [sat(rnd(sn * rinv[i], 16), S_W), 0]
    for j in range(4):
        for i in range(j - 1, -1, -1):
            re = sum(rtil[i, k][0] * s[k, j][0] - rtil[i, k][1] * s[k, j][1] for k in range(i + 1, j + 1))
            im = sum(rtil[i, k][0] * s[k, j][1] + rtil[i, k][1] * s[k, j][0] for k in range(i + 1, j + 1))
            s[i, j] = [sat(-rnd(re, 16), S_W), sat(-rnd(im, 16), S_W)]

    def sinr(w):
        return min((1 << SINR_W) - 1, rcp(34 + 2 * n, w, 34) - 1024)

    def unb(w):
        return rcp(40, (1 << 24) - (w >> (2 * n)), UNB_W)

    g = 0
    for i in range(4):
        wm = min(1 << (24 + 2 * n), sum(s[i, j][0] ** 2 + s[i, j][1] ** 2 for j in range(i, nss)) >> 8)
        ws = min(1 << (24 + 2 * n), (s[i, i][0] ** 2) >> 8)
        g |= rdiag[i] << (RGRP_RDIAG + RDIAG_W * i)
        g |= rinv[i] << (RGRP_RINV + RINV_W * i)
        g |= sinr(wm) << (RGRP_SINRM + SINR_W * i)
        g |= unb(wm) << (RGRP_UNBM + UNB_W * i)
        g |= sinr(ws) << (RGRP_SINRS + SINR_W * i)
        g |= unb(ws) << (RGRP_UNBS + UNB_W * i)
        g |= perm[i] << (RGRP_PERM + 2 * i)
        g |= int(rd[i] <= RANK_THRESHOLD) << (RGRP_RANK + i)
    for pair, (i, j) in enumerate(PAIRS):
        for part in range(2):
            g |= to_bits(rtil[i, j][part], RTIL_W) << (RGRP_RTIL + 2 * RTIL_W * pair + RTIL_W * part)
            g |= to_bits(roff[i, j][part], ROFF_W) << (RGRP_ROFF + 2 * ROFF_W * pair + ROFF_W * part)
    g |= rcp(48, max(sn * sn, 1 << 32), NINV_W) << RGRP_NINV
    g |= sn << RGRP_SIGMA
    g |= clamp << RGRP_CLAMP
    return q, g
