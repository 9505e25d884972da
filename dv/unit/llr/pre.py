import collections
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "py"))

from hl_fixed import rnd, to_bits  # noqa: E402

SEED = 3307
K_MAX_LIST = [4, 8, 12, 16]
LINEAR_COUNT = {4: 2500, 8: 2500, 12: 2500, 16: 6000}
TREE_COUNT = {4: 2000, 8: 2000, 12: 2000, 16: 4000}
# smaller builds: (MAX_STREAMS, K_MAX), vectors within their limits only
SMALL_BUILDS = [(2, 4)]
SMALL_SEED = 3308
SMALL_LINEAR_COUNT = 2000
SMALL_TREE_COUNT = 2000

CTX_W = 61
CTX_ERR = 13
CTX_MW = 16
CTX_NSS = 48
MW_DET = 0
MW_KSEL = 2
MW_MOD = 5
MW_SCALE = 17
MW_CLIP = 25
DET_KBEST = 2
PAM = [2, 2, 4, 8, 16, 32, 64]
A2 = [16777216, 8388608, 1677722, 399458, 98690, 24600, 6146]
U_MAX = (1 << 17) - 1
MET_W = 22
MET_MAX = (1 << MET_W) - 1
PATH_W = 48
SIGMA_MAX = (1 << 17) - 1
NINV_W = 17
NINV_LOW = 1 << 14  # sn of 131069 and above
NINV_HIGH = 1 << 16
GL_W = 32
GL_MAX = (1 << GL_W) - 1

T_EST = 26
GAP_TREE_LIN = 85


def bits_per_axis(mod):
    return PAM[mod].bit_length() - 1


def gray_bit(m, b):
    return ((m ^ (m >> 1)) >> b) & 1


# Every run must reach these corners, and the stimulus step fails without one.
CORNERS = ["bias_rounding_half", "scale_1", "scale_255", "ninv_2^14", "ninv_2^14+1", "ninv_2^16", "metric_limit",
           "metric_limit_in_d", "no_counter_hypothesis", "g_zero", "corrected_metric_negative", "gl_top",
           "gl_above_24_bits"]


# LINEAR REFERENCE
def axis_llrs(u, pam, gl, clip, seen):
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
        if gl >= GL_MAX - (1 << 20) and d != 0:
            seen["gl_top"] += 1
        if gl >= 1 << 24 and v != 0 and abs(v) <= clip:
            seen["gl_above_24_bits"] += 1
        out.append(min(clip, max(-clip, v)))
    return out, over


def linear_lanes(vec, seen):
    lanes = []
    over = False
    for s in range(vec["nss"]):
        i = vec["perm"].index(s)
        mod = vec["mods"][s]
        axes = [0] if mod == 0 else [0, 1]
        for a in axes:
            llrs, sat = axis_llrs(vec["u"][i][a], PAM[mod], vec["gl"][i], vec["clip"],
                                  seen if not vec["err"] else collections.Counter())
            lanes += llrs
            over = over or sat
    if vec["err"]:
        return [0] * 48, False
    return lanes + [0] * (48 - len(lanes)), over


# LIST REFERENCE
# Bias removal and list LLRs as written in the specification, with the minima of
# both bit values taken directly over the live entries.
def corrected_metrics(vec, seen):
    nss = vec["nss"]
    sigma = vec["sigma"]
    out = {}
    c = []
    for i in range(nss):
        c.append(rnd(sigma * sigma * A2[vec["mods"][vec["perm"][i]]], 32))
    for e, path in enumerate(vec["paths"]):
        if not vec["live"][e]:
            continue
        total = 0
        for i in range(nss):
            mod = vec["mods"][vec["perm"][i]]
            pam = PAM[mod]
            li = 2 * path[i][0] - pam + 1
            lq = 0 if mod == 0 else 2 * path[i][1] - pam + 1
            total += c[i] * (li * li + lq * lq)
        if total & 0xFFFF == 0x8000:
            seen["bias_rounding_half"] += 1
        out[e] = vec["metric"][e] - rnd(total, 16)
    return out


def tree_lanes(vec, seen):
    if vec["err"]:
        return [0] * 48, False
    cm = corrected_metrics(vec, seen)
    if min(cm.values()) < 0:
        seen["corrected_metric_negative"] += 1
    if any(vec["metric"][e] == MET_MAX for e in cm):
        seen["metric_limit"] += 1
    gt = rnd(vec["ninv"] * vec["scale"], 4)
    clip = vec["clip"]
    lanes = []
    over = False
    for s in range(vec["nss"]):
        i = vec["perm"].index(s)
        mod = vec["mods"][s]
        nb = bits_per_axis(mod)
        for a in ([0] if mod == 0 else [0, 1]):
            for b in range(nb - 1, -1, -1):
                if vec["gzero"][i]:
                    seen["g_zero"] += 1
                    lanes.append(0)
                    continue
                best = {}
                limited = set()
                for e, metric in cm.items():
                    value = gray_bit(vec["paths"][e][i][a], b)
                    if value not in best or metric < best[value]:
                        best[value] = metric
                        limited.discard(value)
                        if vec["metric"][e] == MET_MAX:
                            limited.add(value)
                if 1 not in best:
                    seen["no_counter_hypothesis"] += 1
                    lanes.append(clip)
                elif 0 not in best:
                    seen["no_counter_hypothesis"] += 1
                    lanes.append(-clip)
                else:
                    v = rnd((best[1] - best[0]) * gt, 24)
                    if abs(v) > clip:
                        over = True
                    if limited:
                        seen["metric_limit_in_d"] += 1
                    if v != 0 and abs(v) <= clip:
                        for corner, hit in (("scale_1", vec["scale"] == 1), ("scale_255", vec["scale"] == 255),
                                            ("ninv_2^14", vec["ninv"] == NINV_LOW),
                                            ("ninv_2^14+1", vec["ninv"] == NINV_LOW + 1),
                                            ("ninv_2^16", vec["ninv"] == NINV_HIGH)):
                            if hit:
                                seen[corner] += 1
                    lanes.append(min(clip, max(-clip, v)))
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
    if style < 0.12:
        return GL_MAX
    if style < 0.16:
        return GL_MAX - rng.getrandbits(rng.randint(1, 20))
    if style < 0.6:
        return rng.getrandbits(rng.randint(1, GL_W))
    return rng.randint(1 << 12, 1 << 19)


def pick_mods(rng):
    if rng.random() < 0.3:
        return [rng.randint(0, 6)] * 4
    return [rng.randint(0, 6) for _ in range(4)]


def pick_clip(rng):
    return rng.choice([1, 127, 127, rng.randint(1, 127), rng.randint(1, 127)])


def random_linear(rng, max_streams=4):
    vec = {"tree": False}
    vec["nss"] = rng.randint(1, max_streams)
    vec["mods"] = pick_mods(rng)
    if max_streams == 4:
        perm = list(range(4))
        rng.shuffle(perm)
    else:
        # as the decomposition sorts them: present columns first
        perm = list(range(vec["nss"]))
        rng.shuffle(perm)
        perm += list(range(vec["nss"], 4))
    vec["perm"] = perm
    vec["clip"] = pick_clip(rng)
    vec["scale"] = rng.getrandbits(8)
    vec["ksel"] = rng.getrandbits(2)
    vec["det"] = rng.randint(0, 1)
    vec["err"] = rng.random() < 0.08
    vec["u"] = []
    vec["gl"] = []
    for i in range(4):
        pam = PAM[vec["mods"][perm[i]]]
        vec["u"].append([pick_u(rng, pam), pick_u(rng, pam)])
        vec["gl"].append(pick_gl(rng))
    vec["other"] = rng.getrandbits(CTX_W)
    return vec


# sn and ninv come from one record most of the time, as rcp(48, max(sn^2, 2^32), 17)
def pick_noise(rng):
    style = rng.random()
    if style < 0.1:
        sigma = 0
    elif style < 0.2:
        sigma = SIGMA_MAX
    elif style < 0.3:
        sigma = rng.getrandbits(rng.randint(1, 16))
    else:
        sigma = rng.randint(1 << 16, SIGMA_MAX)
    style = rng.random()
    if style < 0.1:
        ninv = NINV_LOW
    elif style < 0.2:
        ninv = NINV_LOW + 1
    elif style < 0.3:
        ninv = NINV_HIGH
    elif style < 0.45:
        ninv = rng.randint(NINV_LOW, NINV_HIGH)
    else:
        ninv = min((1 << NINV_W) - 1, (1 << 48) // max(sigma * sigma, 1 << 32))
    return sigma, ninv


def pick_scale(rng):
    return rng.choice([0, 1, 1, 2, 16, 254, 255, 255, rng.getrandbits(8), rng.getrandbits(8)])


# Values of sn and a point near the centre that put the bias of the point
# exactly on a rounding half, c (LI^2 + LQ^2) = 2^15 mod 2^16, per modulation.
def half_sigmas():
    table = []
    for mod in range(len(A2)):
        if mod == 0:
            points = [(1, 0)]
        elif mod == 1:
            points = [(1, 1)]
        else:
            points = [(1, 1), (1, 3), (3, 3)]
        table.append([(sn, li, lq) for sn in range(SIGMA_MAX + 1) for li, lq in points
                      if (rnd(sn * sn * A2[mod], 32) * (li * li + lq * lq)) & 0xFFFF == 0x8000])
    return table


HALF_SIGMAS = half_sigmas()


def random_tree(rng, k_max, max_streams=4):
    vec = {"tree": True, "det": DET_KBEST}
    vec["nss"] = rng.randint(1, max_streams)
    vec["mods"] = pick_mods(rng)
    # now and then a single stream whose inner points sit on a rounding half
    on_half = rng.random() < 0.04 and HALF_SIGMAS[vec["mods"][0]]
    if on_half:
        vec["nss"] = 1
    # present columns are sorted first, the others follow in index order
    perm = list(range(vec["nss"]))
    rng.shuffle(perm)
    perm += list(range(vec["nss"], 4))
    vec["perm"] = perm
    vec["clip"] = pick_clip(rng)
    vec["ksel"] = rng.randint(0, k_max // 4 - 1)
    k = 4 * (vec["ksel"] + 1)
    vec["sigma"], vec["ninv"] = pick_noise(rng)
    if on_half:
        vec["sigma"], half_li, half_lq = rng.choice(HALF_SIGMAS[vec["mods"][0]])
    vec["scale"] = pick_scale(rng)
    vec["err"] = rng.random() < 0.05
    vec["gzero"] = [int(rng.random() < 0.3) for _ in range(4)] if rng.random() < 0.1 else [0] * 4

    # live entries: a prefix of the list, or holes anywhere below K
    live = [0] * k_max
    style = rng.random()
    if style < 0.6:
        count = k if rng.random() < 0.7 else rng.randint(1, k)
        for e in range(count):
            live[e] = 1
    else:
        while not any(live):
            for e in range(k):
                live[e] = int(rng.random() < 0.6)
    vec["live"] = live

    # points, with streams that keep one point over the whole list now and then
    fixed = [rng.random() < 0.15 for _ in range(4)]
    base = []
    paths = []
    for i in range(4):
        mod = vec["mods"][perm[i]]
        base.append((rng.randrange(PAM[mod]), 0 if mod == 0 else rng.randrange(PAM[mod])))
    for e in range(k_max):
        path = []
        for i in range(4):
            mod = vec["mods"][perm[i]]
            pam = PAM[mod]
            if i >= vec["nss"]:
                path.append((rng.randrange(64), rng.randrange(64)) if rng.random() < 0.3 else (0, 0))
            elif on_half and rng.random() < 0.5:
                # level L has index (L + P - 1) / 2
                path.append(((rng.choice([-half_li, half_li]) + pam - 1) // 2,
                             0 if mod == 0 else (rng.choice([-half_lq, half_lq]) + pam - 1) // 2))
            elif fixed[i] or rng.random() < 0.2:
                path.append(base[i])
            else:
                path.append((rng.randrange(pam), 0 if mod == 0 else rng.randrange(pam)))
        paths.append(path)
    vec["paths"] = paths

    # metrics spread around the range where the LLRs do not all clip
    gt = rnd(vec["ninv"] * vec["scale"], 4)
    style = rng.random()
    if style < 0.4 and gt > 0:
        spread = max(1, min(MET_MAX, int((1 << 32) / gt * rng.random())))
    elif style < 0.55:
        spread = rng.choice([0, 1, 2, 3])
    else:
        spread = (1 << rng.randint(0, MET_W)) - 1
    start = rng.randint(0, MET_MAX - spread) if rng.random() < 0.8 else 0
    if rng.random() < 0.2:
        values = [start + rng.randint(0, spread) for _ in range(3)]
        metric = [rng.choice(values) for _ in range(k_max)]
    else:
        metric = [start + rng.randint(0, spread) for _ in range(k_max)]
    if rng.random() < 0.5:
        metric.sort()
    style = rng.random()
    if style < 0.03:
        metric = [MET_MAX - rng.randint(0, 3) for _ in range(k_max)]
    elif style < 0.08:
        # entries the search limited, after a few that it did not
        keep = rng.randint(1, k_max)
        metric = sorted(metric)[:keep] + [MET_MAX] * (k_max - keep)
    vec["metric"] = metric
    vec["other"] = rng.getrandbits(CTX_W)
    return vec


def pack_ctx(vec):
    ctx = vec["other"]
    ctx &= ~(1 << CTX_ERR) & ~(3 << CTX_NSS)
    ctx &= ~(3 << (CTX_MW + MW_DET)) & ~(3 << (CTX_MW + MW_KSEL))
    ctx &= ~(((1 << 12) - 1) << (CTX_MW + MW_MOD)) & ~(0xFF << (CTX_MW + MW_SCALE))
    ctx &= ~(127 << (CTX_MW + MW_CLIP))
    for s, mod in enumerate(vec["mods"]):
        ctx |= mod << (CTX_MW + MW_MOD + 3 * s)
    ctx |= vec["det"] << (CTX_MW + MW_DET)
    ctx |= vec["ksel"] << (CTX_MW + MW_KSEL)
    ctx |= vec["scale"] << (CTX_MW + MW_SCALE)
    ctx |= vec["clip"] << (CTX_MW + MW_CLIP)
    ctx |= (vec["nss"] - 1) << CTX_NSS
    ctx |= int(vec["err"]) << CTX_ERR
    return ctx


def est_word(rng, vec, ctx):
    uword = 0
    glword = 0
    for i in range(4):
        if vec["tree"]:
            u = [rng.randint(-(1 << 17), U_MAX), rng.randint(-(1 << 17), U_MAX)]
            gl = rng.getrandbits(GL_W)
        else:
            u = vec["u"][i]
            gl = vec["gl"][i]
        uword |= (to_bits(u[0], 18) | to_bits(u[1], 18) << 18) << (36 * i)
        glword |= gl << (GL_W * i)
    permword = sum(p << (2 * i) for i, p in enumerate(vec["perm"]))
    return ctx | uword << CTX_W | glword << (CTX_W + 144) | permword << (CTX_W + 144 + 4 * GL_W)


def list_word(vec, ctx, k_max):
    word = ctx
    pos = CTX_W
    for e in range(k_max):
        word |= vec["live"][e] << (pos + e)
    pos += k_max
    for e in range(k_max):
        word |= vec["metric"][e] << (pos + MET_W * e)
    pos += MET_W * k_max
    for e in range(k_max):
        for i in range(4):
            m_i, m_q = vec["paths"][e][i]
            word |= (m_i | m_q << 6) << (pos + PATH_W * e + 12 * i)
    pos += PATH_W * k_max
    word |= vec["sigma"] << pos
    pos += 17
    word |= vec["ninv"] << pos
    pos += NINV_W
    word |= sum(p << (2 * i) for i, p in enumerate(vec["perm"])) << pos
    pos += 8
    word |= sum(z << i for i, z in enumerate(vec["gzero"])) << pos
    return word


# SCHEDULE
# Admission cycles follow the rules of s_rx: two cycles apart at least, and a
# linear vector no earlier than GAP_TREE_LIN cycles after the last tree vector.
def schedule(rng, lin_left, tree_left):
    # runs of one class keep the gap waits from dominating the run time
    order = []
    while lin_left or tree_left:
        kind = "tree" if (tree_left and (not lin_left or rng.random() < tree_left / (lin_left + tree_left))) else "lin"
        run = rng.choice([1, 1, 2, 3, 8, 20])
        for _ in range(run):
            if kind == "tree" and tree_left:
                order.append("tree")
                tree_left -= 1
            elif kind == "lin" and lin_left:
                order.append("lin")
                lin_left -= 1
    t = 10
    last_tree = -1000
    times = []
    for kind in order:
        gap = 2 if rng.random() < 0.7 else rng.randint(3, 9)
        t += gap
        if kind == "lin" and t < last_tree + GAP_TREE_LIN:
            t = last_tree + GAP_TREE_LIN + (0 if rng.random() < 0.6 else rng.randint(1, 4))
        if kind == "tree":
            last_tree = t
        times.append(t)
    return order, times


def write_bench(out, rng, k_max, seen, max_streams=4):
    if max_streams == 4:
        order, times = schedule(rng, LINEAR_COUNT[k_max], TREE_COUNT[k_max])
    else:
        order, times = schedule(rng, SMALL_LINEAR_COUNT, SMALL_TREE_COUNT)
    # a reset in the middle drops every vector in flight; later vectors wait for it
    reset_index = len(order) // 2
    reset_at = times[reset_index] + 30
    sched_lines = []
    est_lines = []
    list_lines = []
    expect_lines = []
    shift = 0
    count_tree = 0
    for n, kind in enumerate(order):
        if n == reset_index + 1:
            shift = max(reset_at + 4 - T_EST - times[n], 0)
        adm = times[n] + shift if n > reset_index else times[n]
        phase = 1 if n > reset_index else 0
        if kind == "tree":
            vec = random_tree(rng, k_max, max_streams)
        else:
            vec = random_linear(rng, max_streams)
        ctx = pack_ctx(vec)
        if vec["tree"]:
            lanes, over = tree_lanes(vec, seen)
            list_lines.append("%x" % list_word(vec, ctx, k_max))
            count_tree += 1
        else:
            lanes, over = linear_lanes(vec, seen)
        est_lines.append("%x" % est_word(rng, vec, ctx))
        data = 0
        for lane, value in enumerate(lanes):
            data |= to_bits(value, 8) << (8 * lane)
        expect_lines.append("%x" % (data | int(over) << 384))
        sched_lines.append("%d %d %d" % (adm, int(vec["tree"]), phase))
    if max_streams == 4:
        name = os.path.join(out, "llr_k%d" % k_max)
    else:
        name = os.path.join(out, "llr_s%dk%d" % (max_streams, k_max))
    with open(name + "_sched.txt", "w") as handle:
        handle.write("%d %d %d\n" % (len(order), count_tree, reset_at))
        handle.write("\n".join(sched_lines) + "\n")
    with open(name + "_est.hex", "w") as handle:
        handle.write("\n".join(est_lines) + "\n")
    with open(name + "_list.hex", "w") as handle:
        handle.write("\n".join(list_lines) + "\n")
    with open(name + "_expect.hex", "w") as handle:
        handle.write("\n".join(expect_lines) + "\n")


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    seen = collections.Counter()
    rng = random.Random(SEED)
    for k_max in K_MAX_LIST:
        write_bench(out, rng, k_max, seen)
    rng = random.Random(SMALL_SEED)
    for max_streams, k_max in SMALL_BUILDS:
        write_bench(out, rng, k_max, seen, max_streams)
    for corner in CORNERS:
        print("FIGURE llr_corner %s %d" % (corner, seen[corner]))
    missing = [corner for corner in CORNERS if seen[corner] == 0]
    if missing:
        sys.exit("stimulus misses " + ", ".join(missing))


if __name__ == "__main__":
    main()
