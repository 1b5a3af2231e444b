# Floating-point references

import numpy as np


def reduce_channel(h, rho=0.0, weights=None):
    """Return the upper factor R and a reducer y -> z for ||R x - z||^2.

    The metric ||y - H W x||^2 + rho ||W x||^2 equals ||R x - z||^2 plus a
    term that does not depend on x. W is diagonal (per-layer symbol scale).
    """
    h = np.asarray(h, dtype=complex)
    layers = h.shape[1]
    w = np.ones(layers) if weights is None else np.asarray(weights, dtype=float)
    hw = h * w[np.newaxis, :]
    gram = hw.conj().T @ hw + rho * np.diag(w * w)
    lower = np.linalg.cholesky(gram)
    upper = lower.conj().T

    def reducer(y):
        b = hw.conj().T @ np.asarray(y, dtype=complex)
        return np.linalg.solve(lower, b)

    return upper, reducer


def candidate_grid(points):
    """Every combination of per-layer points, layer 0 on the first axis."""
    grids = np.meshgrid(*points, indexing="ij")
    return np.stack([grid.ravel() for grid in grids], axis=1)


def _adds_in_order():
    """True when a row sum over a short last axis adds the columns left to right."""
    rows = np.random.default_rng(0).standard_normal((4096, 4)) * np.geomspace(1.0, 1e12, 4)
    for count in range(2, 5):
        total = rows[:, 0]
        for column in range(1, count):
            total = total + rows[:, column]
        if not np.array_equal(np.sum(rows[:, :count], axis=1), total):
            return False
    return True


ADDS_IN_ORDER = _adds_in_order()


class ExhaustiveMaxLog:
    """Exhaustive max-log detection over one channel in floating point.

    points[k] holds the symbol values of layer k (any scale) and labels[k]
    their bit labels as integers, most significant bit first.
    """

    def __init__(self, h, points, labels, rho=0.0, weights=None):
        self.points = [np.asarray(p, dtype=complex) for p in points]
        self.labels = [np.asarray(lab, dtype=np.int64) for lab in labels]
        self.sizes = [len(p) for p in self.points]
        self.bits = [int(round(np.log2(s))) for s in self.sizes]
        self.upper, self.reducer = reduce_channel(h, rho, weights)
        candidates = candidate_grid(self.points)
        self.products = candidates @ self.upper.T
        self.columns = self._columns()

    def _columns(self):
        """Distinct entries of each product column, or None.

        Column k depends only on the points of layers k and up, so its
        distinct values fill a smaller grid that broadcasts over the rest.
        The grid is used only where the products match it exactly, and only
        where the row sum adds its columns in order, so that metrics() gives
        the same bits either way.
        """
        layers = len(self.sizes)
        if not ADDS_IN_ORDER or layers > 4:
            return None
        grid = self.products.reshape(self.sizes + [layers])
        columns = []
        for k in range(layers):
            distinct = grid[(0,) * k + (Ellipsis, k)]
            shape = [1] * k + self.sizes[k:]
            if not np.array_equal(grid[..., k], np.broadcast_to(distinct, self.sizes)):
                return None
            columns.append((np.ascontiguousarray(distinct.real).reshape(shape),
                            np.ascontiguousarray(distinct.imag).reshape(shape)))
        return columns

    def metrics(self, y):
        """Metric of every candidate for one received vector."""
        z = self.reducer(y)
        if self.columns is None:
            residual = self.products - z[np.newaxis, :]
            flat = np.sum(residual.real**2 + residual.imag**2, axis=1)
            return flat.reshape(self.sizes)
        metric = None
        for k, (real, imag) in enumerate(self.columns):
            d_re = real - z[k].real
            d_im = imag - z[k].imag
            square = d_re * d_re + d_im * d_im
            metric = square if metric is None else metric + square
        return metric

    def detect(self, y):
        """Return hard indices per layer, ML metric and per-bit minima.

        minima[i] is (min over bit = 0, min over bit = 1) for bit i, bits
        in layer order and most significant first within a layer.
        """
        metric = self.metrics(y)
        best = np.unravel_index(np.argmin(metric), metric.shape)
        minima = []
        layers = len(self.sizes)
        for k in range(layers):
            axes = tuple(a for a in range(layers) if a != k)
            per_symbol = metric.min(axis=axes) if axes else metric
            for bit in range(self.bits[k] - 1, -1, -1):
                value = (self.labels[k] >> bit) & 1
                minima.append((per_symbol[value == 0].min(), per_symbol[value == 1].min()))
        return np.array(best), float(metric[best]), np.array(minima)


def maxlog_llr(minima, scale, clip):
    """Max-log LLRs, positive for bit 0, scaled and clipped, not rounded."""
    minima = np.asarray(minima, dtype=float)
    llr = (minima[:, 1] - minima[:, 0]) * scale
    return np.clip(llr, -clip, clip)


def rzf_precoder(h, s, alpha, beta):
    """x = beta H (H^H H + alpha I)^-1 s for a batch of layer vectors (rows)."""
    h = np.asarray(h, dtype=complex)
    s = np.atleast_2d(np.asarray(s, dtype=complex))
    gram = h.conj().T @ h + alpha * np.eye(h.shape[1])
    w = np.linalg.solve(gram, s.T)
    return (beta * (h @ w)).T


def evm_db(measured, reference):
    measured = np.asarray(measured, dtype=complex)
    reference = np.asarray(reference, dtype=complex)
    error = np.sum(np.abs(measured - reference) ** 2)
    power = np.sum(np.abs(reference) ** 2)
    return 10.0 * np.log10(error / power) if error > 0 else -np.inf


def channel_with_condition(rng, antennas, layers, condition):
    """Complex Gaussian channel reshaped to a given 2-norm condition number."""
    raw = (rng.standard_normal((antennas, layers)) + 1j * rng.standard_normal((antennas, layers))) / np.sqrt(2)
    left, _, right = np.linalg.svd(raw, full_matrices=False)
    singular = np.geomspace(1.0, 1.0 / condition, layers) * np.sqrt(antennas)
    return (left * singular[np.newaxis, :]) @ right


# A priori information
def prior_information(sigma, nodes=200):
    """J(sigma): mutual information in bits of a consistent Gaussian LLR.

    The LLR is sigma^2/2 + sigma n for a transmitted 0, n ~ N(0, 1), and the
    expectation of log2(1 + e^-L) is taken by Gauss-Hermite quadrature.
    """
    if sigma <= 0.0:
        return 0.0
    roots, weights = np.polynomial.hermite.hermgauss(nodes)
    llr = sigma * sigma / 2.0 + sigma * np.sqrt(2.0) * roots
    loss = np.sum(weights * np.logaddexp(0.0, -llr)) / np.sqrt(np.pi) / np.log(2.0)
    return 1.0 - loss


def prior_information_direct(sigma, points=200001):
    """J(sigma) by the trapezoid rule over +-12 standard deviations."""
    if sigma <= 0.0:
        return 0.0
    mean = sigma * sigma / 2.0
    llr = np.linspace(mean - 12.0 * sigma, mean + 12.0 * sigma, points)
    density = np.exp(-((llr - mean) ** 2) / (2.0 * sigma * sigma)) / np.sqrt(2.0 * np.pi * sigma * sigma)
    integrand = density * np.logaddexp(0.0, -llr) / np.log(2.0)
    step = llr[1] - llr[0]
    return 1.0 - step * (np.sum(integrand) - 0.5 * (integrand[0] + integrand[-1]))


def prior_sigma(information, low=0.0, high=40.0):
    """sigma_A with J(sigma_A) = information, by bisection (J rises with sigma)."""
    if not 0.0 < information < 1.0:
        raise ValueError(f"a priori information {information} outside (0, 1)")
    for _ in range(200):
        middle = 0.5 * (low + high)
        if prior_information(middle) < information:
            low = middle
        else:
            high = middle
        if high - low < 1e-13:
            break
    return 0.5 * (low + high)


def prior_draw(rng, bits, sigma, scale, limit=127):
    """A priori LLRs in LSBs of transmitted bits (0 or 1), consistent Gaussian model.

    scale is LLR LSBs per nat. Rounding is half to even, which a continuous
    draw meets with probability zero.
    """
    bits = np.asarray(bits)
    sign = 1.0 - 2.0 * bits
    nats = sigma * sigma / 2.0 * sign + sigma * rng.standard_normal(bits.shape)
    return np.clip(np.rint(nats * scale), -limit, limit).astype(np.int64)


def prior_magnitude(prior):
    """|L_A| with -128 read as -127."""
    return np.minimum(np.abs(np.asarray(prior, dtype=np.int64)), 127)


def disagrees(bit, prior):
    """True where a bit value goes against its a priori LLR (positive favours 0)."""
    prior = np.asarray(prior)
    return ((prior > 0) & (bit == 1)) | ((prior < 0) & (bit == 0))


class ExhaustiveMap(ExhaustiveMaxLog):
    """Exhaustive max-log MAP with a priori LLRs over one channel in floating point.

    Costs stay in the metric's units: d(x) + weight * (sum of |L_A| over
    disagreeing bits), with weight = N0 / LLR scale (metric per LLR LSB).
    That is N0 times the cost in nats, so the LLRs come out of maxlog_llr
    exactly as for the plain reference, and a zero prior adds exact zeros.
    """

    def penalties(self, prior, weight):
        """Prior cost of every symbol of every layer, prior in layer order."""
        prior = np.asarray(prior, dtype=np.int64)
        magnitude = prior_magnitude(prior).astype(float) * weight
        out = []
        offset = 0
        for k, width in enumerate(self.bits):
            cost = np.zeros(self.sizes[k])
            for position in range(width):
                bit = (self.labels[k] >> (width - 1 - position)) & 1
                cost = cost + np.where(disagrees(bit, prior[offset + position]), magnitude[offset + position], 0.0)
            out.append(cost)
            offset += width
        return out

    def detect_prior(self, y, prior, weight):
        """Return MAP indices per layer, MAP cost and per-bit cost minima.

        minima[i] is (min over bit = 0, min over bit = 1) for bit i, in the
        order of detect().
        """
        metric = self.metrics(y)
        layers = len(self.sizes)
        cost = metric
        for k, penalty in enumerate(self.penalties(prior, weight)):
            cost = cost + penalty.reshape([1] * k + [self.sizes[k]] + [1] * (layers - k - 1))
        best = np.unravel_index(np.argmin(cost), cost.shape)
        minima = []
        for k in range(layers):
            axes = tuple(a for a in range(layers) if a != k)
            per_symbol = cost.min(axis=axes) if axes else cost
            for bit in range(self.bits[k] - 1, -1, -1):
                value = (self.labels[k] >> bit) & 1
                minima.append((per_symbol[value == 0].min(), per_symbol[value == 1].min()))
        return np.array(best), float(cost[best]), np.array(minima)

    def hard_bits(self, best):
        """Bits of a candidate (indices per layer), layer order, most significant first."""
        out = []
        for k, index in enumerate(best):
            label = int(self.labels[k][index])
            out += [(label >> (self.bits[k] - 1 - position)) & 1 for position in range(self.bits[k])]
        return np.array(out, dtype=np.int64)


def map_llr(minima, prior, scale, clip):
    """Posterior and extrinsic LLRs of MAP cost minima, scaled and clipped, not rounded.

    scale is LLR LSBs per metric unit (LLR scale / N0), prior in LSBs.
    """
    minima = np.asarray(minima, dtype=float)
    posterior = (minima[:, 1] - minima[:, 0]) * scale
    extrinsic = posterior - prior_magnitude(prior) * np.sign(np.asarray(prior))
    return np.clip(posterior, -clip, clip), np.clip(extrinsic, -clip, clip)
