import json
import os
import sys
from math import isqrt

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "py"))

import hl_qr_cases

SEED = 20417
WORD_W = 573
NSHIFT_MAX = 12
TOP = 1 << 34


def add_noise_shift(tones, rng):
    """A noise N behind each sigma, and the noise shift and noise-unit sigma of the channel path."""
    for tone in tones:
        if tone["clamp"]:
            tone["nshift"], tone["sn"] = 0, hl_qr_cases.SIGMA_MAX
            continue
        sigma = tone["sigma"]
        scaled = sigma * sigma + int(rng.integers(0, 2 * sigma + 1))
        nshift = NSHIFT_MAX
        while nshift > 0 and scaled << (2 * nshift) >= TOP:
            nshift -= 1
        tone["nshift"], tone["sn"] = nshift, isqrt(scaled << (2 * nshift))
        assert isqrt(scaled) == sigma and tone["sn"] >> nshift == sigma


def pack(tone, last):
    word = (tone["sn"] << 556) | (tone["nshift"] << 552)
    word |= (last << 551) | (1 << 550) | (tone["bank"] << 549)
    word |= ((tone["nrx"] - 1) << 547) | ((tone["nss"] - 1) << 545) | (tone["clamp"] << 544)
    word |= (tone["exp"] << 540) | (tone["sigma"] << 523) | (tone["tone"] << 512)
    return word | hl_qr_cases.pack_h(tone)


def main(max_streams=4, max_rx=4, build_sets=hl_qr_cases.build_sets, seed=SEED):
    build = sys.argv[1]
    os.makedirs(build, exist_ok=True)
    sets = build_sets(seed, max_streams, max_rx)
    noise_rng = np.random.default_rng(seed + 7)
    for tones in sets:
        add_noise_shift(tones, noise_rng)

    # STIMULUS WORDS
    lines, cases = [], []
    for tones in sets:
        for n, tone in enumerate(tones):
            lines.append("%0*x" % ((WORD_W + 3) // 4, pack(tone, int(n == len(tones) - 1))))
            entry = dict(tone)
            entry["re"] = tone["re"].tolist()
            entry["im"] = tone["im"].tolist()
            cases.append(entry)
    with open(os.path.join(build, "qrd_in.hex"), "w") as out:
        out.write("\n".join(lines) + "\n")
    with open(os.path.join(build, "qrd_count.txt"), "w") as out:
        out.write("%d %d\n" % (len(lines), len(sets)))
    with open(os.path.join(build, "qrd_cases.json"), "w") as out:
        json.dump(cases, out)

    high = sum(1 for c in cases if c["condition"] >= 300)
    print("tones %d sets %d condition>=300 %d" % (len(cases), len(sets), high))


if __name__ == "__main__":
    main()
