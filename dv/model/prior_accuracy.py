#!/usr/bin/env python3
# A priori detection accuracy against floating-point max-log MAP

import argparse
import dataclasses
import inspect
import itertools
import os
import sys
import time
from multiprocessing import Pool
from types import SimpleNamespace

# Keep BLAS on one thread: the matrices are small and the workers run side by side
for variable in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(variable, "1")

import numpy as np  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from kurmodel import floatref, linear, pam, preprocess  # noqa: E402
from kurmodel.datapath import Datapath  # noqa: E402
from kurmodel.descriptor import BITS_PER_SYMBOL, QAM16, QAM64, QAM256, QPSK, Descriptor  # noqa: E402

# Specification's figures
LLR_TOLERANCE = 2.0
LLR_FRACTION = 0.99
HARD_FRACTION = 0.999
PRIOR_INFORMATION = 0.5
NO_CAP = 65535

# Fixed-point limits of the a priori mode
WIDENING_MAX = (1 << 24) - 1
WEIGHT_MAX = (1 << 32) - 1
DIFF_LIMIT = 1 << 25
SCALE_SHIFT = 31

# Operating points of the release accuracy runs
POINTS = (
    ("4-layer 16-QAM", (QAM16,) * 4, (3.0, 8.0)),
    ("3-layer 64-QAM", (QAM64,) * 3, (8.0, 14.0)),
)
ANTENNAS = 8
N0 = 400
LLR_SCALE = 8 * 256
LLR_CLIP = 127
TUPLE = 16
VECTORS_PER_CHANNEL = 8
MODES = ("extrinsic", "posterior")

RESULTS = []


def report(name, passed, detail):
    RESULTS.append(passed)
    print(f"{'PASS' if passed else 'FAIL'} {name}: {detail}", flush=True)


# Integer helpers of the preprocessing chapter
def rnd(x, s):
    if s > 0:
        return (x + (1 << (s - 1))) >> s
    return x << (-s)


def sat(x, low, high):
    return low if x < low else high if x > high else x


def prior_weight(desc, block_exp):
    """prior_w of one context: metric units (Q.24) per LLR LSB."""
    if desc.n0 == 0 or desc.llr_scale == 0:
        return 0
    root = preprocess.frsqrt(preprocess.flt(desc.llr_scale, 8))
    weight = preprocess.fmul(preprocess.flt(desc.n0, 8), preprocess.fmul(root, root))
    if weight.m == 0:
        return 0
    return sat(rnd(weight.m, -(weight.x + 9 - 2 * block_exp)), 0, WEIGHT_MAX)


def penalty(magnitude, weight):
    """pi = rnd(a * prior_w, 8), elementwise on int64 (below 2^31, never saturated)."""
    magnitude = np.asarray(magnitude, dtype=np.int64)
    return (magnitude * weight + 128) >> 8


def widening(a_max, weight):
    """Wa = min(rnd(A_max * prior_w, 8), 2^24 - 1)."""
    return min(int(penalty(a_max, weight)), WIDENING_MAX)


def gray_table(size):
    """Gray bits of every PAM index, most significant first (size x width)."""
    width = size.bit_length() - 1
    index = np.arange(size)
    code = index ^ (index >> 1)
    return (code[:, None] >> np.arange(width - 1, -1, -1)[None, :]) & 1


def tree_positions(engine, mods):
    """Layer-order bit position of every tree-order bit (leaf level first)."""
    offsets = np.concatenate([[0], np.cumsum([BITS_PER_SYMBOL[m] for m in mods])]).astype(int)
    positions = []
    for layer in engine.layers:
        positions += list(range(offsets[layer], offsets[layer] + BITS_PER_SYMBOL[mods[layer]]))
    return np.array(positions, dtype=int)


# Fixed-point exhaustive MAP over the engine's integer metric
def level_costs(a, rd, correction, size):
    """c(A, x) of every level value, on a trailing axis."""
    values = 2 * np.arange(size, dtype=np.int64) - (size - 1)
    distance = a[..., None] - rd * values
    return (distance * distance + correction * ((size - 1) ** 2 - values * values)) >> 16


def exhaustive_map(engine, z, prior, weight):
    """Smallest full leaf metric, its leaf and per-bit minima over every leaf.

    z is V x L x 2 (tree order, int64) and prior V x B (signed LSBs, tree
    bit order). Returns metric V, leaf V x L x 2 (I and Q index per level),
    minima V x B x 2 (over bit = 0, bit = 1, tree bit order) and the number
    of leaves at the smallest metric V.
    """
    z = np.asarray(z, dtype=np.int64)
    vectors, levels = z.shape[0], len(engine.rd)
    sizes = [pam.pam_size(mod) for mod in engine.mods]
    widths = [size.bit_length() - 1 for size in sizes]
    starts = np.concatenate([[0], np.cumsum([2 * w for w in widths])]).astype(int)
    prior = np.asarray(prior, dtype=np.int64)
    magnitude = floatref.prior_magnitude(prior)
    pis = penalty(magnitude, weight)

    # Penalty of every index of each dimension, per vector
    tables = []
    for level in range(levels):
        gray = gray_table(sizes[level])
        per_dimension = []
        for dimension in range(2):
            table = np.zeros((vectors, sizes[level]), dtype=np.int64)
            for b in range(widths[level]):
                j = starts[level] + dimension * widths[level] + b
                against = floatref.disagrees(gray[None, :, b], prior[:, j, None])
                table += np.where(against, pis[:, j, None], 0)
            per_dimension.append(table)
        tables.append(per_dimension)

    # Walk every path from the root, cancelling each visited symbol below
    metric = np.zeros((vectors, 1), dtype=np.int64)
    res_re = [z[:, k, 0][:, None].copy() for k in range(levels)]
    res_im = [z[:, k, 1][:, None].copy() for k in range(levels)]
    for level in range(levels - 1, -1, -1):
        size = sizes[level]
        rd = int(engine.rd[level])
        slicing = min(max(int(engine.eraw[level]), 0), rd)
        correction = rd * (rd - slicing)
        if max(np.abs(res_re[level]).max(), np.abs(res_im[level]).max()) >= 1 << 30:
            raise OverflowError(f"residual of level {level} outside 31 bits")
        cost_i = level_costs(res_re[level], rd, correction, size) + tables[level][0][:, None, :]
        cost_q = level_costs(res_im[level], rd, correction, size) + tables[level][1][:, None, :]
        metric = (metric[:, :, None, None] + cost_i[:, :, :, None] + cost_q[:, :, None, :]).reshape(vectors, -1)
        values = 2 * np.arange(size, dtype=np.int64) - (size - 1)
        for k in range(level):
            c_re, c_im = (int(v) for v in engine.rc[k][level])
            shift_re = c_re * values[:, None] - c_im * values[None, :]
            shift_im = c_re * values[None, :] + c_im * values[:, None]
            res_re[k] = (res_re[k][:, :, None, None] - shift_re[None, None]).reshape(vectors, -1)
            res_im[k] = (res_im[k][:, :, None, None] - shift_im[None, None]).reshape(vectors, -1)

    # Smallest leaf and its indices, root on the outermost axis
    best = metric.min(axis=1)
    ties = np.sum(metric == best[:, None], axis=1)
    flat = metric.argmin(axis=1)
    shape = [sizes[level] ** 2 for level in range(levels - 1, -1, -1)]
    symbol = np.unravel_index(flat, shape)
    leaf = np.zeros((vectors, levels, 2), dtype=np.int64)
    for axis, level in enumerate(range(levels - 1, -1, -1)):
        leaf[:, level, 0] = symbol[axis] // sizes[level]
        leaf[:, level, 1] = symbol[axis] % sizes[level]

    # Per-bit minima through each level's symbols
    grid = metric.reshape([vectors] + shape)
    minima = np.zeros((vectors, starts[-1], 2), dtype=np.int64)
    for axis, level in enumerate(range(levels - 1, -1, -1)):
        others = tuple(1 + a for a in range(levels) if a != axis)
        per_symbol = grid.min(axis=others) if others else grid
        per_symbol = per_symbol.reshape(vectors, sizes[level], sizes[level])
        through = (per_symbol.min(axis=2), per_symbol.min(axis=1))
        gray = gray_table(sizes[level])
        for dimension in range(2):
            for b in range(widths[level]):
                j = starts[level] + dimension * widths[level] + b
                for value in (0, 1):
                    minima[:, j, value] = through[dimension][:, gray[:, b] == value].min(axis=1)
    return best, leaf, minima, ties


def leaf_bits(engine, leaf):
    """Bits of leaves (V x L x 2 indices) in tree bit order."""
    out = []
    for level, mod in enumerate(engine.mods):
        gray = gray_table(pam.pam_size(mod))
        out.append(gray[leaf[:, level, 0]])
        out.append(gray[leaf[:, level, 1]])
    return np.concatenate(out, axis=1)


def llr_magnitude(diff, mantissa, exponent):
    """D = floor(diff * m * 2^(e - 31) + 1/2), exact."""
    product = int(diff) * int(mantissa)
    shift = int(exponent) - SCALE_SHIFT
    if shift >= 0:
        return product << shift
    return (product + (1 << (-shift - 1))) >> (-shift)


def soft_value(mode, hyp, has_counter, diff, prior, mantissa, exponent, clip):
    """One LLR of the soft-output rule (mode plain, posterior or extrinsic)."""
    sigma = 1 if hyp == 0 else -1
    if not has_counter:
        return sigma * clip
    d = llr_magnitude(diff, mantissa, exponent)
    if mode == "extrinsic":
        return max(-clip, min(clip, sigma * d - max(-127, int(prior))))
    return sigma * min(clip, d)


def fixed_reference(desc, context, z, prior):
    """Fixed-point exhaustive MAP outputs of the vectors of one context.

    z is V x L x 2 in tree order and prior V x B in layer order (signed).
    Returns the hypothesis (layer order), whether the smallest leaf is
    unique, and per mode the LLRs (layer order, signed) and a mask of the
    bits whose LLR would differ if the record had no counter there (a
    record value equal to C', which the rule leaves open).
    """
    engine = context.engine
    mods = desc.layer_mods()
    positions = tree_positions(engine, mods)
    prior = np.asarray(prior, dtype=np.int64)
    prior_tree = prior[:, positions]
    weight = prior_weight(desc, context.block_exp)
    best, leaf, minima, ties = exhaustive_map(engine, z, prior_tree, weight)
    hyp_tree = leaf_bits(engine, leaf)
    vectors, bits = hyp_tree.shape
    counter = minima[np.arange(vectors)[:, None], np.arange(bits)[None, :], 1 - hyp_tree]
    clip = desc.llr_clip

    out = {"hyp": np.zeros_like(hyp_tree), "unique": ties == 1, "ties": ties, "weight": weight}
    out["hyp"][:, positions] = hyp_tree
    for mode in MODES:
        llr = np.zeros((vectors, bits), dtype=np.int64)
        open_bits = np.zeros((vectors, bits), dtype=bool)
        for v in range(vectors):
            a_max = int(floatref.prior_magnitude(prior[v]).max())
            widened = widening(a_max, weight) if mode == "extrinsic" else 0
            limit = context.clip_dist + widened
            if limit >= DIFF_LIMIT:
                raise OverflowError(f"C' = {limit} does not fit 25 bits")
            for j in range(bits):
                value = min(limit, int(counter[v, j]) - int(best[v]))
                position = positions[j]
                settings = (int(prior_tree[v, j]), context.scale_mant, context.scale_exp, clip)
                llr[v, position] = soft_value(mode, hyp_tree[v, j], True, value, *settings)
                if value == limit:
                    open_bits[v, position] = llr[v, position] != soft_value(mode, hyp_tree[v, j], False, value,
                                                                            *settings)
        out[mode] = llr
        out[mode + "_open"] = open_bits
    return out


def reduced_vectors(context, desc, y):
    """z of every received vector (V x L x 2, tree order)."""
    return np.array([linear.forward(context, linear.matched_filter(context, desc, row))[: desc.layers] for row in y],
                    dtype=np.int64)


# Model under test
def model_supports_prior():
    """True when the model's detect takes a priori LLRs and the output select."""
    parameters = inspect.signature(Datapath.detect).parameters
    return "prior_llrs" in parameters and "posterior" in parameters


def mode_descriptor(desc, posterior):
    """Descriptor of a flagged job, where the model's descriptor carries the flags."""
    names = {f.name for f in dataclasses.fields(Descriptor)}
    changes = {}
    if "prior" in names:
        changes["prior"] = 1
    if "posterior" in names:
        changes["posterior"] = int(posterior)
    return desc.copy(**changes) if changes else desc


def signed(data):
    return np.array([b - 256 if b > 127 else b for b in data], dtype=np.int64)


# Stimulus
def job_descriptor(mods):
    layers = len(mods)
    return Descriptor(layers=layers, antennas=ANTENNAS, mods=list(mods) + [QPSK] * (8 - layers), tuple_size=TUPLE,
                      n0=N0 * 256, rho=N0 * 256, llr_scale=LLR_SCALE, llr_clip=LLR_CLIP, base_budget=NO_CAP,
                      vectors=VECTORS_PER_CHANNEL, group=VECTORS_PER_CHANNEL)


def channel_stimulus(rng, desc, snr_db, count):
    """Channel, received vectors and transmitted bits (layer order) as in the accuracy cases."""
    mods = desc.layer_mods()
    layers, antennas = desc.layers, desc.antennas
    amplitude = np.sqrt(N0 * 10 ** (snr_db / 10) / 2)
    h = np.round((rng.standard_normal((antennas, layers)) + 1j * rng.standard_normal((antennas, layers))) * amplitude)
    h = np.clip(h.real, -32768, 32767) + 1j * np.clip(h.imag, -32768, 32767)
    y = np.zeros((count, antennas), dtype=complex)
    bits = np.zeros((count, desc.bits_per_vector()), dtype=np.int64)
    for v in range(count):
        symbols = []
        row = []
        for mod in mods:
            size = pam.pam_size(mod)
            index_i, index_q = rng.integers(0, size, 2)
            symbols.append(complex(pam.level_value(index_i, size), pam.level_value(index_q, size))
                           * pam.unit_energy_scale(mod))
            row += pam.symbol_bits(int(index_i), int(index_q), size)
        bits[v] = row
        noise = (rng.standard_normal(antennas) + 1j * rng.standard_normal(antennas)) * np.sqrt(N0 / 2)
        received = np.round(h @ np.array(symbols) + noise)
        y[v] = np.clip(received.real, -32768, 32767) + 1j * np.clip(received.imag, -32768, 32767)
    return h, y, bits


def float_reference(desc, h):
    mods = desc.layer_mods()
    points, labels = zip(*(pam.float_points(mod) for mod in mods))
    weights = [pam.unit_energy_scale(mod) for mod in mods]
    return floatref.ExhaustiveMap(h, points, labels, weights=weights)


# One batch of channels
def run_channels(task):
    mods, snr_db, seeds, sigma, compare_model = task
    desc = job_descriptor(mods)
    n0 = desc.n0 / 256
    scale = desc.llr_scale / 256
    engine = Datapath(keep_traces=True)
    tally = {"vectors": 0, "hard": 0, "unique": 0, "information": 0.0, "prior_bits": 0, "clamped": 0}
    for mode in MODES:
        tally.update({mode + "_within": 0, mode + "_llrs": 0, mode + "_worst": 0.0, mode + "_inside": 0,
                      mode + "_open": 0, mode + "_model_equal": 0, mode + "_model_hard": 0, mode + "_examples": []})
    for seed in seeds:
        rng = np.random.default_rng(seed)
        h, y, bits = channel_stimulus(rng, desc, snr_db, VECTORS_PER_CHANNEL)
        prior = floatref.prior_draw(rng, bits, sigma, scale)
        tally["information"] += float(np.sum(1.0 - np.logaddexp(0.0, -(1 - 2 * bits) * prior / scale) / np.log(2.0)))
        tally["prior_bits"] += prior.size
        tally["clamped"] += int(np.sum(np.abs(prior) == 127))

        context = engine.preprocess(desc, h)
        z = reduced_vectors(context, desc, y)
        fixed = fixed_reference(desc, context, z, prior)
        reference = float_reference(desc, h)

        for v in range(VECTORS_PER_CHANNEL):
            best, _, minima = reference.detect_prior(y[v], prior[v], n0 / scale)
            posterior, extrinsic = floatref.map_llr(minima, prior[v], scale / n0, desc.llr_clip)
            float_llr = {"extrinsic": extrinsic, "posterior": posterior}
            float_hard = reference.hard_bits(best)
            tally["vectors"] += 1
            tally["hard"] += int(np.array_equal(fixed["hyp"][v], float_hard))
            tally["unique"] += int(fixed["unique"][v])
            for mode in MODES:
                error = np.abs(fixed[mode][v] - float_llr[mode])
                tally[mode + "_within"] += int(np.sum(error <= LLR_TOLERANCE))
                tally[mode + "_llrs"] += error.size
                tally[mode + "_worst"] = max(tally[mode + "_worst"], float(error.max()))
                tally[mode + "_inside"] += int(np.sum(np.abs(float_llr[mode]) < desc.llr_clip))
                tally[mode + "_open"] += int(np.sum(fixed[mode + "_open"][v]))
                if not compare_model:
                    continue
                llr, nodes, capped = engine.detect(context, mode_descriptor(desc, mode == "posterior"), y[v], NO_CAP,
                                                   prior_llrs=[int(p) for p in prior[v]],
                                                   posterior=mode == "posterior")
                record = engine.traces[-1].record
                model_hyp = np.zeros_like(fixed["hyp"][v])
                model_hyp[tree_positions(context.engine, desc.layer_mods())] = record.hyp
                equal = np.array_equal(signed(llr), fixed[mode][v]) and not capped and nodes < NO_CAP
                tally[mode + "_model_equal"] += int(equal)
                tally[mode + "_model_hard"] += int(np.array_equal(model_hyp, float_hard))
                if not equal and len(tally[mode + "_examples"]) < 3:
                    tally[mode + "_examples"].append(f"seed {seed} vector {v}: model {signed(llr).tolist()}, "
                                             f"exhaustive {fixed[mode][v].tolist()}, prior {prior[v].tolist()}, "
                                             f"nodes {nodes}")
        engine.traces.clear()
    return tally


def merge(total, part):
    for key, value in part.items():
        if key.endswith("_examples"):
            total.setdefault(key, []).extend(value)
        elif key.endswith("_worst"):
            total[key] = max(total.get(key, 0.0), value)
        else:
            total[key] = total.get(key, 0) + value
    return total


def run_point(pool, name, mods, snr_db, vectors, seed, sigma, compare_model, report=report, chunk=25,
              left_out="left out by --reference-only"):
    """Measure one operating point and report its figures."""
    started = time.monotonic()
    channels = -(-vectors // VECTORS_PER_CHANNEL)
    point = int(round(snr_db * 10)) + 1000 * len(mods) + 10000 * BITS_PER_SYMBOL[mods[0]]
    seeds = [[seed, point, c] for c in range(channels)]
    tasks = [(mods, snr_db, seeds[c : c + chunk], sigma, compare_model) for c in range(0, channels, chunk)]
    total = {}
    step = max(1, len(tasks) // 10)
    for done, part in enumerate(pool.imap(run_channels, tasks), 1):
        merge(total, part)
        if done % step == 0 or done == len(tasks):
            print(f"{name} at {snr_db:g} dB: {total['vectors']} of {channels * VECTORS_PER_CHANNEL} vectors, "
                  f"{time.monotonic() - started:.0f} s", flush=True)

    count = total["vectors"]
    label = f"{name} at {snr_db:g} dB"
    print(f"point: {label}, {count} vectors, {ANTENNAS} antennas, N0 {N0}, rho N0, LLR scale {LLR_SCALE / 256:g} a "
          f"nat, clip {LLR_CLIP}, T {TUPLE} no cap, a new channel every {VECTORS_PER_CHANNEL} vectors; a priori "
          f"sigma_A {sigma:.6f}, information of the quantized draws {total['information'] / total['prior_bits']:.4f} "
          f"(aim {PRIOR_INFORMATION}), {total['clamped']} of {total['prior_bits']} at +-127", flush=True)
    for mode in MODES:
        within = total[mode + "_within"] / total[mode + "_llrs"]
        report(f"{label} {mode} LLRs within 2 LSB of float", within >= LLR_FRACTION,
               f"fixed-point exhaustive MAP: {100 * within:.3f}% of {total[mode + '_llrs']} {mode} LLRs within 2 LSB "
               f"of floating-point max-log MAP (need {100 * LLR_FRACTION:g}%), largest error "
               f"{total[mode + '_worst']:.2f} LSB, {100 * total[mode + '_inside'] / total[mode + '_llrs']:.1f}% of "
               f"float LLRs inside the clip; {total[mode + '_open']} LLRs whose record value equals C' and whose "
               f"byte depends on has_counter")
    hard = total["hard"] / count
    report(f"{label} hard decisions equal to float MAP", hard >= HARD_FRACTION,
           f"fixed-point exhaustive MAP leaf on every bit on {total['hard']} of {count} vectors ({100 * hard:.3f}%, "
           f"need {100 * HARD_FRACTION:g}%); {count - total['unique']} vectors with more than one smallest leaf")
    for mode in MODES:
        if compare_model:
            equal = total[mode + "_model_equal"]
            model_hard = total[mode + "_model_hard"] / count
            report(f"{label} model {mode} output equal to fixed-point exhaustive",
                   equal == count and model_hard >= HARD_FRACTION,
                   f"{equal} of {count} vectors (need all); model hypothesis equal to float MAP on "
                   f"{100 * model_hard:.3f}% (need {100 * HARD_FRACTION:g}%)"
                   + ("; " + "; ".join(total[mode + "_examples"][:3]) if equal != count else ""))
        else:
            print(f"NOT RUN {label} model {mode} output equal to fixed-point exhaustive: {left_out}", flush=True)
    print(f"time: {label} {time.monotonic() - started:.0f} s", flush=True)


def point_key(mods, snr_db):
    return f"{pam.pam_size(mods[0]) ** 2}qam-{snr_db:g}"


def require_model_prior(report=report):
    """Fail when the model cannot take a priori LLRs; True when it can."""
    if model_supports_prior():
        return True
    signature = inspect.signature(Datapath.detect)
    report("model a priori mode", False,
           f"Datapath.detect{signature} takes no prior_llrs and posterior, so the model's a priori output "
           f"cannot be compared with the fixed-point exhaustive reference")
    return False


# Checks of the references themselves
def check_prior_sigma(report=report):
    sigma = floatref.prior_sigma(PRIOR_INFORMATION)
    quadrature = floatref.prior_information(sigma)
    direct = floatref.prior_information_direct(sigma)
    passed = abs(quadrature - PRIOR_INFORMATION) < 1e-9 and abs(direct - PRIOR_INFORMATION) < 1e-9
    report("a priori sigma", passed,
           f"sigma_A {sigma:.6f} by bisection on J, J(sigma_A) {quadrature:.12f} by Gauss-Hermite quadrature, "
           f"{direct:.12f} by the trapezoid rule (both need 0.5 within 1e-9)")
    return sigma


def leaf_by_leaf(engine, z, prior, weight):
    """Smallest full leaf metric, per-bit minima and ties of one vector, one leaf at a time."""
    levels = len(engine.rd)
    sizes = [pam.pam_size(mod) for mod in engine.mods]
    widths = [size.bit_length() - 1 for size in sizes]
    starts = [sum(2 * w for w in widths[:level]) for level in range(levels)]
    leaves = []
    for symbols in itertools.product(*[range(size * size) for size in sizes]):
        metric = 0
        bits = {}
        for level in range(levels - 1, -1, -1):
            size = sizes[level]
            rd = engine.rd[level]
            correction = rd * (rd - min(max(engine.eraw[level], 0), rd))

            # Cancel the symbols above from this row
            a_re, a_im = z[level]
            for above in range(level + 1, levels):
                x_re, x_im = (2 * k - sizes[above] + 1 for k in divmod(symbols[above], sizes[above]))
                c_re, c_im = engine.rc[level][above]
                a_re -= c_re * x_re - c_im * x_im
                a_im -= c_re * x_im + c_im * x_re

            # Add the cost and the penalty of each dimension
            for dimension, (a, k) in enumerate(zip((a_re, a_im), divmod(symbols[level], size))):
                x = 2 * k - size + 1
                metric += ((a - rd * x) ** 2 + correction * ((size - 1) ** 2 - x * x)) // 2**16
                for b, bit in enumerate(pam.gray_bits(k, size)):
                    j = starts[level] + dimension * widths[level] + b
                    bits[j] = bit
                    if (prior[j] > 0 and bit == 1) or (prior[j] < 0 and bit == 0):
                        metric += (min(abs(int(prior[j])), 127) * weight + 128) >> 8
        leaves.append((metric, [bits[j] for j in range(len(bits))]))
    best = min(metric for metric, _ in leaves)
    minima = [[min(metric for metric, bits in leaves if bits[j] == value) for value in (0, 1)]
              for j in range(len(leaves[0][1]))]
    return best, minima, sum(metric == best for metric, _ in leaves)


def check_leaf_by_leaf(report=report, seed=7):
    """Vectorized fixed-point MAP against a leaf-by-leaf evaluation of the metric."""
    rng = np.random.default_rng(seed)
    engine = Datapath()
    count = 0
    bad = 0
    for mods, snr_db in (((QAM16, QAM16), 6.0), ((QAM256,), 20.0), ((QPSK, QAM64, QPSK), 10.0), ((QAM16,) * 3, 0.0)):
        desc = job_descriptor(mods)
        for trial in range(6):
            h, y, bits = channel_stimulus(rng, desc, snr_db, 2)
            prior = rng.integers(-128, 128, bits.shape)
            if trial == 0:
                prior = rng.choice([-128, 0, 127], bits.shape)
            context = engine.preprocess(desc, h)
            z = reduced_vectors(context, desc, y)
            tree = prior[:, tree_positions(context.engine, mods)]
            weight = prior_weight(desc, context.block_exp)
            best, _, minima, ties = exhaustive_map(context.engine, z, tree, weight)
            for v in range(2):
                one_best, one_minima, one_ties = leaf_by_leaf(context.engine, [tuple(pair) for pair in z[v]], tree[v],
                                                              weight)
                bad += int(not (one_best == best[v] and one_minima == minima[v].tolist() and one_ties == ties[v]))
                count += 1
    report("fixed-point MAP against a leaf-by-leaf evaluation", bad == 0,
           f"{count} vectors of 1 to 3 levels, QPSK to 256-QAM, a priori LLRs uniform in -128..127 and at "
           f"-128, 0 and 127: smallest full leaf metric, per-bit minima and ties equal on {count - bad}")


def check_zero_prior(report=report, vectors=8, seed=5):
    """With every L_A zero: float MAP equals float max-log, fixed-point MAP equals the release output."""
    rng = np.random.default_rng(seed)
    configs = (((QAM16,) * 4, 3.0), ((QAM64,) * 3, 8.0), ((QPSK, QAM256, QPSK), 20.0), ((QAM256,), 14.0),
               ((QAM64, QAM16), 6.0))
    float_bad = 0
    fixed_bad = 0
    count = 0
    engine = Datapath(keep_traces=True)
    for mods, snr_db in configs:
        desc = job_descriptor(mods)
        n0 = desc.n0 / 256
        scale = desc.llr_scale / 256
        for _ in range(vectors):
            h, y, _ = channel_stimulus(rng, desc, snr_db, 1)
            prior = np.zeros((1, desc.bits_per_vector()), dtype=np.int64)
            reference = float_reference(desc, h)
            plain = floatref.ExhaustiveMaxLog(h, reference.points, reference.labels,
                                              weights=[pam.unit_energy_scale(m) for m in mods])
            best, metric, minima = plain.detect(y[0])
            llr = floatref.maxlog_llr(minima, scale / n0, desc.llr_clip)
            best_map, cost, minima_map = reference.detect_prior(y[0], prior[0], n0 / scale)
            posterior, extrinsic = floatref.map_llr(minima_map, prior[0], scale / n0, desc.llr_clip)
            float_bad += int(not (np.array_equal(best, best_map) and metric == cost
                                  and np.array_equal(minima, minima_map) and np.array_equal(posterior, llr)
                                  and np.array_equal(extrinsic, llr)))

            context = engine.preprocess(desc, h)
            z = reduced_vectors(context, desc, y)
            fixed = fixed_reference(desc, context, z, prior)
            release, nodes, capped = engine.detect(context, desc, y[0], NO_CAP)
            record = engine.traces[-1].record
            hyp = np.zeros_like(fixed["hyp"][0])
            hyp[tree_positions(context.engine, mods)] = record.hyp
            same = (np.array_equal(signed(release), fixed["posterior"][0])
                    and np.array_equal(signed(release), fixed["extrinsic"][0]) and not capped and nodes < NO_CAP
                    and (not fixed["unique"][0] or np.array_equal(hyp, fixed["hyp"][0])))
            fixed_bad += int(not same)
            count += 1
    report("zero a priori, float MAP against float max-log", float_bad == 0,
           f"{count} vectors in five modulation mixes: MAP leaf, cost, per-bit minima, posterior and extrinsic "
           f"identical to the plain reference on {count - float_bad}")
    report("zero a priori, fixed-point exhaustive MAP against the model", fixed_bad == 0,
           f"{count} vectors: posterior and extrinsic bytes equal to the model's release output (T 16, no cap) "
           f"and the hypothesis equal where the smallest leaf is unique on {count - fixed_bad}")


def check_float_hand(report=report):
    """Two QPSK layers on orthogonal columns: L_D' = channel LLR + L_A per bit."""
    h = np.zeros((8, 2), dtype=complex)
    h[:4, 0] = [10, 8j, -6, 9]
    h[4:, 1] = [7, -9j, 8, 5 + 5j]
    s = pam.unit_energy_scale(QPSK)
    x = np.array([1 + 1j, -1 + 1j]) * s
    noise = np.array([14, -9j, 20, -11, 4j, 18, -15, 7 + 7j])
    y = h @ x + noise
    n0, scale, clip = 400.0, 8.0, 127
    prior = np.array([20, -3, -127, 0])
    channel = []
    for k in range(2):
        matched = np.vdot(h[:, k], y)
        channel += [-4 * s * scale * matched.real / n0, -4 * s * scale * matched.imag / n0]
    channel = np.array(channel)
    points, labels = zip(*(pam.float_points(QPSK) for _ in range(2)))
    reference = floatref.ExhaustiveMap(h, points, labels, weights=[s, s])
    _, _, minima = reference.detect_prior(y, prior, n0 / scale)
    posterior, extrinsic = floatref.map_llr(minima, prior, scale / n0, clip)
    expected_posterior = np.clip(channel + prior, -clip, clip)
    expected_extrinsic = np.clip(channel, -clip, clip)
    passed = np.allclose(posterior, expected_posterior, atol=1e-9) and np.allclose(extrinsic, expected_extrinsic,
                                                                                     atol=1e-9)
    report("float MAP hand case", passed,
           f"two QPSK layers, orthogonal channel, L_A {prior.tolist()}: posterior "
           f"{np.round(posterior, 3).tolist()} (expect channel + L_A {np.round(expected_posterior, 3).tolist()}), "
           f"extrinsic {np.round(extrinsic, 3).tolist()} (expect channel {np.round(expected_extrinsic, 3).tolist()})")


def check_fixed_hand(report=report):
    """One QPSK level worked by hand: Rd 1.0, A = (0.25, -0.5), 16 LSB per metric unit, 1 LSB = 4096."""
    engine = SimpleNamespace(rd=[1 << 16], eraw=[1 << 16], rc=[[(0, 0)]], mods=[QPSK], layers=[0],
                             clip=127 * 4096)
    context = SimpleNamespace(engine=engine, clip_dist=127 * 4096, scale_mant=1 << 15, scale_exp=4, block_exp=0)
    z = np.array([[[16384, -32768]]], dtype=np.int64)
    weight = 1 << 20
    cases = (
        ([0, 0], [-16, 32], [-16, 32], [1, 0]),
        ([20, -3], [4, 29], [-16, 32], [0, 0]),
        ([-127, -128], [-127, -95], [-16, 32], [1, 1]),
    )
    passed = True
    seen = []
    for prior, posterior, extrinsic, hyp in cases:
        tree = np.array([prior], dtype=np.int64)
        best, leaf, minima, ties = exhaustive_map(engine, z, tree, weight)
        bits = leaf_bits(engine, leaf)[0]
        a_max = int(floatref.prior_magnitude(tree).max())
        outputs = {}
        for mode in MODES:
            limit = context.clip_dist + (widening(a_max, weight) if mode == "extrinsic" else 0)
            outputs[mode] = [soft_value(mode, int(bits[j]), True, min(limit, int(minima[0, j, 1 - bits[j]] - best[0])),
                                        prior[j], context.scale_mant, context.scale_exp, 127) for j in range(2)]
        passed &= outputs["posterior"] == posterior and outputs["extrinsic"] == extrinsic and bits.tolist() == hyp
        seen.append(f"L_A {prior}: posterior {outputs['posterior']} (expect {posterior}), extrinsic "
                    f"{outputs['extrinsic']} (expect {extrinsic}), hypothesis {bits.tolist()} (expect {hyp})")
    weight_ok = prior_weight(Descriptor(n0=400 * 256, llr_scale=8 * 256), 0)
    expected = 400 / 8 * 2**24
    passed &= abs(weight_ok / expected - 1) < 1e-4
    seen.append(f"prior_w at N0 400, 8 LSB a nat, exponent 0: {weight_ok} (expect {expected:.0f} within 1e-4)")
    report("fixed-point MAP hand case", passed, "; ".join(seen))


def main():
    parser = argparse.ArgumentParser(description="Accuracy of the a priori mode against floating-point max-log MAP")
    parser.add_argument("--vectors", type=int, default=10000, help="vectors a point")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--points", nargs="*", help="points to run, as 16qam-3 or 64qam-14 (default: all four)")
    parser.add_argument("--reference-only", action="store_true",
                        help="measure the fixed-point exhaustive reference against float without the model")
    args = parser.parse_args()

    started = time.monotonic()
    if args.reference_only:
        compare_model = False
        left_out = "left out by --reference-only"
        print("model comparison left out (--reference-only): the model's output is not checked in this run")
    else:
        compare_model = require_model_prior()
        left_out = "not run, the model has no a priori mode (failed above)"

    check_fixed_hand()
    check_leaf_by_leaf()
    check_float_hand()
    sigma = check_prior_sigma()
    with Pool(args.jobs) as pool:
        for name, mods, snrs in POINTS:
            for snr_db in snrs:
                if args.points and point_key(mods, snr_db) not in args.points:
                    continue
                run_point(pool, name, mods, snr_db, args.vectors, args.seed, sigma, compare_model,
                          left_out=left_out)
    passed = sum(RESULTS)
    print(f"prior accuracy took {time.monotonic() - started:.0f} s")
    print(f"{passed} passed, {len(RESULTS) - passed} failed")
    return 0 if passed == len(RESULTS) else 1


if __name__ == "__main__":
    sys.exit(main())
