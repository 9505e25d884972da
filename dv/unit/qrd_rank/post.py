import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "qrd"))

import post
from post import CONDITION_LIMIT, cases, fail, hl_float


def describe(n, tone):
    return "case %d (set %d index %d, %s %s %dx%d, sigma %d, pivot %d)" % (
        n, tone["set"], tone["tone"], tone["kind"], tone["strong"], tone["nrx"], tone["nss"], tone["sigma"],
        tone["pivot"])


def errors(tone, record):
    """Largest element errors of Q1 R in the H rows with the record's qh, of the sigma rows with numpy's Q2,
    and of |R| against numpy's R."""
    nss, nrx = tone["nss"], tone["nrx"]
    perm = record["perm"][:nss]
    h = np.zeros((4, 4), dtype=complex)
    h[:nrx, :nss] = cases.channel(tone)
    target = h[:, perm]
    q1 = record["qh"].conj().T[:, :nss]
    raw = post.roff_r(record, record["roff"])[:nss, :nss]
    lost = cases.unrepresentable(record, nss)
    clipped = {j for (i, j), parts in record["roff"].items() if j < nss and post.ROFF_MAX in map(abs, parts)}

    # H ROWS
    from_rtil = np.abs(q1 @ cases.record_r(record)[:nss, :nss] - target)
    from_roff = np.abs(q1 @ raw - target)
    kept = [j for j in range(nss) if not any((i, j) in lost for i in range(j))]
    whole = [j for j in range(nss) if j not in clipped]
    h_rows = max([float(from_rtil[:, j].max()) for j in kept] + [float(from_roff[:, j].max()) for j in whole])

    # FORWARD ERRORS
    _, reference = hl_float.numpy_qr(cases.channel(tone), cases.sigma_value(tone), perm)
    forward = post.forward_sigma_rows(tone, record)
    rabs = max(abs(abs(raw[i, j]) - abs(reference[i, j])) for i in range(nss) for j in range(i, nss))
    return h_rows, forward, float(rabs), len(lost) + len(clipped)


def main():
    build = sys.argv[1]
    try:
        tones = json.load(open(os.path.join(build, "qrd_cases.json")))
        inputs, writes, dones, ranks, models, rotations = post.read_log(os.path.join(build, "qrd_out.txt"))
    except (OSError, ValueError) as error:
        print("RESULT: FAIL cannot read simulation output: %s" % error)
        return 1
    for tone in tones:
        tone["re"] = np.array(tone["re"])
        tone["im"] = np.array(tone["im"])

    post.check_flow(tones, inputs, writes, dones)
    differing = post.check_model(tones, writes, models)
    print("FIGURE qr_small_pivot_model_mismatches %d target 0 (records differing from the reference model)" % (
        differing))

    judged, above, rank_tones, qh_difference = [], [], 0, 0.0
    for n, (tone, write) in enumerate(zip(tones, writes)):
        record = post.decode_record(n, write)
        if not post.check_fields(n, tone, record):
            continue
        post.check_pivots(n, tone, record)
        nss = tone["nss"]
        rank_tones += int(any(record["rank"][:nss]))

        if not post.check_rotations(n, tone, record, rotations.get(n, {})):
            continue
        condition = cases.extended_condition(tone)
        own, own_h_rows, sigma_rows, difference = post.own_errors(tone, record, rotations[n])
        h_rows, forward, rabs, skipped = errors(tone, record)
        qh_difference = max(qh_difference, difference)
        error = max(own, h_rows)
        entry = (error, h_rows, sigma_rows, rabs, condition, n, forward)
        if condition <= CONDITION_LIMIT:
            judged.append(entry)
            verdict = "over 2^-12" if error > post.ERROR_LIMIT else "within 2^-12"
        else:
            above.append(entry)
            verdict = "not judged"
        print("CASE %s: rdiag %s, condition %.1f, error %.3g (H rows %.3g, %.3g with qh, sigma rows %.3g), "
              "forward %.3g, |R| %.3g, %d entries skipped, %s" % (
                  describe(n, tone), record["rdiag"][:nss], condition, error, own_h_rows, h_rows, sigma_rows,
                  forward, rabs, skipped, verdict))
        if condition <= CONDITION_LIMIT and error > post.ERROR_LIMIT:
            fail("%s: Q R is %.3g from the permuted extended matrix at condition %.1f (H rows %.3g, %.3g with "
                 "qh, sigma rows %.3g)" % (describe(n, tone), error, condition, own_h_rows, h_rows, sigma_rows))

    # RANK EVENTS
    if len(ranks) != rank_tones:
        fail("%d rank events for %d tones with a rank flag among present streams" % (len(ranks), rank_tones))

    # FIGURES
    if not judged:
        fail("no case at condition number 1,000 or less")
    over = [e for e in judged if e[0] > post.ERROR_LIMIT]
    worst = max(judged, default=(0.0,) * 5 + (0, 0.0))
    print("FIGURE qr_small_pivot_cases %d, %d at condition 1,000 or less, %d over 2^-12" % (
        len(tones), len(judged), len(over)))
    print("FIGURE qr_small_pivot_error_max_cond1000 %.3g target <=2^-12 (every row, %s, condition %.1f)" % (
        worst[0], describe(worst[5], tones[worst[5]]), worst[4]))
    print("FIGURE qr_small_pivot_error_h_rows_cond1000 %.3g target <=2^-12 (Q1 from qh)" % max(
        e[1] for e in judged))
    print("FIGURE qr_small_pivot_error_sigma_rows_cond1000 %.3g target <=2^-12 (Q from the CORDIC directions)" % (
        max(e[2] for e in judged)))
    print("FIGURE qr_small_pivot_forward_sigma_rows_cond1000 %.3g reported (Q2 of numpy.linalg.qr)" % (
        max(e[6] for e in judged)))
    print("FIGURE qr_small_pivot_rabs_error_cond1000 %.3g reported (|R| against numpy.linalg.qr)" % (
        max(e[3] for e in judged)))
    if above:
        print("FIGURE qr_small_pivot_error_above_cond1000 %.3g not judged (%d cases, condition %.0f to %.0f, "
              "H rows %.3g, sigma rows %.3g, forward %.3g)" % (
                  max(above)[0], len(above), min(e[4] for e in above), max(e[4] for e in above),
                  max(e[1] for e in above), max(e[2] for e in above), max(e[6] for e in above)))
    if qh_difference > post.QH_REBUILD_LIMIT:
        fail("rebuilt Q^H is %.3g from the record's qh" % qh_difference)
    print("FIGURE qr_small_pivot_qh_rebuilt_diff %.3g limit %.3g (Q^H from the CORDIC directions against qh)" % (
        qh_difference, post.QH_REBUILD_LIMIT))

    if post.failures:
        print("RESULT: FAIL %d errors" % len(post.failures))
        return 1
    print("RESULT: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
