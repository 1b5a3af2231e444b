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

import accuracy  # noqa: E402
from accuracy import DEFAULT_TB, HARD_FRACTION, LLR_FRACTION, LLR_TOLERANCE, NO_CAP, claim  # noqa: E402
from kurmodel import descriptor as dsc  # noqa: E402
from kurmodel import floatref, linear, pam, preprocess, search  # noqa: E402
from kurmodel.datapath import Datapath  # noqa: E402
from kurmodel.descriptor import BITS_PER_SYMBOL, QAM16, QAM64, QAM256, QPSK, Descriptor  # noqa: E402
from kurmodel.system import decode_descriptor  # noqa: E402

# A priori information of the accuracy points
PRIOR_INFORMATION = 0.5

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


# Block's egress over a case folder
def read_prior_frames(folder):
    """A priori frames of prior.txt in stream order, each (tag, list of 32-byte beats)."""
    frames = []
    with open(os.path.join(folder, "prior.txt")) as handle:
        for line in handle:
            fields = line.split()
            if not fields or fields[0].startswith("#") or fields[0] == "gap":
                continue
            if fields[0] == "reset":
                raise ValueError("prior.txt holds a reset mark, which the accuracy check does not follow")
            user, data = int(fields[0], 16), int(fields[2], 16)
            if user & 0x100:
                frames.append((user & 0xFF, []))
            elif not frames:
                raise ValueError("prior.txt starts without a start marker")
            frames[-1][1].append(data.to_bytes(32, "little"))
    return frames


def frame_llrs(beats, desc):
    """Signed a priori LLRs (vectors x B, layer order) of one job's frame."""
    bits = desc.bits_per_vector()
    per_vector = -(-bits // 32)
    if len(beats) != desc.vectors * per_vector:
        raise ValueError(f"a priori frame of {len(beats)} beats for {desc.vectors} vectors of {per_vector}")
    out = np.zeros((desc.vectors, bits), dtype=np.int64)
    for v in range(desc.vectors):
        raw = b"".join(beats[v * per_vector : (v + 1) * per_vector])
        out[v] = np.frombuffer(raw[:bits], dtype=np.int8)
    return out


def dimension_penalties(mod, prior, offset, weight):
    """Float penalty of every PAM index of the I and Q dimension of one layer (V x M each)."""
    _, table = accuracy.layer_points(mod)
    width = table.shape[1]
    magnitude = floatref.prior_magnitude(prior).astype(float) * weight
    out = []
    for dimension in range(2):
        penalty = np.zeros((prior.shape[0], table.shape[0]))
        for b in range(width):
            j = offset + dimension * width + b
            against = floatref.disagrees(table[None, :, b], prior[:, j, None])
            penalty += np.where(against, magnitude[:, j, None], 0.0)
        out.append(penalty)
    return out


def float_map(h, y, mods, prior, weight):
    """Float MAP indices and per-bit cost minima of every vector of one channel.

    The cost is ||y - H D x||^2 plus weight times |L_A| of every bit that
    disagrees with its a priori LLR, weight being the metric per LLR LSB
    (N0 / LLR scale). The search follows accuracy.float_maxlog: a QR
    decomposition, every symbol of all layers but the widest, and that
    layer solved per dimension. Returns indices (V x N x 2) and minima
    (V x B x 2, bit = 0 and bit = 1, layer order).
    """
    layers = h.shape[1]
    widths = [pam.pam_size(m).bit_length() - 1 for m in mods]
    offsets = np.concatenate([[0], np.cumsum([2 * w for w in widths])]).astype(int)
    leaf = int(np.argmax(widths))
    order = [leaf] + [l for l in range(layers) if l != leaf]
    g = h[:, order] * np.array([accuracy.unit_scale(mods[l]) for l in order])[None, :]
    q, r = np.linalg.qr(g)
    phase = np.exp(1j * np.angle(np.diag(r)))
    r = np.conj(phase)[:, None] * r
    q = q * phase[None, :]
    z = y @ np.conj(q)
    vectors = y.shape[0]
    penalties = [dimension_penalties(mods[l], prior, offsets[l], weight) for l in range(layers)]

    # Every symbol of the other layers, with its penalties
    grids = []
    for l in order[1:]:
        levels, _ = accuracy.layer_points(mods[l])
        grids.append((levels[:, None] + 1j * levels[None, :]).ravel())
    if grids:
        mesh = np.meshgrid(*grids, indexing="ij")
        parents = np.stack([m.ravel() for m in mesh], axis=1)
        index_mesh = np.meshgrid(*[np.arange(len(g_)) for g_ in grids], indexing="ij")
        parent_index = np.stack([m.ravel() for m in index_mesh], axis=1)
    else:
        parents = np.zeros((1, 0), dtype=complex)
        parent_index = np.zeros((1, 0), dtype=int)
    residual = z.T[1:, :, None] - (r[1:, 1:] @ parents.T)[:, None, :]
    parent_metric = np.sum(residual.real ** 2 + residual.imag ** 2, axis=0)
    for column, l in enumerate(order[1:]):
        size = pam.pam_size(mods[l])
        flat = parent_index[:, column]
        parent_metric = parent_metric + penalties[l][0][:, flat // size] + penalties[l][1][:, flat % size]
    a = z[:, 0][:, None] - (parents @ r[0, 1:])[None, :]

    # Widest layer per dimension, penalties included
    levels, leaf_table = accuracy.layer_points(mods[leaf])
    cost_i = (a.real[None, :, :] - r[0, 0].real * levels[:, None, None]) ** 2 + penalties[leaf][0].T[:, :, None]
    cost_q = (a.imag[None, :, :] - r[0, 0].real * levels[:, None, None]) ** 2 + penalties[leaf][1].T[:, :, None]
    min_i = cost_i.min(axis=0)
    min_q = cost_q.min(axis=0)
    best = parent_metric + min_i + min_q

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

    minima = np.zeros((vectors, offsets[-1], 2))
    width = widths[leaf]
    through_i = (parent_metric[None, :, :] + cost_i + min_q[None, :, :]).min(axis=2)
    through_q = ((parent_metric + min_i)[None, :, :] + cost_q).min(axis=2)
    for b in range(width):
        for value in (0, 1):
            chosen = leaf_table[:, b] == value
            minima[:, offsets[leaf] + b, value] = through_i[chosen].min(axis=0)
            minima[:, offsets[leaf] + width + b, value] = through_q[chosen].min(axis=0)
    shape = [vectors] + [pam.pam_size(mods[l]) ** 2 for l in order[1:]]
    for column, l in enumerate(order[1:]):
        others = tuple(axis + 1 for axis in range(len(order) - 1) if axis != column)
        per_symbol = best.reshape(shape).min(axis=others) if others else best
        for j, value, symbols in accuracy.symbol_bit_sets(mods[l]):
            minima[:, offsets[l] + j, value] = per_symbol[:, symbols].min(axis=1)
    return indices, minima


def index_bits(indices, mods):
    """Layer-order bits of symbol indices (V x N x 2)."""
    out = []
    for l, mod in enumerate(mods):
        _, table = accuracy.layer_points(mod)
        out.append(table[indices[:, l, 0]])
        out.append(table[indices[:, l, 1]])
    return np.concatenate(out, axis=1)


def case_self_check(desc, context, h, y, z, prior, fixed, minima, indices, count):
    """This script's references against the model's own on the first vectors of a channel."""
    problems = []
    engine = context.engine
    mods = desc.layer_mods()
    weight = prior_weight(desc, context.block_exp)
    if weight != context.prior_w:
        problems.append(f"prior_w {weight} here, {context.prior_w} in the model")
    positions = tree_positions(engine, mods)
    reference = float_reference(desc, h)
    scale = desc.llr_scale / 256
    n0 = desc.n0 / 256
    for v in range(count):
        tree = search.Prior([max(int(p), -127) for p in prior[v, positions]], desc.posterior)
        best, hyp, clipped, unique = search.exhaustive_record([tuple(pair) for pair in z[v]], engine, tree)
        mine = np.zeros(len(hyp), dtype=np.int64)
        mine[positions] = hyp
        if unique and not np.array_equal(mine, fixed["hyp"][v]):
            problems.append(f"vector {v}: fixed-point MAP hypothesis differs from the model's exhaustive search")
        _, _, their = reference.detect_prior(y[v], prior[v], n0 / scale)
        theirs = their - their.min()
        ours = minima[v] - minima[v].min()
        if not np.allclose(theirs, ours, rtol=1e-9, atol=1e-6 * max(1.0, float(np.abs(theirs).max()))):
            problems.append(f"vector {v}: float MAP minima differ from floatref.ExhaustiveMap")
    return problems


def check_case(folder, log, sim_seconds, self_checks):
    started = time.monotonic()
    started_cpu = time.process_time()
    memory = accuracy.read_memory(folder)
    expected = accuracy.read_expected_memory(folder)
    desc_base, cpl_base, jobs = accuracy.read_rings(folder)
    frames = accuracy.read_frames(folder)
    prior_frames = read_prior_frames(folder)
    beats = accuracy.read_egress(log)
    datapath = Datapath()

    modes = set()
    structure = []
    problems = []
    errors = []
    vectors_out = 0
    inside = []
    total = 0
    hard_fixed = 0
    hard_egress = 0
    zero_vectors = 0
    exhaustive_equal = 0
    open_used = 0
    unequal = []
    differing = []
    capped_jobs = []
    total_nodes = 0
    checked = 0
    beat_cursor = 0
    describe = ""
    for job in range(jobs):
        desc = decode_descriptor(accuracy.read_bytes(memory, desc_base + 64 * job, 64))
        mods = desc.layer_mods()
        bits = desc.bits_per_vector()
        per_vector = -(-bits // 32)
        in_beats = -(-desc.antennas // 16)
        n0 = desc.n0 / 256
        scale = desc.llr_scale / 256
        mode = "posterior" if desc.posterior else "extrinsic"
        modes.add(mode)
        describe = (f"{desc.layers} layers {'/'.join(['QPSK', '16-QAM', '64-QAM', '256-QAM'][m] for m in mods)}, "
                    f"{desc.antennas} antennas, T={desc.tuple_size}, base budget {desc.base_budget}, credit "
                    f"{desc.credit_limit}, N0 {n0:g}, rho {desc.rho / 256:g}, LLR scale {scale:g} per nat, clip "
                    f"{desc.llr_clip}, {mode} output")
        if (not desc.uplink or not desc.prior or desc.tuple_size != 16 or desc.base_budget != NO_CAP
                or desc.credit_limit != 0):
            structure.append(f"job {job}: not an a priori uplink job with T = 16 and no cap")

        # Completion record, compared bit-exact by the testbench in the same run
        data, mask = expected.get(cpl_base + 32 * job, (0, 0))
        record = data.to_bytes(32, "little")
        code, emitted = record[6], int.from_bytes(record[12:16], "little")
        nodes = int.from_bytes(record[16:20], "little")
        if mask != (1 << 256) - 1 or code != dsc.CODE_OK or emitted != desc.vectors:
            structure.append(f"job {job}: record code {code}, emitted {emitted} of {desc.vectors}")
        if nodes >= NO_CAP:
            capped_jobs.append(job)
        total_nodes += nodes

        # Stimulus and egress of the job
        tag, frame = frames[job]
        prior_tag, prior_beats = prior_frames[job]
        if tag != job & 0xFF or len(frame) != desc.vectors * in_beats or prior_tag != job & 0xFF:
            structure.append(f"job {job}: frame tags {tag} and {prior_tag}, {len(frame)} ingress beats")
            continue
        llrs = frame_llrs(prior_beats, desc)
        job_beats = beats[beat_cursor : beat_cursor + desc.vectors * per_vector]
        beat_cursor += desc.vectors * per_vector
        if len(job_beats) != desc.vectors * per_vector or job_beats[-1][1] != 1 or any(b[0] for b in job_beats):
            structure.append(f"job {job}: egress frame short or with an error beat")
            continue
        egress = np.zeros((desc.vectors, bits), dtype=np.int64)
        for v in range(desc.vectors):
            raw = b"".join(beat[3] for beat in job_beats[v * per_vector : (v + 1) * per_vector])
            egress[v] = np.frombuffer(raw[:bits], dtype=np.int8)

        for c in range(desc.channels()):
            first = c * desc.group
            count = min(desc.group, desc.vectors - first)
            h = accuracy.read_channel(memory, desc, c)
            y = np.zeros((count, desc.antennas), dtype=complex)
            for v in range(count):
                lanes = sum(frame[(first + v) * in_beats : (first + v + 1) * in_beats], [])
                y[v] = [accuracy.sample(lanes[a]) for a in range(desc.antennas)]
            prior = llrs[first : first + count]
            rtl = egress[first : first + count]

            # Floating-point max-log MAP under the job's scale and clip
            indices, minima = float_map(h, y, mods, prior, n0 / scale)
            posterior = np.clip((minima[:, :, 1] - minima[:, :, 0]) * scale / n0, -desc.llr_clip, desc.llr_clip)
            a_priori = floatref.prior_magnitude(prior) * np.sign(prior)
            extrinsic = np.clip((minima[:, :, 1] - minima[:, :, 0]) * scale / n0 - a_priori, -desc.llr_clip,
                                desc.llr_clip)
            float_llr = posterior if desc.posterior else extrinsic
            float_hard = index_bits(indices, mods)
            errors.append(np.abs(rtl - float_llr).ravel())
            vectors_out += int(np.sum(np.any(np.abs(rtl - float_llr) > LLR_TOLERANCE, axis=1)))
            inside.append((np.abs(float_llr) < desc.llr_clip).ravel())

            # Fixed-point exhaustive MAP on the model's context and z
            context = datapath.preprocess(desc, h)
            z = reduced_vectors(context, desc, y)
            fixed = fixed_reference(desc, context, z, prior)
            if checked < self_checks:
                problems += case_self_check(desc, context, h, y, z, prior, fixed, minima, indices,
                                            min(count, self_checks - checked))
                checked += min(count, self_checks - checked)

            # Either form of a counter at C' is allowed, so an open bit may show sigma * clip
            exact = fixed[mode]
            alternative = np.where(fixed["hyp"] == 0, desc.llr_clip, -desc.llr_clip)
            decided = rtl != 0
            for v in range(count):
                vector = first + v
                total += 1
                same = rtl[v] == exact[v]
                allowed = same | (fixed[mode + "_open"][v] & (rtl[v] == alternative[v]))
                if np.all(allowed):
                    exhaustive_equal += 1
                    open_used += int(not np.all(same))
                elif len(unequal) < 10:
                    unequal.append(f"job {job} vector {vector}: egress {rtl[v].tolist()}, fixed-point exhaustive "
                                   f"{exact[v].tolist()}")
                hard_fixed += int(np.array_equal(fixed["hyp"][v], float_hard[v]))
                if desc.posterior:
                    signs = (rtl[v] < 0).astype(int)
                    hard_egress += int(np.all(signs[decided[v]] == float_hard[v][decided[v]]))
                    zero_vectors += int(not decided[v].all())
                if not np.array_equal(fixed["hyp"][v], float_hard[v]):
                    bits_differing = np.flatnonzero(fixed["hyp"][v] != float_hard[v])
                    differing.append(f"job {job} vector {vector} (channel {c}): bits {bits_differing.tolist()}, "
                                     f"egress LLRs {rtl[v][bits_differing].tolist()}, float posterior LLRs "
                                     f"{np.round(posterior[v][bits_differing], 3).tolist()}, float MAP symbols "
                                     f"{indices[v].tolist()}, minimal fixed-point leaves {int(fixed['ties'][v])}")
        print(f"check: job {job + 1} of {jobs}, {total} vectors", flush=True)

    if beat_cursor != len(beats):
        structure.append(f"{len(beats) - beat_cursor} egress beats past the last job")
    if len(modes) > 1:
        structure.append("the jobs mix extrinsic and posterior output")
    mode = modes.pop() if len(modes) == 1 else "extrinsic"

    # Figures
    errors = np.concatenate(errors) if errors else np.zeros(0)
    within = float(np.mean(errors <= LLR_TOLERANCE)) if errors.size else 0.0
    inside_share = float(np.mean(np.concatenate(inside))) if inside else 0.0
    print(f"point: {describe}")
    report("stimulus and egress read", not structure and total > 0 and not problems,
           f"{jobs} jobs, {total} vectors, {len(beats)} egress beats; this script's float and fixed-point MAP "
           f"agree with the model's floatref.ExhaustiveMap and search.exhaustive_record on {checked} vectors"
           + ("; " + "; ".join((structure + problems)[:5]) if structure or problems else ""))
    report("no vector at its cap", not capped_jobs and total > 0,
           f"{total_nodes} nodes in all, {total_nodes / max(total, 1):.1f} a vector; every job's node count "
           f"(completion record) is below the cap of {NO_CAP}, so no vector reached it"
           if not capped_jobs else f"jobs {capped_jobs[:10]} used {NO_CAP} nodes or more")
    detail = (f"{100 * within:.3f}% of {errors.size} {mode} LLRs within 2 LSB of floating-point max-log MAP, "
              f"largest error {errors.max() if errors.size else 0:.2f} LSB, mean "
              f"{errors.mean() if errors.size else 0:.3f} LSB, {100 * inside_share:.1f}% of float LLRs inside the clip")
    # Vectors are the trials of the bounds: the LLRs of one vector are not independent
    if mode == "extrinsic":
        shown, bound = claim("with an LLR beyond 2 LSB", vectors_out, total, LLR_FRACTION)
        report("extrinsic LLRs within 2 LSB of float", within >= LLR_FRACTION and shown,
               detail + f" (need {100 * LLR_FRACTION:g}%); {bound}")
    else:
        print(f"figure: {detail} (no target for posterior LLRs)")
    fixed_share = hard_fixed / total if total else 0.0
    if mode == "posterior":
        egress_share = hard_egress / total if total else 0.0
        shown, bound = claim("with a hard decision unlike float MAP", total - min(hard_fixed, hard_egress), total,
                             HARD_FRACTION)
        report("posterior hard decisions equal to float MAP",
               fixed_share >= HARD_FRACTION and egress_share >= HARD_FRACTION and shown,
               f"fixed-point exhaustive MAP hypothesis on every bit {hard_fixed} of {total} vectors "
               f"({100 * fixed_share:.3f}%, need {100 * HARD_FRACTION:g}%); egress signs on every bit with a "
               f"non-zero LLR {hard_egress} ({100 * egress_share:.3f}%); {zero_vectors} vectors carry a zero LLR, "
               f"whose sign the egress does not give; {bound}")
    else:
        print(f"figure: fixed-point exhaustive MAP hypothesis equal to float MAP on every bit of {hard_fixed} of "
              f"{total} vectors ({100 * fixed_share:.3f}%); extrinsic output does not show the hypothesis")
    report("egress equal to fixed-point exhaustive MAP", exhaustive_equal == total and total > 0,
           f"{exhaustive_equal} of {total} vectors, {open_used} of them with a bit whose record value equals C' "
           "going out as sigma * clip, which the detection chapter allows"
           + ("; " + "; ".join(unequal[:3]) if unequal else ""))
    for line in differing[:20]:
        print("differs from float MAP: " + line)
    if len(differing) > 20:
        print(f"differs from float MAP: {len(differing) - 20} more vectors")
    print(f"time: simulation {sim_seconds[0]:.0f} s ({sim_seconds[1]:.0f} s of processor time), check "
          f"{time.monotonic() - started:.0f} s ({time.process_time() - started_cpu:.0f} s), {total} vectors, "
          f"{total_nodes / max(total, 1):.1f} nodes a vector")


def run_case(args):
    """Simulate a case with the egress logged, then check the log."""
    log = args.log or os.path.join(args.case, "egress_seen.txt")
    sim_seconds = (0.0, 0.0)
    if args.no_sim:
        print(f"simulation left out, checking {log}")
        report("testbench run", False, "not run in this invocation (--no-sim), so the egress is not known bit-exact")
    else:
        if os.path.exists(log):
            os.remove(log)
        passed, sim_seconds = accuracy.run_simulation(args.tb, args.case, log)
        RESULTS.extend(accuracy.RESULTS)
        accuracy.RESULTS.clear()
        if not passed:
            return
    try:
        check_case(args.case, log, sim_seconds, args.self_checks)
    except (OSError, ValueError, KeyError, IndexError) as error:
        report("accuracy check", False, f"could not run: {error}")


def run_model(args):
    """The model alone at the four operating points, against the same references."""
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


def main():
    parser = argparse.ArgumentParser(description="Accuracy of the a priori mode against floating-point max-log MAP")
    parser.add_argument("case", nargs="?", help="case folder written by gen_case.py, run on the block's testbench")
    parser.add_argument("--tb", default=DEFAULT_TB, help="testbench binary")
    parser.add_argument("--log", help="egress log (default: egress_seen.txt in the case folder)")
    parser.add_argument("--no-sim", action="store_true", help="check an existing egress log")
    parser.add_argument("--self-checks", type=int, default=3,
                        help="vectors on which this script's references are compared with the model's")
    parser.add_argument("--model", action="store_true", help="run the model alone at every point instead of a case")
    parser.add_argument("--vectors", type=int, default=10000, help="vectors a point (--model)")
    parser.add_argument("--seed", type=int, default=1, help="seed (--model)")
    parser.add_argument("--jobs", type=int, default=2, help="processes (--model)")
    parser.add_argument("--points", nargs="*", help="points to run, as 16qam-3 or 64qam-14 (--model, default all four)")
    parser.add_argument("--reference-only", action="store_true",
                        help="measure the fixed-point exhaustive reference against float without the model (--model)")
    args = parser.parse_args()
    if bool(args.case) == args.model:
        parser.error("give either a case folder or --model")

    started = time.monotonic()
    if args.model:
        run_model(args)
    else:
        run_case(args)
    passed = sum(RESULTS)
    print(f"prior accuracy took {time.monotonic() - started:.0f} s")
    print(f"{passed} passed, {len(RESULTS) - passed} failed")
    return 0 if passed == len(RESULTS) else 1


if __name__ == "__main__":
    sys.exit(main())
