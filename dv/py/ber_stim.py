import os
import sys

import numpy as np

import hl_float as hf

# geometry, modulation, target BER of the exhaustive detector, first SNR of the sweep
POINTS = {
    "4x4_16qam_1e-2": (4, "16qam", 1e-2, 8.0),
    "4x4_16qam_1e-3": (4, "16qam", 1e-3, 8.0),
    "3x3_64qam_1e-2": (3, "64qam", 1e-2, 16.0),
    "3x3_64qam_1e-3": (3, "64qam", 1e-3, 16.0),
}
MOD_CODE = {"bpsk": 0, "qpsk": 1, "16qam": 2, "64qam": 3, "256qam": 4, "1024qam": 5, "4096qam": 6}
DETECTORS = ["kbest", "kbest_presel", "mmse", "sic"]
TONES_PER_SET = 2048
MIN_ERRORS = 200
SWEEP_ERRORS = 100
CHUNK = 500

# Signal power per receive chain, full scale 1. Samples stay more than five standard deviations
# below full scale, so clipping does not enter the measurement.
RX_POWER = 0.06


def plusargs(argv):
    args = {}
    for arg in argv:
        if arg.startswith("+") and "=" in arg:
            key, value = arg[1:].split("=", 1)
            args[key] = value
    return args


# PORT FORMATS
def quantize(value):
    """Q1.15 codes of a complex array, -32768 left out as the block clamps it anyway."""
    return (np.clip(np.round(value.real * 32768), -32767, 32767).astype(int),
            np.clip(np.round(value.imag * 32768), -32767, 32767).astype(int))


def nvar_code(value):
    for exponent in range(15, -1, -1):
        mantissa = int(round(value * 4096 * 2.0 ** exponent))
        if mantissa <= 4095:
            return (exponent << 12) | mantissa
    return 0x0FFF


def nvar_value(code):
    return (code & 0xFFF) / 4096 / 2.0 ** (code >> 12)


def lanes(re, im):
    """128-bit beat of four lanes, I in the low half of each lane."""
    word = 0
    for lane in range(len(re)):
        word |= ((int(im[lane]) & 0xFFFF) << (32 * lane + 16)) | ((int(re[lane]) & 0xFFFF) << (32 * lane))
    return word


# VECTORS
def draw(rng, count, nss, mod, snr_db):
    """Channels, symbols and received vectors in port codes, and their float values."""
    points, labels, amp = hf.lattice(mod)
    power = RX_POWER / nss
    h_re, h_im = quantize(np.sqrt(power) * hf.rayleigh(rng, count, nss, nss))
    h = (h_re + 1j * h_im) / 32768
    code = nvar_code(power * 10 ** (-snr_db / 10))
    sigma2 = nvar_value(code)
    index = rng.integers(0, len(points), size=(count, nss))
    noise = np.sqrt(sigma2 / 2) * (rng.standard_normal((count, nss)) + 1j * rng.standard_normal((count, nss)))
    y_re, y_im = quantize(np.einsum("nij,nj->ni", h, amp * points[index]) + noise)
    y = (y_re + 1j * y_im) / 32768
    return {"h_re": h_re, "h_im": h_im, "y_re": y_re, "y_im": y_im, "h": h, "y": y,
            "sigma2": sigma2, "code": code, "bits": labels[index].reshape(count, -1)}


def ml_errors(vectors, mod):
    return int(np.sum(hf.ml_bits(vectors["y"], vectors["h"], mod) != vectors["bits"]))


def sweep(seed, nss, mod, target, start):
    """SNR at which the exhaustive detector reaches the target, log-linear between 1 dB steps."""
    bits_per_vector = nss * hf.MOD_BITS[mod]
    measured = {}

    def ber(snr):
        if snr not in measured:
            rng = np.random.default_rng([seed, 1, int(round(snr * 10))])
            errors, count = 0, 0
            while errors < SWEEP_ERRORS and count < 20 * CHUNK:
                errors += ml_errors(draw(rng, CHUNK, nss, mod, snr), mod)
                count += CHUNK
            measured[snr] = errors / (count * bits_per_vector)
        return measured[snr]

    low = start
    while ber(low) <= target:
        low -= 1.0
    high = low + 1.0
    while ber(high) > target:
        low, high = high, high + 1.0
    if ber(high) == 0:
        return high
    slope = (np.log10(ber(high)) - np.log10(ber(low))) / (high - low)
    return low + (np.log10(target) - np.log10(ber(low))) / slope


def main():
    rundir = sys.argv[1]
    args = plusargs(sys.argv[2:])
    seed = int(args.get("SEED", "1"))
    nss, mod, target, start = POINTS[args["POINT"]]
    snr = round(sweep(seed, nss, mod, target, start), 2)

    # POINT VECTORS
    # Chunks are added until the exhaustive detector has made enough bit errors.
    rng = np.random.default_rng([seed, 2])
    parts, errors = [], 0
    while errors < MIN_ERRORS:
        part = draw(rng, CHUNK, nss, mod, snr)
        part["ml"] = hf.ml_bits(part["y"], part["h"], mod)
        errors += int(np.sum(part["ml"] != part["bits"]))
        parts.append(part)
    vectors = {key: np.concatenate([p[key] for p in parts]) for key in ("h_re", "h_im", "y_re", "y_im", "h", "y",
                                                                          "bits", "ml")}
    code, sigma2 = parts[0]["code"], parts[0]["sigma2"]
    count = len(vectors["y"])

    # FLOAT DETECTORS ON THE SAME VECTORS
    decisions = {"ml": vectors["ml"]}
    decisions["kbest"] = hf.kbest(vectors["y"], vectors["h"], sigma2, mod, 16, 4, False)[1]
    decisions["kbest_presel"] = hf.kbest(vectors["y"], vectors["h"], sigma2, mod, 16, 4, True)[1]
    decisions["mmse"] = hf.linear_bits(vectors["y"], vectors["h"], sigma2, mod)
    decisions["sic"] = hf.linear_bits(vectors["y"], vectors["h"], sigma2, mod, sic=True)
    np.savez(os.path.join(rundir, "ber_reference.npz"), bits=vectors["bits"], snr=snr, **decisions)

    # STIMULUS FILES
    with open(os.path.join(rundir, "ber_setup.txt"), "w") as out:
        out.write("%d %d %d %d\n" % (nss, MOD_CODE[mod], count, TONES_PER_SET))
    with open(os.path.join(rundir, "ber_csi.txt"), "w") as out:
        for n in range(count):
            columns = [lanes(vectors["h_re"][n, :, c], vectors["h_im"][n, :, c]) for c in range(nss)]
            out.write("%04x %s\n" % (code, " ".join("%032x" % c for c in columns)))
    with open(os.path.join(rundir, "ber_rx.txt"), "w") as out:
        for n in range(count):
            out.write("%032x\n" % lanes(vectors["y_re"][n], vectors["y_im"][n]))
    print("INFO point %s seed %d SNR %.2f dB, %d vectors, exhaustive %d bit errors" % (
        args["POINT"], seed, snr, count, errors))


if __name__ == "__main__":
    main()
