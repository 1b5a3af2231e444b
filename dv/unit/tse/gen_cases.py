#!/usr/bin/env python3
"""Write stimulus and expected records for the engine testbench."""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import tse_model as tm  # noqa: E402

MAX_LAYERS = 8
FRAC = 1 << 16
R_MAX = (1 << 17) - 1
Z_MAX = (1 << 23) - 1
NO_CAP = 65535


def q16(value, limit):
    return int(max(-limit - 1, min(limit, round(value * FRAC))))


def make_context(rng, mods, rho, antennas=16):
    """Random Gaussian channel, regularized, factorized and scaled to Q2.16."""
    layers = len(mods)
    sizes = [tm.PAM_OF_MOD[m] for m in mods]
    scale = np.array([1.0 / np.sqrt(2.0 * (s * s - 1) / 3.0) for s in sizes])
    h = (rng.standard_normal((antennas, layers)) + 1j * rng.standard_normal((antennas, layers)))
    h /= np.sqrt(2.0)
    gram = np.diag(scale) @ (h.conj().T @ h + rho * np.eye(layers)) @ np.diag(scale)
    # Factorize with the root at the last index: G = R^H R, R upper triangular
    flip = np.eye(layers)[::-1]
    low = np.linalg.cholesky(flip @ gram @ flip)
    r_mat = flip @ low.conj().T @ flip
    r_mat = r_mat.conj().T
    r_mat = np.triu(r_mat)
    peak = np.max(np.abs(np.concatenate([r_mat.real.ravel(), r_mat.imag.ravel()])))
    norm = 1.8 / peak
    r_mat *= norm
    w = rho * scale ** 2 * norm ** 2
    rows = []
    e_raw = []
    for k in range(layers):
        row = []
        for l in range(layers):
            if l < k:
                row.append((0, 0))
            elif l == k:
                row.append((q16(abs(r_mat[k, k]), R_MAX), 0))
            else:
                row.append((q16(r_mat[k, l].real, R_MAX), q16(r_mat[k, l].imag, R_MAX)))
        rows.append(row)
        diag = abs(r_mat[k, k])
        e_raw.append(q16(diag - w[k] / diag, R_MAX))
    return rows, e_raw, norm


def make_vector(rng, ctx, sigma):
    layers = ctx.layers
    symbols = []
    for l in range(layers):
        size = ctx.levels[l].size
        symbols.append((int(rng.integers(size)), int(rng.integers(size))))
    z = []
    for k in range(layers):
        acc = 0j
        for l in range(k, layers):
            re, im = ctx.r_rows[k][l]
            size = ctx.levels[l].size
            x = complex(tm.level_value(size, symbols[l][0]), tm.level_value(size, symbols[l][1]))
            acc += complex(re, im) / FRAC * x
        acc += sigma * (rng.standard_normal() + 1j * rng.standard_normal()) / np.sqrt(2.0)
        z.append((q16(acc.real, Z_MAX), q16(acc.imag, Z_MAX)))
    return z


def hex_signed(value, width):
    return format(value & ((1 << width) - 1), "x")


class Writer:
    def __init__(self, stim_path, expect_path):
        self.stim = open(stim_path, "w", encoding="ascii")
        self.expect = open(expect_path, "w", encoding="ascii")
        self.records = 0

    def job(self, layers, tuple_size):
        self.stim.write(f"J {layers} {tuple_size}\n")

    def context(self, slot, ctx, e_raw):
        for k in range(ctx.layers):
            fields = [f"B {slot} {k} {int(k == ctx.layers - 1)} {ctx.mods[k]}",
                      hex_signed(e_raw[k], 18), format(ctx.clip, "x")]
            for l in range(MAX_LAYERS):
                re, im = ctx.r_rows[k][l] if l < ctx.layers else (0, 0)
                fields.append(hex_signed(re, 18))
                fields.append(hex_signed(im, 18))
            self.stim.write(" ".join(fields) + "\n")

    def vector(self, seq, slot, ctx_slot, cap, z, record, abort_at=None):
        fields = [f"V {seq} {slot} {ctx_slot} {cap}"]
        for k in range(MAX_LAYERS):
            re, im = z[k] if k < len(z) else (0, 0)
            fields.append(hex_signed(re, 24))
            fields.append(hex_signed(im, 24))
        self.stim.write(" ".join(fields) + "\n")
        hyp, has, diff, nodes = record
        total = len(hyp)
        hyp_word = sum(b << j for j, b in enumerate(hyp))
        has_word = sum(b << j for j, b in enumerate(has))
        diff_text = " ".join(format(d, "x") for d in diff)
        self.expect.write(f"{slot} {nodes} {total} {hyp_word:x} {has_word:x} {diff_text}\n")
        self.records += 1

    def wait_idle(self):
        self.stim.write("W\n")

    def abort(self, delay):
        self.stim.write(f"A {delay}\n")

    def close(self):
        self.stim.write("E\n")
        self.stim.close()
        self.expect.close()


def check_invariants(ctx, z, tuple_size, record, search):
    """Compare an uncapped search with exhaustive ML and clipped max-log."""
    ml_metric, ml_bits, counter, unique = tm.exhaustive(ctx, z)
    errors = []
    if search.hyp_metric != ml_metric:
        errors.append(f"hypothesis metric {search.hyp_metric} != ML {ml_metric}")
    if unique and search.hyp_bits != ml_bits:
        errors.append("hypothesis bits differ from unique ML")
    if tuple_size == tm.MAX_TUPLE:
        hyp, has, diff, _ = record
        for j in range(ctx.total_bits):
            got = diff[j] if has[j] else ctx.clip
            want = min(ctx.clip, counter[j] - ml_metric)
            if got != want:
                errors.append(f"bit {j}: counter difference {got} != max-log {want}")
    return errors


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--vectors", type=int, default=12, help="vectors per case")
    parser.add_argument("--exhaustive-limit", type=int, default=70000,
                        help="largest tree checked against exhaustive search")
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    writer = Writer(args.out / "stim.txt", args.out / "expect.txt")

    cases = []
    # Every modulation alone, N from 1 to 8, across tuple sizes and caps
    for layers in range(1, MAX_LAYERS + 1):
        for mod in range(4):
            tuple_size = [1, 16, 4, 16, 8, 2, 16, 12][(layers + mod) % 8]
            cases.append(([mod] * layers, tuple_size))
    # Mixed modulations, including QPSK beside 256-QAM
    for layers in (2, 3, 4, 6, 8):
        for _ in range(2):
            mods = [int(m) for m in rng.integers(0, 4, layers)]
            mods[0] = 0
            mods[-1] = 3
            cases.append((mods, int(rng.choice([1, 3, 16]))))
    # Corner cases: one layer with T = 1 and T = 16
    cases.append(([2], 1))
    cases.append(([3], 16))

    seq = 0
    ctx_slot = 0
    invariant_failures = 0
    invariant_checks = 0
    for case_index, (mods, tuple_size) in enumerate(cases):
        layers = len(mods)
        rho = float(rng.choice([0.0, 0.05, 0.3]))
        rows, e_raw, norm = make_context(rng, mods, rho)
        sigma = float(rng.choice([0.02, 0.1, 0.3])) * norm
        clip = int(rng.choice([4, 16, 64])) * FRAC
        ctx = tm.Context(mods, rows, e_raw, clip)
        writer.job(layers, tuple_size)
        writer.context(ctx_slot, ctx, e_raw)
        tree = 1
        for m in mods:
            tree *= tm.PAM_OF_MOD[m] ** 2
        for v in range(args.vectors):
            z = make_vector(rng, ctx, sigma)
            choice = v % 4
            if choice == 0:
                cap = NO_CAP
            elif choice == 1:
                cap = layers
            else:
                cap = layers + int(rng.integers(0, 4 * layers + 8))
            search = tm.Search(ctx, tuple_size, cap, z)
            record = search.run()
            if cap == NO_CAP and tree <= args.exhaustive_limit:
                invariant_checks += 1
                errors = check_invariants(ctx, z, tuple_size, record, search)
                if errors:
                    invariant_failures += 1
                    print(f"case {case_index} vector {v}: " + "; ".join(errors[:3]))
            writer.vector(seq, seq % 128, ctx_slot, cap, z, record)
            seq += 1
        writer.wait_idle()
        ctx_slot = (ctx_slot + 1) % 4
        print(f"case {case_index}: mods {mods} T {tuple_size} done", flush=True)
    writer.close()
    print(f"{writer.records} records written, invariant checks {invariant_checks}, "
          f"failed {invariant_failures}")
    return 1 if invariant_failures else 0


if __name__ == "__main__":
    sys.exit(main())
