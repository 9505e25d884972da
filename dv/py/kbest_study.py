import argparse
import math
import multiprocessing
import os
import subprocess
import tempfile

import numpy as np

import hl_float as hf
from ber_stim import MOD_CODE, nvar_code, nvar_value, quantize
from sinr_stim import SCALES, SCALE_ROOM, channel, RX_POWER

CONFIGS = [(4, "16qam"), (3, "64qam")]
TARGETS = [1e-2, 1e-3]

# NOISE-UNIT FORMATS
CONDITIONS = (1, 10, 100, 1000)
FORMAT_SNR = (20.0, 30.0, 40.0, 50.0, 60.0)
FORMAT_K = (16, 4)
FORMAT_MOD = "4096qam"
CLIP = 127
FLOAT_FLOOR = 8.0
MIN_LANES = 50
NUDGE = 1e-3
AMP_CODE = {"bpsk": 65536, "qpsk": 46341, "16qam": 20724, "64qam": 10112, "256qam": 5026, "1024qam": 2510,
            "4096qam": 1254}  # A, Q1.16
AMP_TREE = {"bpsk": 16777216, "qpsk": 11863283, "16qam": 5305422, "64qam": 2588781, "256qam": 1286754,
            "1024qam": 642433, "4096qam": 321099}  # AT, Q1.24
AMP2_CODE = {"bpsk": 16777216, "qpsk": 8388608, "16qam": 1677722, "64qam": 399458, "256qam": 98690,
             "1024qam": 24600, "4096qam": 6146}  # A2, Q1.24
NSHIFT_CAP = 12
METRIC_TOP = (1 << 22) - 1
DQ_TOP = (1 << 15) - 1


def draw(seed, count, nss, mod, snr_db):
    rng = np.random.default_rng(seed)
    points, labels = hf.constellation(mod)
    sigma2 = 10 ** (-snr_db / 10)
    h = hf.rayleigh(rng, count, nss, nss)
    index = rng.integers(0, len(points), size=(count, nss))
    x = points[index]
    noise = np.sqrt(sigma2 / 2) * (rng.standard_normal((count, nss)) + 1j * rng.standard_normal((count, nss)))
    y = np.einsum("nij,nj->ni", h, x) + noise
    bits = labels[index].reshape(count, -1)
    return h, y, bits, sigma2


def ml_errors(job):
    seed, count, nss, mod, snr_db = job
    h, y, bits, _ = draw(seed, count, nss, mod, snr_db)
    return int(np.sum(hf.ml_bits(y, h, mod) != bits))


def kbest_errors(job):
    seed, count, nss, mod, snr_db, children, preselect = job
    h, y, bits, sigma2 = draw(seed, count, nss, mod, snr_db)
    _, decided = hf.kbest(y, h, sigma2, mod, 16, children, preselect)
    return int(np.sum(decided != bits))


def run(pool, worker, jobs):
    return sum(pool.map(worker, jobs))


# FIXED-POINT NOTATION ON ARRAYS
def rnd(x, s):
    return (x + (1 << (s - 1))) >> s


def sat(x, w):
    top = (1 << (w - 1)) - 1
    return np.clip(x, -top, top)


def round_float(x):
    return np.floor(x + 0.5).astype(np.int64)


# RECORD IN NOISE UNITS
def tone_fields(h_re, h_im, code):
    """Tone exponent e, sigma, noise shift n and noise-unit sigma sn of every tone."""
    top = np.maximum(np.abs(h_re).max(axis=(1, 2)), np.abs(h_im).max(axis=(1, 2)))
    exponent = np.array([15 if t == 0 else 15 - int(t).bit_length() for t in top])
    sigma, nshift, sn = (np.zeros(len(code), dtype=np.int64) for _ in range(3))
    for v, (c, e) in enumerate(zip(code, exponent)):
        big = int(c & 0xFFF) << (20 + 2 * int(e) - int(c >> 12))
        if big >= 1 << 34:
            sigma[v], nshift[v], sn[v] = (1 << 17) - 1, 0, (1 << 17) - 1
            continue
        n = NSHIFT_CAP
        while big * 4 ** n >= 1 << 34:
            n -= 1
        sigma[v], nshift[v], sn[v] = math.isqrt(big), n, math.isqrt(big * 4 ** n)
    return exponent, sigma, nshift, sn


def record(h_re, h_im, y_re, y_im, code):
    """Record fields and yr of the tree class, on numpy's sorted QR of the normalized extended matrix."""
    count, nrx, nss = h_re.shape
    exponent, sigma, nshift, sn = tone_fields(h_re, h_im, code)
    hn = ((h_re << exponent[:, None, None]) + 1j * (h_im << exponent[:, None, None])) / 32768.0
    q, r, perm = hf.sorted_qr_batch(hn, sigma / 65536.0)
    unit = 2.0 ** (8 + nshift)[:, None, None]
    fields = {"perm": perm, "nshift": nshift, "sn": sn, "sigma": sigma, "r": r,
              "rdiag": np.clip(round_float(np.real(np.einsum("nii->ni", r)) * unit[:, :, 0]), 0, (1 << 23) - 1),
              "roff_re": sat(round_float(r.real * unit), 24), "roff_im": sat(round_float(r.imag * unit), 24),
              "ninv": np.array([min((1 << 17) - 1, (1 << 48) // max(int(s) * int(s), 1 << 32)) for s in sn])}

    # ROTATION
    qh = q[:, :nrx].conj().transpose(0, 2, 1)
    qh_re, qh_im = sat(round_float(qh.real * 65536), 18), sat(round_float(qh.imag * 65536), 18)
    yn_re = sat(y_re.astype(np.int64) << (exponent + 1)[:, None], 20)
    yn_im = sat(y_im.astype(np.int64) << (exponent + 1)[:, None], 20)
    p_re = np.einsum("nir,nr->ni", qh_re, yn_re) - np.einsum("nir,nr->ni", qh_im, yn_im)
    p_im = np.einsum("nir,nr->ni", qh_re, yn_im) + np.einsum("nir,nr->ni", qh_im, yn_re)
    shift = (24 - nshift)[:, None]
    fields["yr_re"] = sat((p_re + (1 << (shift - 1))) >> shift, 24)
    fields["yr_im"] = sat((p_im + (1 << (shift - 1))) >> shift, 24)
    fields["yr_float"] = np.einsum("nir,nr->ni", qh, (y_re + 1j * y_im) * 2.0 ** (exponent - 15)[:, None])
    return fields


class Saturations:
    """Vectors with a saturated or limited field, each counted once."""

    def __init__(self, count):
        self.flags = {name: np.zeros(count, dtype=bool) for name in ("yr", "b", "dq", "metric", "best")}

    def mark(self, name, rows, hit):
        self.flags[name][rows] |= hit.reshape(len(rows), -1).any(axis=1)


def noise_unit_kbest(fields, mods, k, preselect, scale, saturations=None, lists=None, amp_bits=24):
    """LLRs (count, LANES) of the tree search in noise units, from the record fields.

    With amp_bits 16, g and pj take the Q1.16 constant A in place of AT.
    """
    perm, sn = fields["perm"], fields["sn"]
    yr_re, yr_im = fields["yr_re"], fields["yr_im"]
    count, nss = perm.shape
    if saturations:
        top = (1 << 23) - 1
        saturations.mark("yr", np.arange(count), (np.abs(yr_re) == top) | (np.abs(yr_im) == top))
    gt = rnd(fields["ninv"] * scale, 4)
    llr = np.zeros((count, hf.LANES), dtype=np.int64)
    for order in np.unique(perm, axis=0):
        group = np.flatnonzero(np.all(perm == order, axis=1))
        axes = [hf.Axes(mods[p]) for p in order]
        amp = np.array([(AMP_TREE if amp_bits == 24 else AMP_CODE)[mods[p]] for p in order])
        size = len(group)
        rows = np.arange(size)[:, None]

        # LEVEL CONSTANTS
        g = rnd(fields["rdiag"][group] * amp[None, :], amp_bits - 6)
        pj_re = rnd(fields["roff_re"][group] * amp[None, None, :], amp_bits - 6)
        pj_im = rnd(fields["roff_im"][group] * amp[None, None, :], amp_bits - 6)

        paths_i = np.zeros((size, 1, nss), dtype=int)
        paths_q = np.zeros((size, 1, nss), dtype=int)
        metric = np.zeros((size, 1), dtype=np.int64)
        for level in range(nss - 1, -1, -1):
            a = axes[level]

            # RESIDUAL
            if level == nss - 1:
                b_re, b_im = yr_re[group, level, None], yr_im[group, level, None]
            else:
                acc_re = yr_re[group, level, None] << 6
                acc_im = yr_im[group, level, None] << 6
                for j in range(level + 1, nss):
                    li = axes[j].levels[0][paths_i[:, :, j]]
                    lq = axes[j].levels[1][paths_q[:, :, j]]
                    pr, pi = pj_re[:, level, j, None], pj_im[:, level, j, None]
                    acc_re = acc_re - (pr * li - pi * lq)
                    acc_im = acc_im - (pr * lq + pi * li)
                b_re, b_im = sat(rnd(acc_re, 6), 24), sat(rnd(acc_im, 6), 24)
                if saturations:
                    top = (1 << 23) - 1
                    saturations.mark("b", group, (np.abs(b_re) == top) | (np.abs(b_im) == top))

            # PARTIAL METRICS PER AXIS
            terms = []
            for part, levels in ((b_re, a.levels[0]), (b_im, a.levels[1])):
                distance = np.abs((part[:, :, None] << 6) - g[:, level, None, None] * levels[None, None, :])
                dq = np.minimum(rnd(distance, 6), DQ_TOP)
                terms.append((rnd(dq * dq, 8), dq) + hf.axis_ranks(distance))
            root_value = yr_re[group, level] + 1j * yr_im[group, level]
            if level == nss - 1:
                rectangles = hf.root_rectangles(a, root_value, preselect)
                keep = min(k, sum(int(ai[0].sum() * aq[0].sum()) for ai, aq in rectangles))
            else:
                rectangles = hf.root_rectangles(a, root_value, False)
                keep = min(4, len(a.levels[0]) * len(a.levels[1]))
            child_i, child_q, partial = hf.choose_children(terms[0][0], terms[1][0], terms[0][2], terms[1][2],
                                                           terms[0][3], terms[1][3], rectangles, keep)
            if saturations:
                saturations.mark("dq", group, (np.take_along_axis(terms[0][1], child_i, axis=2) == DQ_TOP)
                                 | (np.take_along_axis(terms[1][1], child_q, axis=2) == DQ_TOP))

            # LIST
            total = np.minimum(metric[:, :, None] + partial, METRIC_TOP).reshape(size, -1)
            parent = np.repeat(np.arange(paths_i.shape[1]), keep)
            best = np.argsort(total, axis=1, kind="stable")[:, :k]
            paths_i = paths_i[rows, parent[best]]
            paths_q = paths_q[rows, parent[best]]
            paths_i[:, :, level] = child_i.reshape(size, -1)[rows, best]
            paths_q[:, :, level] = child_q.reshape(size, -1)[rows, best]
            metric = total[rows, best]
            if saturations:
                saturations.mark("metric", group, metric == METRIC_TOP)
        if lists is not None:
            lists[group, :paths_i.shape[1]] = paths_i * 64 + paths_q
        if saturations:
            saturations.mark("best", group, metric.min(axis=1) >= (1 << 21) - (1 << 14))

        # BIAS REMOVAL
        bias = np.zeros(metric.shape, dtype=np.int64)
        for level, a in enumerate(axes):
            c = rnd(sn[group] * sn[group] * AMP2_CODE[a.mod], 32)
            bias += c[:, None] * (a.levels[0][paths_i[:, :, level]] ** 2 + a.levels[1][paths_q[:, :, level]] ** 2)
        corrected = metric - rnd(bias, 16)

        # LLRS
        difference = hf.tree_llrs(paths_i, paths_q, corrected.astype(float), axes, order, mods)
        inverse = np.argsort(order)
        for lane, (stream, _, _) in enumerate(hf.lane_map(mods)):
            d = difference[:, lane]
            finite = np.isfinite(d)
            v = rnd(np.where(finite, d, 0).astype(np.int64) * gt[group], 24)
            value = np.where(finite, np.clip(v, -CLIP, CLIP), np.where(d > 0, CLIP, -CLIP))
            llr[group, lane] = np.where(g[:, inverse[stream]] == 0, 0, value)
    return llr


# ACCURACY AGAINST FLOAT MAX-LOG
def pick_scale(values):
    values = np.abs(values[np.isfinite(values)])
    level = np.percentile(values, 75) if len(values) else 0.0
    return max([c for c in SCALES if level * c / 16.0 <= SCALE_ROOM] or [SCALES[0]])


def compare(got, ref):
    """Gain over the lanes that clip in neither and whose float is FLOAT_FLOOR or more, opposite signs and the
    number of lanes fitted. The gain is NaN below MIN_LANES lanes."""
    finite = np.isfinite(ref)
    value = np.where(finite, ref, 0.0)
    fitted = finite & (np.abs(value) >= FLOAT_FLOOR) & (np.abs(value) < CLIP) & (np.abs(got) < CLIP)
    weight = np.sum(np.abs(value[fitted]))
    lanes = int(np.sum(fitted))
    gain = float(np.sum(got[fitted] * np.sign(value[fitted])) / weight) if lanes >= MIN_LANES else float("nan")
    flipped = int(np.sum((np.abs(np.nan_to_num(ref, posinf=CLIP, neginf=-CLIP)) >= 1) & (got * np.sign(ref) < 0)))
    return gain, flipped, lanes


def as_block(values):
    return np.clip(np.round(np.nan_to_num(values, posinf=CLIP, neginf=-CLIP)), -CLIP, CLIP).astype(int)


def format_point(job):
    seed, condition, snr, count = job
    nss = 4
    mods = [FORMAT_MOD] * nss
    rng = np.random.default_rng([seed, condition, int(snr)])
    points, _, amp = hf.lattice(FORMAT_MOD)
    h = np.stack([channel(rng, nss, None if condition == 1 else condition) for _ in range(count)])
    h_re, h_im = quantize(h)
    hq = (h_re + 1j * h_im) / 32768
    code = nvar_code(RX_POWER * 10 ** (-snr / 10))
    sigma2 = nvar_value(code)
    index = rng.integers(0, len(points), size=(count, nss))
    noise = np.sqrt(sigma2 / 2) * (rng.standard_normal((count, nss)) + 1j * rng.standard_normal((count, nss)))
    y_re, y_im = quantize(np.einsum("nij,nj->ni", hq, amp * points[index]) + noise)
    y = (y_re + 1j * y_im) / 32768
    nudge = NUDGE * np.sqrt(sigma2 / 2) * (rng.standard_normal(y.shape) + 1j * rng.standard_normal(y.shape))
    fields = record(h_re, h_im, y_re, y_im, np.full(count, code))
    noise_unit = (fields["sn"] / 65536.0 / 2.0 ** fields["nshift"]) ** 2
    result = {"n_max": int(fields["nshift"].max()), "n_cap": float(np.mean(fields["nshift"] == NSHIFT_CAP))}
    for k in FORMAT_K:
        float_list = np.full((count, k, nss), -1)
        block_list = np.full((count, k, nss), -1)
        ref = hf.kbest_llrs(y, hq, sigma2, mods, k, lists=float_list)
        scale = pick_scale(ref)
        ref = ref * scale / 16.0
        saturations = Saturations(count)
        got = noise_unit_kbest(fields, mods, k, False, scale, saturations, block_list)
        same = np.all(np.sort(float_list, axis=1) == np.sort(block_list, axis=1), axis=(1, 2))

        # SOURCES OF THE DIFFERENCES
        # The float search on the record's own sigma and QR, the float search on a received vector
        # moved by NUDGE sigma, and the block with the Q1.16 constant A for g and pj.
        own = hf.tree_search(fields["yr_float"], fields["r"], fields["perm"], noise_unit, mods, k) * scale / 16.0
        moved = hf.kbest_llrs(y + nudge, hq, sigma2, mods, k) * scale / 16.0
        coarse = noise_unit_kbest(fields, mods, k, False, scale, amp_bits=16)
        result[k] = {"scale": scale, "block": compare(got, ref), "same": float(np.mean(same)),
                     "same_block": compare(got[same], ref[same]), "own": compare(as_block(own), ref),
                     "moved": compare(as_block(moved), ref), "coarse": compare(coarse, ref),
                     "lanes": int(np.sum(np.abs(np.nan_to_num(ref, posinf=CLIP, neginf=-CLIP)) >= 1)),
                     "saturated": {name: float(np.mean(flag)) for name, flag in saturations.flags.items()}}
    return condition, snr, result


def format_study(pool, count, seed):
    print("\nNoise-unit formats of the tree search, 4x4 4096-QAM, %d vectors per point, seed %d" % (count, seed))
    print("Gain and opposite signs against float K-best max-log, with the gain over the lanes that clip in neither "
          "and whose float is 8 or more, and the signs of the lanes whose float is 1 or more. same list: vectors "
          "whose final list equals the float one; record sigma: float search on the record's sigma; moved: float "
          "search on y moved by %g sigma; A Q1.16: the block with A in place of AT. Saturated: vectors with "
          "a saturated b, a limited dq or list metric, a best final metric of 2^21 - 2^14 or more." % NUDGE)
    jobs = [(seed, c, s, count) for c in CONDITIONS for s in FORMAT_SNR]
    for condition, snr, result in pool.imap(format_point, jobs):
        for k in FORMAT_K:
            r = result[k]
            sat = r["saturated"]
            print("cond %4d %2.0f dB K %2d SCALE %-6g n max %2d at cap %3.0f%%: block %.3f (%d lanes) "
                  "%3d of %4d; same list %3.0f%% %.3f %2d; record sigma %.3f %3d; moved %.3f %3d; A Q1.16 %.3f %3d; "
                  "saturated yr %.1f%% b %.1f%% dq %.1f%% metric %.1f%% best %.1f%%" % (
                      condition, snr, k, r["scale"] / 16.0, result["n_max"], 100 * result["n_cap"], r["block"][0],
                      r["block"][2], r["block"][1], r["lanes"], 100 * r["same"], r["same_block"][0], r["same_block"][1],
                      r["own"][0], r["own"][1], r["moved"][0], r["moved"][1], r["coarse"][0], r["coarse"][1],
                      100 * sat["yr"], 100 * sat["b"], 100 * sat["dq"], 100 * sat["metric"], 100 * sat["best"]),
                  flush=True)

# EMULATION AGAINST THE MODEL
# The search from the record fields on, against tree_list and tree_llrs of hl_model, on channels,
# modulations, K, preselection and SCALE drawn at random. It needs Verilator.
MODEL_BENCH = """module tb_tree;
  import hl_model_pkg::*;
  initial begin
    int fd, out, nss, k, presel, scale, word, v;
    hl_record rec;
    longint yr_re[4], yr_im[4], metric[$];
    int path_i[$][4], path_q[$][4];
    bit [383:0] lanes;
    bit sat;
    fd = $fopen("in.txt", "r");
    out = $fopen("out.txt", "w");
    while ($fscanf(fd, "%d %d %d %d %d", nss, word, k, presel, scale) == 5) begin
      rec = new;
      for (int i = 0; i < 4; i++) v = $fscanf(fd, "%d %d", rec.perm[i], rec.rdiag[i]);
      for (int i = 0; i < 4; i++)
        for (int j = 0; j < 4; j++) v = $fscanf(fd, "%d %d", rec.roff_re[i][j], rec.roff_im[i][j]);
      for (int i = 0; i < 4; i++) v = $fscanf(fd, "%d %d", yr_re[i], yr_im[i]);
      v = $fscanf(fd, "%d %d", rec.sigma, rec.ninv);
      tree_list(rec, yr_re, yr_im, nss, 12'(word), k, presel[0], metric, path_i, path_q);
      tree_llrs(rec, nss, 12'(word), 8'(scale), 7'd127, metric, path_i, path_q, lanes, sat);
      $fdisplay(out, "%096h", lanes);
    end
    $fclose(out);
    $finish;
  end
endmodule
"""
MODEL_CONFIGS = ((("4096qam",) * 4), ("4096qam", "16qam", "bpsk", "4096qam"), ("64qam", "qpsk", "256qam"),
                 ("1024qam", "bpsk"))


def check_model(seed, count):
    root = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    rng = np.random.default_rng([seed, 9])
    lines, expected = [], []
    for mods in MODEL_CONFIGS:
        nss = len(mods)
        word = sum(MOD_CODE[m] << (3 * s) for s, m in enumerate(mods))
        for condition in CONDITIONS:
            for snr in (30.0, 45.0, 60.0, None):
                h_re, h_im = quantize(np.stack([channel(rng, nss, None if condition == 1 else condition)
                                                for _ in range(count)]))
                axes = [hf.Axes(m) for m in mods]
                x = np.array([[a.amp * (rng.choice(a.levels[0]) + 1j * rng.choice(a.levels[1])) for a in axes]
                              for _ in range(count)])
                code = 0 if snr is None else nvar_code(RX_POWER * 10 ** (-snr / 10))
                noise = np.sqrt(nvar_value(code) / 2) * (rng.standard_normal((count, nss))
                                                          + 1j * rng.standard_normal((count, nss)))
                y_re, y_im = quantize(np.einsum("nij,nj->ni", (h_re + 1j * h_im) / 32768, x) + noise)
                fields = record(h_re, h_im, y_re, y_im, np.full(count, code))
                for k in (4, 16):
                    for preselect in (0, 1):
                        scale = int(rng.choice([1, 16, 50, 200]))
                        expected.append(noise_unit_kbest(fields, list(mods), k, bool(preselect), scale))
                        for n in range(count):
                            values = [nss, word, k, preselect, scale]
                            for i in range(4):
                                values += [fields["perm"][n, i], fields["rdiag"][n, i]] if i < nss else [0, 0]
                            for i in range(4):
                                for j in range(4):
                                    inside = i < nss and j < nss
                                    values += [fields["roff_re"][n, i, j] if inside else 0,
                                               fields["roff_im"][n, i, j] if inside else 0]
                            for i in range(4):
                                values += [fields["yr_re"][n, i], fields["yr_im"][n, i]] if i < nss else [0, 0]
                            values += [fields["sn"][n], fields["ninv"][n]]
                            lines.append(" ".join("%d" % v for v in values))
    expected = np.concatenate(expected)
    with tempfile.TemporaryDirectory() as work:
        open(os.path.join(work, "tb_tree.sv"), "w").write(MODEL_BENCH)
        open(os.path.join(work, "in.txt"), "w").write("\n".join(lines) + "\n")
        model_dir = os.path.join(root, "dv", "model")
        subprocess.run(["verilator", "--binary", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-j", "2",
                        "-I" + os.path.join(root, "rtl", "include"), "-I" + model_dir,
                        os.path.join(model_dir, "hl_model_pkg.sv"), "tb_tree.sv", "--top-module", "tb_tree",
                        "-Mdir", "obj", "-o", "sim"], cwd=work, check=True, stdout=subprocess.DEVNULL)
        subprocess.run([os.path.join(work, "obj", "sim")], cwd=work, check=True, stdout=subprocess.DEVNULL)
        words = [int(line, 16) for line in open(os.path.join(work, "out.txt"))]
    model = np.array([[((w >> (8 * lane)) & 0xFF) - (256 if (w >> (8 * lane)) & 0x80 else 0)
                       for lane in range(hf.LANES)] for w in words])
    differing = int(np.sum(np.any(model != expected, axis=1))) if len(model) == len(expected) else len(expected)
    print("Emulation against hl_model: %d vectors, %d with a differing lane" % (len(expected), differing))
    return differing == 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--vectors", type=int, default=12000)
    parser.add_argument("--processes", type=int, default=2)
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--format-vectors", type=int, default=600)
    parser.add_argument("--part", choices=("all", "ber", "formats"), default="all")
    parser.add_argument("--check-model", action="store_true", help="compare the emulation with hl_model and stop")
    opts = parser.parse_args()
    if opts.check_model:
        raise SystemExit(0 if check_model(opts.seed, 40) else 1)
    with multiprocessing.Pool(opts.processes) as pool:
        if opts.part != "formats":
            ber_study(pool, opts)
        if opts.part != "ber":
            format_study(pool, opts.format_vectors, opts.seed)


def ber_study(pool, opts):
    chunk = 500
    chunks = max(1, opts.vectors // chunk)

    print("K-best study, K = 16, preselection at the root only, %d vectors per point, seed %d" % (
        chunks * chunk, opts.seed))
    for nss, mod in CONFIGS:
        bits_per_point = chunks * chunk * nss * hf.MOD_BITS[mod]

        # SNR POINTS OF THE EXHAUSTIVE DETECTOR
        grid = np.arange(8.0, 34.0, 2.0) if mod == "64qam" else np.arange(4.0, 28.0, 2.0)
        sweep = []
        for snr in grid:
            jobs = [(opts.seed + 7919 * c, chunk // 2, nss, mod, snr) for c in range(max(2, chunks // 4))]
            errors = run(pool, ml_errors, jobs)
            ber = errors / (len(jobs) * (chunk // 2) * nss * hf.MOD_BITS[mod])
            sweep.append((snr, ber))
            if ber < 2e-4:
                break
        for target in TARGETS:
            usable = [(s, b) for s, b in sweep if b > 0]
            below = [i for i, (_, ber) in enumerate(usable) if ber <= target]
            if not below or below[0] == 0:
                raise SystemExit("the SNR sweep does not bracket BER %.0e" % target)
            i = below[0]
            (s0, b0), (s1, b1) = usable[i - 1], usable[i]
            snr = s0 + (np.log10(target) - np.log10(b0)) * (s1 - s0) / (np.log10(b1) - np.log10(b0))

            # EXHAUSTIVE AND K-BEST ON THE SAME VECTORS
            seeds = [opts.seed + 104729 * c + int(snr * 100) for c in range(chunks)]
            ml = run(pool, ml_errors, [(s, chunk, nss, mod, snr) for s in seeds]) / bits_per_point
            line = "%dx%d %s target %.0e: SNR %.2f dB, exhaustive BER %.3e" % (nss, nss, mod, target, snr, ml)
            print(line, flush=True)
            for children in (2, 4, 8):
                for preselect in (False, True):
                    jobs = [(s, chunk, nss, mod, snr, children, preselect) for s in seeds]
                    ber = run(pool, kbest_errors, jobs) / bits_per_point
                    print("  C %d preselection %-3s BER %.3e ratio %.3f" % (
                        children, "on" if preselect else "off", ber, ber / ml if ml else float("nan")), flush=True)


if __name__ == "__main__":
    main()
