import json
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "py"))

import hl_qr_cases

SEED = 20417
WORD_W = 552


def pack(tone, last):
    word = (last << 551) | (1 << 550) | (tone["bank"] << 549)
    word |= ((tone["nrx"] - 1) << 547) | ((tone["nss"] - 1) << 545) | (tone["clamp"] << 544)
    word |= (tone["exp"] << 540) | (tone["sigma"] << 523) | (tone["tone"] << 512)
    return word | hl_qr_cases.pack_h(tone)


def main(max_streams=4, max_rx=4, build_sets=hl_qr_cases.build_sets, seed=SEED):
    build = sys.argv[1]
    os.makedirs(build, exist_ok=True)
    sets = build_sets(seed, max_streams, max_rx)

    # STIMULUS WORDS
    lines, cases = [], []
    for tones in sets:
        for n, tone in enumerate(tones):
            lines.append("%0*x" % (WORD_W // 4, pack(tone, int(n == len(tones) - 1))))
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
