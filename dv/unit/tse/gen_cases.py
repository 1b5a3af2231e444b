#!/usr/bin/env python3
"""Write stimulus and expected records for the engine testbench."""

import argparse
import math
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
PATHS = 6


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

    def vector(self, seq, slot, ctx_slot, cap, z, checkpoints, aborted):
        """Hand-off line and expected record.

        checkpoints lists (nodes, record) after every step that changed the
        record; the last one is the final record. An aborted path must match
        the checkpoint in force at the node count it reports, so only
        vectors that may be aborted carry more than the final one.
        """
        if not aborted:
            checkpoints = checkpoints[-1:]
        fields = [f"V {seq} {slot} {ctx_slot} {cap}"]
        for k in range(MAX_LAYERS):
            re, im = z[k] if k < len(z) else (0, 0)
            fields.append(hex_signed(re, 24))
            fields.append(hex_signed(im, 24))
        self.stim.write(" ".join(fields) + "\n")
        final_nodes = checkpoints[-1][1][3]
        total = len(checkpoints[-1][1][0])
        parts = [f"{slot} {final_nodes} {total} {len(checkpoints)}"]
        for nodes, (hyp, has, diff, _) in checkpoints:
            hyp_word = sum(b << j for j, b in enumerate(hyp))
            has_word = sum(b << j for j, b in enumerate(has))
            parts.append(f"{nodes} {hyp_word:x} {has_word:x}")
            parts.append(" ".join(format(d, "x") for d in diff))
        self.expect.write(" ".join(p for p in parts if p) + "\n")
        self.records += 1

    def wait_idle(self):
        self.stim.write("W\n")

    def abort(self, delay, count):
        """Pulse abort_i `delay` cycles after the next `count` hand-offs."""
        self.stim.write(f"A {delay} {count}\n")

    def stall(self, cycles):
        """Hold the result port not ready for `cycles` cycles from now."""
        self.stim.write(f"S {cycles}\n")

    def hold(self, held, open_cycles):
        """Hold the result port not ready for `held` of every `held + open_cycles` cycles."""
        self.stim.write(f"P {held} {open_cycles}\n")

    def expect_waiting(self, minimum):
        """Require at least `minimum` starts to wait behind a refused record."""
        self.stim.write(f"M {minimum}\n")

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


def run_search(ctx, tuple_size, cap, z):
    """Run one path to its end, keeping the record after each change."""
    search = tm.Search(ctx, tuple_size, cap, z)
    checkpoints = [(search.nodes, search.record())]
    while search.step():
        record = search.record()
        if record[:3] != checkpoints[-1][1][:3]:
            checkpoints.append((search.nodes, record))
    final = search.record()
    if final[:3] != checkpoints[-1][1][:3]:
        checkpoints.append((search.nodes, final))
    # The last checkpoint carries the final node count
    checkpoints[-1] = (checkpoints[-1][0], final)
    return search, checkpoints


class Generator:
    def __init__(self, args, rng, writer):
        self.args = args
        self.rng = rng
        self.writer = writer
        self.seq = 0
        self.ctx_slot = 0
        self.invariant_checks = 0
        self.invariant_failures = 0
        self.bounded = 0

    def new_context(self, mods, tuple_size, noise=None, clip=None):
        rho = float(self.rng.choice([0.0, 0.05, 0.3]))
        rows, e_raw, norm = make_context(self.rng, mods, rho)
        if noise is None:
            noise = float(self.rng.choice([0.02, 0.1, 0.3]))
        if clip is None:
            clip = int(self.rng.choice([4, 16, 64]))
        sigma = noise * norm
        clip *= FRAC
        ctx = tm.Context(mods, rows, e_raw, clip)
        self.writer.job(len(mods), tuple_size)
        self.writer.context(self.ctx_slot, ctx, e_raw)
        return ctx, sigma

    def vector(self, ctx, z, tuple_size, cap, label, aborted=False):
        tree = 1
        for m in ctx.mods:
            tree *= tm.PAM_OF_MOD[m] ** 2
        uncapped = cap == NO_CAP
        if uncapped:
            # Bound an uncapped search; one that completes below the bound
            # is the same search as with no cap at all
            search, checkpoints = run_search(ctx, tuple_size, self.args.node_limit, z)
            if search.done and search.nodes < self.args.node_limit:
                cap = NO_CAP
            else:
                cap = self.args.node_limit
                self.bounded += 1
                uncapped = False
        else:
            search, checkpoints = run_search(ctx, tuple_size, cap, z)
        if uncapped and tree <= self.args.exhaustive_limit:
            self.invariant_checks += 1
            errors = check_invariants(ctx, z, tuple_size, checkpoints[-1][1], search)
            if errors:
                self.invariant_failures += 1
                print(f"{label}: " + "; ".join(errors[:3]))
        self.writer.vector(self.seq, self.seq % 128, self.ctx_slot, cap, z, checkpoints, aborted)
        self.seq += 1

    def next_context_slot(self):
        self.writer.wait_idle()
        self.ctx_slot = (self.ctx_slot + 1) % 4

    def plain_case(self, index, mods, tuple_size):
        ctx, sigma = self.new_context(mods, tuple_size)
        layers = len(mods)
        for v in range(self.args.vectors):
            z = make_vector(self.rng, ctx, sigma)
            choice = v % 4
            if choice == 0:
                cap = NO_CAP
            elif choice == 1:
                cap = layers
            else:
                cap = layers + int(self.rng.integers(0, 4 * layers + 8))
            self.vector(ctx, z, tuple_size, cap, f"case {index} vector {v}")
        self.next_context_slot()
        print(f"case {index}: mods {mods} T {tuple_size} done", flush=True)

    def abort_case(self, index, mods, tuple_size, delay, stall):
        """Abort every busy path, optionally with the result port stalled."""
        ctx, sigma = self.new_context(mods, tuple_size)
        layers = len(mods)
        count = 6
        if stall:
            self.writer.stall(stall)
        self.writer.abort(delay, count)
        for v in range(count):
            z = make_vector(self.rng, ctx, sigma)
            cap = layers + int(self.rng.integers(0, 12 * layers + 40))
            self.vector(ctx, z, tuple_size, cap, f"abort case {index} vector {v}", aborted=True)
        self.next_context_slot()
        print(f"abort case {index}: mods {mods} T {tuple_size} delay {delay} stall {stall} done",
              flush=True)

    def stall_case(self, index, mods, tuple_size, stall):
        """Short caps behind a stalled result port, so that paths end together."""
        ctx, sigma = self.new_context(mods, tuple_size)
        layers = len(mods)
        self.writer.stall(stall)
        for v in range(14):
            z = make_vector(self.rng, ctx, sigma)
            cap = layers + int(self.rng.integers(0, 3))
            self.vector(ctx, z, tuple_size, cap, f"stall case {index} vector {v}")
        self.next_context_slot()
        print(f"stall case {index}: mods {mods} T {tuple_size} stall {stall} done", flush=True)

    def wait_case(self, index, mods, tuple_size, held, open_cycles, count, minimum):
        """Small caps behind a result port held for long stretches, so that starts wait."""
        # A period that shares a factor with the path count always releases the port at the
        # same turns, and can then starve one path's record for as long as vectors arrive
        if math.gcd(held + open_cycles, PATHS) != 1:
            raise ValueError(f"wait case {index}: hold period {held + open_cycles} shares a "
                             f"factor with {PATHS} paths")
        # Use strong noise and a wide clip, because only a path that ends at its cap
        # is announced before it ends
        ctx, sigma = self.new_context(mods, tuple_size, noise=0.3, clip=64)
        layers = len(mods)
        self.writer.expect_waiting(minimum)
        self.writer.hold(held, open_cycles)
        for v in range(count):
            cap = layers + int(self.rng.integers(0, 2))
            # Draw again any vector whose search ends before its cap
            for _ in range(100):
                z = make_vector(self.rng, ctx, sigma)
                if run_search(ctx, tuple_size, cap, z)[0].nodes == cap:
                    break
            else:
                raise RuntimeError(f"wait case {index}: no vector reaches cap {cap}")
            self.vector(ctx, z, tuple_size, cap, f"wait case {index} vector {v}")
        self.next_context_slot()
        print(f"wait case {index}: mods {mods} T {tuple_size} held {held} open {open_cycles} done",
              flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--vectors", type=int, default=12, help="vectors per case")
    parser.add_argument("--exhaustive-limit", type=int, default=70000,
                        help="largest tree checked against exhaustive search")
    parser.add_argument("--node-limit", type=int, default=4096,
                        help="cap given to an uncapped vector whose search runs past it")
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    writer = Writer(args.out / "stim.txt", args.out / "expect.txt")
    gen = Generator(args, rng, writer)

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

    for index, (mods, tuple_size) in enumerate(cases):
        gen.plain_case(index, mods, tuple_size)

    # Paths ending together behind a stalled result port
    gen.stall_case(0, [2] * 4, 8, 300)
    gen.stall_case(1, [0, 3], 16, 1000)
    gen.stall_case(2, [1], 1, 200)

    # Aborts: before any leaf, after the first leaves, and with the port stalled
    abort_cases = [
        ([2] * 8, 4, 0, 0),
        ([1] * 6, 16, 0, 0),
        ([3, 1, 2, 0], 8, 60, 0),
        ([2] * 5, 16, 150, 0),
        ([3], 16, 0, 0),
        ([2] * 8, 2, 10, 1500),
        ([1] * 4, 16, 80, 1500),
        ([0, 3, 2], 1, 300, 1500),
    ]
    for index, (mods, tuple_size, delay, stall) in enumerate(abort_cases):
        gen.abort_case(index, mods, tuple_size, delay, stall)

    # Starts waiting behind refused records, with records of one and of two beats
    gen.wait_case(0, [1] * 4, 16, 35, 2, 200, 20)
    gen.wait_case(1, [2] * 4, 8, 34, 3, 240, 12)

    writer.close()
    print(f"{writer.records} records written, {gen.bounded} uncapped searches bounded at "
          f"{args.node_limit} nodes, invariant checks {gen.invariant_checks}, "
          f"failed {gen.invariant_failures}")
    return 1 if gen.invariant_failures else 0


if __name__ == "__main__":
    sys.exit(main())
