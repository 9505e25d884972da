import math
import os
import sys

import numpy as np

import hl_float as hf
from ber_stim import MOD_CODE, lanes, nvar_code, nvar_value, plusargs, quantize

MOD = "4096qam"
SNR_POINTS = (30.0, 36.0, 40.0, 42.0, 44.0, 46.0, 48.0, 54.0, 60.0)
VECTORS_PER_POINT = {4: 48, 2: 96}
CHUNK = 24

# Power per receive chain, full scale 1. The channels are a scaled unitary matrix, so every
# stream sees the same post-detection SINR, RX_POWER over the noise variance. With +CONDITION
# they are random channels of that condition number with the same mean power per chain, and the
# SINR then differs between streams.
RX_POWER = 0.05

# SCALE codes in Q4.4, from 1.0 to 8.0. Each packet takes the largest one that keeps the upper
# quartile of its capped float LLRs within SCALE_ROOM, so that lanes below the clip remain.
SCALES = (16, 32, 64, 128)
SCALE_ROOM = 64.0
DET_CODE = {"mmse": 0, "kbest": 2}

# At 30 dB the list of K-best holds a counter-hypothesis only for bits whose LLR is below about
# 1.5, too small for a ratio after rounding, so K-best starts at the next point. The weak streams
# of the conditioned channels do the same at 36 dB, so there K-best starts at 40 dB.
DET_POINTS = {"mmse": SNR_POINTS, "kbest": SNR_POINTS[1:]}
DET_POINTS_CONDITIONED = {"mmse": SNR_POINTS, "kbest": SNR_POINTS[2:]}

# LARGEST CODES OF THE RECORD FIELDS
SINR_TOP = (1 << 24) - 1  # Q14.10
ISIG2_TOP = (1 << 24) - 1  # Q16.8


def build_sizes(args):
    return {key: int(args.get(key, default)) for key, default in
            (("MAX_STREAMS", 4), ("MAX_RX", 4), ("K_MAX", 16), ("BANK_TONES", 2048))}


def unitary(rng, size):
    q, r = np.linalg.qr(hf.rayleigh(rng, 1, size, size)[0])
    return q * (np.diag(r) / np.abs(np.diag(r)))


def channel(rng, size, condition):
    if condition is None:
        return np.sqrt(RX_POWER) * unitary(rng, size)
    h = hf.with_condition(rng, size, size, condition)
    return h * np.sqrt(RX_POWER * size) / np.linalg.norm(h)


# FIELDS OF THE SPECIFICATION
def tone_exponent(h_re, h_im):
    """Left shifts that bring the largest I or Q magnitude of the tone into [2^14, 2^15)."""
    top = int(max(np.abs(h_re).max(), np.abs(h_im).max()))
    if top == 0:
        return 15
    return 15 - top.bit_length()


def sigma_code(code, exponent):
    mantissa, shift = code & 0xFFF, code >> 12
    return min(math.isqrt(mantissa << (20 + 2 * exponent - shift)), (1 << 17) - 1)


def isig2_code(sigma):
    return ISIG2_TOP if sigma == 0 else min(ISIG2_TOP, (1 << 40) // (sigma * sigma))


# FLOAT MMSE LLRS
def mmse_llrs(y, h, sigma2):
    """Max-log LLRs of the unbiased MMSE estimate with its float SINR, and that SINR per stream."""
    count, _, nss = h.shape
    amp = hf.lattice(MOD)[2]
    size = 1 << (hf.MOD_BITS[MOD] // 2)
    levels, gray = hf.pam_levels(size)
    axis_bits = hf.MOD_BITS[MOD] // 2
    label_bits = (gray[:, None] >> (axis_bits - 1 - np.arange(axis_bits))[None, :]) & 1

    gram = np.einsum("nri,nrj->nij", h.conj(), h) + sigma2[:, None, None] * np.eye(nss)
    inverse = np.linalg.inv(gram)
    x = np.einsum("nij,nrj,nr->ni", inverse, h.conj(), y)
    error = sigma2[:, None] * np.real(np.einsum("nii->ni", inverse))
    sinr = 1.0 / error - 1.0
    u = x / (1.0 - error) / amp

    llr = np.zeros((count, nss, 2, axis_bits))
    for part, values in enumerate((u.real, u.imag)):
        distance = (values[:, :, None] - levels[None, None, :]) ** 2
        for b in range(axis_bits):
            one = label_bits[:, b] == 1
            llr[:, :, part, b] = distance[:, :, one].min(axis=2) - distance[:, :, ~one].min(axis=2)
    llr *= (amp * amp) * sinr[:, :, None, None]
    return llr.reshape(count, -1), sinr


def main():
    rundir = sys.argv[1]
    args = plusargs(sys.argv[2:])
    seed = int(args.get("SEED", "1"))
    sizes = build_sizes(args)
    condition = float(args["CONDITION"]) if "CONDITION" in args else None
    det_points = DET_POINTS if condition is None else DET_POINTS_CONDITIONED
    nss = sizes["MAX_STREAMS"]
    k = sizes["K_MAX"]
    per_point = VECTORS_PER_POINT[nss]
    points, labels, amp = hf.lattice(MOD)
    rng = np.random.default_rng([seed, 7])

    # VECTORS
    rows = []
    for snr in SNR_POINTS:
        for _ in range(per_point):
            h = channel(rng, nss, condition)
            h_re, h_im = quantize(h)
            code = nvar_code(RX_POWER * 10 ** (-snr / 10))
            sigma2 = nvar_value(code)
            index = rng.integers(0, len(points), size=nss)
            noise = np.sqrt(sigma2 / 2) * (rng.standard_normal(nss) + 1j * rng.standard_normal(nss))
            hq = (h_re + 1j * h_im) / 32768
            y_re, y_im = quantize(hq @ (amp * points[index]) + noise)
            exponent = tone_exponent(h_re, h_im)
            rows.append({"snr": snr, "h_re": h_re, "h_im": h_im, "y_re": y_re, "y_im": y_im, "h": hq,
                         "y": (y_re + 1j * y_im) / 32768, "code": code, "sigma2": sigma2,
                         "bits": labels[index].reshape(-1), "exponent": exponent,
                         "isig2": isig2_code(sigma_code(code, exponent))})
    count = len(rows)
    h = np.stack([r["h"] for r in rows])
    y = np.stack([r["y"] for r in rows])
    sigma2 = np.array([r["sigma2"] for r in rows])

    # FLOAT REFERENCES
    # The float K-best keeps an infinite difference for a bit without counter-hypothesis.
    llr_mmse, sinr = mmse_llrs(y, h, sigma2)
    llr_tree = np.concatenate([hf.kbest(y[n:n + CHUNK], h[n:n + CHUNK], sigma2[n:n + CHUNK], MOD, k, 4, False,
                                        np.inf)[0] for n in range(0, count, CHUNK)])

    # RATIOS FROM THE FIELD FORMATS ALONE
    # MMSE: the SINR field stops at 2^24 - 1 in Q14.10. K-best: isig2 of the quantized sigma
    # against 1/sigma^2 of the normalized channel.
    cap_mmse = np.minimum(1.0, SINR_TOP / 1024.0 / sinr)
    normalized = sigma2 * 4.0 ** np.array([r["exponent"] for r in rows])
    cap_tree = np.array([r["isig2"] for r in rows]) / 256.0 * normalized

    # PACKETS
    # One packet per detector, point and set, in the order of the sets.
    set_tones = min(count, sizes["BANK_TONES"])
    snr = np.array([r["snr"] for r in rows])
    llr = {"mmse": llr_mmse, "kbest": llr_tree}
    cap = {"mmse": np.repeat(cap_mmse, hf.MOD_BITS[MOD], axis=1), "kbest": cap_tree[:, None]}
    scale = {name: np.zeros(count, dtype=int) for name in DET_CODE}
    packets = []
    for first in range(0, count, set_tones):
        rows_of_set = np.arange(first, min(count, first + set_tones))
        for name in DET_CODE:
            for point in det_points[name]:
                members = rows_of_set[snr[rows_of_set] == point]
                if not len(members):
                    continue
                capped = np.abs(llr[name][members] * cap[name][members])
                capped = capped[np.isfinite(capped)]
                level = np.percentile(capped, 75) if len(capped) else 0.0
                code = max([c for c in SCALES if level * c / 16.0 <= SCALE_ROOM] or [SCALES[0]])
                scale[name][members] = code
                packets.append((DET_CODE[name], code, int(members[0]), len(members)))

    # LANES BELOW THE CAPS
    # A lane counts as below when its field would hold at least twice its float value.
    below_mmse = sinr <= SINR_TOP / 1024.0 / 2
    below_tree = np.array([r["isig2"] for r in rows]) <= ISIG2_TOP // 2

    np.savez(os.path.join(rundir, "sinr_reference.npz"), snr=snr, sinr=sinr, llr_mmse=llr_mmse, llr_tree=llr_tree,
             cap_mmse=cap_mmse, cap_tree=cap_tree, scale_mmse=scale["mmse"], scale_tree=scale["kbest"],
             bits=np.stack([r["bits"] for r in rows]), nss=nss, k=k, below_mmse=below_mmse, below_tree=below_tree)

    # STIMULUS FILES
    with open(os.path.join(rundir, "sinr_setup.txt"), "w") as out:
        out.write("%d %d %d %d %d %d\n" % (nss, MOD_CODE[MOD], count, set_tones, k // 4 - 1, len(packets)))
    with open(os.path.join(rundir, "sinr_packets.txt"), "w") as out:
        for packet in packets:
            out.write("%d %d %d %d\n" % packet)
    with open(os.path.join(rundir, "sinr_vectors.txt"), "w") as out:
        for r in rows:
            columns = [lanes(r["h_re"][:, c], r["h_im"][:, c]) for c in range(nss)]
            out.write("%04x %s %032x\n" % (r["code"], " ".join("%032x" % c for c in columns),
                                           lanes(r["y_re"], r["y_im"])))
    print("INFO %d vectors of %dx%d 4096-QAM at %s dB, K %d, %d packets" % (
        count, nss, nss, ", ".join("%g" % s for s in SNR_POINTS), k, len(packets)))
    if condition is not None:
        clipped = sum(int(np.sum(np.abs(np.concatenate([r["y_re"], r["y_im"]])) == 32767)) for r in rows)
        print("INFO channels of condition number %g, %d received samples at full scale, stream SINR %.1f to "
              "%.1f dB" % (condition, clipped, 10 * np.log10(sinr.min()), 10 * np.log10(sinr.max())))


if __name__ == "__main__":
    main()
