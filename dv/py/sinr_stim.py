import os
import sys

import numpy as np

import hl_float as hf
from ber_stim import MOD_CODE, lanes, nvar_code, nvar_value, plusargs, quantize

MOD = "4096qam"
SNR_POINTS = (30.0, 36.0, 40.0, 42.0, 44.0, 46.0, 48.0, 54.0, 60.0)
SWEEP_POINTS = tuple(float(s) for s in range(20, 61, 4))
VECTORS_PER_POINT = {4: 48, 2: 96}

# Power per receive chain, full scale 1. The channels are a scaled unitary matrix, so every
# stream sees the same post-detection SINR, RX_POWER over the noise variance. With +CONDITION
# they are random channels of that condition number with the same mean power per chain, and the
# SINR then differs between streams.
RX_POWER = 0.05

# SCALE codes in Q4.4, from 1/16 to 8.0. Each packet takes the largest one that keeps the upper
# quartile of its float LLRs within SCALE_ROOM, so that lanes below the clip remain.
SCALES = (1, 2, 4, 8, 16, 32, 64, 128)
SCALE_ROOM = 64.0

# At 30 dB the list of K-best holds a counter-hypothesis only for bits whose LLR is below about
# 1.5, too small for a ratio after rounding, so K-best starts at the next point. The weak streams
# of the conditioned channels do the same at 36 dB, so there K-best starts at 40 dB. The sweep
# sends K-best at every point.
KBEST_FIRST = 36.0
KBEST_FIRST_CONDITIONED = 40.0

# Two modulation sets per build for +MIXED, original stream order
MIXED = {4: (("4096qam", "16qam", "bpsk", "4096qam"), ("16qam", "4096qam", "4096qam", "bpsk")),
         2: (("4096qam", "16qam"), ("bpsk", "4096qam"))}

# NOISE SHIFT AT ITS CAP
# Every channel and received vector of +NOISE_CAP goes out as four tones: the noise variance of
# REFERENCE_SNR, then codes whose N is 2^9 (noise shift 12 with sn in [2^16, 2^17)), 2^7 (sn below
# 2^16) and zero. The channels are scaled so that the tone exponent is 1, where those codes exist.
REFERENCE_SNR = 60.0
CAP_TARGETS = (1 << 9, 1 << 7, 0)
CAP_PEAK = 0.3
CAP_CHANNELS = {4: 24, 2: 48}

# A float K-best run on received vectors moved by this fraction of sigma shows how many lanes
# change sign from the list search alone.
NUDGE = 1e-3


def build_sizes(args):
    return {key: int(args.get(key, default)) for key, default in
            (("MAX_STREAMS", 4), ("MAX_RX", 4), ("K_MAX", 16), ("BANK_TONES", 2048))}


def unitary(rng, size):
    q, r = np.linalg.qr(hf.rayleigh(rng, 1, size, size)[0])
    return q * (np.diag(r) / np.abs(np.diag(r)))


def channel(rng, size, condition):
    if condition is None:
        return np.sqrt(RX_POWER) * unitary(rng, size)
    h = hf.with_condition(rng, size, size, condition)
    return h * np.sqrt(RX_POWER * size) / np.linalg.norm(h)


# FIELDS OF THE SPECIFICATION
def tone_exponent(h_re, h_im):
    """Left shifts that bring the largest I or Q magnitude of the tone into [2^14, 2^15)."""
    top = int(max(np.abs(h_re).max(), np.abs(h_im).max()))
    if top == 0:
        return 15
    return 15 - top.bit_length()


def noise_big(code, exponent):
    """N = M << (20 + 2e - E) of the normalization."""
    return (code & 0xFFF) << (20 + 2 * exponent - (code >> 12))


def noise_shift(code, exponent):
    big = noise_big(code, exponent)
    if big >= 1 << 34:
        return 0
    return max(n for n in range(13) if big * 4 ** n < 1 << 34)


def cap_code(target, exponent):
    """Noise code with N = target at exponent 15."""
    if target == 0:
        return 0
    mantissa = target >> (5 + 2 * exponent)
    assert 1 <= mantissa <= 4095 and noise_big((15 << 12) | mantissa, exponent) == target
    return (15 << 12) | mantissa


# DETECTOR SETTINGS
class Setting:
    def __init__(self, det, k=0, presel=0):
        self.det, self.k, self.presel = det, k, presel
        name = {0: "mmse", 1: "sic", 2: "kbest"}[det]
        self.name = name if det != 2 else "kbest_k%d%s" % (k, "_presel" if presel else "")
        self.ksel = max(0, k // 4 - 1)


def settings_of(kind, k_max):
    linear = [Setting(0), Setting(1)]
    if kind == "cap":
        return linear + [Setting(2, k, p) for k in (4, 8, 12, 16) if k <= k_max for p in (0, 1)]
    tree = Setting(2, k_max)
    tree.name = "kbest"
    return linear + [tree]


# VECTORS
def draw_rows(rng, args, nss, per_point):
    """Channel, noise code, symbols and received vector of every tone, in packet order."""
    condition = float(args["CONDITION"]) if "CONDITION" in args else None
    rows = []

    def add(h, code, snr, mods, variant=0, base=None, y_codes=None, bits=None):
        h_re, h_im = quantize(h)
        hq = (h_re + 1j * h_im) / 32768
        if y_codes is None:
            sigma2 = nvar_value(code)
            axes = [hf.Axes(m) for m in mods]
            points = np.array([(a.levels[0][rng.integers(len(a.levels[0]))],
                                a.levels[1][rng.integers(len(a.levels[1]))]) for a in axes])
            x = np.array([a.amp for a in axes]) * (points[:, 0] + 1j * points[:, 1])
            noise = np.sqrt(sigma2 / 2) * (rng.standard_normal(nss) + 1j * rng.standard_normal(nss))
            y_codes = quantize(hq @ x + noise)
            bits = []
            for a, (li, lq) in zip(axes, points):
                for axis, level in ((0, li), (1, lq)):
                    index = int(np.searchsorted(a.levels[axis], level))
                    bits += [int(a.label(axis, index, b)) for b in range(a.bits[axis])]
        rows.append({"snr": snr, "h_re": h_re, "h_im": h_im, "h": hq, "y_re": y_codes[0], "y_im": y_codes[1],
                     "y": (y_codes[0] + 1j * y_codes[1]) / 32768, "code": code, "sigma2": nvar_value(code),
                     "mods": tuple(mods), "bits": bits, "variant": variant,
                     "base": len(rows) if base is None else base, "exponent": tone_exponent(h_re, h_im)})
        return rows[-1]

    if "NOISE_CAP" in args:
        for _ in range(CAP_CHANNELS[nss]):
            h = channel(rng, nss, condition)
            h *= CAP_PEAK / max(np.abs(h.real).max(), np.abs(h.imag).max())
            exponent = tone_exponent(*quantize(h))
            power = float(np.sum(np.abs(h) ** 2)) / nss
            at = len(rows)
            # a clipped received vector would leave no point of the list near it
            while True:
                first = add(h, nvar_code(power * 10 ** (-REFERENCE_SNR / 10)), REFERENCE_SNR, (MOD,) * nss)
                if max(np.abs(first["y_re"]).max(), np.abs(first["y_im"]).max()) < 32767:
                    break
                rows.pop()
            for variant, target in enumerate(CAP_TARGETS, 1):
                add(h, cap_code(target, exponent), REFERENCE_SNR, first["mods"], variant, at,
                    (first["y_re"], first["y_im"]), first["bits"])
        return rows

    points = SWEEP_POINTS if "SWEEP" in args else SNR_POINTS
    modsets = MIXED[nss] if "MIXED" in args else ((MOD,) * nss,)
    for snr in points:
        for mods in modsets:
            for _ in range(per_point // len(modsets)):
                h = channel(rng, nss, condition)
                if "MIXED" in args:
                    add(h, nvar_code(RX_POWER * 10 ** (-snr / 10)), snr, mods)
                    continue
                # uniform 4096-QAM keeps the draw order of its earlier seeds
                h_re, h_im = quantize(h)
                code = nvar_code(RX_POWER * 10 ** (-snr / 10))
                sigma2 = nvar_value(code)
                lattice, labels, amp = hf.lattice(MOD)
                index = rng.integers(0, len(lattice), size=nss)
                noise = np.sqrt(sigma2 / 2) * (rng.standard_normal(nss) + 1j * rng.standard_normal(nss))
                hq = (h_re + 1j * h_im) / 32768
                add(h, code, snr, mods, y_codes=quantize(hq @ (amp * lattice[index]) + noise),
                    bits=list(labels[index].reshape(-1)))
    return rows


# FLOAT MAX-LOG REFERENCES
def float_llrs(rows, setting, select, nudge=0.0, rng=None):
    """Float max-log LLRs at SCALE 1.0 of the selected rows (count, LANES), NaN elsewhere."""
    out = np.full((len(rows), hf.LANES), np.nan)
    for mods in sorted({rows[n]["mods"] for n in select}):
        members = np.array([n for n in select if rows[n]["mods"] == mods])
        h = np.stack([rows[n]["h"] for n in members])
        y = np.stack([rows[n]["y"] for n in members])
        sigma2 = np.array([rows[n]["sigma2"] for n in members])
        if nudge:
            y = y + nudge * np.sqrt(sigma2 / 2)[:, None] * (rng.standard_normal(y.shape) + 1j * rng.standard_normal(
                y.shape))
        for first in range(0, len(members), 24):
            part = slice(first, first + 24)
            if setting.det == 2:
                value = hf.kbest_llrs(y[part], h[part], sigma2[part], mods, setting.k, bool(setting.presel))
            else:
                value = hf.linear_llrs(y[part], h[part], sigma2[part], mods, setting.det == 1)[0]
            out[members[part]] = value
    return out


def pick_scale(values, rows):
    values = np.concatenate([values[n, :len(hf.lane_map(rows[n]["mods"]))] for n in range(len(values))])
    values = np.abs(values[np.isfinite(values)])
    level = np.percentile(values, 75) if len(values) else 0.0
    return max([c for c in SCALES if level * c / 16.0 <= SCALE_ROOM] or [SCALES[0]])


def main():
    rundir = sys.argv[1]
    args = plusargs(sys.argv[2:])
    seed = int(args.get("SEED", "1"))
    sizes = build_sizes(args)
    nss = sizes["MAX_STREAMS"]
    kind = "cap" if "NOISE_CAP" in args else ("sweep" if "SWEEP" in args else "points")
    conditioned = "CONDITION" in args
    rng = np.random.default_rng([seed, 7])
    rows = draw_rows(rng, args, nss, VECTORS_PER_POINT[nss])
    count = len(rows)
    snr = np.array([r["snr"] for r in rows])
    variant = np.array([r["variant"] for r in rows])
    settings = settings_of(kind, sizes["K_MAX"])

    # POINTS OF EACH DETECTOR
    # A group is one SNR point and modulation set; the noise-cap tones of a setting form one group.
    kbest_first = KBEST_FIRST_CONDITIONED if conditioned else KBEST_FIRST
    groups = {}
    for n, r in enumerate(rows):
        groups.setdefault((r["snr"], r["mods"]) if kind != "cap" else ("cap",), []).append(n)
    sent = {}
    for s in settings:
        sent[s.name] = [key for key in groups if kind != "points" or s.det != 2 or key[0] >= kbest_first]

    # FLOAT REFERENCES AND SCALES
    # Noise-cap tones keep the SCALE of their reference tone, and only the reference tones get a float.
    nudge_rng = np.random.default_rng([seed, 8])
    reference, nudged, scale = {}, {}, {}
    for s in settings:
        select = sorted(n for key in sent[s.name] for n in groups[key] if variant[n] == 0)
        reference[s.name] = float_llrs(rows, s, select)
        if s.det == 2:
            nudged[s.name] = float_llrs(rows, s, select, NUDGE, nudge_rng)
        scale[s.name] = np.zeros(count, dtype=int)
        for key in sent[s.name]:
            members = np.array(groups[key])
            chosen = members[variant[members] == 0]
            scale[s.name][members] = pick_scale(reference[s.name][chosen], [rows[n] for n in chosen])

    # PACKETS
    # One packet per setting, group and set, in the order of the sets.
    set_tones = min(count, sizes["BANK_TONES"])
    packets = []
    for first in range(0, count, set_tones):
        in_set = np.arange(first, min(count, first + set_tones))
        for number, s in enumerate(settings):
            for key in sent[s.name]:
                members = np.intersect1d(in_set, groups[key])
                if not len(members):
                    continue
                assert np.all(np.diff(members) == 1)
                mods = rows[members[0]]["mods"]
                codes = [MOD_CODE[m] for m in mods] + [MOD_CODE[MOD]] * (4 - nss)
                packets.append((s.det, s.ksel, s.presel, scale[s.name][members[0]], *codes, int(members[0]),
                                len(members), number))

    np.savez(os.path.join(rundir, "sinr_reference.npz"), kind=kind, snr=snr, variant=variant,
             base=np.array([r["base"] for r in rows]), nss=nss, conditioned=conditioned,
             settings=np.array([(s.det, s.k, s.presel) for s in settings]),
             names=np.array([s.name for s in settings]),
             packets=np.array(packets, dtype=int).reshape(-1, 11),
             used=np.array([[lane < len(hf.lane_map(r["mods"])) for lane in range(hf.LANES)] for r in rows]),
             bits=np.array([r["bits"] + [0] * (hf.LANES - len(r["bits"])) for r in rows]),
             mods=np.array(["/".join(r["mods"]) for r in rows]),
             nshift=np.array([noise_shift(r["code"], r["exponent"]) for r in rows]),
             **{"float_" + name: value for name, value in reference.items()},
             **{"nudged_" + name: value for name, value in nudged.items()},
             **{"scale_" + name: value for name, value in scale.items()})

    # STIMULUS FILES
    with open(os.path.join(rundir, "sinr_setup.txt"), "w") as out:
        out.write("%d %d %d %d\n" % (nss, count, set_tones, len(packets)))
    with open(os.path.join(rundir, "sinr_packets.txt"), "w") as out:
        for packet in packets:
            out.write(" ".join("%d" % v for v in packet[:10]) + "\n")
    with open(os.path.join(rundir, "sinr_vectors.txt"), "w") as out:
        for r in rows:
            columns = [lanes(r["h_re"][:, c], r["h_im"][:, c]) for c in range(nss)]
            out.write("%04x %s %032x\n" % (r["code"], " ".join("%032x" % c for c in columns),
                                           lanes(r["y_re"], r["y_im"])))

    clipped = sum(int(np.sum(np.abs(np.concatenate([r["y_re"], r["y_im"]])) == 32767)) for r in rows)
    print("INFO %d vectors of %d streams, %s, settings %s, %d packets, %d received samples at full scale" % (
        count, nss, ", ".join(sorted({"/".join(r["mods"]) for r in rows})), ", ".join(s.name for s in settings),
        len(packets), clipped))
    if conditioned:
        print("INFO channels of condition number %s" % args["CONDITION"])
    if kind == "cap":
        shifts = {v: sorted({noise_shift(r["code"], r["exponent"]) for r in rows if r["variant"] == v}) for v in
                  range(4)}
        print("INFO noise shift of the reference tones %s, of the others %s" % (shifts[0], shifts[1] + shifts[2]))


if __name__ == "__main__":
    main()
