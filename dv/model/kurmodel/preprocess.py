# Channel preprocessing

from dataclasses import dataclass, field
from decimal import Decimal, getcontext

from .descriptor import UPLINK

D_SCALE = [46341, 20724, 10112, 5026]
DD_UNIT = 1 << 24

R_MIN = -(1 << 17)
R_MAX = (1 << 17) - 1
G_MAX = (1 << 22) - 1
W_MAX = (1 << 26) - 1
PRIOR_W_MAX = (1 << 32) - 1


class PivotFailure(Exception):
    def __init__(self, factorization, step, layer, value):
        super().__init__(f"pivot of layer {layer} at step {step} of factorization {factorization}: {value}")
        self.factorization = factorization
        self.step = step
        self.layer = layer
        self.value = value


def rnd(x, s):
    if s > 0:
        return (x + (1 << (s - 1))) >> s
    return x << (-s)


def sat(x, low, high):
    return low if x < low else high if x > high else x


def lz(x):
    return x.bit_length() - 1


def _nearest(value):
    return int((value + Decimal("0.5")).to_integral_value(rounding="ROUND_FLOOR"))


def _tables():
    getcontext().prec = 40
    half = Decimal("0.5")
    ta, tb, qa, qb, qc = {}, {}, {}, {}, {}
    for i in range(64, 256):
        c = (Decimal(i) + half) / 64
        root = c.sqrt()
        ta[i] = _nearest(Decimal("1.5") / root * (1 << 20))
        tb[i] = _nearest(half / (c * root) * (1 << 18))
        qa[i] = _nearest(1 / root * (1 << 24))
        qb[i] = _nearest(half / (c * root) * (1 << 22))
        qc[i] = _nearest(Decimal("0.375") / (c * c * root) * (1 << 12))
    return ta, tb, qa, qb, qc


TA, TB, QA, QB, QC = _tables()


def seed_step(mantissa):
    """y1 of a Q2.20 mantissa in [2^20, 2^22), unsigned Q1.20."""
    index = mantissa >> 14
    return TA[index] - rnd(TB[index] * mantissa, 18)


def seed_quadratic(mantissa):
    """y2 of a Q2.20 mantissa in [2^20, 2^22), unsigned Q1.24."""
    index = mantissa >> 14
    offset = mantissa - (index << 14) - (1 << 13)
    return QA[index] - rnd(QB[index] * offset, 18) + rnd(QC[index] * rnd(offset * offset, 14), 14)


def rsqrt(x):
    """1/sqrt(x) of a Q.20 pivot, unsigned Q8.20."""
    shift = (21 - lz(x)) // 2
    mantissa = x << (2 * shift)
    return rnd(seed_quadratic(mantissa) << shift, 4)


# Small float format of the job constants: m * 2^(x - 15)
@dataclass(frozen=True)
class Flt:
    m: int
    x: int

    def value(self):
        return self.m * 2.0 ** (self.x - 15)


ZERO = Flt(0, 0)


def flt(value, fraction):
    if value <= 0:
        return ZERO
    lead = lz(value)
    mantissa = value << (15 - lead) if lead <= 15 else rnd(value, lead - 15)
    exponent = lead - fraction
    if mantissa == 1 << 16:
        mantissa, exponent = 1 << 15, exponent + 1
    return Flt(mantissa, exponent)


def fmul(a, b):
    if a.m == 0 or b.m == 0:
        return ZERO
    product = a.m * b.m
    if product >= 1 << 31:
        mantissa, exponent = rnd(product, 16), a.x + b.x + 1
    else:
        mantissa, exponent = rnd(product, 15), a.x + b.x
    if mantissa == 1 << 16:
        mantissa, exponent = 1 << 15, exponent + 1
    return Flt(mantissa, exponent)


def frsqrt(a):
    if a.m == 0:
        return ZERO
    if a.x % 2 == 0:
        mantissa, half = a.m << 5, a.x // 2
    else:
        mantissa, half = a.m << 6, (a.x - 1) // 2
    return flt(seed_step(mantissa), 20 + half)


@dataclass
class JobConstants:
    s_job: Flt
    c_job: Flt
    w_job: Flt = ZERO


def job_constants(desc):
    if desc.n0 == 0 or desc.llr_scale == 0:
        return JobConstants(ZERO, ZERO)
    n = flt(desc.n0, 8)
    scale = flt(desc.llr_scale, 8)
    root_n = frsqrt(n)
    inv_n0 = fmul(root_n, root_n)
    s_job = fmul(inv_n0, scale)
    root_l = frsqrt(scale)
    inv_l = fmul(root_l, root_l)
    w_job = fmul(n, inv_l)
    c_job = fmul(w_job, flt(desc.llr_clip, 0))
    return JobConstants(s_job, c_job, w_job)


@dataclass
class Level:
    """One published level (broadcast beat) in tree order."""

    r: list
    inv_r: int
    e: int
    w: int
    layer: int
    mod: int


@dataclass
class Context:
    levels: list
    block_exp: int
    scale_mant: int
    scale_exp: int
    clip_dist: int
    beta: int
    prior_w: int = 0
    gram: list = field(default_factory=list)
    weights: list = field(default_factory=list)
    inverse_diag: list = field(default_factory=list)
    factorizations: int = 1
    h: object = None
    columns: object = field(default=None, repr=False, compare=False)

    @property
    def perm(self):
        return [level.layer for level in self.levels]


def pair_scale(mod_first, mod_second):
    """dd of two modulations, unsigned Q1.24 from the Q1.16 d integers."""
    return rnd(D_SCALE[mod_first] * D_SCALE[mod_second], 8)


DD_SCALE = [[pair_scale(first, second) for second in range(4)] for first in range(4)]


def dd(desc, m, n):
    if not desc.uplink:
        return DD_UNIT
    return DD_SCALE[desc.mods[m]][desc.mods[n]]


def gram(desc, h):
    """Exact sums hh[m][n] = sum_a conj(h[a][m]) h[a][n] for m <= n."""
    layers = desc.layers
    columns = [[(int(h[a][l].real), int(h[a][l].imag)) for a in range(desc.antennas)] for l in range(layers)]
    hh = {}
    for m in range(layers):
        for n in range(m, layers):
            re = 0
            im = 0
            for (ar, ai), (br, bi) in zip(columns[m], columns[n]):
                re += ar * br + ai * bi
                im += ar * bi - ai * br
            hh[m, n] = (re, im)
    return hh


def normalize(desc, hh):
    """Block exponent, normalized Gram g (Q.20) and weights w (Q2.24)."""
    layers = desc.layers
    p = {}
    for (m, n), (re, im) in hh.items():
        scale = dd(desc, m, n)
        q_re = 256 * re + (desc.rho if m == n else 0)
        q_im = 256 * im
        p[m, n] = (scale * q_re, scale * q_im)
    pmax = max(p[l, l][0] for l in range(layers))
    exp = (lz(pmax) - 32) // 2 if pmax > 0 else 0
    shift = 12 + 2 * exp
    g = {}
    for (m, n), (re, im) in p.items():
        if m == n:
            g[m, n] = (sat(rnd(re, shift), 0, G_MAX), 0)
        else:
            g[m, n] = (sat(rnd(re, shift), -G_MAX, G_MAX), sat(rnd(im, shift), -G_MAX, G_MAX))
    w = [sat(rnd(dd(desc, l, l) * desc.rho, 8 + 2 * exp), 0, W_MAX) for l in range(layers)]
    return exp, g, w


def _entry(store, m, n):
    if m <= n:
        return store[m, n]
    re, im = store[n, m]
    return (re, -im)


def factorize(desc, g, w, held=None, track=False, number=1):
    """One pivoted factorization; returns (levels, inverse diagonal or None)."""
    layers = desc.layers
    store = dict(g)
    threshold = 16 * max(desc.pivot_threshold, 1)
    remaining = list(range(layers))
    levels = []
    vectors = []
    if track:
        tracking = {(m, j): ((1 << 16) if m == j else 0, 0) for m in range(layers) for j in range(layers)}
        inverse = [0] * layers

    for step in range(layers):
        candidates = [l for l in remaining if l != held] if held is not None and len(remaining) > 1 else remaining
        pivot = min(candidates, key=lambda l: (store[l, l][0], l))
        value = store[pivot, pivot][0]
        if value < threshold:
            raise PivotFailure(number, step, pivot, value)
        y = rsqrt(value)

        v = [(0, 0)] * layers
        for m in remaining:
            if m != pivot:
                re, im = _entry(store, pivot, m)
                v[m] = (sat(rnd(re * y, 24), R_MIN, R_MAX), sat(rnd(im * y, 24), R_MIN, R_MAX))
        r_diag = sat(rnd(value * y, 24), R_MIN, R_MAX)
        c_diag = sat(rnd(w[pivot] * y, 28), R_MIN, R_MAX)
        e_diag = sat(r_diag - c_diag, R_MIN, R_MAX)
        levels.append(Level(r=None, inv_r=rnd(y, 4), e=e_diag, w=w[pivot], layer=pivot, mod=desc.mods[pivot] if desc.uplink else 0))
        vectors.append((r_diag, v))

        if track:
            x = []
            for j in range(layers):
                re, im = tracking[pivot, j]
                x.append((sat(rnd(re * y, 24), R_MIN, R_MAX), sat(rnd(im * y, 24), R_MIN, R_MAX)))
            for m in range(layers):
                vr, vi = v[m]
                for j in range(layers):
                    xr, xi = x[j]
                    re, im = tracking[m, j]
                    tracking[m, j] = (re - rnd(vr * xr + vi * xi, 12), im - rnd(vr * xi - vi * xr, 12))
            for j in range(layers):
                xr, xi = x[j]
                inverse[j] += rnd(xr * xr + xi * xi, 8)

        for m in range(layers):
            for n in range(m, layers):
                mr, mi = v[m]
                nr, ni = v[n]
                re, im = store[m, n]
                store[m, n] = (re - rnd(mr * nr + mi * ni, 12), im - rnd(mr * ni - mi * nr, 12))
        remaining.remove(pivot)

    perm = [level.layer for level in levels]
    for t, level in enumerate(levels):
        r_diag, v = vectors[t]
        row = [(0, 0)] * 8
        row[t] = (r_diag, 0)
        for u in range(t + 1, layers):
            row[u] = v[perm[u]]
        level.r = row
    return levels, (inverse if track else None)


def preprocess(desc, h, constants=None):
    """Context of one channel; raises PivotFailure."""
    hh = gram(desc, h)
    exp, g, w = normalize(desc, hh)
    levels, inverse = factorize(desc, g, w, track=True, number=1)
    factorizations = 1
    if desc.layers > 1:
        root = min(range(desc.layers), key=lambda j: (inverse[j], j))
        if levels[-1].layer != root:
            levels, _ = factorize(desc, g, w, held=root, number=2)
            factorizations = 2

    if constants is None:
        constants = job_constants(desc)
    s_job = constants.s_job
    c_job = constants.c_job
    if s_job.m == 0:
        scale_mant, scale_exp = 0, 0
    else:
        scale_mant, scale_exp = s_job.m, sat(s_job.x + 2 * exp, -128, 127)
    clip_dist = sat(rnd(c_job.m, -(c_job.x + 1 - 2 * exp)), 0, (1 << 24) - 1) if c_job.m else 0
    w_job = constants.w_job
    prior_w = sat(rnd(w_job.m, -(w_job.x + 9 - 2 * exp)), 0, PRIOR_W_MAX) if w_job.m else 0
    return Context(
        levels=levels,
        block_exp=exp,
        scale_mant=scale_mant,
        scale_exp=scale_exp,
        clip_dist=clip_dist,
        beta=desc.beta,
        prior_w=prior_w,
        gram=g,
        weights=w,
        inverse_diag=inverse,
        factorizations=factorizations,
        h=h,
    )

