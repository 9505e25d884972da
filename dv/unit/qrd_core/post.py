import os
import sys

import numpy as np

QW = 26
BOUND = 2.0 ** -10  # loose sanity limit on the reconstruction error


def signed(v, w):
    return v - (1 << w) if v >> (w - 1) else v


def matrix(word):
    m = np.zeros((4, 4), dtype=complex)
    for k in range(16):
        entry = (word >> (k * 2 * QW)) & ((1 << (2 * QW)) - 1)
        re = signed(entry & ((1 << QW) - 1), QW)
        im = signed(entry >> QW, QW)
        m[k // 4][k % 4] = complex(re, im) / 2.0 ** 22
    return m


def main(streams=4):
    build = sys.argv[1]
    channels = [line.split() for line in open(os.path.join(build, "qrd_h.txt"))]
    outputs = [line.split() for line in open(os.path.join(build, "qrd_out.txt"))]
    if len(outputs) != len(channels):
        print("output count %d differs from case count %d" % (len(outputs), len(channels)))
        return 1
    worst = 0.0
    checked = 0
    for fields, out in zip(channels, outputs):
        if fields[0] == "0":
            continue
        values = [int(v) for v in fields[1:]]
        h = np.zeros((4, 4), dtype=complex)
        for n in range(16):
            h[n // 4][n % 4] = complex(values[2 * n], values[2 * n + 1]) / 2.0 ** 15
        r = matrix(int(out[1], 16))
        b = matrix(int(out[2], 16))
        perm_word = int(out[3], 16)
        perm = [(perm_word >> (2 * i)) & 3 for i in range(4)]
        # Sorted streams below the build limit span H[:, perm[:streams]] on their own.
        n = streams
        hp = h[:, perm[:n]]
        q1 = b[:n, :].conj().T
        worst = max(worst, np.abs(q1 @ r[:n, :n] - hp).max())
        checked += 1
    print("FIGURE qrd_core_max_element_error %.3e over %d tones (%.2f LSB of Q1.15)" %
          (worst, checked, worst * 2 ** 15))
    return 0 if checked > 0 and worst < BOUND else 1


if __name__ == "__main__":
    sys.exit(main())
