import os
import sys

import numpy as np

TONES = 3000
SEED = 20250

QR_W = 26
QR_F = 22
SIGMA_MAX = (1 << 17) - 1

# input word: R, B, real, last, tone, bank, perm, sigma, exp, clamp, nss - 1, gap
IN_R = 0
IN_B = 832
IN_REAL = 1664
IN_LAST = 1665
IN_TONE = 1666
IN_BANK = 1677
IN_PERM = 1678
IN_SIGMA = 1686
IN_EXP = 1703
IN_CLAMP = 1707
IN_NSS = 1708
IN_GAP = 1710
IN_BITS = 1718

# expected word: Q group, R group, rank event
EX_Q = 0
EX_R = 580
EX_RANK = 1662
EX_BITS = 1663


def rnd(x, s):
    return (x + (1 << (s - 1))) >> s


def sat(x, w):
    top = (1 << (w - 1)) - 1
    return max(-top, min(top, x))


def usat(x, w):
    return max(0, min((1 << w) - 1, x))


def rcp(p, x, w):
    if x == 0:
        return (1 << w) - 1
    return min((1 << w) - 1, (1 << p) // x)


def field(value, width):
    return value & ((1 << width) - 1)


def record(r, b, sigma, nss):
    """r[i][j], b[i][r] are (re, im) working codes; returns the record fields."""
    qh = [[(sat(rnd(b[i][k][0], 6), 18), sat(rnd(b[i][k][1], 6), 18)) for k in range(4)]
          for i in range(4)]
    rdiag = [usat(rnd(r[i][i][0], 6), 19) for i in range(4)]
    rinv = [rcp(32, rdiag[i], 24) for i in range(4)]
    rank = [rdiag[i] <= 256 for i in range(4)]
    rtil = {}
    roff = {}
    for i in range(4):
        for j in range(i + 1, 4):
            raw = [sat(rnd(r[i][j][part], 6), 20) for part in range(2)]
            rtil[i, j] = tuple(sat(rnd(raw[part] * rinv[i], 16), 20) for part in range(2))
            roff[i, j] = tuple(sat(rnd(r[i][j][part], 6), 19) for part in range(2))
    isig2 = rcp(40, sigma * sigma, 24)
    s = {}
    for i in range(3, -1, -1):
        s[i, i] = (sat(rnd(sigma * rinv[i], 16), 20), 0)
        for j in range(i + 1, 4):
            re = 0
            im = 0
            for k in range(i + 1, j + 1):
                ar, ai = rtil[i, k]
                br, bi = s[k, j]
                re += ar * br - ai * bi
                im += ar * bi + ai * br
            s[i, j] = (sat(-rnd(re, 16), 20), sat(-rnd(im, 16), 20))
    wm = []
    ws = []
    for i in range(4):
        total = sum(s[i, j][0] ** 2 + s[i, j][1] ** 2 for j in range(i, nss))
        wm.append(min(1 << 24, total >> 8))
        ws.append(min(1 << 24, (s[i, i][0] ** 2) >> 8))

    def sinr(w):
        return min((1 << 24) - 1, rcp(34, w, 32) - 1024)

    def unb(w):
        return rcp(40, (1 << 24) - w, 24)

    return {
        "qh": qh, "rdiag": rdiag, "rinv": rinv, "rank": rank, "rtil": rtil, "roff": roff,
        "isig2": isig2,
        "sinr_m": [sinr(w) for w in wm], "unb_m": [unb(w) for w in wm],
        "sinr_s": [sinr(w) for w in ws], "unb_s": [unb(w) for w in ws],
    }


def pack_groups(rec, sigma, perm, exp, clamp):
    q = 0
    for i in range(4):
        for k in range(4):
            re, im = rec["qh"][i][k]
            q |= (field(re, 18) | field(im, 18) << 18) << ((4 * i + k) * 36)
    q |= exp << 576
    g = 0
    for i in range(4):
        g |= rec["rdiag"][i] << (20 * i)
        g |= rec["rinv"][i] << (320 + 24 * i)
        g |= rec["sinr_m"][i] << (416 + 24 * i)
        g |= rec["unb_m"][i] << (512 + 24 * i)
        g |= rec["sinr_s"][i] << (608 + 24 * i)
        g |= rec["unb_s"][i] << (704 + 24 * i)
        g |= int(rec["rank"][i]) << (849 + i)
    pairs = [(0, 1), (0, 2), (0, 3), (1, 2), (1, 3), (2, 3)]
    for n, (i, j) in enumerate(pairs):
        re, im = rec["rtil"][i, j]
        g |= (field(re, 20) | field(im, 20) << 20) << (80 + 40 * n)
        re, im = rec["roff"][i, j]
        g |= (field(re, 19) | field(im, 19) << 19) << (854 + 38 * n)
    g |= rec["isig2"] << 800
    g |= sigma << 824
    g |= perm << 841
    g |= clamp << 853
    return q, g


def clip_code(x):
    top = (1 << (QR_W - 1)) - 1
    return int(max(-top - 1, min(top, x)))


def qr_tone(rng, nss, sigma):
    """A plausible R and Q^H from a float QR of [H; sigma I]."""
    h = np.zeros((4, 4), dtype=complex)
    nrx = rng.integers(nss, 5)
    h[:nrx, :nss] = (rng.normal(size=(nrx, nss)) + 1j * rng.normal(size=(nrx, nss))) * 0.3
    scale = np.max(np.abs(np.concatenate([h.real.ravel(), h.imag.ravel()])))
    if scale > 0:
        h *= 0.75 / scale
    a = np.vstack([h, np.eye(4) * sigma / 65536.0])
    q, rr = np.linalg.qr(a)
    for i in range(4):
        d = rr[i, i]
        phase = d / abs(d) if abs(d) > 0 else 1.0
        rr[i, :] /= phase
        q[:, i] *= phase
    one = 1 << QR_F
    r = [[(0, 0)] * 4 for _ in range(4)]
    b = [[(0, 0)] * 4 for _ in range(4)]
    for i in range(4):
        for j in range(4):
            if j >= i:
                r[i][j] = (clip_code(round(rr[i, j].real * one)),
                           0 if i == j else clip_code(round(rr[i, j].imag * one)))
            v = np.conj(q[j, i])
            b[i][j] = (clip_code(round(v.real * one)), clip_code(round(v.imag * one)))
    return r, b


def random_tone(rng, kind):
    lo = -(1 << (QR_W - 1))
    hi = (1 << (QR_W - 1)) - 1
    r = [[(0, 0)] * 4 for _ in range(4)]
    b = [[(int(rng.integers(lo, hi + 1)), int(rng.integers(lo, hi + 1))) for _ in range(4)]
         for _ in range(4)]
    for i in range(4):
        for j in range(i, 4):
            if kind == "full":
                re = int(rng.integers(lo, hi + 1))
                im = int(rng.integers(lo, hi + 1))
            elif kind == "edge":
                # includes the 19-bit limit of roff after rnd(., 6)
                choices = [lo, lo + 1, hi, hi - 1, 0, 1, -1, 31, 32, -32, -33,
                           16777183, 16777184, -16777184, -16777185]
                re = int(rng.choice(choices))
                im = int(rng.choice(choices))
            else:
                span = 1 << int(rng.integers(4, QR_W - 1))
                re = int(rng.integers(-span, span))
                im = int(rng.integers(-span, span))
            if i == j:
                if kind == "pivot":
                    re = int(rng.choice([0, 1, 31, 32, 256 * 64 - 32, 256 * 64 + 31, 256 * 64 + 32,
                                         257 * 64 - 33, 257 * 64 - 32, 64, 95, 96]))
                elif kind != "edge":
                    re = abs(re)
                im = int(rng.integers(lo, hi + 1)) if rng.random() < 0.2 else 0
            r[i][j] = (re, im)
        for j in range(i):
            if rng.random() < 0.2:
                r[i][j] = (int(rng.integers(lo, hi + 1)), int(rng.integers(lo, hi + 1)))
    return r, b


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    rng = np.random.default_rng(SEED)
    in_lines = []
    ex_lines = []
    for tone in range(TONES):
        nss = int(rng.integers(1, 5))
        pick = rng.random()
        if pick < 0.1:
            sigma = int(rng.choice([0, 1, 2, SIGMA_MAX, SIGMA_MAX - 1, 256, 65536]))
        elif pick < 0.6:
            sigma = int(round(65536 * 2.0 ** rng.uniform(-12, 0.9)))
            sigma = min(sigma, SIGMA_MAX)
        else:
            sigma = int(rng.integers(0, SIGMA_MAX + 1))
        kind = rng.choice(["qr", "qr", "qr", "full", "small", "pivot", "edge"])
        if kind == "qr":
            r, b = qr_tone(rng, nss, sigma)
        else:
            r, b = random_tone(rng, kind)
        perm = int(rng.integers(0, 256))
        exp = int(rng.integers(0, 16))
        clamp = int(rng.integers(0, 2))
        real = 0 if rng.random() < 0.05 else 1
        last = 1 if rng.random() < 0.1 else 0
        bank = int(rng.integers(0, 2))
        gap = 4 if tone < 400 or rng.random() < 0.5 else int(rng.integers(5, 12))
        word = 0
        for i in range(4):
            for j in range(4):
                word |= (field(r[i][j][0], 26) | field(r[i][j][1], 26) << 26) << (IN_R + (4 * i + j) * 52)
                word |= (field(b[i][j][0], 26) | field(b[i][j][1], 26) << 26) << (IN_B + (4 * i + j) * 52)
        word |= real << IN_REAL | last << IN_LAST | tone % 2048 << IN_TONE | bank << IN_BANK
        word |= perm << IN_PERM | sigma << IN_SIGMA | exp << IN_EXP | clamp << IN_CLAMP
        word |= (nss - 1) << IN_NSS | gap << IN_GAP
        rec = record(r, b, sigma, nss)
        q, g = pack_groups(rec, sigma, perm, exp, clamp)
        rank_event = int(any(rec["rank"][i] for i in range(nss)))
        expect = q << EX_Q | g << EX_R | rank_event << EX_RANK
        in_lines.append("%0*x" % ((IN_BITS + 3) // 4, word))
        ex_lines.append("%0*x" % ((EX_BITS + 3) // 4, expect))
    with open(os.path.join(out, "qrd_post_in.hex"), "w") as handle:
        handle.write("\n".join(in_lines) + "\n")
    with open(os.path.join(out, "qrd_post_expect.hex"), "w") as handle:
        handle.write("\n".join(ex_lines) + "\n")
    print("wrote %d tones" % TONES)


if __name__ == "__main__":
    main()
