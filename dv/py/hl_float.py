import itertools

import numpy as np

MOD_BITS = {"bpsk": 1, "qpsk": 2, "16qam": 4, "64qam": 6, "256qam": 8, "1024qam": 10, "4096qam": 12}


# CONSTELLATIONS
def pam_levels(size):
    """Levels 2m - P + 1 and the Gray label of each level index m."""
    index = np.arange(size)
    return 2 * index - size + 1, index ^ (index >> 1)


def constellation(mod):
    """Points with unit average energy and their labels, I bits first, MSB first."""
    bits = MOD_BITS[mod]
    if mod == "bpsk":
        return np.array([-1.0 + 0j, 1.0 + 0j]), np.array([[0], [1]])
    size = 1 << (bits // 2)
    levels, gray = pam_levels(size)
    scale = np.sqrt(1.5 / (size * size - 1))
    points, labels = [], []
    for i_index in range(size):
        for q_index in range(size):
            points.append(scale * (levels[i_index] + 1j * levels[q_index]))
            word = (int(gray[i_index]) << (bits // 2)) | int(gray[q_index])
            labels.append([(word >> (bits - 1 - b)) & 1 for b in range(bits)])
    return np.array(points), np.array(labels)


# CHANNELS
def rayleigh(rng, count, nrx, nss):
    shape = (count, nrx, nss)
    return (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) / np.sqrt(2)


def with_condition(rng, nrx, nss, condition):
    """Random channel with a chosen 2-norm condition number."""
    h = rayleigh(rng, 1, nrx, nss)[0]
    u, _, vh = np.linalg.svd(h, full_matrices=False)
    singular = np.geomspace(1.0, 1.0 / condition, nss)
    return (u * singular) @ vh


def rank_deficient(rng, nrx, nss, rank):
    a = rayleigh(rng, 1, nrx, rank)[0]
    b = rayleigh(rng, 1, rank, nss)[0]
    return a @ b / np.sqrt(rank)


# SORTED MMSE-EXTENDED QR
def sorted_qr(h, sigma):
    """Sorted QR of [H; sigma I] with the smallest remaining norm as pivot."""
    nrx, nss = h.shape
    work = np.vstack([h, sigma * np.eye(nss)]).astype(complex)
    remaining = list(range(nss))
    order = []
    q = np.zeros((nrx + nss, nss), dtype=complex)
    r = np.zeros((nss, nss), dtype=complex)
    upper = {}
    for step in range(nss):
        norms = [np.linalg.norm(work[:, c]) ** 2 for c in remaining]
        pivot = remaining[int(np.argmin(norms))]
        remaining.remove(pivot)
        order.append(pivot)
        r[step, step] = np.linalg.norm(work[:, pivot])
        if r[step, step] > 0:
            q[:, step] = work[:, pivot] / r[step, step]
        for c in remaining:
            value = np.vdot(q[:, step], work[:, c])
            work[:, c] -= value * q[:, step]
            upper[(step, c)] = value
    for (step, c), value in upper.items():
        r[step, order.index(c)] = value
    return q, r, np.array(order)


def numpy_qr(h, sigma, perm):
    """numpy.linalg.qr of the permuted extended matrix with a real positive diagonal."""
    nss = h.shape[1]
    ext = np.vstack([h, sigma * np.eye(nss)])[:, perm]
    q, r = np.linalg.qr(ext)
    phase = np.exp(-1j * np.angle(np.diag(r)))
    phase[np.abs(np.diag(r)) == 0] = 1
    return q * np.conj(phase), r * phase[:, None]


# DETECTORS
def exhaustive_maxlog(y, h, sigma2, mods, clip=None):
    """Exhaustive max-log LLRs (positive favours 0) and the ML decision bits."""
    tables = [constellation(m) for m in mods]
    hypotheses = list(itertools.product(*[range(len(t[0])) for t in tables]))
    index = np.array(hypotheses)
    x = np.stack([tables[s][0][index[:, s]] for s in range(len(mods))])
    bits = np.concatenate([tables[s][1][index[:, s]] for s in range(len(mods))], axis=1)
    distance = np.sum(np.abs(y[:, None] - h @ x) ** 2, axis=0)
    best = int(np.argmin(distance))
    llr = np.empty(bits.shape[1])
    for b in range(bits.shape[1]):
        ones = bits[:, b] == 1
        llr[b] = (distance[ones].min() - distance[~ones].min()) / sigma2
    if clip is not None:
        llr = np.clip(llr, -clip, clip)
    return llr, bits[best]


class HypothesisTable:
    """Every transmit vector of a fixed geometry, for fast ML decisions."""

    def __init__(self, mods):
        tables = [constellation(m) for m in mods]
        index = np.array(list(itertools.product(*[range(len(t[0])) for t in tables])))
        self.x = np.stack([tables[s][0][index[:, s]] for s in range(len(mods))])
        self.bits = np.concatenate([tables[s][1][index[:, s]] for s in range(len(mods))], axis=1)

    def ml_bits(self, y, h):
        distance = np.sum(np.abs(y[:, None] - h @ self.x) ** 2, axis=0)
        return self.bits[int(np.argmin(distance))]


def mmse_estimate(y, h, sigma2):
    nss = h.shape[1]
    gram = h.conj().T @ h + sigma2 * np.eye(nss)
    return np.linalg.solve(gram, h.conj().T @ y)


def kbest(y, h, sigma2, mods, k, children, preselect, clip=8.0):
    """K-best list detector on the sorted extended QR with list max-log LLRs."""
    nss = h.shape[1]
    sigma = np.sqrt(sigma2)
    q, r, perm = sorted_qr(h, sigma)
    ypr = q[: h.shape[0]].conj().T @ y
    tables = [constellation(mods[perm[i]]) for i in range(nss)]
    # Preselection acts on the root level only, the last sorted stream
    allowed = []
    estimate = mmse_estimate(y, h, sigma2)[perm] if preselect else None
    for i in range(nss):
        points = tables[i][0]
        mask = np.ones(len(points), dtype=bool)
        if preselect and i == nss - 1 and mods[perm[i]] != "bpsk":
            e = estimate[i]
            opposite = (np.sign(points.real) == -np.sign(e.real)) & (np.sign(points.imag) == -np.sign(e.imag))
            mask &= ~opposite
        allowed.append(mask)

    # Paths are rows of symbol indices in sorted order, levels nss-1 down to 0
    paths = np.zeros((1, nss), dtype=int)
    metrics = np.zeros(1)
    for level in range(nss - 1, -1, -1):
        points = tables[level][0]
        candidates_index = np.flatnonzero(allowed[level])
        candidate_points = points[candidates_index]
        interference = np.zeros(len(paths), dtype=complex)
        for j in range(level + 1, nss):
            interference += r[level, j] * tables[j][0][paths[:, j]]
        centre = ypr[level] - interference
        partial = np.abs(centre[:, None] - r[level, level] * candidate_points[None, :]) ** 2
        per_parent = k if level == nss - 1 else children
        order = np.argsort(partial, axis=1, kind="stable")[:, :per_parent]
        parent_index = np.repeat(np.arange(len(paths)), order.shape[1])
        child_index = candidates_index[order.reshape(-1)]
        child_metric = metrics[parent_index] + np.take_along_axis(partial, order, axis=1).reshape(-1)
        keep = np.argsort(child_metric, kind="stable")[:k]
        new_paths = paths[parent_index[keep]].copy()
        new_paths[:, level] = child_index[keep]
        paths, metrics = new_paths, child_metric[keep]

    x = np.stack([tables[i][0][paths[:, i]] for i in range(nss)], axis=1)
    metrics = metrics - sigma2 * np.sum(np.abs(x) ** 2, axis=1)
    order = np.argsort(metrics, kind="stable")
    paths, metrics = paths[order], metrics[order]
    bits_sorted = [tables[i][1][paths[:, i]] for i in range(nss)]
    inverse = np.argsort(perm)
    bits = np.concatenate([bits_sorted[inverse[s]] for s in range(nss)], axis=1)
    llr = np.empty(bits.shape[1])
    for b in range(bits.shape[1]):
        ones = bits[:, b] == 1
        if ones.all() or (~ones).all():
            llr[b] = -clip if bits[0, b] else clip
        else:
            llr[b] = np.clip((metrics[ones].min() - metrics[~ones].min()) / sigma2, -clip, clip)
    return llr, bits[0]
