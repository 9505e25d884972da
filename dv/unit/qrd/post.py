import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "py"))

import hl_float
import hl_qr_cases as cases

ERROR_LIMIT = 2.0 ** -12
RABS_LIMIT = 2.0 ** -11
PIVOT_RELATIVE = 1e-3
# Norms are downdated by subtraction, which leaves an absolute error near 1e-5 after a few steps,
# so a gap below the rank threshold squared counts as a tie.
PIVOT_FLOOR = 2.0 ** -16
RANK_MARGIN = 64
RTIL_MARGIN = 0.05
SPACING = 4
SINGULAR_KINDS = ("rank", "duplicate")
RGRP_ROFF = 854
ROFF_W = 19
ROFF_MAX = (1 << (ROFF_W - 1)) - 1

failures = []


def fail(text):
    failures.append(text)
    if len(failures) <= 40:
        print("ERROR " + text)


def describe(n, tone):
    return "tone %d (set %d index %d, %s %dx%d, sigma %d, cond %.0f)" % (
        n, tone["set"], tone["tone"], tone["kind"], tone["nrx"], tone["nss"], tone["sigma"],
        tone["condition"])


def read_log(path):
    inputs, writes, dones, ranks = [], [], [], []
    for line in open(path):
        parts = line.split()
        if not parts:
            continue
        if parts[0] == "I":
            inputs.append(int(parts[1]))
        elif parts[0] == "W":
            writes.append((int(parts[1]), int(parts[2]), int(parts[3]), int(parts[4], 16), int(parts[5], 16)))
        elif parts[0] == "D":
            dones.append((int(parts[1]), int(parts[2])))
        elif parts[0] == "K":
            ranks.append(int(parts[1]))
    return inputs, writes, dones, ranks


# FLOW AND RATE
def check_flow(tones, inputs, writes, dones):
    if len(writes) != len(tones):
        fail("%d records written for %d tones" % (len(writes), len(tones)))
    for n, (tone, write) in enumerate(zip(tones, writes)):
        if (write[1], write[2]) != (tone["bank"], tone["tone"]):
            fail("record %d: expected bank %d tone %d, seen bank %d tone %d" % (
                n, tone["bank"], tone["tone"], write[1], write[2]))
            break

    cycles = [w[0] for w in writes]
    spacing = np.diff(cycles)
    off = np.flatnonzero(spacing != SPACING)
    for k in off[:5]:
        fail("records %d and %d written %d cycles apart, expected %d" % (k, k + 1, spacing[k], SPACING))
    rate = float(np.mean(spacing)) if len(spacing) else float("nan")
    latency = [c - i for c, i in zip(cycles, inputs)]
    print("FIGURE qr_rate %.3f target 4" % rate)
    if latency:
        print("FIGURE qr_latency %d target constant (max %d)" % (min(latency), max(latency)))
        if min(latency) != max(latency):
            fail("latency varies from %d to %d cycles" % (min(latency), max(latency)))

    sets = sorted(set(t["set"] for t in tones))
    if len(dones) != len(sets):
        fail("%d set completions for %d sets" % (len(dones), len(sets)))
    for number, done in zip(sets, dones):
        members = [k for k, t in enumerate(tones) if t["set"] == number]
        last = members[-1]
        bank = tones[last]["bank"]
        if done[1] != bank:
            fail("set %d completed on bank %d, expected bank %d" % (number, done[1], bank))
        if last < len(writes) and done[0] < writes[last][0]:
            fail("set %d completed at cycle %d before its last record at cycle %d" % (
                number, done[0], writes[last][0]))


# RECORD FIELDS
def check_fields(n, tone, record):
    nss = tone["nss"]
    if record["exp"] != tone["exp"] or record["sigma"] != tone["sigma"] or record["clamp"] != tone["clamp"]:
        fail("%s: exp/sigma/clamp expected %d/%d/%d, seen %d/%d/%d" % (
            describe(n, tone), tone["exp"], tone["sigma"], tone["clamp"], record["exp"], record["sigma"],
            record["clamp"]))
    if record["isig2"] != cases.rcp(40, tone["sigma"] ** 2, 24):
        fail("%s: isig2 expected %d, seen %d" % (describe(n, tone), cases.rcp(40, tone["sigma"] ** 2, 24),
                                                record["isig2"]))
    for i in range(4):
        rdiag = record["rdiag"][i]
        if rdiag >> 19:
            fail("%s: rdiag[%d] = %d has its sign bit set" % (describe(n, tone), i, rdiag))
        if record["rinv"][i] != cases.rcp(32, rdiag, 24):
            fail("%s: rinv[%d] expected %d for rdiag %d, seen %d" % (
                describe(n, tone), i, cases.rcp(32, rdiag, 24), rdiag, record["rinv"][i]))
        if record["rank"][i] != int(rdiag <= cases.RANK_THRESHOLD):
            fail("%s: rank[%d] = %d with rdiag %d" % (describe(n, tone), i, record["rank"][i], rdiag))
    perm = record["perm"]
    if sorted(perm) != [0, 1, 2, 3] or perm[nss:] != list(range(nss, 4)):
        fail("%s: perm %s is not a permutation with absent columns %s last" % (
            describe(n, tone), perm, list(range(nss, 4))))
        return False
    return True


# RAW R
def rnd(x, s):
    return (x + (1 << (s - 1))) >> s


def sat(x, w):
    top = (1 << (w - 1)) - 1
    return max(-top, min(top, x))


def decode_roff(rgrp):
    roff = {}
    for k, pair in enumerate(cases.PAIRS):
        entry = (rgrp >> (RGRP_ROFF + 2 * ROFF_W * k)) & ((1 << (2 * ROFF_W)) - 1)
        parts = (entry & ((1 << ROFF_W) - 1), entry >> ROFF_W)
        roff[pair] = tuple(cases.signed(part, ROFF_W) for part in parts)
    return roff


def check_roff(n, tone, record, roff):
    """rtil must be roff scaled by rinv, bit for bit, where roff did not clip."""
    for (i, j), parts in roff.items():
        for part in range(2):
            if abs(parts[part]) == ROFF_MAX:
                continue
            want = sat(rnd(parts[part] * record["rinv"][i], 16), 20)
            if record["rtil"][(i, j)][part] != want:
                fail("%s: rtil[%d][%d] part %d is %d, roff %d and rinv %d give %d" % (
                    describe(n, tone), i, j, part, record["rtil"][(i, j)][part], parts[part],
                    record["rinv"][i], want))
                return


def roff_r(record, roff):
    r = np.zeros((4, 4), dtype=complex)
    for i in range(4):
        r[i, i] = record["rdiag"][i] / 65536.0
    for (i, j), (re, im) in roff.items():
        r[i, j] = (re + 1j * im) / 65536.0
    return r


# PIVOT ORDER
def check_pivots(n, tone, record):
    """Returns the number of leading steps whose pivot the float model determines."""
    nss = tone["nss"]
    perm = record["perm"][:nss]
    _, _, order = hl_float.sorted_qr(cases.channel(tone), cases.sigma_value(tone))
    taken = []
    for k in range(nss):
        norms = cases.residual_norms(tone, taken)
        remaining = [c for c in range(nss) if c not in taken]
        if list(order[:k]) == taken:
            expected = int(order[k])
        else:
            expected = min(remaining, key=lambda c: (norms[c], c))
        seen = perm[k]
        if seen != expected:
            gap = abs(norms[seen] - norms[expected])
            if gap > PIVOT_RELATIVE * max(norms[seen], norms[expected]) + PIVOT_FLOOR:
                fail("%s: pivot %d expected column %d (norm %.6g), seen column %d (norm %.6g), perm %s" % (
                    describe(n, tone), k, expected, norms[expected], seen, norms[seen], perm))
                return k
        taken.append(seen)

        # The direction of a pivot with no residual is arbitrary, so later steps are not predictable.
        if norms[seen] < (cases.RANK_THRESHOLD / 65536.0) ** 2:
            return k + 1
    return nss


def main():
    build = sys.argv[1]
    try:
        tones = json.load(open(os.path.join(build, "qrd_cases.json")))
        inputs, writes, dones, ranks = read_log(os.path.join(build, "qrd_out.txt"))
    except (OSError, ValueError) as error:
        print("RESULT: FAIL cannot read simulation output: %s" % error)
        return 1
    for tone in tones:
        tone["re"] = np.array(tone["re"])
        tone["im"] = np.array(tone["im"])

    check_flow(tones, inputs, writes, dones)

    error_all, error_high, rabs_all, rabs_singular = 0.0, 0.0, 0.0, 0.0
    error_roff, roff_all, roff_clipped = 0.0, 0.0, 0
    worst = None
    over_limit = 0
    lost_columns, undetermined, high_tones, rank_tones, clipped = 0, 0, 0, 0, 0
    for n, (tone, write) in enumerate(zip(tones, writes)):
        record = cases.decode(write[3], write[4])
        roff = decode_roff(write[4])
        nss, nrx = tone["nss"], tone["nrx"]
        check_roff(n, tone, record, roff)
        if not check_fields(n, tone, record):
            continue
        perm = record["perm"][:nss]
        rank_tones += int(any(record["rank"][:nss]))

        # PIVOTS
        determined = check_pivots(n, tone, record)
        undetermined += nss - determined

        # Q1 R AGAINST H P
        r = cases.record_r(record)
        q1 = record["qh"].conj().T
        h = np.zeros((4, 4), dtype=complex)
        h[:nrx, :nss] = cases.channel(tone)
        product = q1[:, :nss] @ r[:nss, :nss]
        target = h[:, perm]
        lost = cases.unrepresentable(record, nss)
        for j in range(nss):
            if any((i, j) in lost for i in range(j)):
                lost_columns += 1
                continue
            error = float(np.max(np.abs(product[:, j] - target[:, j])))
            over_limit += int(error > ERROR_LIMIT)
            if error > error_all:
                error_all, worst = error, (n, j)
            if tone["condition"] >= 300:
                error_high = max(error_high, error)
        high_tones += int(tone["condition"] >= 300)

        # Q1 R FROM THE RAW R
        # roff does not depend on rinv, so no column is lost unless a part clips.
        product = q1[:, :nss] @ roff_r(record, roff)[:nss, :nss]
        for j in range(nss):
            parts = [abs(p) for i in range(j) for p in roff[(i, j)]]
            if ROFF_MAX in parts:
                roff_clipped += 1
                continue
            error = float(np.max(np.abs(product[:, j] - target[:, j])))
            error_roff = max(error_roff, error)
            if error > ERROR_LIMIT:
                fail("%s: column %d of Q1 R from roff is %.3g from H P" % (describe(n, tone), j, error))

        # |R| AGAINST NUMPY
        # A singular H leaves the rows past its rank to the regularization alone, where the 22-bit
        # working precision cannot reach the limit, so those tones are measured but not judged.
        _, reference = hl_float.numpy_qr(cases.channel(tone), cases.sigma_value(tone), perm)
        for i in range(determined):
            for j in range(i, nss):
                if (i, j) in lost:
                    continue
                deviation = abs(abs(r[i, j]) - abs(reference[i, j]))
                if j > i and tone["kind"] not in SINGULAR_KINDS:
                    raw = roff[(i, j)]
                    roff_all = max(roff_all, abs(abs(raw[0] + 1j * raw[1]) / 65536.0 - abs(reference[i, j])))
                if tone["kind"] in SINGULAR_KINDS:
                    rabs_singular = max(rabs_singular, deviation)
                    continue
                rabs_all = max(rabs_all, deviation)
                if deviation > RABS_LIMIT:
                    fail("%s: |R[%d][%d]| expected %.6f, seen %.6f" % (
                        describe(n, tone), i, j, abs(reference[i, j]), abs(r[i, j])))

        # RANK FLAGS AND CLIPPED RTIL
        for i in range(determined):
            code = abs(reference[i, i]) * 65536.0
            if code < cases.RANK_THRESHOLD - RANK_MARGIN and not record["rank"][i]:
                fail("%s: rank[%d] clear with |R[%d][%d]| = %.1f LSB" % (describe(n, tone), i, i, i, code))
            if code > cases.RANK_THRESHOLD + RANK_MARGIN and record["rank"][i]:
                fail("%s: rank[%d] set with |R[%d][%d]| = %.1f LSB" % (describe(n, tone), i, i, i, code))
            if record["rank"][i] or i + 1 >= determined:
                continue
            for j in range(i + 1, nss):
                ratio = reference[i, j] / (record["rdiag"][i] / 65536.0)
                for part, value in (("re", ratio.real), ("im", ratio.imag)):
                    seen = record["rtil"][(i, j)][0 if part == "re" else 1]
                    saturated = abs(seen) == cases.RTIL_MAX
                    clipped += int(saturated)
                    clipped_right = saturated and np.sign(seen) == np.sign(value)
                    if abs(value) > 8.0 * (1 + RTIL_MARGIN) and not clipped_right:
                        fail("%s: rtil[%d][%d] %s expected clipped (%.2f), seen %d" % (
                            describe(n, tone), i, j, part, value, seen))
                    if abs(value) < 8.0 * (1 - RTIL_MARGIN) and saturated:
                        fail("%s: rtil[%d][%d] %s clipped, expected %.2f" % (describe(n, tone), i, j, part, value))

    # RANK EVENTS
    if len(ranks) != rank_tones:
        fail("%d rank events for %d tones with a rank flag among present streams" % (len(ranks), rank_tones))

    # FIGURES
    if error_all > ERROR_LIMIT:
        n, j = worst
        fail("%s: column %d of Q1 R is %.3g from H P, %d columns over the limit" % (
            describe(n, tones[n]), j, error_all, over_limit))
    if error_high > ERROR_LIMIT:
        fail("error at condition 300 and above is %.3g" % error_high)
    print("FIGURE qr_error_max %.3g target <=2^-12" % error_all)
    print("FIGURE qr_error_max_cond300 %.3g target <=2^-12 (%d tones)" % (error_high, high_tones))
    print("FIGURE qr_rabs_error_max %.3g target <=2^-11" % rabs_all)
    print("FIGURE qr_rabs_error_max_singular_h %.3g target none, reported" % rabs_singular)
    if roff_all > RABS_LIMIT:
        fail("|roff| is %.3g from the float |R|" % roff_all)
    print("FIGURE qr_error_max_roff %.3g target <=2^-12" % error_roff)
    print("FIGURE qr_roff_abs_error_max %.3g target <=2^-11" % roff_all)
    print("FIGURE qr_roff_clipped_columns %d target none, reported" % roff_clipped)
    print("FIGURE qr_columns_skipped %d target none, reported (clipped rtil or rank-flagged row)" % lost_columns)
    print("FIGURE qr_rtil_clipped_parts %d target none, reported" % clipped)
    print("FIGURE qr_pivots_unchecked %d target none, reported (after a pivot under the rank threshold)" % undetermined)
    print("FIGURE qr_rank_tones %d target none, reported" % rank_tones)

    if failures:
        print("RESULT: FAIL %d errors" % len(failures))
        return 1
    print("RESULT: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
