import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "py"))

import hl_fixed  # noqa: E402

QW = 26
NORM_W = 36
SIGMA_MAX = (1 << 17) - 1
LIMIT = 1 << (QW - 1)

peak = [0]


def track(*values):
    for v in values:
        peak[0] = max(peak[0], abs(v))


def qr(h, sigma, nss):
    # h[r][c] = (re, im) in Q1.15
    a, b, perm = hl_fixed.sorted_qr(h, sigma, nss, track, NORM_W)
    rmat = [[[0, 0] for _ in range(4)] for _ in range(4)]
    for i in range(4):
        for j in range(i, 4):
            rmat[i][j] = list(a[i][perm[j]])
    qh = [[list(b[i][r]) for r in range(4)] for i in range(4)]
    return rmat, qh, perm


def pack_entry(re, im):
    return ((im & (LIMIT * 2 - 1)) << QW) | (re & (LIMIT * 2 - 1))


def normalize(raw, nss, nrx):
    h = [[[0, 0] for _ in range(4)] for _ in range(4)]
    for r in range(nrx):
        for c in range(nss):
            h[r][c] = [max(-32767, min(32767, v)) for v in raw[r][c]]
    m = max(abs(v) for r in range(4) for c in range(4) for v in h[r][c])
    if m == 0:
        e = 15
    else:
        e = 0
        while (m << e) < (1 << 14):
            e += 1
    if e < 15:
        for r in range(4):
            for c in range(4):
                h[r][c] = [v << e for v in h[r][c]]
    return h, e


def random_raw(rng, scale):
    return [[[int(rng.gauss(0, scale)) for _ in range(2)] for _ in range(4)] for _ in range(4)]


def make_cases(rng, streams, lanes):
    cases = []

    def add(raw, nss, nrx, sigma, real=1, last=0, clamp=0):
        h, e = normalize(raw, nss, nrx)
        cases.append(dict(h=h, nss=nss, nrx=nrx, sigma=sigma, exp=e, clamp=clamp, real=real,
                          last=last))

    # random tones over every geometry
    for n in range(600):
        nss = rng.randint(1, streams)
        nrx = rng.randint(1, lanes)
        if rng.random() < 0.7:
            nrx = min(lanes, max(nrx, nss))
        sigma = rng.choice([rng.randint(0, 4000), rng.randint(0, 70000), rng.randint(0, SIGMA_MAX)])
        add(random_raw(rng, rng.choice([200, 3000, 12000])), nss, nrx, sigma)

    # sigma corners
    for sigma in (0, 1, SIGMA_MAX, SIGMA_MAX - 1):
        for nss in range(1, streams + 1):
            add(random_raw(rng, 8000), nss, lanes, sigma, clamp=int(sigma == SIGMA_MAX))

    # full-scale entries
    for nss in range(1, streams + 1):
        raw = [[[rng.choice([-32768, 32767]) for _ in range(2)] for _ in range(4)] for _ in range(4)]
        add(raw, nss, lanes, SIGMA_MAX, clamp=1)
        add(raw, nss, lanes, 0)

    # rank-deficient channels
    for n in range(40):
        nss = rng.randint(2, streams)
        raw = random_raw(rng, 6000)
        src = rng.randrange(nss)
        dst = rng.choice([c for c in range(nss) if c != src])
        g = rng.choice([1, -1, 2])
        for r in range(4):
            raw[r][dst] = [g * v // 2 if g == 2 else g * v for v in raw[r][src]]
        add(raw, nss, lanes, rng.choice([0, 0, 5, 300]))

    # zero columns and zero channels
    for n in range(30):
        nss = rng.randint(1, streams)
        raw = random_raw(rng, 6000)
        for c in rng.sample(range(4), rng.randint(1, 4)):
            for r in range(4):
                raw[r][c] = [0, 0]
        add(raw, nss, rng.randint(1, lanes), rng.choice([0, 77, 40000]))
    for nss in range(1, streams + 1):
        add(random_raw(rng, 0), nss, lanes, 0)
        add(random_raw(rng, 0), nss, lanes, 1000)

    # equal norms for tie breaks
    for n in range(10):
        v = rng.randint(8000, 30000)
        raw = [[[v if r == c else 0, 0] for c in range(4)] for r in range(4)]
        add(raw, streams, lanes, rng.randint(0, 500))

    # set-closing bundles carry no data
    for n in range(12):
        idx = rng.randrange(len(cases))
        cases.insert(idx, dict(h=random_raw(rng, 20000), nss=rng.randint(1, streams), nrx=rng.randint(1, lanes),
                               sigma=rng.randint(0, SIGMA_MAX), exp=rng.randint(0, 15), clamp=0,
                               real=0, last=1))
    return cases


def main(streams=4, lanes=4):
    build = sys.argv[1]
    os.makedirs(build, exist_ok=True)
    rng = random.Random(20240611)
    cases = make_cases(rng, streams, lanes)
    fin = open(os.path.join(build, "qrd_in.hex"), "w")
    fexp = open(os.path.join(build, "qrd_exp.hex"), "w")
    fh = open(os.path.join(build, "qrd_h.txt"), "w")
    for n, case in enumerate(cases):
        tone = rng.randrange(2048)
        bank = rng.randrange(2)
        last = case["last"] if not case["real"] else int(rng.random() < 0.05)
        gap = 4 if rng.random() < 0.6 else rng.randint(4, 7)
        # The core only carries the noise shift and sn, so any values do.
        nshift = rng.randint(0, 15)
        sn = rng.randrange(1 << 17)
        h = case["h"]
        hbits = 0
        for r in range(4):
            for c in range(4):
                re, im = h[r][c]
                # entries of absent streams and lanes carry noise, which the build must ignore
                if r >= lanes or c >= streams:
                    re, im = rng.randrange(-32768, 32768), rng.randrange(-32768, 32768)
                v = ((im & 0xFFFF) << 16) | (re & 0xFFFF)
                hbits |= v << ((4 * c + r) * 32)
        word = gap
        for value, width in ((case["nrx"] - 1, 2), (case["nss"] - 1, 2), (case["clamp"], 1),
                             (case["exp"], 4), (case["sigma"], 17), (nshift, 4), (sn, 17),
                             (hbits, 512), (tone, 11), (bank, 1), (case["real"], 1), (last, 1)):
            word = (word << width) | value
        fin.write("%x\n" % word)

        if case["real"]:
            rmat, qh, perm = qr(h, case["sigma"], case["nss"])
            fh.write("%d %s\n" % (case["nss"], " ".join(
                "%d %d" % tuple(h[r][c]) for r in range(4) for c in range(4))))
        else:
            rmat = [[[0, 0]] * 4] * 4
            qh = [[[0, 0]] * 4] * 4
            perm = [0, 0, 0, 0]
            fh.write("0\n")
        rbits = 0
        bbits = 0
        pbits = 0
        for i in range(4):
            for j in range(4):
                rbits |= pack_entry(*rmat[i][j]) << ((4 * i + j) * 52)
                bbits |= pack_entry(*qh[i][j]) << ((4 * i + j) * 52)
            pbits |= perm[i] << (2 * i)
        word = 0
        for value, width in ((rbits, 832), (bbits, 832), (pbits, 8), (case["sigma"], 17),
                             (nshift, 4), (sn, 17), (case["exp"], 4), (case["clamp"], 1),
                             (case["nss"] - 1, 2), (tone, 11), (bank, 1), (case["real"], 1), (last, 1)):
            word = (word << width) | value
        fexp.write("%x\n" % word)
    fin.close()
    fexp.close()
    fh.close()
    with open(os.path.join(build, "qrd_count.txt"), "w") as f:
        f.write("%d\n" % len(cases))
    assert peak[0] < LIMIT, "working value exceeds 26 bits"
    print("cases %d, largest CORDIC magnitude %.3f of the 26-bit range" % (len(cases), peak[0] / LIMIT))


if __name__ == "__main__":
    main()
