import numpy as np

import hl_float
from hl_fixed import rcp

SIGMA_MAX = (1 << 17) - 1
RANK_THRESHOLD = 16
PAIRS = [(0, 1), (0, 2), (0, 3), (1, 2), (1, 3), (2, 3)]

# RECORD LAYOUT
QH_W = 18
RDIAG_W = 23
RTIL_W = 27
RINV_W = 28
ROFF_W = 24
SINR_W = 33
UNB_W = 24
NINV_W = 17
QGRP_EXP = 576
QGRP_NSHIFT = 580
RGRP_RDIAG = 0
RGRP_RTIL = 92
RGRP_RINV = 416
RGRP_SINR_M = 528
RGRP_UNB_M = 660
RGRP_SINR_S = 756
RGRP_UNB_S = 888
RGRP_NINV = 984
RGRP_SIGMA = 1001
RGRP_PERM = 1018
RGRP_RANK = 1026
RGRP_CLAMP = 1030
RGRP_ROFF = 1031

# SATURATION CODES
QH_MAX = (1 << (QH_W - 1)) - 1
RDIAG_MAX = (1 << RDIAG_W) - 1
RTIL_MAX = (1 << (RTIL_W - 1)) - 1
RINV_MAX = (1 << RINV_W) - 1
ROFF_MAX = (1 << (ROFF_W - 1)) - 1
SINR_MAX = (1 << SINR_W) - 1


def field(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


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
        for sigma in (0, 3, 16, 17, 700, 20000):
            h = hl_float.rayleigh(rng, 1, nrx, nss)[0]
            h[:, rng.permutation(nss)[:zeros]] = 0
            add(h, sigma, "zero_column")

    # SIGMA EXTREMES
    for sigma in (0, 0, 0, 1, 2, 3, 15, 16, 17, 256):
        add(hl_float.rayleigh(rng, 1, nrx, nss)[0], sigma, "sigma_small")
    for _ in range(4):
        add(hl_float.rayleigh(rng, 1, nrx, nss)[0], SIGMA_MAX, "sigma_clamp", clamp=1)
    for sigma in (SIGMA_MAX - 1, 1 << 16, 100000):
        add(hl_float.rayleigh(rng, 1, nrx, nss)[0], sigma, "sigma_large")
    return tones


# HIGH CONDITION NUMBERS
CONDITIONS = (100, 300, 1000)
SNR_DB = (15.0, 25.0, 35.0)
SMALL_SIGMAS = (1, 4, 32)


def condition_cases(rng, nrx, nss, channels):
    """Channels at each nominal condition number, each with realistic and with very small noise."""
    tones = []
    for condition in CONDITIONS:
        for _ in range(channels):
            re, im = quantize(hl_float.with_condition(rng, nrx, nss, condition))
            h = (re + 1j * im) / 32768.0
            exponent = int(rng.integers(0, 15))
            power = float(np.mean(np.sum(np.abs(h) ** 2, axis=1)))
            for snr in SNR_DB:
                sigma = int(np.round(np.sqrt(power * 10.0 ** (-snr / 10.0)) * 65536))
                tones.append(make_tone(nrx, nss, re, im, sigma, exponent, "cond_realistic", condition))
            for sigma in SMALL_SIGMAS:
                tones.append(make_tone(nrx, nss, re, im, sigma, exponent, "cond_small", condition))
    return tones


# WORST COUPLING
# With the weakest column taken first, |rtil| of a pair of streams is at most about
# (cond + 1/cond) / 2. A weak column and a strong one at 45 degrees to it, whose residual after the
# weak pivot is as large as its projection on it, reach that bound. Each shape takes the coupling t
# and the phase of the coupled entry, so that rtil lies on an axis or between the axes.
MODERATE_SNR_DB = (25.0, 35.0)


def pair_shape(t, phase):
    return np.array([[1.0, t * np.exp(1j * phase)], [0.0, t]])


def block_shape(t, phase):
    """The pair on streams 0 and 3 beside two streams of middle gain."""
    h = np.zeros((4, 4), dtype=complex)
    h[0, 0] = 1.0
    h[0, 3], h[1, 3] = t * np.exp(1j * phase), t
    h[2, 1], h[3, 2] = np.sqrt(t), 1.2 * np.sqrt(t)
    return h


def later_shape(t, phase):
    """The weak pivot comes second, so the largest rtil is in row 1."""
    h = np.zeros((4, 4), dtype=complex)
    h[0, 0] = 1.0
    h[0, 1], h[1, 1] = 0.3, 1.0
    h[1, 2], h[2, 2] = t * np.exp(1j * phase), t
    h[3, 3] = np.sqrt(t)
    return h


def fan_shape(t, phase):
    """Three strong columns coupled to one weak column, so row 0 holds three large rtil."""
    h = np.zeros((4, 4), dtype=complex)
    h[0, 0] = 1.0
    for j in range(1, 4):
        h[0, j], h[j, j] = t * np.exp(1j * (phase + 0.3 * j)), t
    return h


def coupling_for(shape, condition, phase):
    """Coupling t at which the shape has the given condition number, by bisection."""
    low, high = 1.0, 10.0 * condition
    for _ in range(60):
        middle = np.sqrt(low * high)
        if np.linalg.cond(shape(middle, phase)) < condition:
            low = middle
        else:
            high = middle
    return np.sqrt(low * high)


def unitary(rng, size):
    q, r = np.linalg.qr(hl_float.rayleigh(rng, 1, size, size)[0])
    return q * (np.diag(r) / np.abs(np.diag(r)))


def worst_cases(rng, nrx, nss):
    """Channels near the rtil bound at each nominal condition number, with small and moderate noise."""
    plans = {(2, 2): [(pair_shape, 0.0, False), (pair_shape, np.pi / 4, True)],
             (4, 2): [(pair_shape, 0.0, True), (pair_shape, np.pi / 4, True)],
             (4, 4): [(block_shape, 0.0, False), (block_shape, np.pi / 4, True), (later_shape, 0.0, False),
                      (later_shape, np.pi / 4, True), (fan_shape, 0.0, False), (fan_shape, np.pi / 4, True)]}
    tones = []

    def add(re, im, condition, shape):
        h = (re + 1j * im) / 32768.0
        measured = float(np.linalg.cond(h))
        power = float(np.mean(np.sum(np.abs(h) ** 2, axis=1)))
        exponent = int(rng.integers(0, 15))
        sigmas = [(sigma, "worst_small") for sigma in SMALL_SIGMAS]
        sigmas += [(int(np.round(np.sqrt(power * 10.0 ** (-snr / 10.0)) * 65536)), "worst_moderate")
                   for snr in MODERATE_SNR_DB]
        for sigma, kind in sigmas:
            tone = make_tone(nrx, nss, re, im, sigma, exponent, kind, condition)
            tone["shape"], tone["measured"] = shape, measured
            tones.append(tone)

    for condition in CONDITIONS:
        for shape, phase, rotate in plans[(nrx, nss)]:
            h = np.zeros((nrx, nss), dtype=complex)
            h[:shape(1.0, phase).shape[0]] = shape(coupling_for(shape, condition, phase), phase)
            if rotate:
                h = unitary(rng, nrx) @ h
            re, im = quantize(h)
            add(re, im, condition, shape.__name__[:-len("_shape")])

    # The codes of this pair are exact: rows (33, 16384) and (0, 16384), condition 993.
    if (nrx, nss) == (2, 2):
        add(np.array([[33, 16384], [0, 16384]]), np.zeros((2, 2), dtype=np.int64), 1000, "pair_codes")
    return tones


def build_sets(seed, max_streams=4, max_rx=4):
    """Channel sets within the build sizes as lists of tones, with tone index and bank filled in."""
    rng = np.random.default_rng(seed)
    plan = [((4, 4), (120, 160, 90), 2), ((3, 3), (80, 100, 50), 1), ((2, 2), (80, 100, 50), 1),
            ((4, 2), (80, 100, 50), 1)]
    sets = []
    for (nrx, nss), counts, pieces in plan:
        if nss > max_streams or nrx > max_rx:
            continue
        tones = geometry_cases(rng, nrx, nss, counts)
        order = rng.permutation(len(tones))
        tones = [tones[i] for i in order]
        for part in np.array_split(np.arange(len(tones)), pieces):
            sets.append([tones[i] for i in part])
    for nrx, nss, channels in ((4, 4, 10), (2, 2, 6)):
        if nss <= max_streams and nrx <= max_rx:
            sets.append(condition_cases(rng, nrx, nss, channels))

    # Directed cases draw from their own generator, so the cases above stay as they were.
    worst_rng = np.random.default_rng(seed + 1)
    for nrx, nss in ((4, 4), (4, 2), (2, 2)):
        if nss <= max_streams and nrx <= max_rx:
            sets.append(worst_cases(worst_rng, nrx, nss))
    return number_sets(rng, sets)


def number_sets(rng, sets):
    for number, tones in enumerate(sets):
        start = int(rng.integers(0, 2048 - len(tones)))
        for offset, tone in enumerate(tones):
            tone["tone"] = start + offset
            tone["bank"] = number % 2
            tone["set"] = number
    return sets


# RANK THRESHOLD
# A weak column whose extended norm is a pivot of 17 to 60 LSB of rdiag, from a zero H column and
# sigma, from the channel alone or from both, beside strong columns that are either near the axes
# with peaks just above one half (condition numbers down to about 500) or Rayleigh (above 1,000).
# A cancelling pair instead gives the small pivot at the second step.
RANK_PIVOTS = (17, 20, 24, 28, 33, 36, 40, 44, 48, 52, 56, 60)
NOISE_SHARES = (("sigma", 1.0), ("mixed", np.sqrt(0.5)), ("small", None), ("channel", 0.0))


def extended_condition(tone):
    return float(np.linalg.cond(extended(tone)))


def strong_columns(rng, nrx, count, strong):
    if strong == "rayleigh":
        return hl_float.rayleigh(rng, 1, nrx, count)[0]
    h = 0.05 * hl_float.rayleigh(rng, 1, nrx, count)[0]
    for j in range(count):
        phase = 0.0 if j == 0 else rng.uniform(0, 2 * np.pi)
        h[(j + 1) % nrx, j] += 0.55 * np.exp(1j * phase)
    return h


def weak_tone(rng, nrx, nss, strong, pivot, share, kind):
    """Column 0 and sigma share the pivot; sigma takes the share given, the column the rest."""
    h = np.zeros((nrx, nss), dtype=complex)
    h[:, 1:] = strong_columns(rng, nrx, nss - 1, strong)
    re, im = quantize(h)
    direction = hl_float.rayleigh(rng, 1, nrx, 1)[0][:, 0]
    direction /= np.linalg.norm(direction)
    sigma = 4 if share is None else int(np.round(pivot * share))
    column = np.sqrt(max(0.0, pivot ** 2 - sigma ** 2)) / 2.0 * direction
    re[:, 0], im[:, 0] = np.round(column.real), np.round(column.imag)
    tone = make_tone(nrx, nss, re, im, sigma, int(rng.integers(0, 15)), kind)
    tone["strong"], tone["pivot"] = strong, pivot
    return tone


def cancel_tone(rng, nrx, nss, pivot, sigma):
    """Column 1 is column 0 turned in phase plus a part orthogonal to it of the pivot size."""
    h = np.zeros((nrx, nss), dtype=complex)
    h[:, 0] = strong_columns(rng, nrx, 1, "tight")[:, 0]
    h[:, 1] = h[:, 0] * np.exp(1j * rng.uniform(0, 2 * np.pi))
    h[:, 2:] = 1.3 * hl_float.rayleigh(rng, 1, nrx, nss - 2)[0]

    # The pair is scaled to the normalized range before the residual is added, so that the pivot
    # keeps its size in LSB.
    re, im = quantize(h)
    h = (re + 1j * im) / 32768.0
    residual = hl_float.rayleigh(rng, 1, nrx, 1)[0][:, 0]
    residual -= h[:, 0] * np.vdot(h[:, 0], residual) / np.vdot(h[:, 0], h[:, 0])
    h[:, 1] += residual * pivot / 65536.0 / np.linalg.norm(residual)
    re, im = np.round(h.real * 32768).astype(np.int64), np.round(h.imag * 32768).astype(np.int64)
    tone = make_tone(nrx, nss, re, im, sigma, int(rng.integers(0, 15)), "cancel")
    tone["strong"], tone["pivot"] = "pair", pivot
    return tone


def rank_threshold_sets(seed, max_streams=4, max_rx=4):
    rng = np.random.default_rng(seed)
    sets = []
    for nrx, nss in ((4, 4), (3, 3), (2, 2), (4, 2)):
        if nss > max_streams or nrx > max_rx:
            continue
        tones = []
        for strong in ("tight", "rayleigh"):
            for pivot in RANK_PIVOTS:
                for noise, share in NOISE_SHARES:
                    kind = "zero_column" if noise == "sigma" else "weak_" + noise
                    tones.append(weak_tone(rng, nrx, nss, strong, pivot, share, kind))
        sets.append(tones)
    tones = []
    for nrx, nss in ((4, 4), (3, 3)):
        if nss > max_streams or nrx > max_rx:
            continue
        for pivot in RANK_PIVOTS:
            for sigma in (0, pivot // 2):
                tones.append(cancel_tone(rng, nrx, nss, pivot, sigma))
    if tones:
        sets.append(tones)
    for tones in sets:
        for tone in tones:
            tone["condition"] = extended_condition(tone)
    return number_sets(rng, sets)


# RECORD DECODING
def decode(qgrp, rgrp):
    record = {"qh": np.zeros((4, 4), dtype=complex), "qh_code": np.zeros((4, 4, 2), dtype=np.int64)}
    for i in range(4):
        for r in range(4):
            entry = field(qgrp, (4 * i + r) * 2 * QH_W, 2 * QH_W)
            re, im = signed(entry & ((1 << QH_W) - 1), QH_W), signed(entry >> QH_W, QH_W)
            record["qh_code"][i, r] = (re, im)
            record["qh"][i, r] = (re + 1j * im) / 65536.0
    record["exp"] = field(qgrp, QGRP_EXP, 4)
    record["nshift"] = field(qgrp, QGRP_NSHIFT, 4)
    record["rdiag"] = [field(rgrp, RGRP_RDIAG + RDIAG_W * i, RDIAG_W) for i in range(4)]
    record["rtil"], record["roff"] = {}, {}
    for k, pair in enumerate(PAIRS):
        record["rtil"][pair] = tuple(signed(field(rgrp, RGRP_RTIL + RTIL_W * (2 * k + part), RTIL_W), RTIL_W)
                                     for part in range(2))
        record["roff"][pair] = tuple(signed(field(rgrp, RGRP_ROFF + ROFF_W * (2 * k + part), ROFF_W), ROFF_W)
                                     for part in range(2))
    record["rinv"] = [field(rgrp, RGRP_RINV + RINV_W * i, RINV_W) for i in range(4)]
    for name, lsb, width in (("sinr_m", RGRP_SINR_M, SINR_W), ("unb_m", RGRP_UNB_M, UNB_W),
                             ("sinr_s", RGRP_SINR_S, SINR_W), ("unb_s", RGRP_UNB_S, UNB_W)):
        record[name] = [field(rgrp, lsb + width * i, width) for i in range(4)]
    record["ninv"] = field(rgrp, RGRP_NINV, NINV_W)
    record["sigma"] = field(rgrp, RGRP_SIGMA, 17)
    record["perm"] = [field(rgrp, RGRP_PERM + 2 * i, 2) for i in range(4)]
    record["rank"] = [field(rgrp, RGRP_RANK + i, 1) for i in range(4)]
    record["clamp"] = field(rgrp, RGRP_CLAMP, 1)
    return record


def record_layout():
    """(group, name, streams, lane, lsb, width) of every record field; lane is -1 for fields of no lane."""
    fields = [("Q", "exp", (), -1, QGRP_EXP, 4), ("Q", "nshift", (), -1, QGRP_NSHIFT, 4)]
    for i in range(4):
        for r in range(4):
            for part, name in enumerate(("re", "im")):
                fields.append(("Q", "qh[%d][%d].%s" % (i, r, name), (i,), r, (4 * i + r) * 2 * QH_W + part * QH_W,
                               QH_W))
    r_words = [("rdiag", RGRP_RDIAG, RDIAG_W), ("rinv", RGRP_RINV, RINV_W), ("sinr_m", RGRP_SINR_M, SINR_W),
               ("unb_m", RGRP_UNB_M, UNB_W), ("sinr_s", RGRP_SINR_S, SINR_W), ("unb_s", RGRP_UNB_S, UNB_W),
               ("perm", RGRP_PERM, 2), ("rank", RGRP_RANK, 1)]
    for name, lsb, width in r_words:
        for i in range(4):
            fields.append(("R", "%s[%d]" % (name, i), (i,), -1, lsb + width * i, width))
    for k, (i, j) in enumerate(PAIRS):
        for part, name in enumerate(("re", "im")):
            fields.append(("R", "rtil[%d][%d].%s" % (i, j, name), (i, j), -1, RGRP_RTIL + RTIL_W * (2 * k + part),
                           RTIL_W))
            fields.append(("R", "roff[%d][%d].%s" % (i, j, name), (i, j), -1, RGRP_ROFF + ROFF_W * (2 * k + part),
                           ROFF_W))
    fields += [("R", "ninv", (), -1, RGRP_NINV, NINV_W), ("R", "sigma", (), -1, RGRP_SIGMA, 17),
               ("R", "clamp", (), -1, RGRP_CLAMP, 1)]
    return fields


def record_r(record):
    """R in float: rdiag, taken in Q4.16, on the diagonal and rtil times rdiag above it."""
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


def extended_rows(tone, perm):
    """Permuted extended matrix with all eight rows and nss columns. Sigma rows of absent columns are zero."""
    nss = tone["nss"]
    a = np.zeros((8, nss), dtype=complex)
    a[:4 + nss] = extended(tone)
    return a[:, list(perm[:nss])]


# Q FROM THE CORDIC DIRECTIONS
QR_ITER = 18
CORDIC_ANGLES = np.arctan(2.0 ** -np.arange(QR_ITER))


def cordic_angle(flip, directions):
    """Angle of the exact rotation made by a flip and the micro-rotations of a direction word."""
    signs = np.array([1.0 if (directions >> i) & 1 else -1.0 for i in range(QR_ITER)])
    return np.pi * flip + float(np.dot(signs, CORDIC_ANGLES))


def step_rows(step, perm):
    """Extended rows of a column step: row k, the H rows below it, then the sigma rows of earlier pivots."""
    return [step + q if step + q < 4 else 4 + perm[step + q - 4] for q in range(4)]


def rebuilt_qh(rotations, perm, steps):
    """Q^H of all eight rows as the product of the rotations of the first steps, in the order applied.

    rotations maps (step, "P" or "G", index) to (flip, directions, ...). A phase step turns one row by
    its angle, a Givens step turns row k and its partner as a real pair, row k taking the first element."""
    qh = np.eye(8, dtype=complex)
    for k in range(steps):
        rows = step_rows(k, perm)
        for q in range(4):
            flip, directions = rotations[(k, "P", q)][:2]
            qh[rows[q]] *= np.exp(1j * cordic_angle(flip, directions))
        for m in range(4):
            partner = rows[m + 1] if m < 3 else 4 + perm[k]
            angle = cordic_angle(*rotations[(k, "G", m)][:2])
            top, bottom = qh[k].copy(), qh[partner].copy()
            qh[k] = np.cos(angle) * top - np.sin(angle) * bottom
            qh[partner] = np.sin(angle) * top + np.cos(angle) * bottom
    return qh


def residual_norms(tone, taken):
    """Squared norms of the present extended columns after projection on the columns taken."""
    a = extended(tone)
    if taken:
        u, s, _ = np.linalg.svd(a[:, taken], full_matrices=False)
        basis = u[:, s > 1e-9]
        a = a - basis @ (basis.conj().T @ a)
    return np.sum(np.abs(a) ** 2, axis=0)
