#!/usr/bin/env python3
# Detection accuracy of the block against floating-point max-log

import argparse
import math
import os
import re
import resource
import struct
import subprocess
import sys
import time
from functools import lru_cache

# Keep BLAS on one thread: the matrices are small and the regression runs
# several tests side by side
for variable in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(variable, "1")

import numpy as np  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from kurmodel import descriptor as dsc  # noqa: E402
from kurmodel import floatref, linear, pam, preprocess, registers as reg, search, softout  # noqa: E402
from kurmodel.datapath import Datapath  # noqa: E402

ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
DEFAULT_TB = os.path.join(ROOT, "build", "tb", "obj", "kur_tb")

# Requirements' accuracy figures, each shown at one-sided 95 percent confidence
LLR_TOLERANCE = 2.0
LLR_FRACTION = 0.99
HARD_FRACTION = 0.999
CONFIDENCE = 0.95
NO_CAP = 65535

SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed", re.MULTILINE)
RESULTS = []


def report(name, passed, detail):
    RESULTS.append(passed)
    print(f"{'PASS' if passed else 'FAIL'} {name}: {detail}", flush=True)


# Binomial bound on a failure share
def binomial_cdf(failures, trials, probability):
    """P(X <= failures) for X ~ Binomial(trials, probability)."""
    if probability <= 0.0:
        return 1.0
    if probability >= 1.0:
        return 1.0 if failures >= trials else 0.0
    total = 0.0
    for count in range(failures + 1):
        total += math.exp(math.lgamma(trials + 1) - math.lgamma(count + 1) - math.lgamma(trials - count + 1)
                          + count * math.log(probability) + (trials - count) * math.log1p(-probability))
    return min(total, 1.0)


def failure_bound(failures, trials, confidence=CONFIDENCE):
    """One-sided upper Clopper-Pearson bound on the failure probability."""
    if trials <= 0 or failures >= trials:
        return 1.0
    low, high = failures / trials, 1.0
    for _ in range(100):
        middle = (low + high) / 2
        if binomial_cdf(failures, trials, middle) > 1.0 - confidence:
            low = middle
        else:
            high = middle
    return high


def trials_needed(fraction, confidence=CONFIDENCE):
    """Fewest trials without a failure that show the fraction at the confidence."""
    return math.ceil(math.log(1.0 - confidence) / math.log(fraction))


def claim(what, failures, trials, fraction):
    """Whether failures in trials show the fraction at CONFIDENCE, and a line that says so."""
    bound = failure_bound(failures, trials)
    return bound <= 1.0 - fraction, (
        f"{failures} of {trials} vectors {what}, at most {100 * bound:.4f}% at {100 * CONFIDENCE:g}% confidence "
        f"(need at most {100 * (1.0 - fraction):g}%, which takes {trials_needed(fraction)} vectors without one)")


# Case folder
def read_memory(folder):
    memory = {}
    with open(os.path.join(folder, "memory.txt")) as handle:
        for line in handle:
            if line.strip() and not line.startswith("#"):
                address, word = line.split()
                memory[int(address, 16)] = int(word, 16)
    return memory


def read_bytes(memory, address, count):
    data = bytearray()
    for base in range(address & ~31, address + count, 32):
        data += memory.get(base, 0).to_bytes(32, "little")
    offset = address & 31
    return bytes(data[offset : offset + count])


def read_expected_memory(folder):
    words = {}
    with open(os.path.join(folder, "expect_memory.txt")) as handle:
        for line in handle:
            if line.strip() and not line.startswith("#"):
                address, data, mask = (int(field, 16) for field in line.split())
                words[address] = (data, mask)
    return words


def read_rings(folder):
    """Ring bases and the job count from the register script."""
    writes = {}
    with open(os.path.join(folder, "script.txt")) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) == 3 and fields[0] == "write":
                writes[int(fields[1], 16)] = int(fields[2], 16)
    desc_base = writes[reg.DESC_BASE_LO] | writes.get(reg.DESC_BASE_HI, 0) << 32
    cpl_base = writes[reg.CPL_BASE_LO] | writes.get(reg.CPL_BASE_HI, 0) << 32
    return desc_base, cpl_base, writes[reg.DESC_TAIL]


def parse_descriptor(data):
    fields = struct.unpack("<HBBBBHIHHQIIIHBBHHHH", data[:48])
    (tag, flags, layers, antennas, tuple_size, mods, vectors, group, _, chan_base, chan_stride, n0, rho,
     llr_scale, llr_clip, _, base_budget, credit_limit, beta, pivot_threshold) = fields
    return dsc.Descriptor(
        tag=tag, direction=flags & 1, layers=layers, antennas=antennas, tuple_size=tuple_size,
        mods=[(mods >> (2 * k)) & 3 for k in range(8)], vectors=vectors, group=group, chan_base=chan_base,
        chan_stride=chan_stride, n0=n0, rho=rho, llr_scale=llr_scale, llr_clip=llr_clip,
        base_budget=base_budget, credit_limit=credit_limit, beta=beta, pivot_threshold=pivot_threshold,
    )


def signed16(value):
    return value - (1 << 16) if value & 0x8000 else value


def sample(word):
    return complex(signed16(word & 0xFFFF), signed16(word >> 16))


def read_channel(memory, desc, index):
    data = read_bytes(memory, desc.chan_base + index * desc.chan_stride, 32 * desc.antennas)
    h = np.zeros((desc.antennas, desc.layers), dtype=complex)
    for a in range(desc.antennas):
        for l in range(desc.layers):
            h[a, l] = sample(int.from_bytes(data[32 * a + 4 * l : 32 * a + 4 * l + 4], "little"))
    return h


def read_frames(folder):
    """Ingress frames in stream order, each a list of (tag, beats of 16 lanes)."""
    frames = []
    with open(os.path.join(folder, "ingress.txt")) as handle:
        for line in handle:
            fields = line.split()
            if not fields or fields[0].startswith("#") or fields[0] == "gap":
                continue
            if fields[0] == "reset":
                raise ValueError("ingress.txt holds a reset mark, which the accuracy check does not follow")
            user, data = int(fields[0], 16), int(fields[2], 16)
            lanes = [(data >> (32 * k)) & 0xFFFFFFFF for k in range(16)]
            if user & 0x100:
                frames.append((user & 0xFF, []))
            frames[-1][1].append(lanes)
    return frames


def read_egress(path):
    """Accepted egress beats as (user, last, keep, data bytes)."""
    beats = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if fields == ["reset"]:
                raise ValueError(f"{path}:{number}: reset in the egress log")
            if len(fields) != 4:
                raise ValueError(f"{path}:{number}: cannot parse '{line.strip()}'")
            beats.append((int(fields[0], 16), int(fields[1], 16), int(fields[2], 16),
                          int(fields[3], 16).to_bytes(32, "little")))
    return beats


# Floating-point exhaustive max-log, independent of the model
@lru_cache(maxsize=None)
def layer_points(mod):
    """PAM levels and Gray bits (most significant first) of one dimension, read only."""
    size = pam.pam_size(mod)
    width = size.bit_length() - 1
    levels = np.arange(size) * 2.0 - (size - 1)
    gray = np.arange(size) ^ (np.arange(size) >> 1)
    bits = (gray[:, None] >> np.arange(width - 1, -1, -1)[None, :]) & 1
    levels.flags.writeable = False
    bits.flags.writeable = False
    return levels, bits


@lru_cache(maxsize=None)
def symbol_bit_sets(mod):
    """For each symbol bit and value, the symbol indices (I index * M + Q index) that carry it."""
    size = pam.pam_size(mod)
    _, bits = layer_points(mod)
    index = np.arange(size * size)
    table = np.concatenate([bits[index // size], bits[index % size]], axis=1)
    sets = []
    for j in range(table.shape[1]):
        for value in (0, 1):
            symbols = np.flatnonzero(table[:, j] == value)
            symbols.flags.writeable = False
            sets.append((j, value, symbols))
    return tuple(sets)


def unit_scale(mod):
    size = pam.pam_size(mod)
    return np.sqrt(3.0 / (2.0 * (size * size - 1)))


def float_maxlog(h, y, mods):
    """ML symbol indices and per-bit metric minima of every vector of one channel.

    The metric is ||y - H D x||^2 in squared sample units. Returns indices
    (V x N x 2, I and Q PAM index per layer) and minima (V x B x 2, bit = 0
    and bit = 1, bits in layer order).
    """
    layers = h.shape[1]
    widths = [pam.pam_size(m).bit_length() - 1 for m in mods]

    # Put the widest layer in column 0, whose row is resolved per dimension
    leaf = int(np.argmax(widths))
    order = [leaf] + [l for l in range(layers) if l != leaf]
    g = h[:, order] * np.array([unit_scale(mods[l]) for l in order])[None, :]
    q, r = np.linalg.qr(g)
    phase = np.exp(1j * np.angle(np.diag(r)))
    r = np.conj(phase)[:, None] * r
    q = q * phase[None, :]
    z = y @ np.conj(q)

    # Candidates of the other layers
    grids = []
    for l in order[1:]:
        levels, _ = layer_points(mods[l])
        grids.append((levels[:, None] + 1j * levels[None, :]).ravel())
    if grids:
        mesh = np.meshgrid(*grids, indexing="ij")
        parents = np.stack([m.ravel() for m in mesh], axis=1)
        index_mesh = np.meshgrid(*[np.arange(len(g_)) for g_ in grids], indexing="ij")
        parent_index = np.stack([m.ravel() for m in index_mesh], axis=1)
    else:
        parents = np.zeros((1, 0), dtype=complex)
        parent_index = np.zeros((1, 0), dtype=int)
    # Small axes lead, so that reductions over them are elementwise
    residual = z.T[1:, :, None] - (r[1:, 1:] @ parents.T)[:, None, :]
    parent_metric = np.sum(residual.real ** 2 + residual.imag ** 2, axis=0)
    a = z[:, 0][:, None] - (parents @ r[0, 1:])[None, :]

    # Leaf layer per dimension
    levels, leaf_bits = layer_points(mods[leaf])
    cost_i = (a.real[None, :, :] - r[0, 0].real * levels[:, None, None]) ** 2
    cost_q = (a.imag[None, :, :] - r[0, 0].real * levels[:, None, None]) ** 2
    min_i = cost_i.min(axis=0)
    min_q = cost_q.min(axis=0)
    best = parent_metric + min_i + min_q

    vectors = y.shape[0]
    rows = np.arange(vectors)
    winner = best.argmin(axis=1)
    indices = np.zeros((vectors, layers, 2), dtype=int)
    indices[:, leaf, 0] = cost_i[:, rows, winner].argmin(axis=0)
    indices[:, leaf, 1] = cost_q[:, rows, winner].argmin(axis=0)
    for column, l in enumerate(order[1:]):
        size = pam.pam_size(mods[l])
        flat = parent_index[winner, column]
        indices[:, l, 0] = flat // size
        indices[:, l, 1] = flat % size

    # Per-bit minima, layer by layer
    offsets = np.concatenate([[0], np.cumsum([2 * w for w in widths])])
    minima = np.zeros((vectors, offsets[-1], 2))
    width = widths[leaf]

    # Best metric through each leaf level; rounding is monotonic, so the
    # least of these over a bit's levels equals the minimum taken the long way
    through_i = (parent_metric[None, :, :] + cost_i + min_q[None, :, :]).min(axis=2)
    through_q = ((parent_metric + min_i)[None, :, :] + cost_q).min(axis=2)
    for b in range(width):
        for value in (0, 1):
            chosen = leaf_bits[:, b] == value
            minima[:, offsets[leaf] + b, value] = through_i[chosen].min(axis=0)
            minima[:, offsets[leaf] + width + b, value] = through_q[chosen].min(axis=0)
    shape = [vectors] + [pam.pam_size(mods[l]) ** 2 for l in order[1:]]
    for column, l in enumerate(order[1:]):
        others = tuple(axis + 1 for axis in range(len(order) - 1) if axis != column)
        per_symbol = best.reshape(shape).min(axis=others) if others else best
        for j, value, symbols in symbol_bit_sets(mods[l]):
            minima[:, offsets[l] + j, value] = per_symbol[:, symbols].min(axis=1)
    return indices, minima


def float_metric(h, y, mods, indices):
    """||y - H D x||^2 of given symbol indices (V x N x 2)."""
    x = np.zeros(indices.shape[:2], dtype=complex)
    for l, mod in enumerate(mods):
        size = pam.pam_size(mod)
        values = 2.0 * indices[:, l, :] - (size - 1)
        x[:, l] = (values[:, 0] + 1j * values[:, 1]) * unit_scale(mod)
    error = y - x @ h.T
    return np.sum(error.real ** 2 + error.imag ** 2, axis=1)


# Fixed-point exhaustive search in the engine's integer metric
def fixed_exhaustive(ctx, z):
    """ML metric, hypothesis and counter minima over every leaf.

    z is V x L x 2 (int64, tree order). Returns (metric V, leaf indices
    V x L x 2 in tree order, minima V x B x 2 in the record's bit order,
    number of minimal leaves V).
    """
    levels = ctx.levels
    vectors = z.shape[0]
    sizes = [pam.pam_size(mod) for mod in ctx.mods]
    slicing = [min(max(e, 0), rd) for e, rd in zip(ctx.eraw, ctx.rd)]
    weights = [rd * (rd - e) for rd, e in zip(ctx.rd, slicing)]

    def costs(a, level):
        size = sizes[level]
        values = np.arange(size, dtype=np.int64) * 2 - (size - 1)
        d = a[None, :, :] - ctx.rd[level] * values[:, None, None]
        top = weights[level] * ((size - 1) ** 2 - values * values)
        d *= d
        d += top[:, None, None]
        d >>= 16
        return d

    # Residuals are level x (re, im) x vector x candidate
    metric = np.zeros((vectors, 1), dtype=np.int64)
    residual = np.transpose(z, (1, 2, 0))[:, :, :, None].copy()
    chosen = np.zeros((1, levels, 2), dtype=np.int64)
    for level in range(levels - 1, 0, -1):
        size = sizes[level]
        count = metric.shape[1]
        cost_i = np.moveaxis(costs(residual[level, 0], level), 0, -1)
        cost_q = np.moveaxis(costs(residual[level, 1], level), 0, -1)
        metric = (metric[:, :, None, None] + cost_i[:, :, :, None] + cost_q[:, :, None, :]).reshape(vectors, -1)
        index_i = np.tile(np.repeat(np.arange(size), size), count)
        index_q = np.tile(np.tile(np.arange(size), size), count)
        x_re = 2 * index_i - (size - 1)
        x_im = 2 * index_q - (size - 1)
        residual = np.repeat(residual[:level], size * size, axis=3)
        chosen = np.repeat(chosen, size * size, axis=0)
        chosen[:, level, 0] = index_i
        chosen[:, level, 1] = index_q
        for k in range(level):
            r_re, r_im = ctx.rc[k][level]
            residual[k, 0] -= r_re * x_re - r_im * x_im
            residual[k, 1] -= r_re * x_im + r_im * x_re

    cost_i = costs(residual[0, 0], 0)
    cost_q = costs(residual[0, 1], 0)
    min_i = cost_i.min(axis=0)
    min_q = cost_q.min(axis=0)
    best = metric + min_i + min_q
    ml = best.min(axis=1)

    rows = np.arange(vectors)
    winner = best.argmin(axis=1)
    leaf = chosen[winner].copy()
    leaf[:, 0, 0] = cost_i[:, rows, winner].argmin(axis=0)
    leaf[:, 0, 1] = cost_q[:, rows, winner].argmin(axis=0)
    ties = ((best == ml[:, None]) * ((cost_i == min_i[None]).sum(axis=0)
                                     * (cost_q == min_q[None]).sum(axis=0))).sum(axis=1)

    widths = [size.bit_length() - 1 for size in sizes]
    minima = np.zeros((vectors, sum(2 * w for w in widths), 2), dtype=np.int64)
    _, leaf_bits = layer_points(ctx.mods[0])
    through_i = (metric[None, :, :] + cost_i + min_q[None, :, :]).min(axis=2)
    through_q = (metric[None, :, :] + min_i[None, :, :] + cost_q).min(axis=2)
    for b in range(widths[0]):
        for value in (0, 1):
            mask = leaf_bits[:, b] == value
            minima[:, b, value] = through_i[mask].min(axis=0)
            minima[:, widths[0] + b, value] = through_q[mask].min(axis=0)
    offset = 2 * widths[0]
    shape = [vectors] + [sizes[level] ** 2 for level in range(levels - 1, 0, -1)]
    for level in range(1, levels):
        column = levels - 1 - level
        others = tuple(axis + 1 for axis in range(levels - 1) if axis != column)
        per_symbol = best.reshape(shape).min(axis=others) if others else best
        for j, value, symbols in symbol_bit_sets(ctx.mods[level]):
            minima[:, offset + j, value] = per_symbol[:, symbols].min(axis=1)
        offset += 2 * widths[level]
    return ml, leaf, minima, ties


def tree_bits(ctx, leaf):
    """Hypothesis bits of leaf indices (tree order) in the record's bit order."""
    bits = []
    for level, mod in enumerate(ctx.mods):
        _, table = layer_points(mod)
        bits.append(table[leaf[:, level, 0]])
        bits.append(table[leaf[:, level, 1]])
    return np.concatenate(bits, axis=1)


def to_layer_order(values, ctx, mods):
    """Columns from tree order (leaf first) to the egress's layer order."""
    widths = [dsc.BITS_PER_SYMBOL[m] for m in mods]
    offsets = np.concatenate([[0], np.cumsum(widths)])
    out = np.zeros_like(values)
    entry = 0
    for layer in ctx.layers:
        out[:, offsets[layer] : offsets[layer] + widths[layer]] = values[:, entry : entry + widths[layer]]
        entry += widths[layer]
    return out


# Mismatch classification
def exact_chain(desc, h, y, context):
    """Floating-point R, b, z and regularization weights in the model's units.

    Everything is normalized by the model's block exponent and permuted into
    its tree order, so that each can stand in for the model's value.
    """
    mods = desc.layer_mods()
    perm = context.perm
    scale = np.array([unit_scale(mods[l]) for l in perm])
    norm = 2.0 ** (-2 * context.block_exp)
    hp = h[:, perm] * scale[None, :]
    gram = (hp.conj().T @ hp + desc.rho / 256 * np.diag(scale ** 2)) * norm
    r = np.linalg.cholesky(gram).conj().T
    b = (hp.conj().T @ y) * norm
    z = np.linalg.solve(r.conj().T, b)
    w = desc.rho / 256 * scale ** 2 * norm
    return r, b, z, w


def forward(r, b, inverse):
    z = np.zeros_like(b)
    for t in range(len(b)):
        z[t] = (b[t] - np.conj(r[:t, t]) @ z[:t]) * inverse[t]
    return z


def tree_metric(r, z, w, x, xmax2):
    """||z - R x||^2 + sum w (xmax^2 - |x|^2), unfloored, normalized units."""
    error = z - r @ x
    return float(np.sum(np.abs(error) ** 2) + np.sum(w * (xmax2 - np.abs(x) ** 2)))


def classify(desc, h, y, context, ctx, z_fixed, fixed_leaf, float_indices):
    """Cause of one vector's difference from floating-point ML."""
    mods = desc.layer_mods()
    perm = context.perm
    levels = len(perm)
    unit = 2.0 ** (2 * context.block_exp - 16)

    # Both hypotheses as tree-order integer symbols
    def tree_symbols(per_layer):
        x = np.zeros(levels, dtype=complex)
        for t, l in enumerate(perm):
            size = pam.pam_size(mods[l])
            x[t] = complex(2 * per_layer[l][0] - (size - 1), 2 * per_layer[l][1] - (size - 1))
        return x

    fixed_layers = {perm[t]: fixed_leaf[t] for t in range(levels)}
    x_fixed = tree_symbols(fixed_layers)
    x_float = tree_symbols({l: float_indices[l] for l in range(levels)})
    fixed_indices = np.array([[fixed_layers[l] for l in range(levels)]])
    float_gap = float(float_metric(h, y[None, :], mods, fixed_indices)[0]
                      - float_metric(h, y[None, :], mods, float_indices[None, :, :])[0])
    if float_gap <= unit:
        return "tie", float_gap / unit, {}

    # Model values in real units
    xmax2 = np.array([2.0 * (pam.pam_size(mods[l]) - 1) ** 2 for l in perm])
    r_model = np.zeros((levels, levels), dtype=complex)
    for t, level in enumerate(context.levels):
        for u in range(t, levels):
            r_model[t, u] = complex(*level.r[u]) / 2**16
    inverse_model = np.array([level.inv_r / 2**16 for level in context.levels])
    z_model = np.array([complex(*z_fixed[t]) for t in range(levels)]) / 2**16
    slicing = [min(max(e, 0), rd) for e, rd in zip(ctx.eraw, ctx.rd)]
    w_model = np.array([rd * (rd - e) for rd, e in zip(ctx.rd, slicing)]) / 2.0**32
    r_exact, b_exact, z_exact, w_exact = exact_chain(desc, h, y, context)

    def gap(r, z, w):
        return tree_metric(r, z, w, x_fixed, xmax2) - tree_metric(r, z, w, x_float, xmax2)

    exact = gap(r_exact, z_exact, w_exact)
    inverse_error = inverse_model * np.real(np.diag(r_model)) - 1.0
    z_rest = z_model - forward(r_model, b_exact, inverse_model)
    floored = int(fixed_metric(ctx, z_fixed, x_fixed, perm, mods)) - int(fixed_metric(ctx, z_fixed, x_float, perm, mods))
    unfloored = gap(r_model, z_model, w_model) * 2**16
    shifts = {
        "R": gap(r_model, forward(r_model, b_exact, 1.0 / np.real(np.diag(r_model))), w_exact) - exact,
        "1/r_ii": gap(r_exact, forward(r_exact, b_exact, (1.0 + inverse_error) / np.real(np.diag(r_exact))),
                      w_exact) - exact,
        "z": gap(r_exact, z_exact + z_rest, w_exact) - exact,
        "regularization correction": gap(r_exact, z_exact, w_model) - exact,
        "cost rounding": (floored - unfloored) / 2**16,
    }
    cause = min(shifts, key=shifts.get)
    if saturated(context, z_fixed):
        cause = "block exponent"
    return cause, float_gap / unit, {name: value * 2**16 for name, value in shifts.items()}


def fixed_metric(ctx, z_fixed, x, perm, mods):
    """Engine metric of one tree-order symbol vector, with its floors."""
    levels = len(perm)
    slicing = [min(max(e, 0), rd) for e, rd in zip(ctx.eraw, ctx.rd)]
    total = 0
    for t in range(levels):
        size = pam.pam_size(ctx.mods[t])
        a_re, a_im = int(z_fixed[t][0]), int(z_fixed[t][1])
        for u in range(t + 1, levels):
            r_re, r_im = ctx.rc[t][u]
            a_re -= int(r_re * x[u].real - r_im * x[u].imag)
            a_im -= int(r_re * x[u].imag + r_im * x[u].real)
        weight = ctx.rd[t] * (ctx.rd[t] - slicing[t])
        for a, value in ((a_re, int(x[t].real)), (a_im, int(x[t].imag))):
            d = a - ctx.rd[t] * value
            total += (d * d + weight * ((size - 1) ** 2 - value * value)) >> 16
    return total


def saturated(context, z_fixed):
    """A preprocessing or solver value at its limit, which the block exponent sets."""
    values = [v for level in context.levels for pair in level.r if pair for v in pair]
    if any(v in (preprocess.R_MIN, preprocess.R_MAX) for v in values):
        return True
    if any(v in (linear.Z_MIN, linear.Z_MAX) for pair in z_fixed for v in pair):
        return True
    return any(re == preprocess.G_MAX for (re, _) in context.gram.values())


# Run
def run_simulation(tb, folder, log):
    # Name the coverage file, because runs side by side would share the default one
    coverage = os.environ.get("KUR_COVERAGE_FILE") or os.path.splitext(log)[0] + "_coverage.dat"
    command = [tb, f"+case={folder}", f"+egress_log={log}", f"+verilator+coverage+file+{coverage}"]
    print("simulation: " + " ".join(command), flush=True)
    started = time.monotonic()
    process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               errors="replace")
    tally = None
    for line in process.stdout:
        match = SUMMARY.search(line)
        if match:
            tally = (int(match.group(1)), int(match.group(2)))
            line = "testbench: " + line
        print(line, end="", flush=True)
    code = process.wait()
    seconds = time.monotonic() - started
    cpu = resource.getrusage(resource.RUSAGE_CHILDREN).ru_utime
    passed = code == 0 and tally is not None and tally[1] == 0 and tally[0] > 0
    report("testbench run", passed,
           f"exit code {code}, testbench tally {tally[0] if tally else '-'} passed, "
           f"{tally[1] if tally else '-'} failed (egress, records and counters bit-exact against the model), "
           f"{seconds:.0f} s")
    return passed, (seconds, cpu)


def self_check(desc, h, y, context, engine_ctx, z_fixed, ml, leaf, minima, indices, float_minima):
    """This script's two exhaustive searches against the model's own, on one vector."""
    best, hyp, clipped, unique = search.exhaustive_record([tuple(v) for v in z_fixed], engine_ctx)
    mine_hyp = tree_bits(engine_ctx, leaf[None, 0])[0]
    mine_clipped = [min(engine_ctx.clip, int(minima[0, j, 1 - mine_hyp[j]]) - int(ml[0]))
                    for j in range(len(mine_hyp))]
    fixed_ok = best == int(ml[0]) and mine_clipped == clipped and (not unique or list(mine_hyp) == hyp)

    mods = desc.layer_mods()
    points = [pam.float_points(m)[0] for m in mods]
    labels = [pam.float_points(m)[1] for m in mods]
    weights = [pam.unit_energy_scale(m) for m in mods]
    reference = floatref.ExhaustiveMaxLog(h, points, labels, weights=weights)
    _, _, their_minima = reference.detect(y)
    float_ok = np.allclose(their_minima - their_minima.min(), float_minima - float_minima.min(), rtol=1e-9,
                           atol=1e-6 * max(1.0, float(np.abs(their_minima).max())))
    return fixed_ok and float_ok


def check(folder, log, sim_seconds, self_checks):
    started = time.monotonic()
    started_cpu = time.process_time()
    memory = read_memory(folder)
    expected = read_expected_memory(folder)
    desc_base, cpl_base, jobs = read_rings(folder)
    frames = read_frames(folder)
    beats = read_egress(log)
    datapath = Datapath()

    llr_errors = []
    llr_vectors_out = 0
    hard_equal = 0
    model_hard_equal = 0
    zero_vectors = 0
    invariant_hard = []
    invariant_bytes = []
    inside_clip = []
    mismatches = []
    capped_jobs = []
    structure = []
    self_ok = True
    self_done = 0
    total_vectors = 0
    total_nodes = 0
    beat_cursor = 0
    describe = None

    for job in range(jobs):
        desc = parse_descriptor(read_bytes(memory, desc_base + 64 * job, 64))
        mods = desc.layer_mods()
        bits = desc.bits_per_vector()
        per_vector = -(-bits // 32)
        in_beats = -(-desc.antennas // 16)
        n0 = desc.n0 / 256
        scale = desc.llr_scale / 256
        describe = (f"{desc.layers} layers {'/'.join(['QPSK', '16-QAM', '64-QAM', '256-QAM'][m] for m in mods)}, "
                    f"{desc.antennas} antennas, T={desc.tuple_size}, base budget {desc.base_budget}, "
                    f"credit {desc.credit_limit}, N0 {n0:g}, rho {desc.rho / 256:g}, LLR scale {scale:g} per nat, "
                    f"clip {desc.llr_clip}")
        if desc.tuple_size != 16 or desc.base_budget != NO_CAP or desc.credit_limit != 0 or not desc.uplink:
            structure.append(f"job {job}: not an uplink job with T = 16 and no cap")

        # Completion record, compared bit-exact by the testbench in the same run
        data, mask = expected.get(cpl_base + 32 * job, (0, 0))
        record = data.to_bytes(32, "little")
        code, emitted, nodes = record[6], int.from_bytes(record[12:16], "little"), int.from_bytes(record[16:20], "little")
        if mask != (1 << 256) - 1 or code != dsc.CODE_OK or emitted != desc.vectors:
            structure.append(f"job {job}: record code {code}, emitted {emitted} of {desc.vectors}")
        if nodes >= NO_CAP:
            capped_jobs.append(job)
        total_nodes += nodes

        # Stimulus and egress of the job
        tag, frame = frames[job]
        if tag != job & 0xFF or len(frame) != desc.vectors * in_beats:
            structure.append(f"job {job}: ingress frame tag {tag}, {len(frame)} beats")
            continue
        job_beats = beats[beat_cursor : beat_cursor + desc.vectors * per_vector]
        beat_cursor += desc.vectors * per_vector
        if len(job_beats) != desc.vectors * per_vector or job_beats[-1][1] != 1 or any(b[0] for b in job_beats):
            structure.append(f"job {job}: egress frame short or with an error beat")
            continue
        llr_bytes = np.zeros((desc.vectors, bits), dtype=np.int64)
        for v in range(desc.vectors):
            raw = b"".join(beat[3] for beat in job_beats[v * per_vector : (v + 1) * per_vector])
            llr_bytes[v] = np.frombuffer(raw[:bits], dtype=np.int8)

        for c in range(desc.channels()):
            first = c * desc.group
            count = min(desc.group, desc.vectors - first)
            h = read_channel(memory, desc, c)
            y = np.zeros((count, desc.antennas), dtype=complex)
            for v in range(count):
                lanes = sum(frame[(first + v) * in_beats : (first + v + 1) * in_beats], [])
                y[v] = [sample(lanes[a]) for a in range(desc.antennas)]
            rtl = llr_bytes[first : first + count]

            # Floating-point max-log under the job's scale and clip
            indices, minima = float_maxlog(h, y, mods)
            float_llr = np.clip((minima[:, :, 1] - minima[:, :, 0]) / n0 * scale, -desc.llr_clip, desc.llr_clip)
            float_hard = (minima[:, :, 1] < minima[:, :, 0]).astype(int)
            llr_errors.append(np.abs(rtl - float_llr).ravel())
            llr_vectors_out += int(np.sum(np.any(np.abs(rtl - float_llr) > LLR_TOLERANCE, axis=1)))
            inside_clip.append((np.abs(float_llr) < desc.llr_clip).ravel())

            # Fixed-point exhaustive search on the model's context and z
            context = datapath.preprocess(desc, h)
            engine_ctx = context.engine
            z_fixed = np.array([linear.forward(context, linear.matched_filter(context, desc, y[v]))[: desc.layers]
                                for v in range(count)], dtype=np.int64)
            ml, leaf, fixed_minima, ties = fixed_exhaustive(engine_ctx, z_fixed)
            hyp_tree = tree_bits(engine_ctx, leaf)
            counter = fixed_minima[np.arange(count)[:, None], np.arange(bits)[None, :], 1 - hyp_tree]
            diff = np.minimum(counter - ml[:, None], engine_ctx.clip)
            exhaustive_bytes = np.array([[softout.llr_byte(int(hyp_tree[v, j]), 1, int(diff[v, j]), context.scale_mant,
                                                            context.scale_exp, desc.llr_clip) for j in range(bits)]
                                         for v in range(count)], dtype=np.int64)
            exhaustive_bytes = to_layer_order(np.where(exhaustive_bytes > 127, exhaustive_bytes - 256, exhaustive_bytes),
                                              engine_ctx, mods)
            fixed_hard = to_layer_order(hyp_tree, engine_ctx, mods)

            if self_done < self_checks:
                ok = self_check(desc, h, y[0], context, engine_ctx, z_fixed[0], ml, leaf, fixed_minima, indices,
                                minima[0])
                self_ok &= ok
                self_done += 1

            decided = rtl != 0
            rtl_hard = (rtl < 0).astype(int)
            for v in range(count):
                vector = first + v
                total_vectors += 1
                equal = bool(np.all(rtl_hard[v][decided[v]] == float_hard[v][decided[v]]))
                hard_equal += int(equal)
                model_hard_equal += int(np.array_equal(fixed_hard[v], float_hard[v]))
                zero_vectors += int(not decided[v].all())
                if not np.all(rtl_hard[v][decided[v]] == fixed_hard[v][decided[v]]):
                    invariant_hard.append((job, vector))
                if not np.array_equal(rtl[v], exhaustive_bytes[v]):
                    invariant_bytes.append((job, vector))
                if not np.array_equal(fixed_hard[v], float_hard[v]):
                    cause, gap, shifts = classify(desc, h, y[v], context, engine_ctx, z_fixed[v], leaf[v],
                                                  indices[v])
                    differing = np.flatnonzero(fixed_hard[v] != float_hard[v])
                    symbols = {"float ML": indices[v].tolist(),
                               "hypothesis": [leaf[v][engine_ctx.layers.index(l)].tolist() for l in range(desc.layers)],
                               "bits": differing.tolist(), "egress LLRs": rtl[v][differing].tolist(), "channel": c,
                               "float gap in LLR LSB": round(gap * 2.0 ** (2 * context.block_exp - 16) / n0 * scale, 4)}
                    mismatches.append((job, vector, equal, cause, gap, shifts, int(ties[v]), symbols))
        print(f"check: job {job + 1} of {jobs}, {total_vectors} vectors", flush=True)

    if beat_cursor != len(beats):
        structure.append(f"{len(beats) - beat_cursor} egress beats past the last job")
    check_seconds = time.monotonic() - started
    check_cpu = time.process_time() - started_cpu

    # Figures
    errors = np.concatenate(llr_errors) if llr_errors else np.zeros(0)
    within = float(np.mean(errors <= LLR_TOLERANCE)) if errors.size else 0.0
    hard = hard_equal / total_vectors if total_vectors else 0.0
    print(f"point: {describe}")
    report("stimulus and egress read", not structure and total_vectors > 0 and self_ok,
           f"{jobs} jobs, {total_vectors} vectors, {len(beats)} egress beats"
           + ("" if self_ok else "; this script's exhaustive searches disagree with the model's on a sample vector")
           + ("; " + "; ".join(structure[:5]) if structure else ""))
    report("no vector at its cap", not capped_jobs and total_vectors > 0,
           f"{total_nodes} nodes in all, {total_nodes / max(total_vectors, 1):.1f} a vector; every job's node count "
           f"(completion record) is below the cap of {NO_CAP}, so no vector reached it"
           if not capped_jobs else f"jobs {capped_jobs[:10]} used {NO_CAP} nodes or more, a vector may have reached its cap")
    # Vectors are the trials of the bounds: the LLRs of one vector are not independent
    llr_shown, llr_bound = claim("with an LLR beyond 2 LSB", llr_vectors_out, total_vectors, LLR_FRACTION)
    report("LLRs within 2 LSB of floating-point max-log", within >= LLR_FRACTION and llr_shown,
           f"{100 * within:.3f}% of {errors.size} LLRs (need {100 * LLR_FRACTION:g}%), largest error "
           f"{errors.max() if errors.size else 0:.2f} LSB, mean {errors.mean() if errors.size else 0:.3f} LSB, "
           f"{100 * float(np.mean(np.concatenate(inside_clip))) if inside_clip else 0:.1f}% of float LLRs inside "
           f"the clip; {llr_bound}")
    hypothesis = model_hard_equal / total_vectors if total_vectors else 0.0
    hard_differing = total_vectors - min(hard_equal, model_hard_equal)
    hard_shown, hard_bound = claim("with a hard decision unlike float ML", hard_differing, total_vectors,
                                   HARD_FRACTION)
    report("hard decisions equal to floating-point ML",
           hard >= HARD_FRACTION and hypothesis >= HARD_FRACTION and hard_shown,
           f"hypothesis on every bit {model_hard_equal} of {total_vectors} vectors ({100 * hypothesis:.3f}%, need "
           f"{100 * HARD_FRACTION:g}%); egress signs on every bit with a non-zero LLR {hard_equal} "
           f"({100 * hard:.3f}%); {zero_vectors} vectors carry a zero LLR, whose sign the egress does not give; "
           f"{hard_bound}")
    report("hard decisions equal to fixed-point exhaustive ML", not invariant_hard and total_vectors > 0,
           f"{total_vectors - len(invariant_hard)} of {total_vectors} vectors"
           + (f"; differing: {invariant_hard[:10]}" if invariant_hard else ""))
    report("LLRs equal to fixed-point exhaustive clipped max-log", not invariant_bytes and total_vectors > 0,
           f"{total_vectors - len(invariant_bytes)} of {total_vectors} vectors"
           + (f"; differing: {invariant_bytes[:10]}" if invariant_bytes else ""))

    # Vectors whose fixed-point ML differs from floating-point ML
    causes = {}
    for job, vector, equal, cause, gap, shifts, ties, symbols in mismatches:
        causes[cause] = causes.get(cause, 0) + 1
        detail = ", ".join(f"{name} {value:+.1f}" for name, value in shifts.items())
        print(f"mismatch: job {job} vector {vector}: {cause}, float metric gap {gap:.2f} metric LSB"
              + (f", minimal leaves {ties}" if ties > 1 else "")
              + ("" if equal else ", seen on the egress")
              + (f"; shifts of the metric gap in LSB: {detail}" if detail else ""))
        print("  " + "; ".join(f"{name} {value}" for name, value in symbols.items()))
    print("mismatch causes: " + (", ".join(f"{name} {count}" for name, count in sorted(causes.items())) or "none"))
    print(f"time: simulation {sim_seconds[0]:.0f} s ({sim_seconds[1]:.0f} s of processor time), check "
          f"{check_seconds:.0f} s ({check_cpu:.0f} s), "
          f"{total_vectors} vectors, {total_nodes / max(total_vectors, 1):.1f} nodes a vector")


def main():
    parser = argparse.ArgumentParser(description="Run an accuracy case and check its egress against float max-log")
    parser.add_argument("case", help="case folder written by gen_case.py")
    parser.add_argument("--tb", default=DEFAULT_TB, help="testbench binary")
    parser.add_argument("--log", help="egress log (default: egress_seen.txt in the case folder)")
    parser.add_argument("--no-sim", action="store_true", help="check an existing egress log")
    parser.add_argument("--self-checks", type=int, default=3,
                        help="vectors on which this script's searches are compared with the model's")
    args = parser.parse_args()
    log = args.log or os.path.join(args.case, "egress_seen.txt")

    sim_seconds = (0.0, 0.0)
    if args.no_sim:
        print(f"simulation left out, checking {log}")
        report("testbench run", False, "not run in this invocation (--no-sim), so the egress is not known bit-exact")
    else:
        if os.path.exists(log):
            os.remove(log)
        passed, sim_seconds = run_simulation(args.tb, args.case, log)
        if not passed:
            print(f"{sum(RESULTS)} passed, {len(RESULTS) - sum(RESULTS)} failed")
            return 1
    try:
        check(args.case, log, sim_seconds, args.self_checks)
    except (OSError, ValueError, KeyError, IndexError) as error:
        report("accuracy check", False, f"could not run: {error}")
    passed = sum(RESULTS)
    print(f"{passed} passed, {len(RESULTS) - passed} failed")
    return 0 if passed == len(RESULTS) else 1


if __name__ == "__main__":
    sys.exit(main())
