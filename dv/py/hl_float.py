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


# BATCHED DETECTORS
# Arrays run over vectors first: h (count, nrx, nss), y (count, nrx), sigma2 (count,).
# Every stream carries the same modulation.
def lattice(mod):
    """Points LI + j LQ on the odd-integer lattice in key order (LI, then LQ), labels and A."""
    points, labels = constellation(mod)
    amp = np.sqrt(1.5 / (len(points) - 1)) if mod != "bpsk" else 1.0
    return np.round(points / amp), labels, amp


def slice_axis(value, size):
    return np.clip(2 * np.floor(value / 2) + 1, -(size - 1), size - 1)


def point_index(level_i, level_q, size):
    """Index into lattice() of the point with the given odd levels."""
    return ((level_i + size - 1) * (size / 2) + (level_q + size - 1) / 2).astype(int)


def sliced(value, mod):
    """Nearest lattice point of a value in lattice units."""
    if mod == "bpsk":
        return slice_axis(value.real, 2) + 0j
    size = 1 << (MOD_BITS[mod] // 2)
    return slice_axis(value.real, size) + 1j * slice_axis(value.imag, size)


def nearest(value, mod):
    point = sliced(value, mod)
    if mod == "bpsk":
        return (point.real > 0).astype(int)
    size = 1 << (MOD_BITS[mod] // 2)
    return point_index(point.real, point.imag, size)


def to_original(per_sorted, perm):
    """Reorder (count, ..., nss, bits) label arrays from sorted to original streams and flatten."""
    inverse = np.argsort(perm, axis=1)
    shape = [perm.shape[0]] + [1] * (per_sorted.ndim - 3) + [perm.shape[1], 1]
    ordered = np.take_along_axis(per_sorted, inverse.reshape(shape), axis=-2)
    return ordered.reshape(ordered.shape[:-2] + (-1,))


def sorted_qr_batch(h, sigma):
    """sorted_qr() on every channel of a batch; R columns are in sorted order."""
    count, nrx, nss = h.shape
    sigma = np.broadcast_to(np.asarray(sigma, dtype=float), (count,))
    work = np.concatenate([h, sigma[:, None, None] * np.eye(nss)], axis=1).astype(complex)
    rows = np.arange(count)
    taken = np.zeros((count, nss), dtype=bool)
    order = np.zeros((count, nss), dtype=int)
    q = np.zeros((count, nrx + nss, nss), dtype=complex)
    upper = np.zeros((count, nss, nss), dtype=complex)
    for step in range(nss):
        norms = np.sum(np.abs(work) ** 2, axis=1)
        norms[taken] = np.inf
        pivot = np.argmin(norms, axis=1)
        order[:, step] = pivot
        taken[rows, pivot] = True
        column = work[rows, :, pivot]
        diag = np.linalg.norm(column, axis=1)
        q[:, :, step] = column / np.where(diag > 0, diag, 1.0)[:, None]
        value = np.einsum("nr,nrc->nc", q[:, :, step].conj(), work)
        value[taken] = 0
        work -= q[:, :, step][:, :, None] * value[:, None, :]
        upper[:, step] = value
        upper[rows, step, pivot] = diag
    return q, np.take_along_axis(upper, order[:, None, :], axis=2), order


def ml_bits(y, h, mod, batch=256):
    """Exact ML (max-log hard) decisions: every hypothesis of streams 1 up, stream 0 sliced."""
    count, nrx, nss = h.shape
    points, labels, amp = lattice(mod)
    q, r = np.linalg.qr(h)
    yq = np.einsum("nri,nr->ni", q.conj(), y)
    tails = np.array(list(itertools.product(range(len(points)), repeat=nss - 1)), dtype=int).reshape(-1, nss - 1)
    best = np.zeros((count, nss), dtype=int)
    for first in range(0, count, batch):
        part = slice(first, min(count, first + batch))
        size = len(range(count)[part])

        # Row i spans the axes of streams i up; stream j is axis j of (size, P, ..., P).
        def along(values, stream):
            shape = [size] + [1] * (nss - 1)
            shape[stream] = len(points)
            return values.reshape(shape)

        tail_metric = np.zeros((size,) + (1,) * (nss - 1))
        centre = yq[part, 0].reshape((size,) + (1,) * (nss - 1))
        for row in range(nss):
            term = yq[part, row].reshape((size,) + (1,) * (nss - 1)) if row else 0
            for stream in range(max(row, 1), nss):
                term = term - along(r[part, row, stream, None] * amp * points[None, :], stream)
            if row:
                tail_metric = tail_metric + term.real ** 2 + term.imag ** 2
            else:
                centre = centre + term
        tail_metric = np.broadcast_to(tail_metric, (size,) + (len(points),) * (nss - 1)).reshape(size, -1)
        centre = np.broadcast_to(centre, (size,) + (len(points),) * (nss - 1)).reshape(size, -1)
        head = sliced(centre / (r[part, 0, 0, None] * amp), mod)
        miss = centre - r[part, 0, 0, None] * amp * head
        choice = np.argmin(miss.real ** 2 + miss.imag ** 2 + tail_metric, axis=1)
        best[part, 0] = nearest(head[np.arange(size), choice], mod)
        best[part, 1:] = tails[choice]
    return labels[best].reshape(count, -1)


def linear_bits(y, h, sigma2, mod, sic=False):
    """Hard decisions of the unbiased MMSE or sorted MMSE-SIC estimate."""
    count, nrx, nss = h.shape
    sigma2 = np.broadcast_to(np.asarray(sigma2, dtype=float), (count,))
    points, labels, amp = lattice(mod)
    if not sic:
        gram = np.einsum("nri,nrj->nij", h.conj(), h) + sigma2[:, None, None] * np.eye(nss)
        inverse = np.linalg.inv(gram)
        x = np.einsum("nij,nrj,nr->ni", inverse, h.conj(), y)
        bias = 1 - sigma2[:, None] * np.real(np.einsum("nii->ni", inverse))
        return labels[nearest(x / bias / amp, mod)].reshape(count, -1)
    q, r, perm = sorted_qr_batch(h, np.sqrt(sigma2))
    yr = np.einsum("nri,nr->ni", q[:, :nrx].conj(), y)
    decided = np.zeros((count, nss), dtype=int)
    for level in range(nss - 1, -1, -1):
        diag = r[:, level, level].real
        x = (yr[:, level] - np.einsum("nj,nj->n", r[:, level, level + 1:], amp * points[decided[:, level + 1:]])) / diag
        bias = 1 - sigma2 / diag ** 2
        decided[:, level] = nearest(x / bias / amp, mod)
    return to_original(labels[decided], perm)


def kbest(y, h, sigma2, mod, k, children=4, preselect=False, clip=8.0):
    """K-best list detector on the sorted extended QR; list max-log LLRs and their hard decisions."""
    count, nrx, nss = h.shape
    sigma2 = np.broadcast_to(np.asarray(sigma2, dtype=float), (count,))
    points, labels, amp = lattice(mod)
    q, r, perm = sorted_qr_batch(h, np.sqrt(sigma2))
    yr = np.einsum("nri,nr->ni", q[:, :nrx].conj(), y)
    rows = np.arange(count)[:, None]

    # PRESELECTION
    # Root stream only, on the signs of yt, zero counted as positive. Rectangle B is the part of
    # the allowed points whose I sign differs from that of yt.
    root = nss - 1
    rectangle = np.zeros((count, len(points)))
    if preselect and mod != "bpsk":
        flip_i = (points.real < 0)[None, :] != (yr[:, root, None].real < 0)
        flip_q = (points.imag < 0)[None, :] != (yr[:, root, None].imag < 0)
        rectangle = np.where(flip_i & flip_q, np.inf, flip_i.astype(float))

    # LEVEL RANKS PER AXIS
    # A stable sort over levels in ascending order puts the lower level first at equal distance.
    size = 2 if mod == "bpsk" else 1 << (MOD_BITS[mod] // 2)
    axis_levels = np.arange(-(size - 1), size, 2.0)
    i_index = np.searchsorted(axis_levels, points.real)
    q_index = np.searchsorted(axis_levels, points.imag) if mod != "bpsk" else np.zeros(len(points), dtype=int)

    def ranks(part, spacing):
        distance = np.abs(part[:, :, None] - spacing[:, None, None] * axis_levels[None, None, :])
        return np.argsort(np.argsort(distance, axis=2, kind="stable"), axis=2, kind="stable")

    # TREE SEARCH
    paths = np.zeros((count, 1, nss), dtype=int)
    metric = np.zeros((count, 1))
    for level in range(nss - 1, -1, -1):
        above = amp * points[paths[:, :, level + 1:]]
        residual = yr[:, level, None] - np.einsum("nj,nkj->nk", r[:, level, level + 1:], above)
        spacing = r[:, level, level].real * amp
        partial = np.abs(residual[:, :, None] - spacing[:, None, None] * points[None, None, :]) ** 2
        group = np.broadcast_to(rectangle[:, None, :] if level == root else 0.0, partial.shape)
        partial = np.where(np.isinf(group), np.inf, partial)
        rank_i = ranks(residual.real, spacing)[:, :, i_index]
        rank_q = ranks(residual.imag, spacing)[:, :, q_index]
        per_parent = min(k if level == root else children, len(points))
        order = np.lexsort((rank_q, rank_i, group, partial), axis=-1)[:, :, :per_parent]
        child_metric = (metric[:, :, None] + np.take_along_axis(partial, order, axis=2)).reshape(count, -1)
        parent = np.repeat(np.arange(paths.shape[1]), per_parent)
        keep = np.argsort(child_metric, axis=1, kind="stable")[:, :k]
        paths = paths[rows, parent[keep]]
        paths[:, :, level] = order.reshape(count, -1)[rows, keep]
        metric = child_metric[rows, keep]

    # BIAS REMOVAL AND LIST LLRS
    # A missing counter-hypothesis leaves an infinite difference, which the clip turns into +-clip.
    metric = metric - sigma2[:, None] * amp ** 2 * np.sum(np.abs(points[paths]) ** 2, axis=2)
    bits = to_original(labels[paths], perm)
    live = np.isfinite(metric)[:, :, None]
    best_one = np.where((bits == 1) & live, metric[:, :, None], np.inf).min(axis=1)
    best_zero = np.where((bits == 0) & live, metric[:, :, None], np.inf).min(axis=1)
    with np.errstate(invalid="ignore"):
        llr = np.clip((best_one - best_zero) / sigma2[:, None], -clip, clip)
    return llr, (llr < 0).astype(int)


# MIXED MODULATIONS
# Streams may carry different modulations. LLR lanes are packed as the block packs them: original
# stream order, I bits then Q bits, most significant first, one I bit for BPSK, unused lanes zero.
LANES = 48


class Axes:
    """Levels, Gray labels and bit count of the I and Q axis of one modulation, and its A."""

    def __init__(self, mod):
        self.mod = mod
        if mod == "bpsk":
            self.levels = (np.array([-1, 1]), np.array([0]))
            self.gray = (np.array([0, 1]), np.array([0]))
            self.bits = (1, 0)
            self.amp = 1.0
        else:
            size = 1 << (MOD_BITS[mod] // 2)
            levels, gray = pam_levels(size)
            self.levels = (levels, levels)
            self.gray = (gray, gray)
            self.bits = (MOD_BITS[mod] // 2, MOD_BITS[mod] // 2)
            self.amp = float(np.sqrt(1.5 / (size * size - 1)))

    def label(self, axis, index, bit):
        """Bit of the Gray label of level index (array) on one axis, most significant first."""
        return (self.gray[axis][index] >> (self.bits[axis] - 1 - bit)) & 1


def lane_map(mods):
    """(stream, axis, bit) of every used lane, in lane order."""
    return [(s, axis, b) for s, mod in enumerate(mods) for axis in (0, 1) for b in range(Axes(mod).bits[axis])]


def axis_llrs(u, axes, axis):
    """Max-log distance differences (nearest level with the bit at 1 less nearest at 0) of values in lattice units."""
    distance = (u[:, None] - axes.levels[axis][None, :]) ** 2
    out = np.zeros((len(u), axes.bits[axis]))
    for b in range(axes.bits[axis]):
        one = axes.label(axis, np.arange(len(axes.levels[axis])), b) == 1
        out[:, b] = distance[:, one].min(axis=1) - distance[:, ~one].min(axis=1)
    return out


def linear_llrs(y, h, sigma2, mods, sic=False):
    """Float max-log LLRs (SCALE 1.0) of the unbiased MMSE or sorted MMSE-SIC estimate, and the SINR per stream.

    MMSE-SIC cancels in the sorted QR order of [H; sigma I], last sorted stream first, with sliced
    decisions, and takes its SINR from sigma^2 / R[i][i]^2 as the error variance.
    """
    count, nrx, nss = h.shape
    sigma2 = np.broadcast_to(np.asarray(sigma2, dtype=float), (count,))
    axes = [Axes(m) for m in mods]
    amp = np.array([a.amp for a in axes])
    if not sic:
        gram = np.einsum("nri,nrj->nij", h.conj(), h) + sigma2[:, None, None] * np.eye(nss)
        inverse = np.linalg.inv(gram)
        x = np.einsum("nij,nrj,nr->ni", inverse, h.conj(), y)
        error = sigma2[:, None] * np.real(np.einsum("nii->ni", inverse))
        u = x / (1.0 - error) / amp
    else:
        q, r, perm = sorted_qr_batch(h, np.sqrt(sigma2))
        yr = np.einsum("nri,nr->ni", q[:, :nrx].conj(), y)
        rows = np.arange(count)
        sorted_amp = amp[perm]
        size_i = np.array([len(a.levels[0]) for a in axes])[perm]
        size_q = np.array([len(a.levels[1]) for a in axes])[perm]
        decided = np.zeros((count, nss), dtype=complex)
        u_sorted = np.zeros((count, nss), dtype=complex)
        error_sorted = np.zeros((count, nss))
        for level in range(nss - 1, -1, -1):
            diag = r[:, level, level].real
            x = (yr[:, level] - np.einsum("nj,nj->n", r[:, level, level + 1:], decided[:, level + 1:])) / diag
            error_sorted[:, level] = sigma2 / diag ** 2
            u_sorted[:, level] = x / (1.0 - error_sorted[:, level]) / sorted_amp[:, level]
            point = (np.clip(2 * np.floor(u_sorted[:, level].real / 2) + 1, 1 - size_i[:, level], size_i[:, level] - 1)
                     + 1j * np.where(size_q[:, level] > 1, np.clip(2 * np.floor(u_sorted[:, level].imag / 2) + 1,
                                                                   1 - size_q[:, level], size_q[:, level] - 1), 0))
            decided[:, level] = sorted_amp[:, level] * point
        inverse = np.argsort(perm, axis=1)
        u = u_sorted[rows[:, None], inverse]
        error = error_sorted[rows[:, None], inverse]
    sinr = 1.0 / error - 1.0
    llr = np.zeros((count, LANES))
    lane = 0
    for s, a in enumerate(axes):
        for axis, part in ((0, u[:, s].real), (1, u[:, s].imag)):
            if a.bits[axis]:
                llr[:, lane:lane + a.bits[axis]] = axis_llrs(part, a, axis) * (a.amp ** 2 * sinr[:, s])[:, None]
                lane += a.bits[axis]
    return llr, sinr


# TREE SEARCH ON CANDIDATES
# Children of a parent are taken from the nearest levels of each axis only, which holds every
# child the search can keep: the first n children of a rectangle have ranks (i, j) with
# (i + 1)(j + 1) <= n.
def axis_ranks(distance):
    """Rank of every level in ascending order of (distance, level); levels run in ascending order."""
    order = np.argsort(distance, axis=-1, kind="stable")
    return order, np.argsort(order, axis=-1, kind="stable")


def choose_children(t_i, t_q, order_i, order_q, rank_i, rank_q, rectangles, keep):
    """First keep children per parent in order of (partial metric, rectangle, I rank, Q rank).

    t_* hold the partial term of every level per parent (count, parents, levels), order_* the
    levels by rank and rank_* the rank of each level. Each rectangle is a pair of per-vector masks
    (count, levels) of its allowed I and Q levels. Returns the I and Q level index and the partial
    metric of each child, (count, parents, keep).
    """
    count, parents = t_i.shape[:2]
    metric, key_rect, key_i, key_q, level_i, level_q = [], [], [], [], [], []
    for number, (allowed_i, allowed_q) in enumerate(rectangles):
        picked = []
        for order, allowed in ((order_i, allowed_i), (order_q, allowed_q)):
            take = min(keep, int(allowed[0].sum()))
            ok = np.take_along_axis(np.broadcast_to(allowed[:, None, :], order.shape), order, axis=2)
            first = np.argsort(~ok, axis=2, kind="stable")[:, :, :take]
            picked.append(np.take_along_axis(order, first, axis=2))
        ci, cq = picked
        ti = np.take_along_axis(t_i, ci, axis=2)
        tq = np.take_along_axis(t_q, cq, axis=2)
        shape = (count, parents, ci.shape[2], cq.shape[2])
        metric.append((ti[:, :, :, None] + tq[:, :, None, :]).reshape(count, parents, -1))
        key_i.append(np.broadcast_to(np.take_along_axis(rank_i, ci, axis=2)[:, :, :, None], shape).reshape(
            count, parents, -1))
        key_q.append(np.broadcast_to(np.take_along_axis(rank_q, cq, axis=2)[:, :, None, :], shape).reshape(
            count, parents, -1))
        level_i.append(np.broadcast_to(ci[:, :, :, None], shape).reshape(count, parents, -1))
        level_q.append(np.broadcast_to(cq[:, :, None, :], shape).reshape(count, parents, -1))
        key_rect.append(np.full(key_i[-1].shape, number))
    metric, key_rect, key_i, key_q, level_i, level_q = (np.concatenate(v, axis=2) for v in (
        metric, key_rect, key_i, key_q, level_i, level_q))
    first = np.lexsort((key_q, key_i, key_rect, metric), axis=-1)[:, :, :keep]
    return (np.take_along_axis(level_i, first, axis=2), np.take_along_axis(level_q, first, axis=2),
            np.take_along_axis(metric, first, axis=2))


def root_rectangles(axes, root_value, preselect):
    """Allowed I and Q levels of each rectangle at the root, from the signs of the root residual."""
    count = len(root_value)
    levels_i, levels_q = axes.levels
    every_i = np.ones((count, len(levels_i)), dtype=bool)
    every_q = np.ones((count, len(levels_q)), dtype=bool)
    if not preselect or axes.mod == "bpsk":
        return [(every_i, every_q)]
    same_i = (levels_i[None, :] < 0) == (root_value.real < 0)[:, None]
    same_q = (levels_q[None, :] < 0) == (root_value.imag < 0)[:, None]
    return [(same_i, every_q), (~same_i, same_q)]


def tree_llrs(paths_i, paths_q, metric, axes_sorted, perm, mods):
    """List max-log differences per lane (min over the bit at 1 less min at 0), inf for an empty set."""
    count = len(metric)
    inverse = np.argsort(perm)
    out = np.zeros((count, LANES))
    for lane, (s, axis, b) in enumerate(lane_map(mods)):
        level = inverse[s]
        index = (paths_i if axis == 0 else paths_q)[:, :, level]
        bit = axes_sorted[level].label(axis, index, b)
        with np.errstate(invalid="ignore"):
            out[:, lane] = (np.where(bit == 1, metric, np.inf).min(axis=1)
                            - np.where(bit == 0, metric, np.inf).min(axis=1))
    return out


def kbest_llrs(y, h, sigma2, mods, k, preselect=False, children=4, lists=None):
    """Float K-best list max-log LLRs (SCALE 1.0) per lane; a bit without counter-hypothesis is +-inf."""
    count, nrx, nss = h.shape
    sigma2 = np.broadcast_to(np.asarray(sigma2, dtype=float), (count,))
    q, r, perm = sorted_qr_batch(h, np.sqrt(sigma2))
    yr = np.einsum("nri,nr->ni", q[:, :nrx].conj(), y)
    return tree_search(yr, r, perm, sigma2, mods, k, preselect, children, lists)


def tree_search(yr, r, perm, sigma2, mods, k, preselect=False, children=4, lists=None):
    """kbest_llrs() from the rotated vector yr and R of the sorted extended QR.

    Given lists, an integer array (count, k, nss), the final list of each vector is written to it,
    each point as 64 I level index + Q level index, in sorted stream order.
    """
    count, nss = yr.shape
    llr = np.zeros((count, LANES))
    for order in np.unique(perm, axis=0):
        group = np.flatnonzero(np.all(perm == order, axis=1))
        axes = [Axes(mods[p]) for p in order]
        yg, rg, size = yr[group], r[group], len(group)
        rows = np.arange(size)[:, None]
        paths_i = np.zeros((size, 1, nss), dtype=int)
        paths_q = np.zeros((size, 1, nss), dtype=int)
        metric = np.zeros((size, 1))
        for level in range(nss - 1, -1, -1):
            a = axes[level]
            above = np.zeros(paths_i.shape[:2], dtype=complex)
            for j in range(level + 1, nss):
                point = axes[j].levels[0][paths_i[:, :, j]] + 1j * axes[j].levels[1][paths_q[:, :, j]]
                above = above + rg[:, level, j, None] * axes[j].amp * point
            residual = yg[:, level, None] - above
            spacing = rg[:, level, level].real * a.amp
            terms = []
            for part, levels in ((residual.real, a.levels[0]), (residual.imag, a.levels[1])):
                distance = np.abs(part[:, :, None] - spacing[:, None, None] * levels[None, None, :])
                terms.append((distance ** 2,) + axis_ranks(distance))
            if level == nss - 1:
                rectangles = root_rectangles(a, yg[:, level], preselect)
                keep = min(k, sum(int(ai[0].sum() * aq[0].sum()) for ai, aq in rectangles))
            else:
                rectangles = root_rectangles(a, yg[:, level], False)
                keep = min(children, len(a.levels[0]) * len(a.levels[1]))
            child_i, child_q, partial = choose_children(terms[0][0], terms[1][0], terms[0][1], terms[1][1],
                                                        terms[0][2], terms[1][2], rectangles, keep)
            total = (metric[:, :, None] + partial).reshape(size, -1)
            parent = np.repeat(np.arange(paths_i.shape[1]), keep)
            best = np.argsort(total, axis=1, kind="stable")[:, :k]
            paths_i = paths_i[rows, parent[best]]
            paths_q = paths_q[rows, parent[best]]
            paths_i[:, :, level] = child_i.reshape(size, -1)[rows, best]
            paths_q[:, :, level] = child_q.reshape(size, -1)[rows, best]
            metric = total[rows, best]

        # BIAS REMOVAL
        energy = np.zeros(metric.shape)
        for level, a in enumerate(axes):
            energy += a.amp ** 2 * (a.levels[0][paths_i[:, :, level]] ** 2 + a.levels[1][paths_q[:, :, level]] ** 2)
        corrected = metric - sigma2[group, None] * energy
        if lists is not None:
            lists[group, :paths_i.shape[1]] = paths_i * 64 + paths_q
        llr[group] = tree_llrs(paths_i, paths_q, corrected, axes, order, mods) / sigma2[group, None]
    return llr
