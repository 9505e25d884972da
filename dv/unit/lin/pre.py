import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "py"))

from hl_fixed import (PAIRS, RDIAG_W, RGRP_CLAMP, RGRP_NINV, RGRP_PERM, RGRP_RANK, RGRP_RDIAG,  # noqa: E402
                      RGRP_RINV, RGRP_ROFF, RGRP_RTIL, RGRP_SIGMA, RGRP_SINRM, RGRP_SINRS, RGRP_UNBM,
                      RGRP_UNBS, RINV_W, ROFF_W, RTIL_W, SINR_W, UNB_W, rnd, sat, to_bits, usat)

SEED = 7121
COUNT = 12000
YT_W = 33

# CONTEXT AND RECORD LAYOUT
CTX_W = 61
CTX_ERR = 13
CTX_MW = 16
CTX_NSS = 48
CTX_SATR = 60
MW_MOD = 5
MW_SCALE = 17
MW_CLIP = 25
RGRP_W = 1319
SICP_W = 27
Y_W = 20
YR_FIELD_W = 24
YR_W = 8 * YR_FIELD_W
GL_W = 32
DET_KBEST = 2

# modulation: A (Q1.16), IA (Q7.10), A2 (Q1.24), PAM size
TABLE = [
    (65536, 1024, 16777216, 2),
    (46341, 1448, 8388608, 2),
    (20724, 3238, 1677722, 4),
    (10112, 6636, 399458, 8),
    (5026, 13351, 98690, 16),
    (2510, 26742, 24600, 32),
    (1254, 53503, 6146, 64),
]


def cmul(a, b):
    return (a[0] * b[0] - a[1] * b[1], a[0] * b[1] + a[1] * b[0])


# REFERENCE MODEL
def detect(vec, yt_limit=None):
    """yt_limit = 20 gives the former rule yt = sat(rnd(yr * rinv, 16), 20)."""
    nss = vec["nss"]
    perm = vec["perm"]
    sic = vec["det"] == 1
    mods = [vec["mods"][perm[i]] for i in range(4)]
    yt = []
    for i in range(4):
        parts = []
        for part in vec["yr"][i]:
            value = rnd(part * vec["rinv"][i], 16)
            assert -(1 << (YT_W - 1)) < value < 1 << (YT_W - 1)
            parts.append(sat(value, yt_limit) if yt_limit else value)
        yt.append(tuple(parts))
    unb = vec["unb_s"] if sic else vec["unb_m"]
    sinr = vec["sinr_s"] if sic else vec["sinr_m"]
    gu = [usat(rnd(unb[i] * TABLE[mods[i]][1], 10), 26) for i in range(4)]
    gl = [usat(rnd(sinr[i] * TABLE[mods[i]][2] * vec["scale"], 22), GL_W) for i in range(4)]
    x = [None] * 4
    s = [None] * 4
    u = [(0, 0)] * 4
    for i in range(nss - 1, -1, -1):
        if sic:
            acc = [0, 0]
            for j in range(i + 1, nss):
                r = vec["rtil"][(i, j)]
                a = TABLE[mods[j]][0]
                p = (sat(rnd(r[0] * a, 16), SICP_W), sat(rnd(r[1] * a, 16), SICP_W))
                term = cmul(p, s[j])
                acc[0] += term[0]
                acc[1] += term[1]
            x[i] = (sat(yt[i][0] - acc[0], 20), sat(yt[i][1] - acc[1], 20))
        else:
            acc = [0, 0]
            for j in range(i + 1, nss):
                term = cmul(vec["rtil"][(i, j)], x[j])
                acc[0] += term[0]
                acc[1] += term[1]
            x[i] = (sat(yt[i][0] - rnd(acc[0], 16), 20), sat(yt[i][1] - rnd(acc[1], 16), 20))
        u[i] = tuple(sat(rnd(part * gu[i], 22), 18) for part in x[i])
        pam = TABLE[mods[i]][3]
        dec = [min(pam - 1, max(-(pam - 1), 2 * (part >> 11) + 1)) for part in u[i]]
        if mods[i] == 0:
            dec[1] = 0
        s[i] = tuple(dec)
    flag = vec["satr"] and not vec["err"]
    return u, gl, flag, yt


def low_signed(field, width):
    """The low width bits of a field as a signed value."""
    value = field & ((1 << width) - 1)
    return value - (1 << width) if value >> (width - 1) else value


# STIMULUS
def spread(rng, width, signed):
    bits = rng.randint(0, width - 1 if signed else width)
    mag = rng.getrandbits(bits) if bits else 0
    if signed and rng.random() < 0.5:
        mag = -mag
    return mag


def random_vector(rng, index, max_streams):
    vec = {}
    vec["nss"] = rng.randint(1, max_streams)
    vec["det"] = rng.randint(0, 2)
    style = rng.random()
    if style < 0.3:
        mod = rng.randint(0, 6)
        vec["mods"] = [mod] * 4
    else:
        vec["mods"] = [rng.randint(0, 6) for _ in range(4)]
    vec["scale"] = rng.choice([0, 1, 16, 255, rng.randint(0, 255), rng.randint(0, 255)])
    vec["clip"] = rng.choice([1, 127, rng.randint(1, 127)])
    vec["err"] = rng.random() < 0.08
    vec["satr"] = rng.random() < 0.1
    perm = list(range(4))
    rng.shuffle(perm)
    vec["perm"] = perm
    edge = rng.random() < 0.1
    if edge:
        def pick(width):
            full = 1 << (width - 1)
            return rng.choice([full - 1, -(full - 1), -full, 0, 1, -1])
        vec["yr"] = [(pick(20), pick(20)) for _ in range(4)]
        vec["rtil"] = {pair: (pick(RTIL_W), pick(RTIL_W)) for pair in PAIRS}
        vec["rinv"] = [rng.choice([0, 1, (1 << RINV_W) - 1, 1 << 16, 1 << 24]) for _ in range(4)]
        vec["unb_m"] = [rng.choice([0, (1 << 24) - 1, 1 << 16]) for _ in range(4)]
        vec["unb_s"] = [rng.choice([0, (1 << 24) - 1, 1 << 16]) for _ in range(4)]
        vec["sinr_m"] = [rng.choice([0, (1 << SINR_W) - 1, 1 << 24, 1024]) for _ in range(4)]
        vec["sinr_s"] = [rng.choice([0, (1 << SINR_W) - 1, 1 << 24, 1024]) for _ in range(4)]
    elif rng.random() < 0.04:
        extreme_values(rng, vec)
    elif rng.random() < 0.3:
        coupled_values(rng, vec)
    elif rng.random() < 0.5:
        lattice_values(rng, vec)
    else:
        vec["yr"] = [(spread(rng, 20, True), spread(rng, 20, True)) for _ in range(4)]
        vec["rtil"] = {pair: (spread(rng, RTIL_W, True), spread(rng, RTIL_W, True))
                       for pair in PAIRS}
        vec["rinv"] = [spread(rng, RINV_W, False) for _ in range(4)]
        vec["unb_m"] = [spread(rng, 24, False) for _ in range(4)]
        vec["unb_s"] = [spread(rng, 24, False) for _ in range(4)]
        vec["sinr_m"] = [spread(rng, SINR_W, False) for _ in range(4)]
        vec["sinr_s"] = [spread(rng, SINR_W, False) for _ in range(4)]
    vec["other"] = rng.getrandbits(CTX_W)
    vec["rdiag"] = [rng.getrandbits(RDIAG_W) for _ in range(4)]
    vec["tail"] = rng.getrandbits(17 + 17 + 5)
    vec["roff"] = rng.getrandbits(6 * 2 * ROFF_W)
    # A linear vector fills its 24-bit fields sign-extended. A tree vector has
    # yr in noise units there, of which the unit reads the low 20 bits.
    if vec["det"] == DET_KBEST:
        vec["yr_field"] = [tuple(spread(rng, YR_FIELD_W, True) for _ in range(2)) for _ in range(4)]
        vec["yr"] = [tuple(low_signed(f, Y_W) for f in field) for field in vec["yr_field"]]
    else:
        vec["yr_field"] = vec["yr"]
    return vec


def lattice_rows(rng, vec, span_exponents, noises):
    # Rows are yielded one at a time because a caller may draw between them,
    # and the order of the draws fixes the stimulus of the seed.
    mods = [vec["mods"][vec["perm"][i]] for i in range(4)]
    sym = []
    for i in range(4):
        pam = TABLE[mods[i]][3]
        sym.append([TABLE[mods[i]][0] * (2 * rng.randrange(pam) - pam + 1) for _ in range(2)])
    span = 1 << rng.choice(span_exponents)
    vec["rtil"] = {pair: (rng.randint(-span, span), rng.randint(-span, span)) for pair in PAIRS}
    noise = rng.choice(noises)
    for i in range(4):
        part = [sym[i][0], sym[i][1]]
        for j in range(i + 1, 4):
            term = cmul(vec["rtil"][(i, j)], sym[j])
            part[0] += term[0] >> 16
            part[1] += term[1] >> 16
        yield [p + rng.randint(-noise, noise) for p in part]


def stream_gains(rng, vec):
    for key in ("unb_m", "unb_s"):
        vec[key] = [(1 << 16) + rng.randint(0, 1 << 15) for _ in range(4)]
    for key in ("sinr_m", "sinr_s"):
        vec[key] = [rng.randint(1 << 10, 1 << rng.choice([20, 20, 27, SINR_W])) for _ in range(4)]


def lattice_values(rng, vec):
    # Received values near a transmitted lattice point, so that decisions and
    # LLRs fall inside the constellation.
    vec["yr"] = [tuple(sat(p, 20) for p in part)
                 for part in lattice_rows(rng, vec, [17, 17, 21], [0, 1 << 10, 1 << 13, 1 << 15])]
    vec["rinv"] = [rng.randint(1 << 15, 1 << 17) if rng.random() < 0.2 else 1 << 16
                   for _ in range(4)]
    stream_gains(rng, vec)


def coupled_values(rng, vec):
    # Strongly coupled streams behind a small diagonal: yt = yr * rinv runs
    # far past 8 while x, yt less the coupling, stays near the lattice.
    vec["yr"] = []
    vec["rinv"] = []
    for part in lattice_rows(rng, vec, [20, 22, 24, 25], [0, 1 << 8, 1 << 12]):
        peak = max(abs(p) for p in part)
        reach = rng.randint(1 << 17, (1 << 19) - 1)
        rinv = min((1 << RINV_W) - 1, max(1 << 16, -(-(peak << 16) // reach)))
        vec["rinv"].append(rinv)
        vec["yr"].append(tuple(sat(((p << 16) + (rinv >> 1)) // rinv, 20) for p in part))
    stream_gains(rng, vec)


def sign(value):
    return -1 if value < 0 else 1


def extreme_values(rng, vec):
    # Largest yt with every coupling term of one part against it, so that the
    # MMSE sum reaches (2^31 + 6 * 2^45 / 2^16) * 2^16 before the shift.
    full = (1 << 19) - 1
    top = (1 << (RTIL_W - 1)) - 1
    vec["yr"] = [(rng.choice([full, -full]), rng.choice([full, -full])) for _ in range(4)]
    vec["rinv"] = [(1 << RINV_W) - 1] * 4
    vec["rtil"] = {}
    x = [None] * 4
    for i in range(3, -1, -1):
        yt = [rnd(part * vec["rinv"][i], 16) for part in vec["yr"][i]]
        acc = [0, 0]
        for j in range(i + 1, 4):
            if rng.random() < 0.5:
                r = (-sign(yt[0]) * sign(x[j][0]) * top, sign(yt[0]) * sign(x[j][1]) * top)
            else:
                r = (-sign(yt[1]) * sign(x[j][1]) * top, -sign(yt[1]) * sign(x[j][0]) * top)
            vec["rtil"][(i, j)] = r
            term = cmul(r, x[j])
            acc = [acc[0] + term[0], acc[1] + term[1]]
        x[i] = (sat(yt[0] - rnd(acc[0], 16), 20), sat(yt[1] - rnd(acc[1], 16), 20))
    stream_gains(rng, vec)


def pack_ctx(vec):
    ctx = vec["other"]
    ctx &= ~(1 << CTX_ERR) & ~(1 << CTX_SATR)
    ctx &= ~(((1 << 32) - 1) << CTX_MW) & ~(3 << CTX_NSS)
    mw = vec["det"]
    for s, mod in enumerate(vec["mods"]):
        mw |= mod << (MW_MOD + 3 * s)
    mw |= vec["scale"] << MW_SCALE
    mw |= vec["clip"] << MW_CLIP
    mw |= ((vec["other"] >> 2) & 7) << 2
    ctx |= mw << CTX_MW
    ctx |= (vec["nss"] - 1) << CTX_NSS
    ctx |= int(vec["err"]) << CTX_ERR
    ctx |= int(vec["satr"]) << CTX_SATR
    return ctx


def pack_rgrp(vec):
    word = 0
    for i in range(4):
        word |= vec["rdiag"][i] << (RGRP_RDIAG + RDIAG_W * i)
        word |= vec["rinv"][i] << (RGRP_RINV + RINV_W * i)
        word |= vec["sinr_m"][i] << (RGRP_SINRM + SINR_W * i)
        word |= vec["unb_m"][i] << (RGRP_UNBM + UNB_W * i)
        word |= vec["sinr_s"][i] << (RGRP_SINRS + SINR_W * i)
        word |= vec["unb_s"][i] << (RGRP_UNBS + UNB_W * i)
        word |= vec["perm"][i] << (RGRP_PERM + 2 * i)
    for n, pair in enumerate(PAIRS):
        r = vec["rtil"][pair]
        word |= (to_bits(r[0], RTIL_W) | to_bits(r[1], RTIL_W) << RTIL_W) << (RGRP_RTIL + 2 * RTIL_W * n)
    tail = vec["tail"]
    word |= (tail & ((1 << 17) - 1)) << RGRP_NINV
    word |= ((tail >> 17) & ((1 << 17) - 1)) << RGRP_SIGMA
    word |= ((tail >> 34) & 15) << RGRP_RANK
    word |= ((tail >> 38) & 1) << RGRP_CLAMP
    word |= vec["roff"] << RGRP_ROFF
    return word


def pack_yr(vec):
    word = 0
    for i in range(4):
        re, im = vec["yr_field"][i]
        word |= (to_bits(re, YR_FIELD_W) | to_bits(im, YR_FIELD_W) << YR_FIELD_W) << (2 * YR_FIELD_W * i)
    return word


def main(out, max_streams=4):
    os.makedirs(out, exist_ok=True)
    rng = random.Random(SEED)
    stim = []
    expect = []
    wide = {False: 0, True: 0}
    changed = {False: 0, True: 0}
    gl_seen = {False: 0, True: 0}
    gl_wide = 0
    for index in range(COUNT):
        vec = random_vector(rng, index, max_streams)
        u, gl, flag, yt = detect(vec)
        nss = vec["nss"]
        if any(abs(part) >= 1 << 19 for i in range(nss) for part in yt[i]):
            sic = vec["det"] == 1
            wide[sic] += 1
            if detect(vec, 20)[0][:nss] != u[:nss]:
                changed[sic] += 1
        word = pack_ctx(vec) | pack_yr(vec) << CTX_W | pack_rgrp(vec) << (CTX_W + YR_W)
        stim.append("%0*x" % ((CTX_W + YR_W + RGRP_W + 3) // 4, word))
        uword = 0
        glword = 0
        for i in range(4):
            uword |= (to_bits(u[i][0], 18) | to_bits(u[i][1], 18) << 18) << (36 * i)
            if i < max_streams:
                glword |= gl[i] << (GL_W * i)
                gl_seen[gl[i] == (1 << GL_W) - 1] += 1
                gl_wide += (1 << 24) <= gl[i] < (1 << GL_W) - 1
        permword = sum(p << (2 * i) for i, p in enumerate(vec["perm"]) if i < max_streams)
        mask = (1 << vec["nss"]) - 1
        exp = uword | glword << 144 | permword << 272 | mask << 280 | int(flag) << 284
        expect.append("%072x" % exp)
    # Vectors whose yt would have saturated, and those among them whose
    # estimates the former 20-bit yt would have changed.
    print("FIGURE lin_wide_yt_vectors mmse %d sic %d" % (wide[False], wide[True]))
    print("FIGURE lin_wide_yt_changed mmse %d sic %d" % (changed[False], changed[True]))
    # Gains of 2^24 and above did not fit the former 24-bit field.
    print("FIGURE lin_gl_saturated %d of %d" % (gl_seen[True], gl_seen[True] + gl_seen[False]))
    print("FIGURE lin_gl_wide %d" % gl_wide)
    if min(changed.values()) < 100:
        print("too few vectors where the wide yt matters")
        sys.exit(1)
    if gl_seen[True] < 100 or gl_wide < 100:
        print("too few saturated or wide linear gains")
        sys.exit(1)
    with open(os.path.join(out, "lin_stim.hex"), "w") as handle:
        handle.write("\n".join(stim) + "\n")
    with open(os.path.join(out, "lin_expect.hex"), "w") as handle:
        handle.write("\n".join(expect) + "\n")
    with open(os.path.join(out, "lin_count.txt"), "w") as handle:
        handle.write("%d\n" % COUNT)


if __name__ == "__main__":
    main(sys.argv[1])
