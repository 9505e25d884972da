import argparse
import multiprocessing

import numpy as np

import hl_float as hf

CONFIGS = [(4, "16qam"), (3, "64qam")]
TARGETS = [1e-2, 1e-3]


def draw(seed, count, nss, mod, snr_db):
    rng = np.random.default_rng(seed)
    points, labels = hf.constellation(mod)
    sigma2 = 10 ** (-snr_db / 10)
    h = hf.rayleigh(rng, count, nss, nss)
    index = rng.integers(0, len(points), size=(count, nss))
    x = points[index]
    noise = np.sqrt(sigma2 / 2) * (rng.standard_normal((count, nss)) + 1j * rng.standard_normal((count, nss)))
    y = np.einsum("nij,nj->ni", h, x) + noise
    bits = labels[index].reshape(count, -1)
    return h, y, bits, sigma2


def ml_errors(job):
    seed, count, nss, mod, snr_db = job
    h, y, bits, _ = draw(seed, count, nss, mod, snr_db)
    return int(np.sum(hf.ml_bits(y, h, mod) != bits))


def kbest_errors(job):
    seed, count, nss, mod, snr_db, children, preselect = job
    h, y, bits, sigma2 = draw(seed, count, nss, mod, snr_db)
    _, decided = hf.kbest(y, h, sigma2, mod, 16, children, preselect)
    return int(np.sum(decided != bits))


def run(pool, worker, jobs):
    return sum(pool.map(worker, jobs))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--vectors", type=int, default=12000)
    parser.add_argument("--processes", type=int, default=2)
    parser.add_argument("--seed", type=int, default=2026)
    opts = parser.parse_args()
    chunk = 500
    chunks = max(1, opts.vectors // chunk)

    print("K-best study, K = 16, preselection at the root only, %d vectors per point, seed %d" % (
        chunks * chunk, opts.seed))
    with multiprocessing.Pool(opts.processes) as pool:
        for nss, mod in CONFIGS:
            bits_per_point = chunks * chunk * nss * hf.MOD_BITS[mod]

            # SNR POINTS OF THE EXHAUSTIVE DETECTOR
            grid = np.arange(8.0, 34.0, 2.0) if mod == "64qam" else np.arange(4.0, 28.0, 2.0)
            sweep = []
            for snr in grid:
                jobs = [(opts.seed + 7919 * c, chunk // 2, nss, mod, snr) for c in range(max(2, chunks // 4))]
                errors = run(pool, ml_errors, jobs)
                ber = errors / (len(jobs) * (chunk // 2) * nss * hf.MOD_BITS[mod])
                sweep.append((snr, ber))
                if ber < 2e-4:
                    break
            for target in TARGETS:
                usable = [(s, b) for s, b in sweep if b > 0]
                below = [i for i, (_, ber) in enumerate(usable) if ber <= target]
                if not below or below[0] == 0:
                    raise SystemExit("the SNR sweep does not bracket BER %.0e" % target)
                i = below[0]
                (s0, b0), (s1, b1) = usable[i - 1], usable[i]
                snr = s0 + (np.log10(target) - np.log10(b0)) * (s1 - s0) / (np.log10(b1) - np.log10(b0))

                # EXHAUSTIVE AND K-BEST ON THE SAME VECTORS
                seeds = [opts.seed + 104729 * c + int(snr * 100) for c in range(chunks)]
                ml = run(pool, ml_errors, [(s, chunk, nss, mod, snr) for s in seeds]) / bits_per_point
                line = "%dx%d %s target %.0e: SNR %.2f dB, exhaustive BER %.3e" % (nss, nss, mod, target, snr, ml)
                print(line, flush=True)
                for children in (2, 4, 8):
                    for preselect in (False, True):
                        jobs = [(s, chunk, nss, mod, snr, children, preselect) for s in seeds]
                        ber = run(pool, kbest_errors, jobs) / bits_per_point
                        print("  C %d preselection %-3s BER %.3e ratio %.3f" % (
                            children, "on" if preselect else "off", ber, ber / ml if ml else float("nan")), flush=True)


if __name__ == "__main__":
    main()
