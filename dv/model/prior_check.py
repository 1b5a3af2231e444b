#!/usr/bin/env python3
# A priori search checks

import argparse
import importlib.util
import io
import os
import subprocess
import sys
import tarfile
import tempfile
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from kurmodel import datapath, linear, pam, search, softout  # noqa: E402
from kurmodel.descriptor import BITS_PER_SYMBOL, QAM16, QAM64, QAM256, QPSK, Descriptor  # noqa: E402

# Last revision of the release 1.0 model, which plain jobs must reproduce
RELEASE_REVISION = "9f24cf5"
REPOSITORY = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
NO_CAP = 65535
PRIOR_W_MAX = (1 << 32) - 1
CLIP_MAX = (1 << 24) - 1

RESULTS = []


def report(name, passed, detail):
    RESULTS.append(passed)
    print(f"{'PASS' if passed else 'FAIL'} {name}: {detail}", flush=True)


def signed(data):
    return [value - 256 if value > 127 else value for value in data]


def load_release(revision, folder):
    """The model package of a git revision, imported as kurmodel_release."""
    archive = subprocess.run(["git", "-C", REPOSITORY, "archive", revision, "dv/model/kurmodel"],
                             check=True, capture_output=True).stdout
    with tarfile.open(fileobj=io.BytesIO(archive)) as tar:
        tar.extractall(folder, filter="data")
    package = os.path.join(folder, "dv", "model", "kurmodel")
    spec = importlib.util.spec_from_file_location("kurmodel_release", os.path.join(package, "__init__.py"),
                                                  submodule_search_locations=[package])
    module = importlib.util.module_from_spec(spec)
    sys.modules["kurmodel_release"] = module
    spec.loader.exec_module(module)
    for name in ("datapath", "search", "softout", "preprocess"):
        importlib.import_module(f"kurmodel_release.{name}")
    return module


def random_symbols(rng, mods):
    """PAM indices per layer and the unit-energy symbols."""
    indices = []
    values = []
    for mod in mods:
        size = pam.pam_size(mod)
        index_i, index_q = (int(v) for v in rng.integers(0, size, 2))
        indices.append((index_i, index_q))
        point = complex(pam.level_value(index_i, size), pam.level_value(index_q, size))
        values.append(point * pam.unit_energy_scale(mod))
    return indices, np.array(values)


def layer_bits(indices, mods):
    """Bits of the sent symbols in original layer order."""
    bits = []
    for (index_i, index_q), mod in zip(indices, mods):
        bits += pam.symbol_bits(index_i, index_q, pam.pam_size(mod))
    return bits


def received(rng, h, x, n0):
    antennas = h.shape[0]
    y = np.round(h @ x + (rng.standard_normal(antennas) + 1j * rng.standard_normal(antennas)) * np.sqrt(n0 / 2))
    return np.clip(y.real, -32768, 32767) + 1j * np.clip(y.imag, -32768, 32767)


def random_channel(rng, antennas, layers, n0, snr_db):
    scale = np.sqrt(n0 * 10 ** (snr_db / 10) / 2)
    return np.round((rng.standard_normal((antennas, layers)) + 1j * rng.standard_normal((antennas, layers))) * scale)


def mutual_information(sigma):
    """J(sigma) of a consistent Gaussian LLR, by quadrature."""
    if sigma <= 0:
        return 0.0
    nodes, weights = np.polynomial.hermite_e.hermegauss(160)
    llr = sigma * sigma / 2 + sigma * nodes
    return 1.0 - float(np.sum(weights * np.logaddexp(0.0, -llr)) / np.sqrt(2 * np.pi) / np.log(2))


def sigma_for(information):
    low, high = 0.0, 20.0
    for _ in range(60):
        middle = (low + high) / 2
        low, high = (middle, high) if mutual_information(middle) < information else (low, middle)
    return (low + high) / 2


SIGMA_HALF = sigma_for(0.5)


def gaussian_prior(rng, bits, llr_scale):
    """Port bytes of a consistent Gaussian a priori at J = 0.5."""
    x = 1 - 2 * np.array(bits, dtype=float)
    nats = SIGMA_HALF * SIGMA_HALF / 2 * x + SIGMA_HALF * rng.standard_normal(len(bits))
    return [int(v) for v in np.clip(np.round(nats * llr_scale / 256), -127, 127)]


def random_prior(rng, bits, llr_scale):
    """Port bytes from one of several draws, extremes included."""
    count = len(bits)
    kind = int(rng.integers(0, 5))
    if kind == 0:
        return gaussian_prior(rng, bits, llr_scale)
    if kind == 1:
        return [int(v) for v in rng.integers(-128, 128, count)]
    if kind == 2:
        return [int(v) for v in rng.choice([-128, -127, 127], count)]
    if kind == 3:
        values = [0] * count
        for j in rng.choice(count, size=min(count, 2), replace=False):
            values[j] = int(rng.choice([-128, -127, -100, 100, 127]))
        return values
    return [int(v) for v in np.clip(np.round(rng.standard_normal(count) * 30), -128, 127)]


def prior_from_port(values, context, desc, posterior):
    return search.Prior.from_layer_order(values, context.engine.layers, desc.layer_mods(), posterior)


def check_weight(args):
    """prior_w against the context's LLR scale and clip distance."""
    rng = np.random.default_rng(args.seed + 7)
    worst_scale = 0.0
    worst_clip = 0.0
    worst_large = 0.0
    contexts = 0
    saturated = 0
    for _ in range(args.weight_channels):
        layers = int(rng.integers(1, 9))
        mods = [int(m) for m in rng.integers(0, 4, layers)]
        n0 = float(np.exp(rng.uniform(np.log(1.0), np.log(1e6))))
        desc = Descriptor(layers=layers, antennas=16, mods=mods + [QPSK] * (8 - layers), n0=max(1, int(n0 * 256)),
                          llr_scale=int(rng.integers(1, 65536)), llr_clip=int(rng.integers(1, 128)))
        h = np.round(random_channel(rng, 16, layers, 1.0, 0.0) * float(np.exp(rng.uniform(0.0, np.log(20000.0)))))
        try:
            context = datapath.Datapath().preprocess(desc, h)
        except Exception:
            continue
        if context.prior_w in (0, PRIOR_W_MAX) or context.clip_dist in (0, CLIP_MAX) or context.scale_mant == 0:
            saturated += 1
            continue
        contexts += 1

        # Allow the rounding of prior_w and the clip distance, and 2^-11 for the job constants
        scale = context.scale_mant * 2.0 ** (context.scale_exp - 15)
        error = abs(context.prior_w * 2.0 ** -24 * scale - 1)
        if context.prior_w >= 1 << 20:
            worst_large = max(worst_large, error)
        worst_scale = max(worst_scale, error / (0.5 / (context.prior_w - 0.5) + 2.0 ** -11))
        exact = desc.llr_clip * context.prior_w / 256
        error = abs(context.clip_dist - exact)
        worst_clip = max(worst_clip, error / (0.5 + desc.llr_clip / 512 + exact * 2.0 ** -11))
    report("a priori weight", contexts > 0 and worst_scale <= 1 and worst_clip <= 1,
           f"{contexts} contexts of random N0, LLR scale, clip and channel gain ({saturated} with a saturated or zero "
           f"constant left out): |prior_w * 2^-24 * s - 1| at most {worst_scale:.2f} of its bound 0.5 / (prior_w - "
           f"0.5) + 2^-11 ({worst_large:.1e} where prior_w is 2^20 or more), |clip_dist - clip * prior_w / 256| "
           f"at most {worst_clip:.2f} of its bound 0.5 + clip / 512 + "
           f"2^-11 of the value (need 1 or less)")


def check_plain(args):
    """Plain and all-zero a priori jobs against the release model."""
    started = time.time()
    with tempfile.TemporaryDirectory() as folder:
        # Without a revision the plain search of this model is the reference,
        # which still checks that all-zero a priori jobs equal plain ones
        reference_name = f"the release model {args.reference}" if args.reference else "this model"
        if args.reference:
            try:
                release = load_release(args.reference, folder)
            except (subprocess.CalledProcessError, OSError, ImportError) as error:
                report("plain jobs against the release model", False,
                       f"release model {args.reference} not loaded: {error}")
                return
        else:
            release = importlib.import_module("kurmodel")
            for name in ("datapath", "search", "softout", "preprocess"):
                importlib.import_module(f"kurmodel.{name}")
        rng = np.random.default_rng(args.seed)
        counts = {"vectors": 0, "empty": 0, "capped": 0, "complete": 0, "channels": 0}
        mismatches = []
        while counts["vectors"] < args.plain_vectors:
            layers = int(rng.integers(1, 9))
            mods = [int(m) for m in rng.integers(0, 4, layers)]
            antennas = int(rng.integers(max(layers, 8), 33))
            n0 = float(np.exp(rng.uniform(np.log(4.0), np.log(40000.0))))
            desc = Descriptor(layers=layers, antennas=antennas, mods=mods + [QPSK] * (8 - layers),
                              tuple_size=int(rng.integers(1, 17)), n0=int(round(n0 * 256)),
                              rho=int(rng.choice([0, round(n0 * 256)])), llr_scale=int(rng.integers(64, 4097)),
                              llr_clip=int(rng.integers(1, 128)), base_budget=NO_CAP)
            snr = float(rng.uniform(0.0, 25.0))
            h = random_channel(rng, antennas, layers, n0, snr)
            mine = datapath.Datapath(keep_traces=True)
            theirs = release.datapath.Datapath(keep_traces=True)
            try:
                context = mine.preprocess(desc, h)
            except Exception:
                continue
            reference = theirs.preprocess(desc, h)
            counts["channels"] += 1
            if [vars(level) for level in context.levels] != [vars(level) for level in reference.levels]:
                mismatches.append(f"channel {counts['channels']}: context levels")
            for name in ("block_exp", "scale_mant", "scale_exp", "clip_dist", "gram", "weights", "inverse_diag",
                         "factorizations"):
                if getattr(context, name) != getattr(reference, name):
                    mismatches.append(f"channel {counts['channels']}: context field {name}")
            leaves = 1
            for mod in mods:
                leaves *= 1 << BITS_PER_SYMBOL[mod]

            for _ in range(5):
                _, x = random_symbols(rng, mods)
                y = received(rng, h, x, n0)
                draw = rng.uniform()
                if draw < 0.25:
                    cap = int(rng.integers(1, 2 * layers + 3))
                elif draw < 0.65:
                    cap = int(rng.integers(1, 501))
                else:
                    cap = NO_CAP if leaves <= 1 << 16 else 2000
                zeros = [0] * sum(BITS_PER_SYMBOL[m] for m in mods)
                runs = [mine.detect(context, desc, y, cap)]
                runs.append(mine.detect(context, desc, y, cap, zeros, False))
                runs.append(mine.detect(context, desc, y, cap, zeros, True))
                records = [trace.record for trace in mine.traces[-3:]]
                vector = counts["vectors"]
                counts["vectors"] += 1

                # Compare a search that found no leaf with the release search alone
                if records[0].empty:
                    counts["empty"] += 1
                    z = linear.forward(reference, linear.matched_filter(reference, desc, y))[:layers]
                    old = release.search.search(z, reference.engine, desc.tuple_size, cap)
                    for mode, (llr, nodes, capped), record in zip(("plain", "zero extrinsic", "zero posterior"), runs,
                                                                  records):
                        if not ((old.hyp is None or getattr(old, "empty", False)) and record.empty and nodes == old.nodes and capped == old.capped
                                and llr == bytes(len(llr)) and record.has_counter == [1] * len(llr)
                                and record.diff == [0] * len(llr)):
                            mismatches.append(f"vector {vector} ({mode}): empty record")
                    continue

                expected = theirs.detect(reference, desc, y, cap)
                old = theirs.traces[-1].record
                counts["capped"] += int(old.capped)
                counts["complete"] += int(old.complete)
                for mode, result, record in zip(("plain", "zero extrinsic", "zero posterior"), runs, records):
                    same = (result == expected and record.hyp == old.hyp and record.has_counter == old.has_counter
                            and record.diff == old.diff and record.nodes == old.nodes and record.metric == old.metric
                            and record.capped == old.capped and record.complete == old.complete
                            and record.tuple_metrics == old.tuple_metrics and not record.empty
                            and record.skips == 0)
                    if not same:
                        mismatches.append(f"vector {vector} ({mode})")
            if counts["channels"] % 100 == 0:
                print(f"  plain: {counts['vectors']} vectors, {len(mismatches)} mismatches", flush=True)
    detail = (f"{counts['vectors']} vectors on {counts['channels']} channels of 1 to 8 layers, mixed modulations, "
              f"tuple 1 to 16 ({counts['empty']} ended before a leaf, {counts['capped']} at their cap, "
              f"{counts['complete']} complete): records and LLR bytes of plain, all-zero extrinsic and all-zero "
              f"posterior runs against the plain search of {reference_name}, {len(mismatches)} mismatches, "
              f"{time.time() - started:.0f} s")
    if mismatches:
        detail += "; first: " + ", ".join(mismatches[:5])
    report("plain and all-zero a priori jobs against plain jobs", not mismatches and counts["vectors"] > 0, detail)


MAP_CASES = [
    (QAM16,) * 4,
    (QAM64,) * 3,
    (QPSK, QAM256, QPSK),
    (QAM256, QAM16),
    (QAM64, QPSK),
    (QAM256,),
    (QPSK,) * 8,
    (QAM16, QPSK, QAM64),
]


def ideal_llr(gap, hyp, prior, mantissa, exponent, clip, posterior):
    """Byte of one bit from an unclipped exhaustive metric gap."""
    sign = -1 if hyp else 1
    value = softout.scaled_diff(gap, mantissa, exponent)
    if posterior:
        return sign * min(clip, value)
    return max(-clip, min(clip, sign * value - prior))


def check_map(args):
    """No-cap search against the fixed-point exhaustive MAP with penalties."""
    started = time.time()
    rng = np.random.default_rng(args.seed + 1)
    vectors = 0
    failures = []
    full_vectors = 0
    skips = 0
    nodes = 0
    ideal_differs = 0
    ideal_bits = 0
    saturation_differs = 0
    saturated_bits = 0
    saturated_clip_differs = 0
    saturated_widen_differs = 0
    largest_w = 0
    for case in range(args.map_vectors):
        mods = list(MAP_CASES[case % len(MAP_CASES)])
        layers = len(mods)
        n0 = float(np.exp(rng.uniform(np.log(40.0), np.log(4000.0))))
        llr_scale = int(rng.choice([256, 1024, 2048, 4096, int(rng.integers(64, 8192))]))
        tuple_size = 16 if rng.uniform() < 0.6 else int(rng.integers(1, 16))
        desc = Descriptor(layers=layers, antennas=8, mods=mods + [QPSK] * (8 - layers), tuple_size=tuple_size,
                          n0=int(round(n0 * 256)), rho=int(rng.choice([0, round(n0 * 256)])), llr_scale=llr_scale,
                          llr_clip=int(rng.choice([127, 127, int(rng.integers(1, 128))])), base_budget=NO_CAP)
        snr = float(rng.uniform(0.0, 20.0))
        engine = datapath.Datapath()
        h = random_channel(rng, 8, layers, n0, snr)
        try:
            context = engine.preprocess(desc, h)
        except Exception:
            continue
        ctx = context.engine
        draw = rng.uniform()
        own_weight = draw >= 0.3
        if draw < 0.2:
            ctx.prior_w = PRIOR_W_MAX
        elif not own_weight:
            ctx.prior_w = int(np.exp(rng.uniform(0.0, np.log(PRIOR_W_MAX))))
        largest_w = max(largest_w, ctx.prior_w)
        indices, x = random_symbols(rng, mods)
        y = received(rng, h, x, n0)
        z = linear.forward(context, linear.matched_filter(context, desc, y))[:layers]
        port = random_prior(rng, layer_bits(indices, mods), llr_scale)
        posterior = bool(rng.uniform() < 0.4)
        prior = prior_from_port(port, context, desc, posterior)

        record = search.search(z, ctx, tuple_size, NO_CAP, prior)
        best, hyp, clipped, unique = search.exhaustive_record(z, ctx, prior)
        widen = search.bit_penalties(prior, ctx.prior_w)[1]
        vectors += 1
        nodes += record.nodes
        skips += record.skips
        ok = record.complete and record.metric == best and (not unique or record.hyp == hyp)
        if tuple_size == 16:
            full_vectors += 1
            mine = [record.diff[j] if record.has_counter[j] else ctx.clip + widen for j in range(len(clipped))]
            ok = ok and mine == clipped
        if not ok:
            failures.append(f"vector {vectors - 1} ({'posterior' if posterior else 'extrinsic'}, T {tuple_size})")

        # Bytes against unclipped exhaustive gaps, and with D saturated at 255
        if tuple_size == 16 and ok:
            metrics, bits = search.exhaustive(z, ctx, prior)
            fields = datapath.record_fields(record)
            llr = signed(softout.soft_output(fields, ctx.layers, desc.layer_mods(), context.scale_mant,
                                             context.scale_exp, desc.llr_clip, port, posterior))
            tree_prior = prior.llrs
            ideal = []
            saturated = []
            for j in range(bits.shape[1]):
                gap = int(metrics[bits[:, j] != record.hyp[j]].min()) - record.metric
                ideal.append(ideal_llr(gap, record.hyp[j], tree_prior[j], context.scale_mant, context.scale_exp,
                                       desc.llr_clip, posterior))
                value = softout.scaled_diff(record.diff[j], context.scale_mant, context.scale_exp)
                sign = -1 if record.hyp[j] else 1
                if not record.has_counter[j]:
                    saturated.append(sign * desc.llr_clip)
                elif posterior:
                    saturated.append(sign * min(desc.llr_clip, min(value, 255)))
                else:
                    saturated.append(max(-desc.llr_clip, min(desc.llr_clip, sign * min(value, 255) - tree_prior[j])))
            ideal = softout.layer_order(ideal, ctx.layers, desc.layer_mods())
            saturated = softout.layer_order(saturated, ctx.layers, desc.layer_mods())
            if own_weight:
                differs = sum(int(a != b) for a, b in zip(llr, ideal))
                ideal_differs += differs
                ideal_bits += len(llr)
                if ctx.clip == CLIP_MAX:
                    saturated_clip_differs += differs
                elif widen == search.WIDENING_LIMIT - 1:
                    saturated_widen_differs += differs
            saturated_bits += len(llr)
            saturation_differs += sum(int(a != b) for a, b in zip(llr, saturated))
        if vectors % 200 == 0:
            print(f"  map: {vectors} vectors, {len(failures)} failures", flush=True)
    detail = (f"{vectors} vectors of 8 modulation mixes with random a priori (J = 0.5 Gaussian, uniform, all at "
              f"|L_A| = 127 or -128, sparse), prior_w up to {largest_w}, both output modes: "
              f"{len(failures)} with H, hypothesis or (T = 16, {full_vectors} vectors) clipped counter differing "
              f"from the exhaustive MAP; {nodes / max(vectors, 1):.1f} nodes and {skips / max(vectors, 1):.1f} skips "
              f"a vector, {time.time() - started:.0f} s")
    if failures:
        detail += "; first: " + ", ".join(failures[:5])
    report("search against fixed-point exhaustive MAP", not failures and vectors > 0, detail)
    report("soft output with D saturated at 255", saturation_differs == 0 and saturated_bits > 0,
           f"{saturated_bits} LLRs of the T = 16 vectors, {saturation_differs} change when D is saturated at 255")
    print(f"INFO soft output against unclipped exhaustive gaps, vectors with their context's own prior_w: "
          f"{ideal_differs} of {ideal_bits} LLRs differ from clamp(sigma * D(Lex - H) - L_A) (extrinsic) or "
          f"sigma * min(clip, D(Lex - H)) (posterior), {saturated_clip_differs} of them in contexts whose clip "
          f"distance is saturated at 2^24 - 1 and {saturated_widen_differs} in vectors whose Wa is saturated at "
          f"2^24 - 1", flush=True)


def orthogonal_context(step_llr, llr_scale_nat, clip):
    """3-layer 64-QAM job on an orthogonal channel with one lattice step of step_llr LSB."""
    gain = 256
    d = pam.unit_energy_scale(QAM64)
    n0 = gain * gain * (2 * d) ** 2 * llr_scale_nat / step_llr
    desc = Descriptor(layers=3, antennas=8, mods=[QAM64] * 3 + [QPSK] * 5, tuple_size=16, n0=int(round(n0 * 256)),
                      llr_scale=llr_scale_nat * 256, llr_clip=clip, base_budget=NO_CAP)
    h = np.zeros((8, 3), dtype=complex)
    for layer in range(3):
        h[layer, layer] = gain
    engine = datapath.Datapath(keep_traces=True)
    return engine, engine.preprocess(desc, h), desc, h


def directed_run(engine, context, desc, y, port, posterior, widen=True):
    """Signed LLRs of one vector; widen False runs the search without Wa and outputs extrinsic LLRs."""
    if widen or port is None:
        return signed(engine.detect(context, desc, y, NO_CAP, port, posterior)[0])
    engine.detect(context, desc, y, NO_CAP, port, True)
    fields = datapath.record_fields(engine.traces[-1].record)
    return signed(softout.soft_output(fields, context.engine.layers, desc.layer_mods(), context.scale_mant,
                                      context.scale_exp, desc.llr_clip, port, False))


def check_directed(args):
    """Root sign bit with an agreeing a priori, orthogonal 3-layer 64-QAM channel."""
    engine, context, desc, h = orthogonal_context(20, 8, 127)
    root = context.perm[-1]
    d = pam.unit_energy_scale(QAM64)

    # Send I index 3 (x = -1, sign bit 0) at the root, so the sign flip is one step away
    x = np.array([complex(-1, -1), complex(-1, 3), complex(1, -5)]) * d
    y = np.round(h @ x)
    bit = 6 * root
    plain = directed_run(engine, context, desc, y, None, False)[bit]
    for value, expected_unwidened in ((100, None), (120, 127)):
        port = [0] * 18
        port[bit] = value
        extrinsic = directed_run(engine, context, desc, y, port, False)[bit]
        posterior = directed_run(engine, context, desc, y, port, True)[bit]
        unwidened = directed_run(engine, context, desc, y, port, False, widen=False)[bit]
        detail = (f"L_A +{value} on the root's I sign bit (layer {root}), every other L_A 0, T 16, no cap, clip 127: "
                  f"channel-only LLR {plain}, posterior {posterior}, extrinsic {extrinsic} (need 20), "
                  f"extrinsic without the widening {unwidened}")
        passed = plain == 20 and extrinsic == 20
        if expected_unwidened is not None:
            detail += f" (need {expected_unwidened})"
            passed = passed and unwidened == expected_unwidened
        report(f"directed root sign bit, L_A +{value}", passed, detail)


def check_ties(args):
    """Hand-worked searches where a penalty makes two values equal."""
    step = 1 << 12

    # Leaf 16-QAM at x = -1: I index 1 (rank 0) and index 2 (rank 2) tie at 1024, so k* is index 1
    ctx = search.EngineContext(rc=[[(0, 0)]], rd=[step], eraw=[step], mods=[QAM16], clip=1 << 20, layers=[0],
                               prior_w=1024 * 256)
    record = search.search([(-step, -step)], ctx, 16, NO_CAP, search.Prior([-1, 0, 0, 0], True))
    leaf = (record.metric, record.hyp, record.has_counter, record.diff, record.nodes)
    leaf_ok = leaf == (1024, [0, 1, 0, 1], [1] * 4, [0, 1024, 1024, 1024], 1)

    # Two QPSK levels, T 1: root child (+1, -1) has distance 289 and full metric 289 + 448 = H = 737, so it is skipped
    ctx = search.EngineContext(rc=[[(0, 0), (0, 0)], [(0, 0), (0, 0)]], rd=[step, step], eraw=[step, step],
                               mods=[QPSK, QPSK], clip=1 << 20, layers=[0, 1], prior_w=448 * 256)
    record = search.search([(0, 0), (-256, -step)], ctx, 1, NO_CAP, search.Prior([0, 0, 1, 0], True))
    skip = (record.metric, record.hyp, record.has_counter, record.nodes, record.skips)
    skip_ok = skip == (737, [0, 0, 0, 0], [1, 1, 0, 0], 2, 1)
    report("directed ties", leaf_ok and skip_ok,
           f"leaf tie between ranks 0 and 2 gives (H, hyp, has_counter, diff, nodes) {leaf} (need (1024, [0, 1, 0, 1], "
           f"[1, 1, 1, 1], [0, 1024, 1024, 1024], 1)); child whose full metric equals the radius gives (H, hyp, "
           f"has_counter, nodes, skips) {skip} (need (737, [0, 0, 0, 0], [1, 1, 0, 0], 2, 1))")


def extreme_context(rng, levels, mod):
    """Engine inputs at the limits of their formats."""
    rd = [(1 << 17) - 1] * levels
    rc = [[(int(rng.choice([-(1 << 17), (1 << 17) - 1])), int(rng.choice([-(1 << 17), (1 << 17) - 1])))
           if k < l else (0, 0) for l in range(levels)] for k in range(levels)]
    eraw = [int(rng.choice([-(1 << 17), 0, (1 << 17) - 1])) for _ in range(levels)]
    return search.EngineContext(rc=rc, rd=rd, eraw=eraw, mods=[mod] * levels, clip=CLIP_MAX,
                                layers=list(range(levels)), prior_w=PRIOR_W_MAX)


def check_widths(args):
    """Metric, radius and diff widths at the largest a priori, clip and scale."""
    if not __debug__:
        report("widths at the extremes", False, "assertions are disabled (python -O), so the widths are not checked")
        return
    started = time.time()
    rng = np.random.default_rng(args.seed + 3)
    vectors = 0
    largest = {"clip": 0, "diff": 0, "metric": 0, "leaf": 0}
    leaves = 0
    errors = []
    saturated = 0

    # Jobs whose constants saturate: largest N0, smallest LLR scale, clip 127
    for case in range(args.width_vectors):
        mods = list(MAP_CASES[case % len(MAP_CASES)])
        layers = len(mods)
        desc = Descriptor(layers=layers, antennas=8, mods=mods + [QPSK] * (8 - layers), tuple_size=16,
                          n0=(1 << 32) - 1, llr_scale=1, llr_clip=127, base_budget=NO_CAP)
        engine = datapath.Datapath()
        h = np.round(random_channel(rng, 8, layers, 2.0, 0.0) * float(rng.choice([30, 300, 3000])))
        try:
            context = engine.preprocess(desc, h)
        except Exception:
            continue
        indices, x = random_symbols(rng, mods)
        y = received(rng, h, x, 4.0)
        port = [int(v) for v in rng.choice([-128, 127], sum(BITS_PER_SYMBOL[m] for m in mods))]
        try:
            for posterior in (False, True):
                llr, _, _ = engine.detect(context, desc, y, NO_CAP, port, posterior)
        except AssertionError as error:
            errors.append(f"saturated job {case}: {error!r}")
        vectors += 1
        saturated += int(context.prior_w == PRIOR_W_MAX and context.clip_dist == CLIP_MAX)
        largest["clip"] = max(largest["clip"], context.clip_dist + search.bit_penalties(
            search.Prior.from_layer_order(port, context.engine.layers, desc.layer_mods()), context.prior_w)[1])

    # Engine inputs at their format limits, every a priori at 127
    for case in range(args.width_vectors):
        mod = int(rng.choice([QPSK, QAM16, QAM64, QAM256]))
        levels = int(rng.integers(1, 9))
        ctx = extreme_context(rng, levels, mod)
        z = [(int(rng.choice([-(1 << 23), (1 << 23) - 1])), int(rng.choice([-(1 << 23), (1 << 23) - 1])))
             for _ in range(levels)]
        llrs = [int(rng.choice([-127, 127])) for _ in range(levels * BITS_PER_SYMBOL[mod])]
        try:
            for posterior in (False, True):
                record = search.search(z, ctx, 16, 4000, search.Prior(llrs, posterior))
                widen = search.bit_penalties(search.Prior(llrs, posterior), ctx.prior_w)[1]
                largest["clip"] = max(largest["clip"], ctx.clip + widen)
                largest["diff"] = max(largest["diff"], max(record.diff))
                largest["metric"] = max(largest["metric"], max(record.tuple_metrics))
        except AssertionError as error:
            errors.append(f"extreme context {case}: {error!r}")

        # Every leaf's full metric where the tree is small enough to list
        if levels * BITS_PER_SYMBOL[mod] <= 16:
            metrics, _ = search.exhaustive(z, ctx, search.Prior(llrs, False))
            leaves += len(metrics)
            largest["leaf"] = max(largest["leaf"], int(metrics.max()))
            if int(metrics.max()) >= search.METRIC_LIMIT:
                errors.append(f"extreme context {case}: leaf metric {int(metrics.max())}")
        vectors += 1

    # Show that the width assertions fire
    controls = 0
    ctx = extreme_context(rng, 2, QAM16)
    ctx.clip = (1 << 25) - 1
    try:
        search.search([(0, 0), (0, 0)], ctx, 16, 100, search.Prior([127] * 8, False))
    except AssertionError:
        controls += 1
    ctx = extreme_context(rng, 2, QAM256)
    ctx.rd = [(1 << 21)] * 2
    ctx.tables = None
    try:
        search.search([(1 << 27, 1 << 27), (1 << 27, 1 << 27)], ctx, 16, 100)
    except AssertionError:
        controls += 1

    detail = (f"{vectors} vectors: jobs with N0 at its largest, LLR scale 1 and clip 127 ({saturated} with prior_w "
              f"and the clip distance both saturated) and engine inputs at their format limits with every "
              f"|L_A| = 127, both output modes: "
              f"{len(errors)} width assertions; largest C' {largest['clip']} (< 2^25), diff {largest['diff']} "
              f"(< 2^25), tuple metric {largest['metric']}, full metric over all {leaves} leaves of the smaller trees "
              f"{largest['leaf']} (both < 2^39 + 2^30); {controls} of 2 over-range controls caught, "
              f"{time.time() - started:.0f} s")
    if errors:
        detail += "; first: " + ", ".join(errors[:3])
    report("widths at the extremes", not errors and controls == 2 and saturated > 0, detail)


def run_rate(args):
    """Time 4-layer 16-QAM vectors with a priori at T = 16 and no cap."""
    rng = np.random.default_rng(args.seed + 5)
    mods = [QAM16] * 4
    n0 = 400.0
    desc = Descriptor(layers=4, antennas=8, mods=mods + [QPSK] * 4, tuple_size=16, n0=int(n0 * 256),
                      llr_scale=8 * 256, llr_clip=127, base_budget=NO_CAP)
    engine = datapath.Datapath()
    started = time.time()
    nodes = 0
    vectors = 0
    for channel in range(args.rate_vectors // 10):
        h = random_channel(rng, 8, 4, n0, 3.0)
        context = engine.preprocess(desc, h)
        for _ in range(10):
            indices, x = random_symbols(rng, mods)
            y = received(rng, h, x, n0)
            port = gaussian_prior(rng, layer_bits(indices, mods), desc.llr_scale)
            nodes += engine.detect(context, desc, y, NO_CAP, port, False)[1]
            vectors += 1
    print(f"TIME 4-layer 16-QAM at 3 dB, T 16, no cap, extrinsic output with a J = 0.5 a priori: {vectors} vectors "
          f"in {time.time() - started:.1f} s, {nodes / max(vectors, 1):.1f} nodes a vector", flush=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--reference", default=None,
                        help=f"git revision of the release model to compare plain jobs with (for example {RELEASE_REVISION})")
    parser.add_argument("--plain-vectors", type=int, default=2000)
    parser.add_argument("--map-vectors", type=int, default=2000)
    parser.add_argument("--width-vectors", type=int, default=40)
    parser.add_argument("--weight-channels", type=int, default=400)
    parser.add_argument("--rate-vectors", type=int, default=10000)
    parser.add_argument("--quick", action="store_true", help="fewer vectors, for a smoke run")
    args = parser.parse_args()
    if args.quick:
        args.plain_vectors = 200
        args.map_vectors = 80
        args.width_vectors = 8
        args.weight_channels = 50
        args.rate_vectors = 500

    started = time.time()
    check_weight(args)
    check_directed(args)
    check_ties(args)
    check_widths(args)
    check_map(args)
    check_plain(args)
    if args.rate_vectors:
        run_rate(args)
    passed = sum(RESULTS)
    print(f"prior checks took {time.time() - started:.0f} s")
    print(f"{passed} passed, {len(RESULTS) - passed} failed")
    return 0 if passed == len(RESULTS) else 1


if __name__ == "__main__":
    sys.exit(main())
