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
# Standard deviation of the a priori LLRs in nats whose mutual information J is 0.5
SIGMA_A = 2.0435
PRIOR_KINDS = ("gaussian", "gaussian", "uniform", "extreme", "small", "sparse", "misleading")
MODE_NAMES = ("plain", "extrinsic", "posterior")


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


def make_vector_symbols(rng, ctx, sigma):
    """Random symbols and their received vector."""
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
    return symbols, z


def hex_signed(value, width):
    return format(value & ((1 << width) - 1), "x")


class Writer:
    def __init__(self, stim_path, expect_path):
        self.stim = open(stim_path, "w", encoding="ascii")
        self.expect = open(expect_path, "w", encoding="ascii")
        self.records = 0

    def job(self, layers, tuple_size, mode=tm.PLAIN, check_empty=False):
        """Job constants; check_empty also checks the record's empty flag."""
        prior = int(mode != tm.PLAIN)
        posterior = int(mode == tm.POSTERIOR)
        self.stim.write(f"J {layers} {tuple_size} {prior} {posterior} {int(check_empty)}\n")

    def context(self, slot, ctx, e_raw):
        for k in range(ctx.layers):
            fields = [f"B {slot} {k} {int(k == ctx.layers - 1)} {ctx.mods[k]}",
                      hex_signed(e_raw[k], 18), format(ctx.clip, "x"),
                      str(ctx.perm[k]), format(ctx.prior_w, "x")]
            for l in range(MAX_LAYERS):
                re, im = ctx.r_rows[k][l] if l < ctx.layers else (0, 0)
                fields.append(hex_signed(re, 18))
                fields.append(hex_signed(im, 18))
            self.stim.write(" ".join(fields) + "\n")

    def vector(self, seq, slot, ctx_slot, cap, z, checkpoints, aborted, prior, soft, skips):
        """Hand-off line and expected record with its LLRs.

        checkpoints lists (nodes, record) after every step that changed the
        record; the last one is the final record. An aborted path must match
        the checkpoint in force at the node count it reports, so only
        vectors that may be aborted carry more than the final one. soft is
        (llr_clip, scale_mant, scale_exp) of the context. skips lists the
        node count after each skipped child, so that an aborted path is
        expected to have skipped those at or below the count it reports.
        """
        if not aborted:
            checkpoints = checkpoints[-1:]
        la_word = sum((v & 0xFF) << (8 * i) for i, v in enumerate(prior.la))
        fields = [f"V {seq} {slot} {ctx_slot} {cap} {prior.a_max} {la_word:x}"]
        for k in range(MAX_LAYERS):
            re, im = z[k] if k < len(z) else (0, 0)
            fields.append(hex_signed(re, 24))
            fields.append(hex_signed(im, 24))
        self.stim.write(" ".join(fields) + "\n")
        final_nodes = checkpoints[-1][1][3]
        total = len(checkpoints[-1][1][0])
        clip, mant, exp = soft
        parts = [f"{slot} {final_nodes} {total} {len(checkpoints)} {prior.mode} {clip} {mant} {exp}",
                 " ".join(hex_signed(v, 8) for v in prior.tree_la)]
        for nodes, record in checkpoints:
            hyp, has, diff, _, empty = record
            hyp_word = sum(b << j for j, b in enumerate(hyp))
            has_word = sum(b << j for j, b in enumerate(has))
            llrs = tm.record_llrs(record, prior.tree_la, clip, mant, exp, prior.mode)
            parts.append(f"{nodes} {empty} {hyp_word:x} {has_word:x}")
            parts.append(" ".join(format(d, "x") for d in diff))
            parts.append(" ".join(hex_signed(v, 8) for v in llrs))
        parts.append(f"{len(skips)}")
        parts.append(" ".join(str(n) for n in skips))
        self.expect.write(" ".join(p for p in parts if p) + "\n")
        self.records += 1

    def wait_idle(self):
        self.stim.write("W\n")

    def label(self, text):
        """Name the case that follows in the testbench log."""
        self.stim.write(f"L {text}\n")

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
    """Compare an uncapped search with exhaustive MAP and clipped max-log."""
    ml_metric, ml_bits, counter, unique = tm.exhaustive(ctx, z, search.prior)
    errors = []
    if search.hyp_metric != ml_metric:
        errors.append(f"hypothesis metric {search.hyp_metric} != MAP {ml_metric}")
    if unique and search.hyp_bits != ml_bits:
        errors.append("hypothesis bits differ from unique MAP")
    if tuple_size == tm.MAX_TUPLE:
        hyp, has, diff, _, _ = record
        clip = search.clip
        for j in range(ctx.total_bits):
            got = diff[j] if has[j] else clip
            want = min(clip, counter[j] - ml_metric)
            if got != want:
                errors.append(f"bit {j}: counter difference {got} != max-log {want}")
    return errors


def changed(record, before):
    return record[:3] != before[:3] or record[4] != before[4]


def run_search(ctx, tuple_size, cap, z, prior=None):
    """Run one path to its end, keeping the record after each change."""
    search = tm.Search(ctx, tuple_size, cap, z, prior)
    checkpoints = [(search.nodes, search.record())]
    while search.step():
        record = search.record()
        if changed(record, checkpoints[-1][1]):
            checkpoints.append((search.nodes, record))
    final = search.record()
    if changed(final, checkpoints[-1][1]):
        checkpoints.append((search.nodes, final))
    # The last checkpoint carries the final node count
    checkpoints[-1] = (checkpoints[-1][0], final)
    return search, checkpoints


class Generator:
    def __init__(self, args, rng, writer):
        self.args = args
        self.rng = rng
        # Draw the fields that plain cases did not have from a stream of their own,
        # so that the plain cases keep their channels and vectors
        self.extra = np.random.default_rng(args.seed + 1000)
        self.writer = writer
        self.seq = 0
        self.ctx_slot = 0
        self.invariant_checks = 0
        self.invariant_failures = 0
        self.bounded = 0
        self.prior_records = 0
        self.prior_changed = 0
        self.skips = 0
        self.peak = 0

    def new_context(self, mods, tuple_size, noise=None, clip=None):
        rho = float(self.rng.choice([0.0, 0.05, 0.3]))
        rows, e_raw, norm = make_context(self.rng, mods, rho)
        if noise is None:
            noise = float(self.rng.choice([0.02, 0.1, 0.3]))
        if clip is None:
            clip = int(self.rng.choice([4, 16, 64]))
        sigma = noise * norm
        clip *= FRAC
        perm = [int(k) for k in self.extra.permutation(len(mods))]
        prior_w = int(self.extra.integers(0, 1 << 32))
        ctx = tm.Context(mods, rows, e_raw, clip, perm, prior_w)
        ctx.e_raw = e_raw
        # Convert records at 127 LSB for the clip distance
        ctx.soft = (127,) + tm.scale_of(127 * FRAC, clip)
        self.writer.job(len(mods), tuple_size)
        self.writer.context(self.ctx_slot, ctx, e_raw)
        return ctx, sigma

    def prior_context(self, mods, noise=None, llr_scale=None, llr_clip=None, exponent=0):
        """Random channel with a weight and clip distance that match its noise.

        The weight is the metric distance of one LLR LSB, N0 / llr_scale
        with N0 the noise power in the units of z, moved by the block
        exponent as the job constants are.
        """
        rng = self.extra
        rho = float(rng.choice([0.0, 0.05, 0.3]))
        rows, e_raw, norm = make_context(rng, mods, rho)
        if noise is None:
            noise = float(rng.choice([0.05, 0.1, 0.2, 0.4]))
        if llr_scale is None:
            llr_scale = float(rng.choice([2.0, 4.0, 8.0]))
        if llr_clip is None:
            llr_clip = int(rng.choice([32, 127]))
        sigma = noise * norm * 2.0 ** -exponent
        prior_w = min((1 << 32) - 1, max(1, round(sigma * sigma / llr_scale * (1 << 24))))
        clip = min((1 << 24) - 1, tm.rnd(llr_clip * prior_w, 8))
        perm = [int(k) for k in rng.permutation(len(mods))]
        ctx = tm.Context(mods, rows, e_raw, clip, perm, prior_w)
        ctx.e_raw = e_raw
        ctx.llr_scale = llr_scale
        ctx.soft = (llr_clip,) + tm.scale_of(1 << 24, prior_w)
        return ctx, sigma

    def announce(self, ctx, tuple_size, mode, slot=None, check_empty=True):
        """Job constants and the context broadcast."""
        self.writer.job(ctx.layers, tuple_size, mode, check_empty)
        self.broadcast(ctx, slot)

    def broadcast(self, ctx, slot=None):
        ctx.slot = self.ctx_slot if slot is None else slot
        self.writer.context(ctx.slot, ctx, ctx.e_raw)

    def vector(self, ctx, z, tuple_size, cap, label, aborted=False, prior=None, expect=None,
               exhaustive=False):
        """Search one vector and write it; expect replaces the expected record.

        exhaustive checks an uncapped search against exhaustive search whatever the tree size.
        """
        if prior is None:
            prior = tm.Prior(ctx)
        tree = 1
        for m in ctx.mods:
            tree *= tm.PAM_OF_MOD[m] ** 2
        uncapped = cap == NO_CAP
        if uncapped:
            # Bound an uncapped search; one that completes below the bound
            # is the same search as with no cap at all
            search, checkpoints = run_search(ctx, tuple_size, self.args.node_limit, z, prior)
            if search.done and search.nodes < self.args.node_limit:
                cap = NO_CAP
            else:
                cap = self.args.node_limit
                self.bounded += 1
                uncapped = False
        else:
            search, checkpoints = run_search(ctx, tuple_size, cap, z, prior)
        if uncapped and (exhaustive or tree <= self.args.exhaustive_limit):
            self.invariant_checks += 1
            errors = check_invariants(ctx, z, tuple_size, checkpoints[-1][1], search)
            if errors:
                self.invariant_failures += 1
                print(f"{label}: " + "; ".join(errors[:3]))
        if expect is not None:
            if checkpoints[-1][1] != expect:
                self.invariant_failures += 1
                print(f"{label}: record differs from the plain search of the same vector")
            checkpoints = [(checkpoints[-1][0], expect)]
        if prior.mode != tm.PLAIN:
            self.prior_records += 1
            # Count the records that the a priori LLRs change, for the summary
            plain = run_search(ctx, tuple_size, cap, z)[1][-1][1]
            if changed(plain, checkpoints[-1][1]):
                self.prior_changed += 1
        self.skips += search.skips
        self.peak = max(self.peak, search.peak)

        # Note the node count after each skipped child; every step adds one trace entry
        skips = [n + 1 for n, entry in enumerate(search.trace) if entry[4] == "skip"]
        if len(skips) != search.skips or len(search.trace) != search.nodes - (ctx.layers == 1):
            raise RuntimeError(f"{label}: trace of {len(search.trace)} steps does not match "
                               f"{search.nodes} nodes and {search.skips} skips")
        slot = getattr(ctx, "slot", self.ctx_slot)
        self.writer.vector(self.seq, self.seq % 128, slot, cap, z, checkpoints, aborted, prior,
                           ctx.soft, skips)
        self.seq += 1
        return search, checkpoints[-1][1]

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

    # A priori cases

    def draw_prior(self, ctx, symbols, kind):
        """A priori LLRs of one vector in original layer order, and their largest magnitude."""
        rng = self.extra
        total = ctx.total_bits
        sent = []
        for l in range(ctx.layers):
            sent += tm.symbol_bits(ctx.levels[l].size, *symbols[l])
        tree = [0] * total
        if kind in ("gaussian", "misleading"):
            for j in range(total):
                x = 1.0 if sent[j] == 0 else -1.0
                nats = SIGMA_A * SIGMA_A / 2.0 * x + SIGMA_A * rng.standard_normal()
                value = int(max(-127, min(127, round(nats * ctx.llr_scale))))
                tree[j] = -value if kind == "misleading" else value
        elif kind == "uniform":
            tree = [int(v) for v in rng.integers(-128, 128, total)]
        elif kind == "extreme":
            tree = [int(v) for v in rng.choice([-128, -127, 127, 1, -1, 0], total)]
        elif kind == "small":
            tree = [int(v) for v in rng.integers(-3, 4, total)]
        elif kind == "sparse":
            for j in rng.choice(total, min(total, int(rng.integers(1, 4))), replace=False):
                tree[int(j)] = int(rng.choice([-128, -100, -20, 20, 100, 127]))
        else:
            raise ValueError(f"unknown a priori draw {kind}")

        # Give every level a nonzero LLR, except in the sparse draw
        if kind != "sparse":
            for l in range(ctx.layers):
                first = ctx.bit_offset[l]
                width = 2 * tm.pam_bits(ctx.levels[l].size)
                if not any(tree[first:first + width]):
                    tree[first + int(rng.integers(width))] = int(rng.choice([-128, -1, 1, 127]))
        la = [0] * tm.MAX_BITS
        for j in range(total):
            la[ctx.la_byte[j]] = tree[j]
        return la, max(tm.llr_magnitude(v) for v in tree)

    def prior_vector(self, ctx, sigma, kind=None):
        if kind is None:
            kind = str(self.extra.choice(PRIOR_KINDS))
        symbols, z = make_vector_symbols(self.extra, ctx, sigma)
        la, a_max = self.draw_prior(ctx, symbols, kind)
        return z, la, a_max

    def prior_case(self, label, mods, tuple_size, mode, count, caps=None):
        """Random channel and a priori LLRs, caps from the vector's layer count to none."""
        self.writer.label(f"{label}: mods {mods} T {tuple_size} {MODE_NAMES[mode]}")
        ctx, sigma = self.prior_context(mods)
        self.announce(ctx, tuple_size, mode)
        layers = len(mods)
        for v in range(count):
            z, la, a_max = self.prior_vector(ctx, sigma)
            choice = v % 4 if caps is None else caps
            if choice == 0 or choice == 3:
                cap = NO_CAP
            elif choice == 1:
                cap = layers
            else:
                cap = layers + int(self.extra.integers(0, 4 * layers + 8))
            prior = tm.Prior(ctx, la, a_max, mode)
            self.vector(ctx, z, tuple_size, cap, f"{label} vector {v}", prior=prior)
        self.next_context_slot()
        print(f"{label}: mods {mods} T {tuple_size} {MODE_NAMES[mode]} done", flush=True)

    def review_case(self):
        """Orthogonal 3-layer 64-QAM channel with one a priori LLR on the root's I sign bit.

        One lattice step costs `step` LLR LSB. The sent root I level is next
        to the sign boundary, so the sign bit's counter-hypothesis lies one
        step away and its a priori LLR of +100 adds or removes 100 LSB.
        """
        diag = 5 << 14
        lattice_step = (2 * diag) ** 2 >> 16
        variants = [
            # (step in LSB, sent root I index, mode, expected LLR of the bit)
            (20, 3, tm.EXTRINSIC, 20),
            (20, 3, tm.POSTERIOR, 120),
            (20, 4, tm.EXTRINSIC, -20),
            (20, 4, tm.POSTERIOR, 80),
            (40, 3, tm.EXTRINSIC, 40),
            (40, 3, tm.POSTERIOR, 127),
        ]
        for step, root_i, mode, want in variants:
            assert (lattice_step << 8) % step == 0
            prior_w = (lattice_step << 8) // step
            rows = [[(0, 0)] * 3 for _ in range(3)]
            for k in range(3):
                rows[k][k] = (diag, 0)
            e_raw = [diag] * 3
            perm = [1, 2, 0]
            ctx = tm.Context([2, 2, 2], rows, e_raw, tm.rnd(127 * prior_w, 8), perm, prior_w)
            ctx.e_raw = e_raw
            ctx.soft = (127,) + tm.scale_of(1 << 24, prior_w)
            self.writer.label(f"review: step of {step} LSB, root I index {root_i}, "
                              f"{MODE_NAMES[mode]}, LLR {want} expected on tree bit "
                              f"{ctx.bit_offset[2]}")
            self.announce(ctx, 16, mode)
            symbols = [(2, 5), (6, 1), (root_i, 3)]
            z = [(diag * tm.level_value(8, i), diag * tm.level_value(8, q)) for i, q in symbols]
            root_sign = ctx.bit_offset[2]
            la = [0] * tm.MAX_BITS
            la[ctx.la_byte[root_sign]] = 100
            prior = tm.Prior(ctx, la, 100, mode)
            _, record = self.vector(ctx, z, 16, NO_CAP, f"review step {step}", prior=prior,
                                    exhaustive=True)
            got = tm.record_llrs(record, prior.tree_la, *ctx.soft, mode)
            if got[root_sign] != want:
                self.invariant_failures += 1
                print(f"review case step {step} index {root_i} {MODE_NAMES[mode]}: the model "
                      f"gives LLR {got[root_sign]} for the root's I sign bit, {want} expected")
            self.next_context_slot()
        print(f"review case: {len(variants)} vectors done", flush=True)

    def zero_prior_case(self, label, mods, tuple_size, count):
        """The same vectors in a plain job and with zero a priori LLRs in both output modes."""
        ctx, sigma = self.prior_context(mods)
        vectors = []
        for v in range(count):
            _, z = make_vector_symbols(self.extra, ctx, sigma)
            cap = NO_CAP if v % 2 == 0 else len(mods) + int(self.extra.integers(0, 12))
            vectors.append((z, cap))
        plain = []
        for mode in (tm.PLAIN, tm.EXTRINSIC, tm.POSTERIOR):
            self.writer.label(f"{label}: mods {mods} T {tuple_size} {MODE_NAMES[mode]}")
            self.announce(ctx, tuple_size, mode)
            for v, (z, cap) in enumerate(vectors):
                prior = tm.Prior(ctx, [0] * tm.MAX_BITS, 0, mode)
                expect = plain[v] if mode != tm.PLAIN else None
                _, record = self.vector(ctx, z, tuple_size, cap, f"{label} vector {v}",
                                        prior=prior, expect=expect)
                if mode == tm.PLAIN:
                    plain.append(record)
            self.next_context_slot()
        print(f"{label}: mods {mods} T {tuple_size} plain, extrinsic and posterior done",
              flush=True)

    def exponent_case(self, label, mods, tuple_size, mode, exponents, count):
        """Four contexts of one job with weights of different block exponents, vectors interleaved."""
        self.writer.label(f"{label}: mods {mods} T {tuple_size} {MODE_NAMES[mode]}")
        self.writer.job(len(mods), tuple_size, mode, True)
        contexts = []
        for slot, exponent in enumerate(exponents):
            ctx, sigma = self.prior_context(mods, noise=0.1, llr_scale=4.0, llr_clip=127,
                                            exponent=exponent)
            self.broadcast(ctx, slot)
            contexts.append((ctx, sigma))
        for v in range(count):
            ctx, sigma = contexts[int(self.extra.integers(len(contexts)))]
            z, la, a_max = self.prior_vector(ctx, sigma)
            cap = NO_CAP if v % 3 == 0 else len(mods) + int(self.extra.integers(0, 20))
            self.vector(ctx, z, tuple_size, cap, f"{label} vector {v}",
                        prior=tm.Prior(ctx, la, a_max, mode))
        self.writer.wait_idle()
        weights = ", ".join(format(ctx.prior_w, "x") for ctx, _ in contexts)
        print(f"{label}: mods {mods} T {tuple_size} {MODE_NAMES[mode]} weights {weights} done",
              flush=True)

    def handoff_case(self, label, mods, tuple_size, mode, count, hold=None):
        """Vectors back to back whose searches all end at a small cap.

        Each start then arrives while a path takes its last step, and
        consecutive vectors carry LLRs of opposite sign, so that a penalty
        taken from the wrong vector changes the record. hold is (held, open,
        minimum): the result port is held as in the wait cases, so that
        starts with their LLRs wait in the hand-off register.
        """
        self.writer.label(f"{label}: mods {mods} T {tuple_size} {MODE_NAMES[mode]}")
        ctx, sigma = self.prior_context(mods, noise=0.4, llr_scale=2.0)
        self.announce(ctx, tuple_size, mode)
        if hold is not None:
            held, open_cycles, minimum = hold
            assert math.gcd(held + open_cycles, PATHS) == 1
            self.writer.expect_waiting(minimum)
            self.writer.hold(held, open_cycles)
        layers = len(mods)
        previous = None
        for v in range(count):
            cap = layers + int(self.extra.integers(0, 3))
            for _ in range(100):
                z, la, a_max = self.prior_vector(ctx, sigma, "extreme")
                if previous is not None:
                    la = [-previous[i] if previous[i] not in (0, -128) else la[i]
                          for i in range(tm.MAX_BITS)]
                    a_max = max(tm.llr_magnitude(x) for x in la)
                prior = tm.Prior(ctx, la, a_max, mode)
                # Lower the cap to a search that completes early, so that it still ends at its cap
                nodes = run_search(ctx, tuple_size, cap, z, prior)[0].nodes
                if nodes >= layers:
                    cap = nodes
                    break
            else:
                raise RuntimeError(f"{label}: no search reaches {layers} nodes")
            previous = la
            self.vector(ctx, z, tuple_size, cap, f"{label} vector {v}", prior=prior)
        self.next_context_slot()
        print(f"{label}: mods {mods} T {tuple_size} {MODE_NAMES[mode]} done", flush=True)

    def prior_abort_case(self, label, mods, tuple_size, mode, delay, stall):
        """Abort every busy path of an a priori job, optionally with the result port stalled."""
        self.writer.label(f"{label}: mods {mods} T {tuple_size} {MODE_NAMES[mode]} "
                          f"delay {delay} stall {stall}")
        ctx, sigma = self.prior_context(mods)
        self.announce(ctx, tuple_size, mode)
        layers = len(mods)
        count = 6
        if stall:
            self.writer.stall(stall)
        self.writer.abort(delay, count)
        for v in range(count):
            z, la, a_max = self.prior_vector(ctx, sigma)
            cap = layers + int(self.extra.integers(0, 12 * layers + 40))
            self.vector(ctx, z, tuple_size, cap, f"{label} vector {v}", aborted=True,
                        prior=tm.Prior(ctx, la, a_max, mode))
        self.next_context_slot()
        print(f"{label}: mods {mods} T {tuple_size} {MODE_NAMES[mode]} delay {delay} "
              f"stall {stall} done", flush=True)

    def extreme_case(self, label, mods, tuple_size, mode, prior_w, count):
        """Largest LLRs, weight and clip distance, with z and R at their limits.

        Every value is checked against its bound in the model, and the engine
        must match the model's unbounded integers, so a saturated or wrapped
        metric, penalty, widening or difference shows as a mismatch.
        """
        rng = self.extra
        layers = len(mods)
        rows = [[(0, 0)] * layers for _ in range(layers)]
        for k in range(layers):
            rows[k][k] = (R_MAX, 0)
            for l in range(k + 1, layers):
                rows[k][l] = (int(rng.choice([-R_MAX - 1, R_MAX])), int(rng.choice([-R_MAX - 1, R_MAX])))
        e_raw = [R_MAX] * layers
        perm = [int(k) for k in rng.permutation(layers)]
        ctx = tm.Context(mods, rows, e_raw, (1 << 24) - 1, perm, prior_w)
        ctx.e_raw = e_raw
        ctx.soft = (127,) + tm.scale_of(1 << 24, prior_w)
        self.writer.label(f"{label}: mods {mods} T {tuple_size} {MODE_NAMES[mode]} "
                          f"weight {prior_w:x}")
        self.announce(ctx, tuple_size, mode)
        peak = 0
        clip = 0
        for v in range(count):
            z = [(int(rng.choice([-Z_MAX - 1, Z_MAX])), int(rng.choice([-Z_MAX - 1, Z_MAX])))
                 for _ in range(layers)]
            tree = [int(x) for x in rng.choice([-128, 127, -127], ctx.total_bits)]
            la = [0] * tm.MAX_BITS
            for j in range(ctx.total_bits):
                la[ctx.la_byte[j]] = tree[j]
            prior = tm.Prior(ctx, la, 127, mode)
            cap = NO_CAP if v % 2 == 0 else layers + int(rng.integers(0, 40))
            search, _ = self.vector(ctx, z, tuple_size, cap, f"{label} vector {v}", prior=prior)
            peak = max(peak, search.peak)
            clip = prior.clip
        self.next_context_slot()
        penalty = tm.rnd(127 * prior_w, 8)
        print(f"{label}: mods {mods} T {tuple_size} {MODE_NAMES[mode]} weight {prior_w:x}, "
              f"penalty of 127 {penalty:x} before its limit, clip distance {clip:x}, "
              f"largest metric 2^{math.log2(peak):.2f} done", flush=True)

    def prior_cases(self):
        vectors = self.args.vectors
        index = 0

        # Random LLRs in both output modes, N from 1 to 8, mixed modulations, T = 1 and 16
        for layers in (1, 2, 3, 4, 5, 6, 8):
            for mode in (tm.EXTRINSIC, tm.POSTERIOR):
                mods = [int(m) for m in self.extra.integers(0, 4, layers)]
                if layers >= 2:
                    mods[int(self.extra.integers(layers))] = 0
                    mods[int(self.extra.integers(layers))] = 3
                tuple_size = [1, 16, 16, 4, 1, 16, 8][index % 7]
                self.prior_case(f"prior case {index}", mods, tuple_size, mode, vectors)
                index += 1

        # Both extreme tuple sizes on small trees, every vector without a cap
        for mods, tuple_size in (([0, 3], 16), ([1, 1, 1], 1), ([3, 0], 1), ([1, 0, 2], 16)):
            for mode in (tm.EXTRINSIC, tm.POSTERIOR):
                self.prior_case(f"prior case {index}", mods, tuple_size, mode, vectors, caps=0)
                index += 1

        # One layer with T = 1
        for mods in ([3], [0], [2]):
            for mode in (tm.EXTRINSIC, tm.POSTERIOR):
                self.prior_case(f"prior case {index}", mods, 1, mode, vectors)
                index += 1

        self.review_case()
        self.zero_prior_case("zero prior case 0", [1, 3, 0], 16, vectors)
        self.zero_prior_case("zero prior case 1", [2, 2, 1, 0], 3, vectors)
        self.exponent_case("exponent case 0", [1, 2, 0], 16, tm.EXTRINSIC, (0, 2, -1, 4),
                           2 * vectors)
        self.exponent_case("exponent case 1", [3, 1], 8, tm.POSTERIOR, (1, -2, 0, 3), 2 * vectors)
        self.handoff_case("hand-off case 0", [2, 2, 2, 2], 16, tm.EXTRINSIC, 60)
        self.handoff_case("hand-off case 1", [0, 3, 1], 4, tm.POSTERIOR, 60)
        self.handoff_case("hand-off case 2", [1, 1], 1, tm.EXTRINSIC, 60)
        self.handoff_case("hand-off case 3", [1] * 4, 16, tm.EXTRINSIC, 200, hold=(35, 2, 20))

        # Aborts before any leaf, after the first leaves, with the port stalled, and of a plain job
        for number, (mods, tuple_size, mode, delay, stall) in enumerate([
                ([2] * 6, 16, tm.EXTRINSIC, 0, 0),
                ([1] * 4, 4, tm.POSTERIOR, 0, 0),
                ([3, 0, 2], 16, tm.EXTRINSIC, 60, 0),
                ([2] * 5, 1, tm.POSTERIOR, 150, 0),
                ([1] * 4, 16, tm.EXTRINSIC, 80, 1500),
                ([2] * 8, 4, tm.PLAIN, 0, 0)]):
            self.prior_abort_case(f"prior abort case {number}", mods, tuple_size, mode, delay,
                                  stall)

        # Largest weight, with the largest penalties and a saturated widening, and the
        # weights at which a magnitude of 127 gives exactly the largest widening and one more
        boundary = ((1 << 24) - 1 << 8) // 127
        for number, (mods, mode, prior_w) in enumerate([
                ([3, 3, 3, 3], tm.EXTRINSIC, (1 << 32) - 1),
                ([3, 0, 2, 1, 3, 2, 1, 3], tm.POSTERIOR, (1 << 32) - 1),
                ([3, 3, 3, 3], tm.EXTRINSIC, boundary),
                ([2, 2, 2], tm.POSTERIOR, boundary + 2)]):
            self.extreme_case(f"extreme case {number}", mods, 16, mode, prior_w, 4)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--vectors", type=int, default=12, help="vectors per case")
    parser.add_argument("--exhaustive-limit", type=int, default=70000,
                        help="largest tree checked against exhaustive search")
    parser.add_argument("--node-limit", type=int, default=4096,
                        help="cap given to an uncapped vector whose search runs past it")
    parser.add_argument("--set", choices=("plain", "prior", "all"), default="plain",
                        help="plain jobs as in release 1.0, jobs with a priori LLRs, or both")
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    writer = Writer(args.out / "stim.txt", args.out / "expect.txt")
    gen = Generator(args, rng, writer)

    if args.set in ("plain", "all"):
        plain_cases(rng, gen)
    if args.set in ("prior", "all"):
        gen.prior_cases()

    writer.close()
    print(f"{writer.records} records written, {gen.prior_records} with a priori LLRs "
          f"({gen.prior_changed} of them differ from the plain search) and "
          f"{gen.skips} skipped children, {gen.bounded} uncapped searches bounded at "
          f"{args.node_limit} nodes, largest metric {gen.peak:x}, invariant checks "
          f"{gen.invariant_checks}, failed {gen.invariant_failures}")
    return 1 if gen.invariant_failures else 0


def plain_cases(rng, gen):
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


if __name__ == "__main__":
    sys.exit(main())
