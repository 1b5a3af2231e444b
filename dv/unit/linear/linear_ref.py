#!/usr/bin/env python3
"""Stimulus and expected values for the MAC array and solver unit benches.

The arithmetic follows the uplink matched filter, the forward substitution
and the downlink precoder of the linear datapath chapter, on Python integers.
Downlink channels are factorized by the preprocessing model, and every
downlink vector is also checked here against the model's own precoder and
given a floating-point regularized zero-forcing reference.
"""

import argparse
import functools
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from kurmodel import linear as model_linear  # noqa: E402
from kurmodel.descriptor import DOWNLINK, Descriptor  # noqa: E402
from kurmodel.preprocess import preprocess  # noqa: E402

MOD_ENERGY = [2, 10, 42, 170]
MOD_SCALE = [46341, 20724, 10112, 5026]
MAX_LAYERS = 8
# Precoder accuracy: -40 dB EVM or lower for symbols of at least this rms
MIN_SYMBOL_RMS = 4096


def rnd(value, shift):
    if shift <= 0:
        return value << (-shift)
    return (value + (1 << (shift - 1))) >> shift


def sat(value, low, high):
    return max(low, min(high, value))


def sat_signed(value, width):
    return sat(value, -(1 << (width - 1)), (1 << (width - 1)) - 1)


def matched_filter(h, y, perm, mods, exp, layers):
    b = [(0, 0)] * MAX_LAYERS
    for level in range(layers):
        layer = perm[level]
        acc_re = 0
        acc_im = 0
        for antenna, (yr, yi) in enumerate(y):
            hr, hi = h[antenna][layer]
            acc_re += hr * yr + hi * yi
            acc_im += hr * yi - hi * yr
        d = MOD_SCALE[mods[level]]
        b[level] = (sat_signed(rnd(d * acc_re, 2 * exp), 32),
                    sat_signed(rnd(d * acc_im, 2 * exp), 32))
    return b


def forward(b, r, inv_r, layers):
    z = [(0, 0)] * MAX_LAYERS
    for level in range(layers):
        acc_re = b[level][0] << 16
        acc_im = b[level][1] << 16
        for m in range(level):
            rr, ri = r[m][level]
            zr, zi = z[m]
            acc_re -= rr * zr + ri * zi
            acc_im -= rr * zi - ri * zr
        q_re = sat_signed(rnd(acc_re, 16), 27)
        q_im = sat_signed(rnd(acc_im, 16), 27)
        z[level] = (sat_signed(rnd(q_re * inv_r[level], 16), 24),
                    sat_signed(rnd(q_im * inv_r[level], 16), 24))
    return z


def backward(u, r, inv_r, layers):
    w = [(0, 0)] * MAX_LAYERS
    for level in range(layers - 1, -1, -1):
        acc_re = u[level][0] << 16
        acc_im = u[level][1] << 16
        for m in range(level + 1, layers):
            rr, ri = r[level][m]
            wr, wi = w[m]
            acc_re -= rr * wr - ri * wi
            acc_im -= rr * wi + ri * wr
        q_re = sat_signed(rnd(acc_re, 16), 27)
        q_im = sat_signed(rnd(acc_im, 16), 27)
        w[level] = (sat_signed(rnd(q_re * inv_r[level], 16), 24),
                    sat_signed(rnd(q_im * inv_r[level], 16), 24))
    return w


def precode(h, s, perm, exp, r, inv_r, beta, layers, antennas):
    """Antenna samples and saturated count of one downlink vector."""
    v = [(0, 0)] * MAX_LAYERS
    for level in range(layers):
        v[level] = (rnd(s[perm[level]][0], 3), rnd(s[perm[level]][1], 3))
    u = forward(v, r, inv_r, layers)
    w = backward(u, r, inv_r, layers)
    x = []
    saturated = 0
    for antenna in range(antennas):
        acc_re = 0
        acc_im = 0
        for level in range(layers):
            hr, hi = h[antenna][perm[level]]
            wr, wi = w[level]
            acc_re += hr * wr - hi * wi
            acc_im += hr * wi + hi * wr
        x_re = rnd(beta * acc_re, 2 * exp - 4)
        x_im = rnd(beta * acc_im, 2 * exp - 4)
        clamped = (sat_signed(x_re, 16), sat_signed(x_im, 16))
        saturated += int(clamped != (x_re, x_im))
        x.append(clamped)
    return x, saturated


def conditioned_channel(rng, antennas, layers, condition, amplitude):
    """Gaussian channel with its singular values spread to a condition number."""
    raw = (rng.standard_normal((antennas, layers)) + 1j * rng.standard_normal((antennas, layers)))
    left, _, right = np.linalg.svd(raw, full_matrices=False)
    singular = np.geomspace(1.0, 1.0 / condition, layers)
    h = (left * singular[np.newaxis, :]) @ right
    h *= amplitude / np.abs(h).max()
    return np.round(h.real) + 1j * np.round(h.imag)


def spread_channel(rng, antennas, layers, condition, s_max, right=None):
    """H = Q diag(s) W: orthonormal Q, unitary W (random unless given as
    right), singular values falling geometrically from s_max to
    s_max / condition, entries rounded."""
    def gaussian(rows, cols):
        return rng.standard_normal((rows, cols)) + 1j * rng.standard_normal((rows, cols))
    q, _ = np.linalg.qr(gaussian(antennas, layers))
    if right is None:
        right, _ = np.linalg.qr(gaussian(layers, layers))
    singular = s_max * np.geomspace(1.0, 1.0 / condition, layers)
    h = (q * singular[np.newaxis, :]) @ right
    return np.round(h.real) + 1j * np.round(h.imag)


def qam_symbols(rng, orders, symbol_rms):
    """One vector of square QAM symbols of the given rms, one order a layer."""
    sym = []
    for order in orders:
        levels = 1 << (order + 1)
        energy = 2 * (levels * levels - 1) / 3
        i, q = rng.integers(0, levels, 2) * 2 - (levels - 1)
        sym.append(complex(i, q) * symbol_rms / np.sqrt(energy))
    sym = np.array(sym)
    return np.round(sym.real) + 1j * np.round(sym.imag)


def float_precoder(hm, alpha, sym):
    """Floating-point regularized zero-forcing output at beta 2^14, in LSB."""
    gram = hm.conj().T @ hm + alpha * np.eye(hm.shape[1])
    return 2**15 * hm @ np.linalg.solve(gram, sym)


def write_dl_job(path, name, layers, antennas, chans, rho, beta, symbol_rms):
    """Write one downlink job: the model's contexts, exact samples and float
    references. chans holds (hfull, symbols) a channel."""
    alpha = rho / 256
    desc = Descriptor(direction=DOWNLINK, layers=layers, antennas=antennas, rho=rho, beta=beta,
                      pivot_threshold=0)
    group = len(chans[0][1])
    lines = [f"{layers} {antennas} {group} {len(chans)} {beta} {symbol_rms}"]
    mismatches = 0
    for hfull, symbols in chans:
        context = preprocess(desc, hfull)
        perm = context.perm + list(range(layers, MAX_LAYERS))
        r = [[(0, 0)] * MAX_LAYERS for _ in range(MAX_LAYERS)]
        inv_r = [0] * MAX_LAYERS
        for level, entry in enumerate(context.levels):
            r[level] = [tuple(int(v) for v in pair) for pair in entry.r] + \
                [(0, 0)] * (MAX_LAYERS - len(entry.r))
            inv_r[level] = entry.inv_r
        exp = context.block_exp
        h = [[(int(hfull[a, k].real), int(hfull[a, k].imag)) for k in range(MAX_LAYERS)]
             for a in range(antennas)]
        lines.append(f"{exp}")
        for level in range(MAX_LAYERS):
            row = " ".join(f"{re} {im}" for re, im in r[level])
            lines.append(f"{perm[level]} 0 {inv_r[level]} {row}")
        for antenna in range(antennas):
            lines.append(" ".join(f"{re} {im}" for re, im in h[antenna]))
        hm = hfull[:, :layers]
        for sym in symbols:
            s = [(int(sym[k].real), int(sym[k].imag)) for k in range(layers)]
            s += [(0, 0)] * (MAX_LAYERS - layers)
            x, saturated = precode(h, s, perm, exp, r, inv_r, beta, layers, antennas)
            model_x, model_saturated, _ = model_linear.precode(
                context, desc, [complex(*pair) for pair in s])
            if [complex(*pair) for pair in x] != list(model_x) or saturated != model_saturated:
                mismatches += 1
            x_float = beta / 2**14 * float_precoder(hm, alpha, sym)
            lines.append(" ".join(f"{re} {im}" for re, im in s))
            lines.append(" ".join(f"{re} {im}" for re, im in x) + f" {saturated}")
            lines.append(" ".join(f"{v.real:.4f} {v.imag:.4f}" for v in x_float))
    path.write_text("\n".join(lines) + "\n")
    if mismatches:
        raise SystemExit(f"{name}: bench reference and model precoder disagree on "
                         f"{mismatches} vectors")


def write_dl_case(path, name, seed, layers, antennas, group, channels, condition, alpha, headroom,
                  symbol_rms):
    """Downlink case of 64-QAM symbols on channels of a set condition number."""
    rng = np.random.default_rng(seed)
    amplitude = 12000.0
    chans = []
    for _ in range(channels):
        h = conditioned_channel(rng, antennas, layers, condition, amplitude)
        hfull = np.zeros((antennas, MAX_LAYERS), dtype=complex)
        hfull[:, :layers] = h
        symbols = []
        for _ in range(group):
            points = rng.integers(0, 8, (layers, 2)) * 2 - 7
            sym = (points[:, 0] + 1j * points[:, 1]) / np.sqrt(42.0) * symbol_rms
            symbols.append(np.round(sym.real) + 1j * np.round(sym.imag))
        chans.append((hfull, symbols))

    # Beta puts the largest sample at the headroom fraction of full scale
    peak = 0.0
    for hfull, symbols in chans:
        for sym in symbols:
            peak = max(peak, np.abs(float_precoder(hfull[:, :layers], alpha, sym)).max())
    beta = int(min((1 << 16) - 1, headroom * 32767 / peak * 2**14))
    write_dl_job(path, name, layers, antennas, chans, int(alpha * 256), beta, symbol_rms)
    print(f"{name}: downlink N={layers} A={antennas} G={group} channels={channels} "
          f"vectors={group * channels} beta={beta} condition={condition} symbols={symbol_rms} rms")


SWEEP_KINDS = {
    # kind: (layers and antennas, or None for 1 to 8 and N or 8 to 32;
    #        s_max, or None for 1,000 to 20,000)
    "mixed": (None, None),
    "strong": (None, 20000.0),
    "full": ((MAX_LAYERS, 32), 20000.0),
    # Drawn by correlated_job
    "correlated": None,
}


def beta_for(chans, layers, rho, target):
    """Beta putting the largest float I or Q part of the job at target."""
    peak = 0.0
    for hfull, symbols in chans:
        for sym in symbols:
            x = float_precoder(hfull[:, :layers], rho / 256, sym)
            peak = max(peak, np.abs(x.real).max(), np.abs(x.imag).max())
    return int(min((1 << 16) - 1, np.floor(16384 * target / peak)))


def sweep_job(seed, kind, symbol_rms):
    """Random job of the precoder accuracy sweep: 3 channels of 8 vectors at a
    condition number from 1 to 30, alpha 0 or rho up to 2^20, a random QAM
    order a layer, beta putting the largest float I or Q at 30,000 or 4,000.
    The same seed gives the same channels and symbol points at every rms."""
    if kind == "correlated":
        return correlated_job(seed, symbol_rms)
    shape, fixed_s_max = SWEEP_KINDS[kind]
    rng = np.random.default_rng(seed)
    if shape:
        layers, antennas = shape
    else:
        layers = int(rng.integers(1, MAX_LAYERS + 1))
        antennas = int(rng.integers(max(8, layers), 33))
    condition = float(np.exp(rng.uniform(0.0, np.log(30.0))))
    s_max = fixed_s_max or float(np.exp(rng.uniform(np.log(1000.0), np.log(20000.0))))
    rho = 0 if rng.random() < 0.5 else int(rng.integers(1, (1 << 20) + 1))
    target = 30000.0 if rng.random() < 0.5 else 4000.0
    orders = rng.integers(0, 4, layers)
    chans = []
    for _ in range(3):
        hfull = np.zeros((antennas, MAX_LAYERS), dtype=complex)
        hfull[:, :layers] = spread_channel(rng, antennas, layers, condition, s_max)
        chans.append((hfull, [qam_symbols(rng, orders, symbol_rms) for _ in range(8)]))
    beta = beta_for(chans, layers, rho, target)
    return dict(layers=layers, antennas=antennas, condition=condition, s_max=s_max, rho=rho,
                chans=chans, beta=beta)


# Right factor of two nearly parallel columns of one norm
PAIR_RIGHT = np.array([[1.0, 1.0], [1.0, -1.0]]) / np.sqrt(2.0)
CORRELATED_DRAWS = 200


def point_symbols(points, orders, symbol_rms):
    """8 vectors of QAM symbols whose points come from their own seed."""
    rng = np.random.default_rng(points)
    return [qam_symbols(rng, orders, symbol_rms) for _ in range(8)]


def model_evm(hfull, layers, rho, beta, symbols):
    """EVM in dB of the model's precoder against the float precoder on one
    channel."""
    desc = Descriptor(direction=DOWNLINK, layers=layers, antennas=hfull.shape[0], rho=rho,
                      beta=beta, pivot_threshold=0)
    context = preprocess(desc, hfull)
    error = 0.0
    power = 0.0
    for sym in symbols:
        x, _, _ = model_linear.precode(context, desc, list(sym) + [0j] * (MAX_LAYERS - layers))
        x_float = beta / 2**14 * float_precoder(hfull[:, :layers], rho / 256, sym)
        error += np.sum(np.abs(np.array(x) - x_float) ** 2)
        power += np.sum(np.abs(x_float) ** 2)
    return 10 * np.log10(error / power)


@functools.lru_cache(maxsize=None)
def correlated_channels(seed):
    """Shape, s_max, beta target, QAM orders and three (channel, symbol point
    seed) pairs of a correlated job. Each channel is the worst of 200 draws
    by the model's EVM with its own symbol points at 16,384 LSB rms and a
    beta for that channel alone, so the choice is the same at every rms and
    saturation does not decide it."""
    rng = np.random.default_rng(seed)
    layers = 2
    antennas = int(rng.integers(8, 33))
    s_max = float(np.exp(rng.uniform(np.log(1000.0), np.log(20000.0))))
    target = 30000.0 if rng.random() < 0.5 else 4000.0
    orders = rng.integers(0, 4, layers)
    drawn = []
    for _ in range(3):
        points = int(rng.integers(1 << 62))
        symbols = point_symbols(points, orders, 16384)
        worst = None
        kept = 0
        while kept < CORRELATED_DRAWS:
            condition = rng.uniform(28.0, 29.5)
            h = spread_channel(rng, antennas, layers, condition, s_max, PAIR_RIGHT)

            # Keep only draws that rounding left at condition number 30 or less
            if np.linalg.cond(h) > 30.0:
                continue
            kept += 1
            hfull = np.zeros((antennas, MAX_LAYERS), dtype=complex)
            hfull[:, :layers] = h
            beta = beta_for([(hfull, symbols)], layers, 0, target)
            evm = model_evm(hfull, layers, 0, beta, symbols)
            if worst is None or evm > worst[0]:
                worst = (evm, hfull)
        drawn.append((worst[1], points))
    return layers, antennas, s_max, target, orders, drawn


def correlated_job(seed, symbol_rms):
    """Sweep job of two nearly parallel columns of one norm: H = Q diag(s_max,
    s_max / c) W with W of PAIR_RIGHT and c from 28 to 29.5, 8 to 32
    antennas, alpha 0, otherwise as sweep_job. The condition reported is the
    largest of the three rounded channels."""
    layers, antennas, s_max, target, orders, drawn = correlated_channels(seed)
    chans = [(hfull, point_symbols(points, orders, symbol_rms)) for hfull, points in drawn]
    beta = beta_for(chans, layers, 0, target)
    condition = max(float(np.linalg.cond(hfull[:, :layers])) for hfull, _ in chans)
    return dict(layers=layers, antennas=antennas, condition=condition, s_max=s_max, rho=0,
                chans=chans, beta=beta)


@functools.lru_cache(maxsize=None)
def orthogonal_channel(layers, antennas):
    """Orthogonal columns of Hadamard signs, all of one norm, with the entry
    that brings the normalized diagonal of R closest under 2. Antennas is 8,
    16 or 32. Returns the channel, the entry and the diagonal's inverse."""
    signs = np.array([[1.0]])
    while signs.shape[0] < antennas:
        signs = np.kron(signs, np.array([[1.0, 1.0], [1.0, -1.0]]))
    desc = Descriptor(direction=DOWNLINK, layers=layers, antennas=antennas, rho=0, beta=1,
                      pivot_threshold=0)
    best = None
    for k in range(8, 16):
        largest = min(int(np.sqrt(((1 << (2 * k)) - 1) / antennas)), 32767)
        for entry in range(max(1, largest - 24), largest + 1):
            hfull = np.zeros((antennas, MAX_LAYERS), dtype=complex)
            hfull[:, :layers] = entry * signs[:, :layers]
            inverse = preprocess(desc, hfull).levels[0].inv_r
            if best is None or inverse < best[2]:
                best = (hfull, entry, inverse)
    return best


def orthogonal_job(seed, layers, antennas, component):
    """The sweep's worst kind of job for the precoder's rounding: the
    orthogonal channel above with QPSK of the given component amplitude,
    drawn independently on every layer. Each layer then has the smallest w
    the format gives for its symbols, and the errors of its three roundings
    (the symbol scaling and the two solves) repeat on every vector instead
    of averaging out."""
    rng = np.random.default_rng(seed)
    hfull, entry, _ = orthogonal_channel(layers, antennas)
    chans = []
    for _ in range(3):
        symbols = []
        for _ in range(8):
            pattern = rng.integers(0, 2, (layers, 2)) * 2 - 1
            symbols.append(component * (pattern[:, 0] + 1j * pattern[:, 1]))
        chans.append((hfull, symbols))
    beta = beta_for(chans, layers, 0, 30000.0)
    return dict(layers=layers, antennas=antennas, condition=1.0, s_max=entry * np.sqrt(antennas),
                rho=0, chans=chans, beta=beta)


def write_generated_dl_case(path, name, job, symbol_rms):
    """Write a sweep, orthogonal or typed job."""
    write_dl_job(path, name, job["layers"], job["antennas"], job["chans"], job["rho"],
                 job["beta"], symbol_rms)
    print(f"{name}: downlink N={job['layers']} A={job['antennas']} condition="
          f"{job['condition']:.2f} rho={job['rho']} beta={job['beta']} symbols={symbol_rms} rms")


def make_channel(rng, layers, antennas, mods, style):
    """Random channel, permutation and a floating-point Cholesky factor."""
    if style == "small":
        amplitude = 40.0
    elif style == "tiny":
        amplitude = 2.0
    elif style == "huge":
        amplitude = 20000.0
    else:
        amplitude = float(rng.choice([500.0, 3000.0, 9000.0]))
    h_float = (rng.standard_normal((antennas, MAX_LAYERS)) +
               1j * rng.standard_normal((antennas, MAX_LAYERS))) * amplitude
    if style == "huge":
        h_float = np.clip(h_float.real, -32768, 32767) + 1j * np.clip(h_float.imag, -32768, 32767)
    h = [[(int(np.clip(round(h_float[a, k].real), -32768, 32767)),
           int(np.clip(round(h_float[a, k].imag), -32768, 32767)))
          for k in range(MAX_LAYERS)] for a in range(antennas)]
    perm = list(rng.permutation(layers)) + list(range(layers, MAX_LAYERS))
    level_mods = [mods[perm[level]] for level in range(MAX_LAYERS)]

    # Normalized Gram matrix in tree order, scaled by the constellation scale
    hm = np.array([[complex(*h[a][perm[t]]) for t in range(layers)] for a in range(antennas)])
    d = np.array([MOD_SCALE[level_mods[t]] / 65536.0 for t in range(layers)])
    gram = (hm.conj().T @ hm) * np.outer(d, d) + 1e-3 * np.eye(layers)
    pmax = max(gram[t, t].real for t in range(layers)) * 2**24
    exp = (int(pmax).bit_length() - 1 - 24) // 2 if pmax >= 1 else 0
    if style == "exp_shift":
        exp += int(rng.integers(-3, 4))
    elif style == "exp_low":
        exp -= int(rng.integers(5, 9))
    elif style == "tiny":
        exp = -int(rng.integers(0, 9))
    gnorm = gram * 2.0**(-2 * exp)
    upper = np.linalg.cholesky(gnorm).conj().T
    r = [[(0, 0)] * MAX_LAYERS for _ in range(MAX_LAYERS)]
    inv_r = [0] * MAX_LAYERS
    for t in range(layers):
        for u in range(layers):
            if u > t:
                r[t][u] = (sat_signed(int(round(upper[t, u].real * 65536)), 18),
                           sat_signed(int(round(upper[t, u].imag * 65536)), 18))
        diag = upper[t, t].real
        r[t][t] = (sat_signed(int(round(diag * 65536)), 18), 0)
        inv_r[t] = sat(int(round(65536 / max(diag, 1e-9))), 0, (1 << 24) - 1)
    if style == "exp_shift" and rng.random() < 0.5:
        inv_r = [sat(v * int(rng.integers(1, 200)), 0, (1 << 24) - 1) for v in inv_r]
    return h, perm, level_mods, exp, r, inv_r


def write_case(path, name, seed, layers, antennas, group, channels, styles, amplitude):
    rng = np.random.default_rng(seed)
    mods = [int(rng.integers(0, 4)) for _ in range(MAX_LAYERS)]
    lines = [f"{layers} {antennas} {group} {channels}"]
    vectors = 0
    for channel in range(channels):
        style = styles[channel % len(styles)]
        h, perm, level_mods, exp, r, inv_r = make_channel(rng, layers, antennas, mods, style)
        lines.append(f"{exp}")
        for level in range(MAX_LAYERS):
            row = " ".join(f"{re} {im}" for re, im in r[level])
            lines.append(f"{perm[level]} {level_mods[level]} {inv_r[level]} {row}")
        for antenna in range(antennas):
            lines.append(" ".join(f"{re} {im}" for re, im in h[antenna]))
        for _ in range(group):
            scale = amplitude if amplitude else float(rng.choice([300.0, 3000.0, 12000.0]))
            y = [(int(np.clip(round(rng.standard_normal() * scale), -32768, 32767)),
                  int(np.clip(round(rng.standard_normal() * scale), -32768, 32767)))
                 for _ in range(antennas)]
            if rng.random() < 0.05:
                y = [(32767 * int(rng.choice([-1, 1])), -32768) for _ in range(antennas)]
            b = matched_filter(h, y, perm, level_mods, exp, layers)
            z = forward(b, r, inv_r, layers)
            lines.append(" ".join(f"{re} {im}" for re, im in y))
            lines.append(" ".join(f"{re} {im}" for re, im in b))
            lines.append(" ".join(f"{re} {im}" for re, im in z))
            vectors += 1
    path.write_text("\n".join(lines) + "\n")
    print(f"{name}: N={layers} A={antennas} G={group} channels={channels} vectors={vectors}")


CASES = [
    # name, seed, layers, antennas, group, channels, channel styles, sample amplitude
    # A small first case leaves most weight slots unloaded after reset
    ("cold2", 10, 2, 12, 6, 3, ["normal"], 0),
    ("mixed8", 11, 8, 32, 12, 7, ["normal", "exp_shift", "huge", "small"], 0),
    ("mixed4", 12, 4, 32, 10, 6, ["normal", "exp_shift"], 0),
    ("odd3", 13, 3, 20, 9, 5, ["normal", "exp_shift", "small"], 0),
    ("odd5", 14, 5, 17, 7, 5, ["normal", "exp_shift"], 0),
    ("one", 15, 1, 8, 6, 5, ["normal", "exp_shift"], 0),
    ("odd7", 16, 7, 9, 8, 5, ["normal", "huge"], 0),
    ("two32", 17, 2, 32, 8, 5, ["normal"], 0),
    ("six24", 18, 6, 24, 8, 5, ["normal", "exp_shift"], 0),
    ("saturate", 19, 8, 32, 8, 6, ["tiny", "exp_low"], 0),
    ("five32", 23, 5, 32, 9, 5, ["normal", "exp_shift", "huge"], 0),
    ("six32", 24, 6, 32, 9, 5, ["normal", "exp_shift", "small"], 0),
    ("five21", 25, 5, 21, 8, 5, ["normal", "exp_shift"], 0),
    ("six25", 26, 6, 25, 8, 5, ["normal", "huge"], 0),
    ("seven32", 29, 7, 32, 8, 4, ["normal", "exp_shift"], 0),
    ("rate8", 21, 8, 32, 96, 6, ["normal"], 3000.0),
    ("rate4", 22, 4, 32, 96, 6, ["normal"], 3000.0),
    ("rate6", 27, 6, 32, 96, 6, ["normal"], 3000.0),
    ("rate5", 28, 5, 32, 96, 6, ["normal"], 3000.0),
]


DL_CASES = [
    # name, seed, layers, antennas, group, channels, condition, alpha, headroom, symbol rms
    ("dl8", 31, 8, 32, 10, 6, 30.0, 0.0, 0.5, 16384),
    ("dl4", 32, 4, 32, 10, 5, 10.0, 3000.0, 0.5, 16384),
    ("dl_odd", 33, 5, 20, 8, 5, 30.0, 100.0, 0.5, 16384),
    ("dl_one", 34, 1, 8, 6, 5, 1.0, 0.0, 0.5, 16384),
    ("dl_small", 35, 3, 9, 8, 5, 20.0, 0.0, 0.5, 16384),
    ("dl_sat", 36, 8, 32, 8, 5, 30.0, 0.0, 3.0, 16384),
    ("dl_rate8", 37, 8, 32, 96, 6, 30.0, 0.0, 0.5, 16384),
    # Symbols below the EVM target's range
    ("dl8_low", 38, 8, 32, 50, 8, 30.0, 0.0, 0.5, 640),
    ("dl8_below", 39, 8, 32, 50, 8, 30.0, 0.0, 0.5, 256),
]


DL_TYPED = [
    # name, rho, beta, channel (a row an antenna), symbols (a row a vector)
    # Two nearly parallel columns of one norm, condition number 29.5
    ("dl_corr_pair", 0, 451,
     [[-891 + 1945j, -706 + 2032j],
      [3396 - 1537j, 3291 - 1652j],
      [1006 + 589j, 817 + 528j],
      [-511 + 3553j, -505 + 3478j],
      [90 + 3537j, 178 + 3673j],
      [66 - 2164j, 54 - 1942j],
      [-4133 - 76j, -4281 - 377j],
      [-840 - 635j, -748 - 562j]],
     [[11585 + 11585j, -11585 - 11585j]]),
]


def typed_job(rho, beta, channel, vectors):
    """Job of one typed-in channel; returns the job and its symbol rms."""
    h = np.array(channel)
    antennas, layers = h.shape
    hfull = np.zeros((antennas, MAX_LAYERS), dtype=complex)
    hfull[:, :layers] = h
    symbols = [np.array(sym) for sym in vectors]
    symbol_rms = int(round(np.sqrt(np.mean(np.abs(np.array(vectors)) ** 2))))
    job = dict(layers=layers, antennas=antennas, condition=float(np.linalg.cond(h)), rho=rho,
               chans=[(hfull, symbols)], beta=beta)
    return job, symbol_rms


def qpsk_rms(component):
    """Symbol rms of QPSK with the given component amplitude, in LSB."""
    return int(round(component * np.sqrt(2)))


DL_GENERATED = [
    # name, symbol rms, kind and seed of a sweep job, or layers, antennas and
    # QPSK component amplitude of an orthogonal job: the worst job of the
    # sweep's full kind at 4,096 and at 640 LSB rms, of its mixed kind (also
    # its worst random job) and of its correlated kind at 4,096, and
    # orthogonal jobs on either side of 4,096
    ("dl_full_min", 4096, ("sweep", "full", 300137)),
    ("dl_full_low", 640, ("sweep", "full", 300125)),
    ("dl_mixed_min", 4096, ("sweep", "mixed", 100130)),
    ("dl_corr_min", 4096, ("sweep", "correlated", 400171)),
    ("dl_orth_min", qpsk_rms(2917), ("orthogonal", 8, 32, 2917)),
    ("dl_orth_low", qpsk_rms(1477), ("orthogonal", 8, 32, 1477)),
]


def generated_job(symbol_rms, spec):
    """The job a DL_GENERATED or sweep entry stands for."""
    if spec[0] == "sweep":
        return sweep_job(spec[2], spec[1], symbol_rms)
    return orthogonal_job(spec[3], spec[1], spec[2], spec[3])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="output folder")
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    names = []
    for name, seed, layers, antennas, group, channels, styles, amplitude in CASES:
        write_case(out / f"{name}.txt", name, seed, layers, antennas, group, channels, styles,
                   amplitude)
        names.append(name)
    (out / "cases.txt").write_text("\n".join(names) + "\n")
    dl_names = []
    for name, seed, layers, antennas, group, channels, condition, alpha, headroom, symbol_rms in DL_CASES:
        write_dl_case(out / f"{name}.txt", name, seed, layers, antennas, group, channels, condition,
                      alpha, headroom, symbol_rms)
        dl_names.append(name)
    for name, rho, beta, channel, vectors in DL_TYPED:
        job, symbol_rms = typed_job(rho, beta, channel, vectors)
        write_generated_dl_case(out / f"{name}.txt", name, job, symbol_rms)
        dl_names.append(name)
    for name, symbol_rms, spec in DL_GENERATED:
        write_generated_dl_case(out / f"{name}.txt", name, generated_job(symbol_rms, spec),
                                symbol_rms)
        dl_names.append(name)
    (out / "dl_cases.txt").write_text("\n".join(dl_names) + "\n")


if __name__ == "__main__":
    main()
