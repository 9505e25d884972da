import numpy as np

import hl_float

SIGMA_MAX = (1 << 17) - 1
RANK_THRESHOLD = 256
RTIL_MAX = (1 << 19) - 1
PAIRS = [(0, 1), (0, 2), (0, 3), (1, 2), (1, 3), (2, 3)]

# RECORD LAYOUT
QGRP_EXP = 576
RGRP_RDIAG = 0
RGRP_RTIL = 80
RGRP_RINV = 320
RGRP_ISIG2 = 800
RGRP_SIGMA = 824
RGRP_PERM = 841
RGRP_RANK = 849
RGRP_CLAMP = 853


def field(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def rcp(p, x, w):
    if x == 0:
        return (1 << w) - 1
    return min((1 << p) // x, (1 << w) - 1)


# NORMALIZED TONES
def quantize(h):
    """Shift a float channel so its largest I or Q magnitude lies in [0.5, 1) and round to Q1.15."""
    peak = max(np.abs(h.real).max(), np.abs(h.imag).max())
    if peak == 0:
        return np.zeros(h.shape, dtype=np.int64), np.zeros(h.shape, dtype=np.int64)
    scaled = h * 2.0 ** (-np.floor(np.log2(peak)) - 1)
    re = np.clip(np.round(scaled.real * 32768), -32767, 32767).astype(np.int64)
    im = np.clip(np.round(scaled.imag * 32768), -32767, 32767).astype(np.int64)
    return re, im


def make_tone(nrx, nss, re, im, sigma, exponent, kind, condition=0.0, clamp=0):
    full_re = np.zeros((4, 4), dtype=np.int64)
    full_im = np.zeros((4, 4), dtype=np.int64)
    full_re[:nrx, :nss] = re
    full_im[:nrx, :nss] = im
    return {"nrx": nrx, "nss": nss, "re": full_re, "im": full_im, "sigma": int(sigma),
            "exp": int(exponent), "clamp": int(clamp), "kind": kind, "condition": float(condition)}


def pack_h(tone):
    word = 0
    for r in range(4):
        for c in range(4):
            lane = ((int(tone["im"][r, c]) & 0xFFFF) << 16) | (int(tone["re"][r, c]) & 0xFFFF)
            word |= lane << ((4 * c + r) * 32)
    return word


def channel(tone):
    """Normalized quantized channel as floats, nrx x nss."""
    nrx, nss = tone["nrx"], tone["nss"]
    return (tone["re"][:nrx, :nss] + 1j * tone["im"][:nrx, :nss]) / 32768.0


def sigma_value(tone):
    return tone["sigma"] / 65536.0


def log_sigma(rng, low_bits, high_bits):
    return int(np.round(2.0 ** rng.uniform(low_bits, high_bits)))


# CASE LIST
def geometry_cases(rng, nrx, nss, counts):
    rayleigh_count, sweep_count, high_count = counts
    tones = []

    def add(h, sigma, kind, condition=0.0, clamp=0):
        re, im = quantize(h)
        exponent = 15 if not (re.any() or im.any()) else int(rng.integers(0, 15))
        tones.append(make_tone(nrx, nss, re, im, sigma, exponent, kind, condition, clamp))

    # I.I.D. RAYLEIGH
    for h in hl_float.rayleigh(rng, rayleigh_count, nrx, nss):
        add(h, log_sigma(rng, 6, 15), "rayleigh", np.linalg.cond(h))

    # CONDITION SWEEP
    for condition in np.geomspace(1.0, 1000.0, sweep_count):
        add(hl_float.with_condition(rng, nrx, nss, condition), log_sigma(rng, 6, 14), "condition", condition)
    for condition in np.geomspace(300.0, 1000.0, high_count):
        add(hl_float.with_condition(rng, nrx, nss, condition), log_sigma(rng, 6, 14), "condition", condition)

    # RANK DEFICIENT
    for rank in range(1, nss):
        for sigma in (0, 0, 1, 40, 300, 3000):
            add(hl_float.rank_deficient(rng, nrx, nss, rank), sigma, "rank")
    for sigma in (0, 0, 2, 500):
        h = hl_float.rayleigh(rng, 1, nrx, nss)[0]
        re, im = quantize(h)
        re[:, 1], im[:, 1] = -im[:, 0], re[:, 0]
        tones.append(make_tone(nrx, nss, re, im, sigma, int(rng.integers(0, 15)), "duplicate"))

    # ZERO COLUMNS
    for zeros in range(1, nss + 1):
        for sigma in (0, 3, 700, 20000):
            h = hl_float.rayleigh(rng, 1, nrx, nss)[0]
            h[:, rng.permutation(nss)[:zeros]] = 0
            add(h, sigma, "zero_column")

    # SIGMA EXTREMES
    for sigma in (0, 0, 0, 1, 2, 3, 16, 255, 256, 257):
        add(hl_float.rayleigh(rng, 1, nrx, nss)[0], sigma, "sigma_small")
    for _ in range(4):
        add(hl_float.rayleigh(rng, 1, nrx, nss)[0], SIGMA_MAX, "sigma_clamp", clamp=1)
    for sigma in (SIGMA_MAX - 1, 1 << 16, 100000):
        add(hl_float.rayleigh(rng, 1, nrx, nss)[0], sigma, "sigma_large")
    return tones


def build_sets(seed):
    """Channel sets as lists of tones, with tone index and bank filled in."""
    rng = np.random.default_rng(seed)
    plan = [((4, 4), (120, 160, 90), 2), ((3, 3), (80, 100, 50), 1), ((2, 2), (80, 100, 50), 1),
            ((4, 2), (80, 100, 50), 1)]
    sets = []
    for (nrx, nss), counts, pieces in plan:
        tones = geometry_cases(rng, nrx, nss, counts)
        order = rng.permutation(len(tones))
        tones = [tones[i] for i in order]
        for part in np.array_split(np.arange(len(tones)), pieces):
            sets.append([tones[i] for i in part])
    for number, tones in enumerate(sets):
        start = int(rng.integers(0, 2048 - len(tones)))
        for offset, tone in enumerate(tones):
            tone["tone"] = start + offset
            tone["bank"] = number % 2
            tone["set"] = number
    return sets


# RECORD DECODING
def decode(qgrp, rgrp):
    record = {"qh": np.zeros((4, 4), dtype=complex), "qh_code": np.zeros((4, 4, 2), dtype=np.int64)}
    for i in range(4):
        for r in range(4):
            entry = field(qgrp, (4 * i + r) * 36, 36)
            re, im = signed(entry & 0x3FFFF, 18), signed(entry >> 18, 18)
            record["qh_code"][i, r] = (re, im)
            record["qh"][i, r] = (re + 1j * im) / 65536.0
    record["exp"] = field(qgrp, QGRP_EXP, 4)
    record["rdiag"] = [field(rgrp, RGRP_RDIAG + 20 * i, 20) for i in range(4)]
    record["rtil"] = {}
    for k, pair in enumerate(PAIRS):
        entry = field(rgrp, RGRP_RTIL + 40 * k, 40)
        record["rtil"][pair] = (signed(entry & 0xFFFFF, 20), signed(entry >> 20, 20))
    record["rinv"] = [field(rgrp, RGRP_RINV + 24 * i, 24) for i in range(4)]
    record["isig2"] = field(rgrp, RGRP_ISIG2, 24)
    record["sigma"] = field(rgrp, RGRP_SIGMA, 17)
    record["perm"] = [field(rgrp, RGRP_PERM + 2 * i, 2) for i in range(4)]
    record["rank"] = [field(rgrp, RGRP_RANK + i, 1) for i in range(4)]
    record["clamp"] = field(rgrp, RGRP_CLAMP, 1)
    return record


def record_r(record):
    """R in float: rdiag on the diagonal and rtil times rdiag above it."""
    r = np.zeros((4, 4), dtype=complex)
    for i in range(4):
        r[i, i] = record["rdiag"][i] / 65536.0
    for (i, j), (re, im) in record["rtil"].items():
        r[i, j] = (re + 1j * im) / 65536.0 * r[i, i]
    return r


def unrepresentable(record, nss):
    """Entries R[i][j], j > i, that the record cannot give back: a clipped rtil part or a rank-flagged row."""
    lost = set()
    for (i, j), parts in record["rtil"].items():
        if j >= nss:
            continue
        if record["rank"][i] or RTIL_MAX in (abs(parts[0]), abs(parts[1])):
            lost.add((i, j))
    return lost


# FLOAT REFERENCE
def extended(tone):
    nss = tone["nss"]
    h = np.zeros((4, nss), dtype=complex)
    h[: tone["nrx"]] = channel(tone)
    return np.vstack([h, sigma_value(tone) * np.eye(nss)])


def residual_norms(tone, taken):
    """Squared norms of the present extended columns after projection on the columns taken."""
    a = extended(tone)
    if taken:
        u, s, _ = np.linalg.svd(a[:, taken], full_matrices=False)
        basis = u[:, s > 1e-9]
        a = a - basis @ (basis.conj().T @ a)
    return np.sum(np.abs(a) ** 2, axis=0)
