import os
import random
import sys

SEED = 3307
COUNT = 12000

CTX_W = 61
CTX_ERR = 13
CTX_MW = 16
CTX_NSS = 48
MW_MOD = 5
MW_SCALE = 17
MW_CLIP = 25
PAM = [2, 2, 4, 8, 16, 32, 64]
U_MAX = (1 << 17) - 1


def rnd(x, s):
    return (x + (1 << (s - 1))) >> s


def to_bits(x, w):
    return x & ((1 << w) - 1)


# REFERENCE MODEL
def axis_llrs(u, pam, gl, clip):
    bits = pam.bit_length() - 1
    levels = [2 * m - pam + 1 for m in range(pam)]
    labels = [m ^ (m >> 1) for m in range(pam)]
    out = []
    over = False
    for b in range(bits - 1, -1, -1):
        nearest = {}
        for value in (0, 1):
            cands = [levels[m] for m in range(pam) if (labels[m] >> b) & 1 == value]
            nearest[value] = min(cands, key=lambda lev: abs(u - lev * 1024))
        l0 = nearest[0]
        l1 = nearest[1]
        d = (l0 - l1) * (2 * u - (l0 + l1) * 1024)
        v = rnd(d * gl, 26)
        if abs(v) > clip:
            over = True
        out.append(min(clip, max(-clip, v)))
    return out, over


def pack(vec):
    lanes = []
    over = False
    for s in range(vec["nss"]):
        i = vec["perm"].index(s)
        mod = vec["mods"][s]
        axes = [0] if mod == 0 else [0, 1]
        for a in axes:
            llrs, sat = axis_llrs(vec["u"][i][a], PAM[mod], vec["gl"][i], vec["clip"])
            lanes += llrs
            over = over or sat
    if vec["err"]:
        return [0] * 48, False
    return lanes + [0] * (48 - len(lanes)), over


# STIMULUS
def pick_u(rng, pam):
    style = rng.random()
    if style < 0.1:
        return rng.choice([U_MAX, -U_MAX, 0, 1, -1, -(1 << 17)])
    if style < 0.3:
        return rng.randint(-(1 << 17), U_MAX)
    if style < 0.45:
        return max(-U_MAX, min(U_MAX, 1024 * rng.randint(-pam - 1, pam + 1)))
    if style < 0.55:
        return max(-U_MAX, min(U_MAX, 1024 * rng.randint(-pam - 1, pam + 1) + rng.choice([-1, 1])))
    return rng.randint(-(pam + 2) * 1024, (pam + 2) * 1024)


def pick_gl(rng):
    style = rng.random()
    if style < 0.08:
        return 0
    if style < 0.15:
        return (1 << 24) - 1
    if style < 0.6:
        return rng.getrandbits(rng.randint(1, 24))
    return rng.randint(1 << 12, 1 << 19)


def random_vector(rng):
    vec = {}
    vec["nss"] = rng.randint(1, 4)
    if rng.random() < 0.3:
        vec["mods"] = [rng.randint(0, 6)] * 4
    else:
        vec["mods"] = [rng.randint(0, 6) for _ in range(4)]
    perm = list(range(4))
    rng.shuffle(perm)
    vec["perm"] = perm
    vec["clip"] = rng.choice([1, 127, 127, rng.randint(1, 127), rng.randint(1, 127)])
    vec["err"] = rng.random() < 0.08
    vec["u"] = []
    vec["gl"] = []
    for i in range(4):
        pam = PAM[vec["mods"][perm[i]]]
        vec["u"].append([pick_u(rng, pam), pick_u(rng, pam)])
        vec["gl"].append(pick_gl(rng))
    vec["other"] = rng.getrandbits(CTX_W)
    return vec


def pack_ctx(vec):
    ctx = vec["other"]
    ctx &= ~(1 << CTX_ERR) & ~(3 << CTX_NSS)
    ctx &= ~(((1 << 12) - 1) << (CTX_MW + MW_MOD)) & ~(127 << (CTX_MW + MW_CLIP))
    for s, mod in enumerate(vec["mods"]):
        ctx |= mod << (CTX_MW + MW_MOD + 3 * s)
    ctx |= vec["clip"] << (CTX_MW + MW_CLIP)
    ctx |= (vec["nss"] - 1) << CTX_NSS
    ctx |= int(vec["err"]) << CTX_ERR
    return ctx


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    rng = random.Random(SEED)
    stim = []
    expect = []
    for _ in range(COUNT):
        vec = random_vector(rng)
        lanes, over = pack(vec)
        uword = 0
        glword = 0
        for i in range(4):
            uword |= (to_bits(vec["u"][i][0], 18) | to_bits(vec["u"][i][1], 18) << 18) << (36 * i)
            glword |= vec["gl"][i] << (24 * i)
        permword = sum(p << (2 * i) for i, p in enumerate(vec["perm"]))
        word = pack_ctx(vec) | uword << CTX_W | glword << (CTX_W + 144) | permword << (CTX_W + 240)
        stim.append("%078x" % word)
        data = 0
        for lane, value in enumerate(lanes):
            data |= to_bits(value, 8) << (8 * lane)
        expect.append("%097x" % (data | int(over) << 384))
    with open(os.path.join(out, "llr_stim.hex"), "w") as handle:
        handle.write("\n".join(stim) + "\n")
    with open(os.path.join(out, "llr_expect.hex"), "w") as handle:
        handle.write("\n".join(expect) + "\n")
    with open(os.path.join(out, "llr_count.txt"), "w") as handle:
        handle.write("%d\n" % COUNT)


if __name__ == "__main__":
    main()
