import os
import sys

import numpy as np

from ber_stim import plusargs
from sinr_stim import build_sizes

CLIP = 127
DETECTORS = {0: "mmse", 2: "kbest"}
# Lanes whose float LLR, at the SCALE of its packet, is below this are left out, so that the
# rounding of the block LLR stays within 1/16 of the value.
FLOAT_FLOOR = 8.0
MIN_LANES = 50

# With +CHECK_BELOW_CAP, the gain over the lanes below the caps must be within this of 1. It is
# the rounding bound of a single lane at FLOAT_FLOOR.
BELOW_CAP_TOLERANCE = 0.5 / FLOAT_FLOOR


def read_beats(path, sent, lanes):
    """Block LLRs per detector, (count, lanes) each, from the beat file of the test."""
    count = len(sent["mmse"])
    llrs = {name: np.zeros((count, lanes), dtype=int) for name in DETECTORS.values()}
    seen = {name: np.zeros(count, dtype=int) for name in DETECTORS.values()}
    problems = []
    for number, line in enumerate(open(path), 1):
        fields = line.split()
        if len(fields) != 4 or int(fields[0]) not in DETECTORS or len(fields[2]) != 96:
            problems.append("line %d of the beat file cannot be read: %r" % (number, line.strip()))
            continue
        name, vector, data = DETECTORS[int(fields[0])], int(fields[1]), int(fields[2], 16)
        if not 0 <= vector < count:
            problems.append("line %d names vector %d of %d" % (number, vector, count))
            continue
        if fields[3] != "0":
            problems.append("%s vector %d left as an error vector" % (name, vector))
        seen[name][vector] += 1
        for lane in range(lanes):
            byte = (data >> (8 * lane)) & 0xFF
            llrs[name][vector, lane] = byte - 256 if byte > 127 else byte
    for name, counts in seen.items():
        wrong = int(np.sum(counts != sent[name]))
        if wrong:
            problems.append("%s: %d vectors without exactly the beats sent" % (name, wrong))
    return llrs, problems


def main():
    rundir = sys.argv[1]
    args = plusargs(sys.argv[2:])
    sizes = build_sizes(args)
    stem = args.get("FIGURE", "sinr_cap")
    check_below = args.get("CHECK_BELOW_CAP", "0") != "0"
    suffix = "" if (sizes["MAX_STREAMS"], sizes["MAX_RX"], sizes["K_MAX"]) == (4, 4, 16) else "_s%dr%dk%d" % (
        sizes["MAX_STREAMS"], sizes["MAX_RX"], sizes["K_MAX"])
    try:
        reference = np.load(os.path.join(rundir, "sinr_reference.npz"))
        snr = reference["snr"]
        lanes = reference["llr_mmse"].shape[1]
        sent = {"mmse": (reference["scale_mmse"] > 0).astype(int), "kbest": (reference["scale_tree"] > 0).astype(int)}
        block, problems = read_beats(os.path.join(rundir, "sinr_llrs.txt"), sent, lanes)
    except (OSError, ValueError, KeyError) as error:
        print("SINR FAIL cannot read the run: %s" % error)
        return 1
    per_stream = lanes // int(reference["nss"])
    float_llr = {"mmse": reference["llr_mmse"] * np.maximum(reference["scale_mmse"], 1)[:, None] / 16.0,
                 "kbest": reference["llr_tree"] * np.maximum(reference["scale_tree"], 1)[:, None] / 16.0}
    cap = {"mmse": np.repeat(reference["cap_mmse"], per_stream, axis=1),
           "kbest": np.repeat(reference["cap_tree"][:, None], lanes, axis=1)}
    if check_below:
        try:
            below = {"mmse": np.repeat(reference["below_mmse"], per_stream, axis=1),
                     "kbest": np.repeat(reference["below_tree"][:, None], lanes, axis=1)}
        except KeyError as error:
            print("SINR FAIL the reference holds no lanes below the cap: %s" % error)
            return 1
        bits = reference["bits"]
    checked = {name: 0 for name in DETECTORS.values()}

    # GAIN PER POINT
    # The gain is the block LLR over the float max-log LLR, summed over the lanes that the block
    # did not clip. The field formats alone predict the gain of the caps column.
    for name in ("mmse", "kbest"):
        for point in np.unique(snr[sent[name] > 0]):
            rows = (snr == point) & (sent[name] > 0)
            ref, got, expect = float_llr[name][rows], block[name][rows], cap[name][rows]
            finite = np.isfinite(ref)
            used = finite & (np.abs(got) < CLIP) & (np.abs(np.where(finite, ref, 0)) >= FLOAT_FLOOR)
            live = finite & (np.abs(np.where(finite, ref, 0)) >= 1.0) & (np.abs(got) < CLIP)
            zeroed = int(np.sum(live & (got == 0)))
            flipped = int(np.sum(live & (got * np.where(finite, ref, 0) < 0)))
            label = "%s_%s_%ddB%s" % (stem, name, int(round(point)), suffix)
            scales = np.unique(reference["scale_mmse" if name == "mmse" else "scale_tree"][rows]) / 16.0
            if np.sum(used) < MIN_LANES:
                problems.append("%s: %d lanes to measure, fewer than %d" % (label, int(np.sum(used)), MIN_LANES))
                continue
            weight = np.abs(ref[used])
            gain = float(np.sum(got[used] * np.sign(ref[used])) / np.sum(weight))
            predicted = float(np.sum(weight * expect[used]) / np.sum(weight))
            residual = got[used] - ref[used] * expect[used]
            print("FIGURE %s %.3f target none, reported (block LLR over float max-log, %.1f dB; %.3f from the "
                  "field caps alone; block less capped float rms %.2f, largest %.2f LSB; %d lanes, %d zero and %d "
                  "of opposite sign where the float is 1 or more; SCALE %s)" % (
                      label, gain, round(10 * np.log10(max(gain, 1e-9)), 1) + 0.0, predicted, float(np.sqrt(np.mean(residual ** 2))),
                      float(np.max(np.abs(residual))), int(np.sum(used)), zeroed, flipped,
                      ", ".join("%g" % v for v in scales)))

            # SIGNS AND GAIN BELOW THE CAPS
            if not check_below:
                continue
            wrong = (got < 0) != (bits[rows] == 1)
            float_wrong = (np.asarray(float_llr[name][rows]) < 0) != (bits[rows] == 1)
            print("INFO %s %d wrong signs in %d lanes (zero taken as a 0 bit), float max-log %d, %d zero lanes" % (
                label, int(np.sum(wrong)), wrong.size, int(np.sum(float_wrong)), int(np.sum(got == 0))))
            under = used & below[name][rows]
            if np.sum(under) < MIN_LANES:
                print("INFO %s_below_cap not measured, %d lanes below the cap" % (label, int(np.sum(under))))
                continue
            under_gain = float(np.sum(got[under] * np.sign(ref[under])) / np.sum(np.abs(ref[under])))
            checked[name] += 1
            print("FIGURE %s_below_cap %.3f check bound %.4f to %.4f (block LLR over float max-log on the %d of %d lanes "
                  "whose field holds twice the float value)" % (
                      label, under_gain, 1 - BELOW_CAP_TOLERANCE, 1 + BELOW_CAP_TOLERANCE, int(np.sum(under)),
                      int(np.sum(used))))
            if abs(under_gain - 1) > BELOW_CAP_TOLERANCE:
                problems.append("%s: gain %.3f below the cap, more than %.4f from 1" % (
                    label, under_gain, BELOW_CAP_TOLERANCE))

    if check_below:
        for name, count in checked.items():
            if not count:
                problems.append("%s: no point with %d lanes below the cap" % (name, MIN_LANES))

    if problems:
        for problem in problems:
            print("SINR FAIL %s" % problem)
        return 1
    print("SINR PASS %d vectors by MMSE and %d by K-best" % (int(np.sum(sent["mmse"])), int(np.sum(sent["kbest"]))))
    return 0


if __name__ == "__main__":
    sys.exit(main())
