import os
import sys

import numpy as np

from ber_stim import DETECTORS, plusargs

LIMIT = 1.3
FLOAT_NAME = {"kbest": "float K-best", "kbest_presel": "float K-best", "mmse": "float MMSE", "sic": "float MMSE-SIC"}


def main():
    rundir = sys.argv[1]
    point = plusargs(sys.argv[2:])["POINT"]
    reference = np.load(os.path.join(rundir, "ber_reference.npz"))
    truth = reference["bits"]
    count, width = truth.shape
    total = truth.size
    ml_errors = int(np.sum(reference["ml"] != truth))
    ml_ber = ml_errors / total
    print("FIGURE ber_%s_exhaustive %.3e at SNR %.2f dB, %d bit errors in %d vectors" % (
        point, ml_ber, float(reference["snr"]), ml_errors, count))

    # BLOCK DECISIONS
    # A lane with LLR 0 counts as a wrong bit, and so does every lane of an error vector.
    decided = {}
    zeros = {}
    path = os.path.join(rundir, "ber_decisions.txt")
    for line in open(path) if os.path.exists(path) else []:
        mode, vector, ones_mask, zero_mask, err = line.split()
        ones_mask, zero_mask = int(ones_mask, 16), int(zero_mask, 16)
        bits = np.array([(ones_mask >> lane) & 1 for lane in range(width)])
        zero = np.array([(zero_mask >> lane) & 1 for lane in range(width)], dtype=bool) | (err == "1")
        name = DETECTORS[int(mode)]
        decided.setdefault(name, np.full((count, width), -1))[int(vector)] = np.where(zero, -1, bits)
        zeros[name] = zeros.get(name, 0) + int(np.sum(zero))

    failures = []
    for name in DETECTORS:
        tree = name.startswith("kbest")
        if name not in decided:
            if tree:
                failures.append("%s not measured" % name)
            continue
        block_errors = int(np.sum(decided[name] != truth))
        float_errors = int(np.sum(reference[name] != truth))
        ratio = block_errors / ml_errors
        gap = block_errors / float_errors if float_errors else float("inf")
        target = "at most %.1f" % LIMIT if tree else "none, for information"
        print("FIGURE ber_%s_%s %.3f target %s (block %.3e with %d bit errors, %d zero LLRs; %s %.3e, "
              "block/float %.3f)" % (point, name, ratio, target, block_errors / total, block_errors, zeros[name],
                                     FLOAT_NAME[name], float_errors / total, gap))
        if tree and ratio > LIMIT:
            failures.append("%s ratio %.3f above %.1f" % (name, ratio, LIMIT))

    if failures:
        print("BER FAIL %s: %s" % (point, ", ".join(failures)))
        return 1
    print("BER PASS %s" % point)
    return 0


if __name__ == "__main__":
    sys.exit(main())
