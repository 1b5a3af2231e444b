# Matched filter, solver and precoder

import numpy as np

from .preprocess import D_SCALE, rnd, sat

B_MIN, B_MAX = -(1 << 31), (1 << 31) - 1
Q_MIN, Q_MAX = -(1 << 26), (1 << 26) - 1
Z_MIN, Z_MAX = -(1 << 23), (1 << 23) - 1
X_MIN, X_MAX = -(1 << 15), (1 << 15) - 1
MAX_LEVELS = 8


def _sample(value):
    return int(value.real), int(value.imag)


def _columns(context, antennas):
    """Integer I and Q of the channel columns in tree order, kept on the context."""
    cached = context.columns
    if cached is None or cached[0] != antennas:
        perm = [level.layer for level in context.levels]
        h = np.asarray(context.h)[:antennas, perm]
        cached = context.columns = (antennas, h.real.T.astype(np.int64), h.imag.T.astype(np.int64))
    return cached[1], cached[2]


def matched_filter(context, desc, y):
    """b in tree order (Q16.16 pairs), levels at or above N zero."""
    exp = context.block_exp
    h_re, h_im = _columns(context, desc.antennas)
    y = np.asarray(y[: desc.antennas])
    y_re = y.real.astype(np.int64)
    y_im = y.imag.astype(np.int64)

    # Exact in 64 bits: at most 32 products of two 16-bit samples a term
    sums_re = (h_re @ y_re + h_im @ y_im).tolist()
    sums_im = (h_re @ y_im - h_im @ y_re).tolist()
    out = [(0, 0)] * MAX_LEVELS
    for t, level in enumerate(context.levels):
        scale = D_SCALE[desc.mods[level.layer]]
        out[t] = (sat(rnd(scale * sums_re[t], 2 * exp), B_MIN, B_MAX), sat(rnd(scale * sums_im[t], 2 * exp), B_MIN, B_MAX))
    return out


def forward(context, b):
    """z = R^-H b, level by level from the leaf (Q8.16 pairs)."""
    levels = context.levels
    z = [(0, 0)] * MAX_LEVELS
    for t in range(len(levels)):
        re = b[t][0] << 16
        im = b[t][1] << 16
        for m in range(t):
            rr, ri = levels[m].r[t]
            zr, zi = z[m]
            re -= rr * zr + ri * zi
            im -= rr * zi - ri * zr
        q_re = sat(rnd(re, 16), Q_MIN, Q_MAX)
        q_im = sat(rnd(im, 16), Q_MIN, Q_MAX)
        inv = levels[t].inv_r
        z[t] = (sat(rnd(q_re * inv, 16), Z_MIN, Z_MAX), sat(rnd(q_im * inv, 16), Z_MIN, Z_MAX))
    return z


def backward(context, u):
    """w = R^-1 u, level by level from the root (Q8.16 pairs)."""
    levels = context.levels
    count = len(levels)
    w = [(0, 0)] * MAX_LEVELS
    for t in range(count - 1, -1, -1):
        re = u[t][0] << 16
        im = u[t][1] << 16
        for m in range(t + 1, count):
            rr, ri = levels[t].r[m]
            wr, wi = w[m]
            re -= rr * wr - ri * wi
            im -= rr * wi + ri * wr
        q_re = sat(rnd(re, 16), Q_MIN, Q_MAX)
        q_im = sat(rnd(im, 16), Q_MIN, Q_MAX)
        inv = levels[t].inv_r
        w[t] = (sat(rnd(q_re * inv, 16), Z_MIN, Z_MAX), sat(rnd(q_im * inv, 16), Z_MIN, Z_MAX))
    return w


def precoder_input(context, s):
    """Layer symbols into tree order, scaled down by 8."""
    v = [(0, 0)] * MAX_LEVELS
    for t, level in enumerate(context.levels):
        re, im = _sample(s[level.layer])
        v[t] = (rnd(re, 3), rnd(im, 3))
    return v


def precode(context, desc, s):
    """Antenna samples of one downlink vector and its saturated count.

    Returns (samples, saturated, (v, u, w)) with the solver values kept for
    unit vectors.
    """
    v = precoder_input(context, s)
    u = forward(context, v)
    w = backward(context, u)
    shift = 2 * context.block_exp - 4
    h_re, h_im = _columns(context, desc.antennas)
    count = len(context.levels)
    w_re = np.array([w[t][0] for t in range(count)], dtype=np.int64)
    w_im = np.array([w[t][1] for t in range(count)], dtype=np.int64)

    # Exact in 64 bits: at most 8 products of a 16-bit sample and a 24-bit w a term
    sums_re = (w_re @ h_re - w_im @ h_im).tolist()
    sums_im = (w_im @ h_re + w_re @ h_im).tolist()
    out = []
    saturated = 0
    for a in range(desc.antennas):
        x_re = rnd(desc.beta * sums_re[a], shift)
        x_im = rnd(desc.beta * sums_im[a], shift)
        clamped_re = sat(x_re, X_MIN, X_MAX)
        clamped_im = sat(x_im, X_MIN, X_MAX)
        saturated += int(clamped_re != x_re or clamped_im != x_im)
        out.append(complex(clamped_re, clamped_im))
    return out, saturated, (v, u, w)
