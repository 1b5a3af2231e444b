#!/usr/bin/env python3
# Model self-test against the floating-point references

import argparse
import os
import sys
import time
from multiprocessing import Pool

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import prior_accuracy  # noqa: E402
from kurmodel import datapath, floatref, linear, pam, preprocess, search, softout  # noqa: E402
from kurmodel.descriptor import QAM16, QAM64, QAM256, QPSK, Descriptor  # noqa: E402
from kurmodel.ledger import Ledger  # noqa: E402

RESULTS = []


def report(name, passed, detail):
    RESULTS.append(passed)
    print(f"{'PASS' if passed else 'FAIL'} {name}: {detail}", flush=True)


def random_symbols(rng, mods):
    """Integer PAM indices per layer and the unit-energy symbols."""
    indices = []
    values = []
    for mod in mods:
        size = pam.pam_size(mod)
        index_i, index_q = rng.integers(0, size, 2)
        indices.append((index_i, index_q))
        x = complex(pam.level_value(index_i, size), pam.level_value(index_q, size))
        values.append(x * pam.unit_energy_scale(mod))
    return indices, np.array(values)


def channel_batch(task):
    """Fixed-point and float results for the vectors of one channel."""
    mods, antennas, snr_db, n0, llr_scale, clip, vectors, seed = task
    rng = np.random.default_rng(seed)
    layers = len(mods)
    desc = Descriptor(
        layers=layers,
        antennas=antennas,
        mods=list(mods) + [QPSK] * (8 - layers),
        tuple_size=16,
        n0=int(round(n0 * 256)),
        llr_scale=llr_scale,
        llr_clip=clip,
        base_budget=65535,
    )
    engine = datapath.Datapath(keep_traces=True)
    amplitude = np.sqrt(n0 * 10 ** (snr_db / 10) / 2)
    h = np.round((rng.standard_normal((antennas, layers)) + 1j * rng.standard_normal((antennas, layers))) * amplitude)
    context = engine.preprocess(desc, h)

    weights = [pam.unit_energy_scale(mod) for mod in mods]
    points = []
    labels = []
    for mod in mods:
        p, lab = pam.float_points(mod)
        points.append(p)
        labels.append(lab)
    reference = floatref.ExhaustiveMaxLog(h, points, labels, weights=weights)
    scale = (llr_scale / 256) / n0

    out = []
    for _ in range(vectors):
        _, x = random_symbols(rng, mods)
        noise = (rng.standard_normal(antennas) + 1j * rng.standard_normal(antennas)) * np.sqrt(n0 / 2)
        y = np.round(h @ x + noise)
        y = np.clip(y.real, -32768, 32767) + 1j * np.clip(y.imag, -32768, 32767)
        llr, nodes, _ = engine.detect(context, desc, y, 65535)
        best, _, minima = reference.detect(y)
        float_llr = floatref.maxlog_llr(minima, scale, clip)
        fixed = np.array([b - 256 if b > 127 else b for b in llr], dtype=float)
        float_hard = [int(v < 0) for v in (minima[:, 1] - minima[:, 0])]
        fixed_hard = softout.layer_order(engine.traces[-1].record.hyp, context.engine.layers, desc.layer_mods())
        out.append((fixed, float_llr, fixed_hard == float_hard, nodes))
    return out


def check_accuracy(args, pool):
    configs = [
        ("4-layer 16-QAM", (QAM16,) * 4, args.snr16),
        ("3-layer 64-QAM", (QAM64,) * 3, args.snr64),
    ]
    antennas = 8
    n0 = 400.0
    llr_scale = 4 * 256
    clip = 127
    for name, mods, snrs in configs:
        for snr in snrs:
            started = time.time()
            tasks = [
                (mods, antennas, snr, n0, llr_scale, clip, args.vectors_per_channel, args.seed * 1000 + c + int(snr * 10))
                for c in range(args.channels)
            ]
            rows = [row for batch in pool.map(channel_batch, tasks) for row in batch]
            fixed = np.concatenate([r[0] for r in rows])
            floating = np.concatenate([r[1] for r in rows])
            within = np.mean(np.abs(fixed - floating) <= 2.0)
            hard = np.mean([r[2] for r in rows])
            nodes = np.mean([r[3] for r in rows])
            unclipped = np.mean(np.abs(floating) < clip)
            detail = (
                f"{name} at {snr} dB, {len(rows)} vectors, {antennas} antennas: "
                f"{100 * within:.3f}% of LLRs within 2 LSB (need 99%), "
                f"hard decisions {100 * hard:.3f}% equal to float ML (need 99.9%), "
                f"{100 * unclipped:.1f}% of float LLRs inside the clip, {nodes:.1f} nodes a vector, "
                f"{time.time() - started:.1f} s"
            )
            report(f"accuracy {name} {snr} dB", within >= 0.99 and hard >= 0.999, detail)


def check_prior(args, pool):
    """A priori mode: references, hand cases and accuracy against float max-log MAP."""
    prior_accuracy.check_fixed_hand(report)
    prior_accuracy.check_leaf_by_leaf(report)
    prior_accuracy.check_float_hand(report)
    sigma = prior_accuracy.check_prior_sigma(report)
    prior_accuracy.check_zero_prior(report, args.prior_zero_vectors)
    compare = prior_accuracy.require_model_prior(report)
    for name, mods, snrs in prior_accuracy.POINTS:
        for snr in snrs:
            prior_accuracy.run_point(pool, name, mods, snr, args.prior_vectors, args.seed, sigma, compare, report,
                                     left_out="not run, the model has no a priori mode (failed above)")


def check_exhaustive(args):
    """No-cap search against exhaustive search under the same integer costs."""
    rng = np.random.default_rng(args.seed)
    cases = [
        ((QAM16,) * 4, 16, 8),
        ((QAM64,) * 3, 16, 14),
        ((QPSK, QAM256, QPSK), 16, 14),
        ((QAM16,) * 4, 4, 8),
        ((QAM64, QPSK), 1, 10),
        ((QAM256,), 16, 20),
        ((QAM16,) * 3, 7, 6),
    ]
    failures = 0
    vectors = 0
    for mods, tuple_size, snr in cases:
        layers = len(mods)
        desc = Descriptor(layers=layers, antennas=8, mods=list(mods) + [QPSK] * (8 - layers), tuple_size=tuple_size,
                          n0=400 * 256, llr_scale=2 * 256, llr_clip=127, rho=int(rng.choice([0, 100 * 256])))
        engine = datapath.Datapath()
        for _ in range(args.exhaustive_vectors):
            h = np.round((rng.standard_normal((8, layers)) + 1j * rng.standard_normal((8, layers))) * np.sqrt(200 * 10 ** (snr / 10)))
            context = engine.preprocess(desc, h)
            _, x = random_symbols(rng, mods)
            y = np.round(h @ x + (rng.standard_normal(8) + 1j * rng.standard_normal(8)) * 14)
            z = linear.forward(context, linear.matched_filter(context, desc, y))
            record = search.search(z[:layers], context.engine, tuple_size, 65535)
            best, hyp, clipped, unique = search.exhaustive_record(z[:layers], context.engine)
            ok = record.metric == best and (not unique or record.hyp == hyp)
            if tuple_size == 16:
                mine = [record.diff[j] if record.has_counter[j] else context.engine.clip for j in range(len(clipped))]
                ok = ok and mine == clipped
            failures += int(not ok)
            vectors += 1
    report("search against fixed-point exhaustive", failures == 0,
           f"{vectors} vectors, {failures} with a different ML metric, hypothesis or T=16 counter")


def regularized_errors(rng, mods, n0, rho, snr_db, vectors):
    """Worst metric errors in LLR LSBs and every max-log LLR error of one setting."""
    layers = len(mods)
    desc = Descriptor(layers=layers, antennas=8, mods=list(mods) + [QPSK] * (8 - layers), tuple_size=16,
                      n0=int(n0 * 256), rho=int(rho * 256), llr_scale=4 * 256, llr_clip=127)
    engine = datapath.Datapath()
    weights = np.array([pam.unit_energy_scale(mod) for mod in mods])
    worst_ml = 0.0
    worst_mmse = 0.0
    llr_errors = []
    for _ in range(vectors):
        h = np.round((rng.standard_normal((8, layers)) + 1j * rng.standard_normal((8, layers)))
                     * np.sqrt(n0 * 10 ** (snr_db / 10) / 2))
        context = engine.preprocess(desc, h)
        _, x = random_symbols(rng, mods)
        y = np.round(h @ x + (rng.standard_normal(8) + 1j * rng.standard_normal(8)) * np.sqrt(n0 / 2))
        z = linear.forward(context, linear.matched_filter(context, desc, y))
        metrics, labels = search.exhaustive(z[:layers], context.engine)
        unit = 2.0 ** (2 * context.block_exp - 16)
        fixed = metrics.astype(float) * unit

        # Candidates in tree order, as the exhaustive search lists them
        perm = context.perm
        grids = [pam.float_points(mods[perm[level]])[0] * weights[perm[level]] for level in range(layers - 1, -1, -1)]
        candidates = floatref.candidate_grid(grids)
        symbols = np.zeros((candidates.shape[0], layers), dtype=complex)
        for column, level in enumerate(range(layers - 1, -1, -1)):
            symbols[:, perm[level]] = candidates[:, column]
        ml = np.sum(np.abs(y[None, :] - symbols @ h.T) ** 2, axis=1)
        mmse = ml + desc.rho / 256 * np.sum(np.abs(symbols) ** 2, axis=1)

        # Plain ||z - R x||^2 without the engine's correction
        r = np.zeros((layers, layers), dtype=complex)
        for t, level in enumerate(context.levels):
            for u in range(layers):
                r[t, u] = complex(*level.r[u]) / 2**16
        zf = np.array([complex(*z[t]) for t in range(layers)]) / 2**16
        tree = candidates[:, ::-1] / weights[np.array(perm)][None, :]
        plain = np.sum(np.abs(zf[None, :] - tree @ r.T) ** 2, axis=1) * 2.0 ** (2 * context.block_exp)

        # Max-log LLRs from both metrics, in LLR LSBs at 4 per nat
        for j in range(labels.shape[1]):
            ones = labels[:, j] == 1
            if ones.all() or not ones.any():
                continue
            llr_fixed = np.clip((fixed[ones].min() - fixed[~ones].min()) * 4 / n0, -127, 127)
            llr_float = np.clip((ml[ones].min() - ml[~ones].min()) * 4 / n0, -127, 127)
            llr_errors.append(abs(llr_fixed - llr_float))

        window = ml - ml.min() <= 127 * n0 / 4
        error_ml = np.abs((fixed - fixed.min()) - (ml - ml.min()))[window].max()
        error_mmse = np.abs((plain - plain.min()) - (mmse - mmse.min()))[mmse - mmse.min() <= 127 * n0 / 4].max()
        worst_ml = max(worst_ml, error_ml / n0 * 4)
        worst_mmse = max(worst_mmse, error_mmse / n0 * 4)
    return worst_ml, worst_mmse, llr_errors


def check_regularized_metric(args):
    """Engine metric against the float ML metric, and ||z - R x||^2 against MMSE."""
    rng = np.random.default_rng(args.seed + 7)
    worst_ml = 0.0
    worst_mmse = 0.0
    vectors = 0
    llr_errors = []
    for mods in ((QPSK, QAM256, QPSK), (QAM256, QPSK, QAM256), (QPSK, QAM256)):
        ml, mmse, errors = regularized_errors(rng, mods, 400.0, 400.0, 22.0, args.metric_vectors)
        worst_ml = max(worst_ml, ml)
        worst_mmse = max(worst_mmse, mmse)
        llr_errors += errors
        vectors += args.metric_vectors
    report("regularized metric, mixed QPSK and 256-QAM", worst_ml < 1.0 and worst_mmse < 1.0,
           f"{vectors} vectors with rho = N0: engine metric against float ||y - HDx||^2 off by at most "
           f"{worst_ml:.3f} LLR LSB, ||z - Rx||^2 against float MMSE metric off by at most {worst_mmse:.3f} LSB "
           f"(both need < 1 LSB at 4 LSB per nat, inside the clip window)")
    within = np.mean(np.array(llr_errors) <= 2.0)
    report("regularized max-log LLRs, mixed QPSK and 256-QAM", within >= 0.99,
           f"{len(llr_errors)} LLRs from the engine metric against float ML max-log: {100 * within:.2f}% within "
           f"2 LSB (need 99%), largest error {max(llr_errors):.2f} LSB")

    # Sweep rho, the modulations and, through N0, the block exponent
    worst_ml = 0.0
    worst_mmse = 0.0
    worst_at = ""
    vectors = 0
    for mods in ((QAM256, QAM256), (QAM64, QAM16, QAM64), (QPSK, QAM256, QPSK)):
        for n0 in (4.0, 40000.0):
            for relative in (0.01, 1.0, 100.0):
                for snr_db in (5.0, 22.0):
                    ml, mmse, _ = regularized_errors(rng, mods, n0, relative * n0, snr_db, args.metric_vectors)
                    if ml > worst_ml:
                        worst_at = f"{len(mods)} layers, N0 {n0:g}, rho {relative:g} N0, {snr_db:g} dB"
                    worst_ml = max(worst_ml, ml)
                    worst_mmse = max(worst_mmse, mmse)
                    vectors += args.metric_vectors
    report("regularized metric over rho, modulations and block exponents", worst_ml < 1.0 and worst_mmse < 1.0,
           f"{vectors} vectors, rho 0.01 to 100 N0, N0 4 and 40000, 5 and 22 dB: engine metric off by at most "
           f"{worst_ml:.3f} LLR LSB ({worst_at}), ||z - Rx||^2 against MMSE by at most {worst_mmse:.3f} LSB "
           f"(both need < 1 LSB)")


def check_precoder(args):
    rng = np.random.default_rng(args.seed + 11)
    worst = -np.inf
    runs = 0
    for condition in (1, 3, 10, 30):
        for antennas, layers in ((32, 8), (16, 4), (8, 2), (8, 8)):
            for relative_alpha in (0.0, 0.01, 0.1):
                hf = floatref.channel_with_condition(rng, antennas, layers, condition) * 0.25 / np.sqrt(antennas)
                h = np.round(hf * 2**15)
                alpha = relative_alpha * np.mean(np.abs(h) ** 2) * antennas
                rho = int(round(alpha * 256))
                desc = Descriptor(direction=1, layers=layers, antennas=antennas, rho=rho, beta=1 << 14, pivot_threshold=0)
                context = datapath.Datapath().preprocess(desc, h)
                symbols = rng.choice([-3, -1, 1, 3], (32, layers)) + 1j * rng.choice([-3, -1, 1, 3], (32, layers))
                s = np.round(symbols / np.sqrt(10) * 0.5 * 2**15)
                unit = floatref.rzf_precoder(h, s, rho / 256, 1.0) * 2**15
                beta = min((1 << 16) - 1, int(0.7 * 2**15 / np.abs(unit).max() * 2**14))
                desc = desc.copy(beta=beta)
                out = np.array([linear.precode(context, desc, vector)[0] for vector in s])
                worst = max(worst, floatref.evm_db(out, unit * beta / 2**14))
                runs += 1
    report("precoder EVM", worst <= -40.0,
           f"{runs} channels, condition numbers 1 to 30, alpha 0 to 10% of the channel energy: "
           f"worst EVM {worst:.1f} dB against float (need -40 dB)")


def check_preprocessing(args):
    rng = np.random.default_rng(args.seed + 13)
    desc = Descriptor(layers=3, antennas=8, direction=1, pivot_threshold=0)
    g = {(0, 0): (1 << 20, 0), (1, 1): (2 << 20, 0), (2, 2): (2 << 20, 0), (0, 1): (0, 0), (0, 2): (0, 0),
         (1, 2): (int(1.8 * 2**20), 0)}
    first, inverse = preprocess.factorize(desc, g, [0, 0, 0], track=True)
    root = min(range(3), key=lambda j: (inverse[j], j))
    second, _ = preprocess.factorize(desc, g, [0, 0, 0], held=root, number=2)
    ok = [l.layer for l in first] == [0, 1, 2] and root == 0 and [l.layer for l in second] == [1, 2, 0]
    report("ordering example", ok, f"first order {[l.layer for l in first]}, root {root}, second order {[l.layer for l in second]}")

    worst_gram = 0.0
    worst_inverse = 0.0
    wrong_root = 0
    for trial in range(args.gram_channels):
        layers = int(rng.integers(1, 9))
        mods = list(rng.integers(0, 4, layers)) + [0] * (8 - layers)
        desc = Descriptor(layers=layers, antennas=32, mods=mods, rho=int(rng.integers(0, 5000) * 256), pivot_threshold=0)
        h = np.round((rng.standard_normal((32, layers)) + 1j * rng.standard_normal((32, layers))) * rng.uniform(50, 3000))
        context = preprocess.preprocess(desc, h)
        # Gram matrix as specified, with the dd constants in place of exact d^2
        pair = np.array([[preprocess.DD_SCALE[mods[m]][mods[n]] / 2**24 for n in range(layers)] for m in range(layers)])
        gram = pair * (h.conj().T @ h + desc.rho / 256 * np.eye(layers)) * 2.0 ** (-2 * context.block_exp)
        r = np.array([[complex(*level.r[u]) for u in range(layers)] for level in context.levels]) / 2**16
        p = np.eye(layers)[:, context.perm]
        worst_gram = max(worst_gram, np.abs(r.conj().T @ r - p.T @ gram @ p).max() / np.abs(gram).max())
        exact = np.diag(np.linalg.inv(gram)).real
        worst_inverse = max(worst_inverse, np.max(np.abs(np.array(context.inverse_diag) / 2**16 - exact) / exact))
        wrong_root += int(np.argmin(exact) != context.perm[-1] and np.sort(exact)[1] > 1.01 * np.sort(exact)[0])
    check_reciprocals(args)

    exact = [1.0 / k for k in (2, 10, 42, 170)]
    worst_dd = max(abs(preprocess.DD_SCALE[m][m] / 2**24 / exact[m] - 1) for m in range(4))
    report("Cholesky against float", worst_gram < 1e-3 and worst_inverse < 1e-2 and wrong_root == 0,
           f"{args.gram_channels} channels: R^H R off by {worst_gram:.1e} of the largest entry of the specified "
           f"Gram matrix (need 1e-3; the dd constants themselves differ from exact d^2 by up to {worst_dd:.1e}), "
           f"inverse diagonal off by {worst_inverse:.1e} (need 1e-2), {wrong_root} roots not the most reliable layer")

    constants_ok = True
    for n0 in (1, 100, 256, 12345, 1 << 20, (1 << 32) - 1):
        for scale in (1, 256, 1000, 65535):
            c = preprocess.job_constants(Descriptor(n0=n0, llr_scale=scale, llr_clip=100))
            expected_s = (scale / 256) / (n0 / 256)
            expected_c = 100 * (n0 / 256) / (scale / 256)
            constants_ok &= abs(c.s_job.value() / expected_s - 1) < 1e-4 and abs(c.c_job.value() / expected_c - 1) < 1e-4
    report("job constants", constants_ok, "llr_scale/N0 and clip*N0/llr_scale within 1e-4 over 24 pairs")


def check_reciprocals(args):
    # Every mantissa and pivot, or a stride of them in the quick run
    stride = 97 if args.quick else 1
    worst_tangent = 0.0
    worst_polynomial = 0.0
    for mantissa in range(1 << 20, 1 << 22, stride):
        exact = (mantissa / 2**20) ** -0.5
        worst_tangent = max(worst_tangent, abs(preprocess.seed_step(mantissa) / 2**20 / exact - 1))
        worst_polynomial = max(worst_polynomial, abs(preprocess.seed_quadratic(mantissa) / 2**24 / exact - 1))
    worst_pivot = 0.0
    largest = 0
    for pivot in range(16, 1 << 22, stride):
        y = preprocess.rsqrt(pivot)
        largest = max(largest, y)
        worst_pivot = max(worst_pivot, abs(y / 2**30 * pivot**0.5 - 1))
    ok = worst_tangent < 2.33e-5 and worst_polynomial < 2.3e-7 and worst_pivot < 1.2e-6 and largest < 1 << 28
    report("reciprocal square roots", ok,
           f"relative error of the tangent {worst_tangent:.3e} (need 2.33e-5), of the pivot polynomial "
           f"{worst_polynomial:.3e} (need 2.3e-7), of the Q8.20 pivot reciprocal {worst_pivot:.3e} "
           f"(need 1.2e-6), largest pivot reciprocal {largest} (need below 2^28)")


def check_ledger_and_soft_output(args):
    ledger = Ledger(10, 5, depth=4)
    caps = []
    used = [3, 10, 10, 7, 2, 10, 10, 10, 10, 10]
    for v, nodes in enumerate(used):
        caps.append(ledger.cap(v))
        ledger.finish(nodes)
    report("ledger", caps == [10, 10, 10, 10, 15, 12, 10, 13, 15, 15], f"caps {caps}")

    mantissa, exponent = 40000, 10
    llr = softout.llr_magnitude(3 << 16, mantissa, exponent, 127)
    expected = int(np.floor(3 * mantissa * 2.0 ** (exponent - 15) + 0.5))
    report("soft output scale", llr == min(127, expected), f"diff 3.0 at scale {mantissa * 2.0 ** (exponent - 15):.3f}: {llr}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--channels", type=int, default=300)
    parser.add_argument("--vectors-per-channel", type=int, default=10)
    parser.add_argument("--snr16", type=float, nargs=2, default=[3.0, 8.0])
    parser.add_argument("--snr64", type=float, nargs=2, default=[8.0, 14.0])
    parser.add_argument("--exhaustive-vectors", type=int, default=15)
    parser.add_argument("--metric-vectors", type=int, default=8)
    parser.add_argument("--gram-channels", type=int, default=60)
    parser.add_argument("--prior-vectors", type=int, default=2000)
    parser.add_argument("--prior-zero-vectors", type=int, default=8)
    # Count only the cores this process may run on, so that a run pinned to
    # two cores starts two workers
    cores = len(os.sched_getaffinity(0)) if hasattr(os, "sched_getaffinity") else os.cpu_count()
    parser.add_argument("--jobs", type=int, default=cores)
    parser.add_argument("--quick", action="store_true", help="fewer vectors, for a smoke run")
    args = parser.parse_args()
    if args.quick:
        args.channels = 20
        args.exhaustive_vectors = 4
        args.metric_vectors = 2
        args.gram_channels = 10
        args.prior_vectors = 200
        args.prior_zero_vectors = 2

    started = time.time()
    check_ledger_and_soft_output(args)
    check_preprocessing(args)
    check_exhaustive(args)
    check_regularized_metric(args)
    check_precoder(args)
    with Pool(args.jobs) as pool:
        check_accuracy(args, pool)
        check_prior(args, pool)
    passed = sum(RESULTS)
    print(f"selftest took {time.time() - started:.0f} s")
    print(f"{passed} passed, {len(RESULTS) - passed} failed")
    return 0 if passed == len(RESULTS) else 1


if __name__ == "__main__":
    sys.exit(main())
