import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "py"))

from hl_fixed import rcp, rnd, sat, to_bits, usat  # noqa: E402
from math import isqrt  # noqa: E402

TONES = 3000
SEED = 20250

QR_W = 26
QR_F = 22
SIGMA_MAX = (1 << 17) - 1
NSHIFT_MAX = 12

# input word: R, B, real, last, tone, bank, perm, sigma, exp, clamp, nss - 1, gap, nshift, sn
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
IN_NSHIFT = 1718
IN_SN = 1722
IN_BITS = 1739

# expected word: Q group, R group, rank event
EX_Q = 0
EX_R = 584
EX_RANK = 1903
EX_BITS = 1904

# group positions
QG_EXP = 576
QG_NSHIFT = 580
RG_RDIAG = 0
RG_RTIL = 92
RG_RINV = 416
RG_SINRM = 528
RG_UNBM = 660
RG_SINRS = 756
RG_UNBS = 888
RG_NINV = 984
RG_SIGMA = 1001
RG_PERM = 1018
RG_RANK = 1026
RG_CLAMP = 1030
RG_ROFF = 1031
RDIAG_W = 23
ROFF_W = 24
RINV_W = 28
RTIL_W = 27
S_W = 30
SINR_W = 33
UNB_W = 24
NINV_W = 17
RANK_THRESHOLD = 16


def record(r, b, nshift, sn, nss):
    """r[i][j], b[i][r] are (re, im) working codes; returns the record fields."""
    qh = [[(sat(rnd(b[i][k][0], 6), 18), sat(rnd(b[i][k][1], 6), 18)) for k in range(4)]
          for i in range(4)]
    rd = [usat(rnd(r[i][i][0], 6), 19) for i in range(4)]
    rdiag = [usat(rnd(r[i][i][0] << nshift, 14), RDIAG_W) for i in range(4)]
    rinv = [rcp(32, rd[i], RINV_W) for i in range(4)]
    rank = [rd[i] <= RANK_THRESHOLD for i in range(4)]
    rtil = {}
    roff = {}
    for i in range(4):
        for j in range(i + 1, 4):
            raw = [sat(rnd(r[i][j][part], 6), 20) for part in range(2)]
            rtil[i, j] = tuple(sat(rnd(raw[part] * rinv[i], 16), RTIL_W) for part in range(2))
            roff[i, j] = tuple(sat(rnd(r[i][j][part] << nshift, 14), ROFF_W) for part in range(2))
    ninv = rcp(48, max(sn * sn, 1 << 32), NINV_W)
    s = {}
    for i in range(3, -1, -1):
        s[i, i] = (sat(rnd(sn * rinv[i], 16), S_W), 0)
        for j in range(i + 1, 4):
            re = 0
            im = 0
            for k in range(i + 1, j + 1):
                ar, ai = rtil[i, k]
                br, bi = s[k, j]
                re += ar * br - ai * bi
                im += ar * bi + ai * br
            s[i, j] = (sat(-rnd(re, 16), S_W), sat(-rnd(im, 16), S_W))
    top = 1 << (24 + 2 * nshift)
    wm = []
    ws = []
    for i in range(4):
        total = sum(s[i, j][0] ** 2 + s[i, j][1] ** 2 for j in range(i, nss))
        wm.append(min(top, total >> 8))
        ws.append(min(top, (s[i, i][0] ** 2) >> 8))

    def sinr(w):
        return min((1 << SINR_W) - 1, rcp(34 + 2 * nshift, w, 34) - 1024)

    def unb(w):
        return rcp(40, (1 << 24) - (w >> (2 * nshift)), UNB_W)

    return {
        "qh": qh, "rdiag": rdiag, "rinv": rinv, "rank": rank, "rtil": rtil, "roff": roff,
        "ninv": ninv, "wm": wm, "ws": ws, "top": top,
        "s_max": max(max(abs(part) for part in s[i, j]) for i in range(nss) for j in range(i, nss)),
        "sinr_m": [sinr(w) for w in wm], "unb_m": [unb(w) for w in wm],
        "sinr_s": [sinr(w) for w in ws], "unb_s": [unb(w) for w in ws],
    }


def pack_groups(rec, nshift, sn, perm, exp, clamp):
    q = 0
    for i in range(4):
        for k in range(4):
            re, im = rec["qh"][i][k]
            q |= (to_bits(re, 18) | to_bits(im, 18) << 18) << ((4 * i + k) * 36)
    q |= exp << QG_EXP | nshift << QG_NSHIFT
    g = 0
    for i in range(4):
        g |= rec["rdiag"][i] << (RG_RDIAG + RDIAG_W * i)
        g |= rec["rinv"][i] << (RG_RINV + RINV_W * i)
        g |= rec["sinr_m"][i] << (RG_SINRM + SINR_W * i)
        g |= rec["unb_m"][i] << (RG_UNBM + UNB_W * i)
        g |= rec["sinr_s"][i] << (RG_SINRS + SINR_W * i)
        g |= rec["unb_s"][i] << (RG_UNBS + UNB_W * i)
        g |= int(rec["rank"][i]) << (RG_RANK + i)
    pairs = [(0, 1), (0, 2), (0, 3), (1, 2), (1, 3), (2, 3)]
    for n, (i, j) in enumerate(pairs):
        re, im = rec["rtil"][i, j]
        g |= (to_bits(re, RTIL_W) | to_bits(im, RTIL_W) << RTIL_W) << (RG_RTIL + 2 * RTIL_W * n)
        re, im = rec["roff"][i, j]
        g |= (to_bits(re, ROFF_W) | to_bits(im, ROFF_W) << ROFF_W) << (RG_ROFF + 2 * ROFF_W * n)
    g |= rec["ninv"] << RG_NINV
    g |= sn << RG_SIGMA
    g |= perm << RG_PERM
    g |= clamp << RG_CLAMP
    return q, g


def noise_of(scaled):
    """sigma, n and sn of a normalized noise N, as the channel path forms them."""
    if scaled >= 1 << 34:
        return SIGMA_MAX, 0, SIGMA_MAX
    nshift = NSHIFT_MAX
    while nshift > 0 and scaled << (2 * nshift) >= 1 << 34:
        nshift -= 1
    return isqrt(scaled), nshift, isqrt(scaled << (2 * nshift))


def random_noise(rng):
    """sigma, n, sn and a flag of a noise N; some pairs of n and sn are taken freely."""
    pick = rng.random()
    if pick < 0.1:
        scaled = int(rng.choice([0, 1, 255, 256, 1 << 16, (1 << 32) - 1, 1 << 32, (1 << 34) - 1, 1 << 34]))
    elif pick < 0.75:
        scaled = int(round(2.0 ** rng.uniform(0, 34)))
    elif pick < 0.85:
        scaled = int(rng.integers(0, 1 << 34))
    else:
        nshift = int(rng.integers(0, NSHIFT_MAX + 1))
        sn = int(rng.choice([0, 1, 0xFFFF, 0x10000, SIGMA_MAX, int(rng.integers(0, SIGMA_MAX + 1))]))
        return sn >> nshift, nshift, sn, False
    return noise_of(scaled) + (True,)


def clip_code(x):
    top = (1 << (QR_W - 1)) - 1
    return int(max(-top - 1, min(top, x)))


def qr_tone(rng, nss, sigma, max_rx):
    """A plausible R and Q^H from a float QR of [H; sigma I]."""
    h = np.zeros((4, 4), dtype=complex)
    nrx = rng.integers(nss, max_rx + 1)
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


def field_maxima(maxima, rec, nss):
    """Largest value and saturated count of the new fields over the present streams."""
    limits = {"rdiag": (1 << RDIAG_W) - 1, "roff": (1 << (ROFF_W - 1)) - 1, "sinr": (1 << SINR_W) - 1,
              "s": (1 << (S_W - 1)) - 1, "w": rec["top"], "ninv": 1 << 16}
    values = {
        "rdiag": max(rec["rdiag"][:nss]),
        "roff": max([abs(part) for (i, j), parts in rec["roff"].items() if j < nss for part in parts], default=0),
        "sinr": max(rec["sinr_m"][:nss] + rec["sinr_s"][:nss]),
        "s": rec["s_max"],
        "w": max(rec["wm"][:nss] + rec["ws"][:nss]),
        "ninv": rec["ninv"],
    }
    for name, value in values.items():
        entry = maxima.setdefault(name, [0, limits[name], 0])
        entry[0] = max(entry[0], value)
        entry[1] = max(entry[1], limits[name])
        entry[2] += int(value >= limits[name])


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
                    # around the rank threshold, the rinv clamp and the old threshold of 256
                    re = int(rng.choice([0, 1, 31, 32, 16 * 64 - 32, 16 * 64 + 31, 16 * 64 + 32,
                                         17 * 64 - 33, 17 * 64 - 32, 64, 95, 96, 256 * 64 + 31,
                                         256 * 64 + 32, 18 * 64, 20 * 64 + 7]))
                elif kind != "edge":
                    re = abs(re)
                im = int(rng.integers(lo, hi + 1)) if rng.random() < 0.2 else 0
            r[i][j] = (re, im)
        for j in range(i):
            if rng.random() < 0.2:
                r[i][j] = (int(rng.integers(lo, hi + 1)), int(rng.integers(lo, hi + 1)))
    return r, b


def keep_build(rec, max_streams, max_rx):
    """Fields of streams at or above max_streams and lanes at or above max_rx read as zero."""
    for i in range(4):
        for k in range(4):
            if i >= max_streams or k >= max_rx:
                rec["qh"][i][k] = (0, 0)
    for i in range(max_streams, 4):
        for name in ("rdiag", "rinv", "sinr_m", "unb_m", "sinr_s", "unb_s", "wm", "ws"):
            rec[name][i] = 0
        rec["rank"][i] = False
    for (i, j) in list(rec["rtil"]):
        if j >= max_streams:
            rec["rtil"][i, j] = (0, 0)
            rec["roff"][i, j] = (0, 0)


def generate(out, max_streams=4, max_rx=4, seed=SEED):
    os.makedirs(out, exist_ok=True)
    rng = np.random.default_rng(seed)
    in_lines = []
    ex_lines = []
    maxima = {}
    for tone in range(TONES):
        nss = int(rng.integers(1, max_streams + 1))
        sigma, nshift, sn, real_noise = random_noise(rng)
        kind = rng.choice(["qr", "qr", "qr", "full", "small", "pivot", "edge"])
        if kind == "qr":
            r, b = qr_tone(rng, nss, sigma, max_rx)
        else:
            r, b = random_tone(rng, kind)
        perm = int(rng.integers(0, 256))
        exp = int(rng.integers(0, 16))
        clamp = int(rng.integers(0, 2))
        real = 0 if rng.random() < 0.05 else 1
        last = 1 if rng.random() < 0.1 else 0
        bank = int(rng.integers(0, 2))
        gap = 4 if tone < 400 or rng.random() < 0.5 else int(rng.integers(5, 12))
        if tone >= 400 and tone % 100 == 99:
            # idle past the read of the qh register file, as after the last tone of a set
            gap = 40
        word = 0
        for i in range(4):
            for j in range(4):
                word |= (to_bits(r[i][j][0], 26) | to_bits(r[i][j][1], 26) << 26) << (IN_R + (4 * i + j) * 52)
                word |= (to_bits(b[i][j][0], 26) | to_bits(b[i][j][1], 26) << 26) << (IN_B + (4 * i + j) * 52)
        word |= real << IN_REAL | last << IN_LAST | tone % 2048 << IN_TONE | bank << IN_BANK
        word |= perm << IN_PERM | sigma << IN_SIGMA | exp << IN_EXP | clamp << IN_CLAMP
        word |= (nss - 1) << IN_NSS | gap << IN_GAP | nshift << IN_NSHIFT | sn << IN_SN
        rec = record(r, b, nshift, sn, nss)
        keep_build(rec, max_streams, max_rx)
        q, g = pack_groups(rec, nshift, sn, perm & ((1 << (2 * max_streams)) - 1), exp, clamp)
        if kind == "qr" and real_noise:
            field_maxima(maxima, rec, nss)
        rank_event = int(any(rec["rank"][i] for i in range(nss)))
        expect = q << EX_Q | g << EX_R | rank_event << EX_RANK
        in_lines.append("%0*x" % ((IN_BITS + 3) // 4, word))
        ex_lines.append("%0*x" % ((EX_BITS + 3) // 4, expect))
    with open(os.path.join(out, "qrd_post_in.hex"), "w") as handle:
        handle.write("\n".join(in_lines) + "\n")
    with open(os.path.join(out, "qrd_post_expect.hex"), "w") as handle:
        handle.write("\n".join(ex_lines) + "\n")
    print("wrote %d tones for %d streams and %d lanes" % (TONES, max_streams, max_rx))
    for name in sorted(maxima):
        print("field %s largest %d of %d, %d tones at the limit" % ((name,) + tuple(maxima[name])))


if __name__ == "__main__":
    generate(sys.argv[1])
