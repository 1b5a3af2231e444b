#!/usr/bin/env python3
"""Floating-point reference and case writer for the Gram and Cholesky testbench.

The reference follows the mathematics of doc/preprocessing.rst in float64 and
knows nothing of the fixed-point steps. Each case line carries the stimulus and
the values the testbench checks within tolerance.
"""

import argparse
import math
import pathlib
import sys

import numpy as np

MODEL_PATH = pathlib.Path(__file__).resolve().parents[2] / "model"

LAYERS = 8
D_CONST = [46341, 20724, 10112, 5026]
THRESHOLD_MARGIN = 1e-3
GREEDY_MARGIN = 2e-4
ROOT_MARGIN = 1e-2


def scales(direction, mods):
    if direction == 1:
        return np.ones(LAYERS)
    return np.array([D_CONST[m] / 65536.0 for m in mods])


def block_exponent(gram):
    largest = float(np.max(np.real(np.diag(gram))))
    if largest <= 0.0:
        return 0
    exponent = math.floor(math.log2(largest) / 2.0)
    while largest * 4.0 ** -exponent >= 4.0:
        exponent += 1
    while largest * 4.0 ** -exponent < 1.0:
        exponent -= 1
    return exponent


def greedy(gram, held, threshold):
    """Greedy pivoted Cholesky; returns order, pivots and decision flags."""
    size = gram.shape[0]
    work = gram.copy()
    remaining = list(range(size))
    order, pivots = [], []
    ambiguous = False
    for step in range(size):
        candidates = [l for l in remaining if not (l == held and len(remaining) > 1)]
        values = sorted((work[l, l].real, l) for l in candidates)
        pivot_value, pivot = values[0]
        if len(values) > 1:
            gap = values[1][0] - pivot_value
            if 1e-12 < gap < GREEDY_MARGIN:
                ambiguous = True
        order.append(pivot)
        pivots.append(pivot_value)
        if pivot_value < threshold:
            return order, pivots, ambiguous, True
        row = work[pivot, :] / math.sqrt(pivot_value)
        remaining.remove(pivot)
        for m in remaining:
            for n in remaining:
                work[m, n] -= np.conj(row[m]) * row[n]
    return order, pivots, ambiguous, False


def near_threshold(pivots, threshold):
    return any(abs(p - threshold) < max(THRESHOLD_MARGIN * threshold, 2e-5) for p in pivots)


def reference(case):
    layers, direction, mods = case["layers"], case["dir"], case["mods"]
    h = case["h"][:, :layers]
    scale = scales(direction, mods)[:layers]
    rho = case["rho"] / 256.0
    gram = np.diag(scale) @ (h.conj().T @ h + rho * np.eye(layers)) @ np.diag(scale)
    exponent = block_exponent(gram)
    normalized = gram * 4.0 ** -exponent
    threshold = max(case["threshold"], 1) / 65536.0

    result = {"exp": exponent, "gram": normalized, "fail": 0, "root": -1,
              "perm": [-1] * LAYERS, "second": False}
    order, pivots, ambiguous, failed = greedy(normalized, -1, threshold)
    undecided = near_threshold(pivots, threshold)
    if not failed:
        inverse = np.real(np.diag(np.linalg.inv(normalized)))
        ranked = sorted((value, layer) for layer, value in enumerate(inverse))
        root = ranked[0][1]
        # Every layer within the margin may become the root
        contenders = [l for v, l in ranked if v - ranked[0][0] <= ROOT_MARGIN * ranked[0][0]]
        outcomes = set()
        for held in contenders:
            if held == order[-1]:
                outcomes.add(False)
                continue
            order2, pivots2, ambiguous2, failed2 = greedy(normalized, held, threshold)
            undecided = undecided or near_threshold(pivots2, threshold)
            outcomes.add(failed2)
            if held == root:
                final_order, final_ambiguous = order2, ambiguous2
        if root == order[-1]:
            final_order, final_ambiguous = order, False
        result["second"] = root != order[-1]
        failed = True in outcomes
        undecided = undecided or len(outcomes) > 1
        if len(contenders) == 1:
            result["root"] = root
            if not (ambiguous or final_ambiguous) and not failed:
                result["perm"] = final_order + [-1] * (LAYERS - layers)
    result["fail"] = 2 if undecided else int(failed)

    weight = [rho * scale[l] ** 2 * 4.0 ** -exponent if l < layers else 0.0
              for l in range(LAYERS)]
    result["w"] = [min(w, 4.0 - 2 ** -24) for w in weight]
    n0 = case["n0"] / 256.0
    llr_scale = case["llr_scale"] / 256.0
    if n0 == 0 or llr_scale == 0:
        result["s"], result["clip"], result["prior_w"] = 0.0, 0.0, 0.0
    else:
        result["s"] = llr_scale / n0 * 4.0 ** exponent
        clip = case["clip"] * n0 / llr_scale * 4.0 ** -exponent * 65536.0
        result["clip"] = min(clip, 2.0 ** 24 - 1)
        prior_w = n0 / llr_scale * 4.0 ** -exponent * 2.0 ** 24
        result["prior_w"] = min(prior_w, 2.0 ** 32 - 1)
    return result


def random_channel(rng, antennas, layers, condition):
    shape = (antennas, layers)
    gauss = rng.standard_normal(shape) + 1j * rng.standard_normal(shape)
    left, _ = np.linalg.qr(gauss)
    gauss = rng.standard_normal((layers, layers)) + 1j * rng.standard_normal((layers, layers))
    right, _ = np.linalg.qr(gauss)
    singular = np.exp(rng.uniform(0.0, math.log(condition), layers))
    singular[0], singular[-1] = 1.0, condition
    h = left @ np.diag(singular) @ right.conj().T
    amplitude = 2.0 ** rng.uniform(8.0, 14.5)
    h = h / np.max(np.abs(np.concatenate([h.real, h.imag]))) * amplitude
    return h


def quantize(h, antennas):
    full = np.zeros((antennas, LAYERS), dtype=complex)
    full[:, :h.shape[1]] = h
    re = np.clip(np.round(full.real), -32768, 32767)
    im = np.clip(np.round(full.imag), -32768, 32767)
    return re + 1j * im


def base_case(rng, kind, layers, antennas):
    return {
        "kind": kind, "new_job": 1, "dir": 0, "layers": layers, "antennas": antennas,
        "mods": [int(m) for m in rng.integers(0, 4, LAYERS)],
        "n0": min(int(2 ** rng.uniform(0, 32)), (1 << 32) - 1) if rng.random() < 0.9 else 256,
        "rho": 0, "llr_scale": int(2 ** rng.uniform(0, 16)), "clip": int(rng.integers(1, 128)),
        "threshold": 16, "beta": int(rng.integers(0, 65536)), "first": int(rng.integers(0, 1 << 20)),
        "stop": (1 << 24) - 1, "stop_after": -1, "timing": 0, "ctx": int(rng.integers(0, 4)),
        "channel": int(rng.integers(0, 1 << 20)),
    }


JOB_FIELDS = ("dir", "layers", "antennas", "mods", "n0", "rho", "llr_scale", "clip",
              "threshold", "beta")


def build_cases(seed, count):
    rng = np.random.default_rng(seed)
    cases = []

    # Random channels, condition up to 30
    previous = None
    for index in range(count):
        layers = int(rng.integers(1, LAYERS + 1))
        antennas = int(rng.integers(8, 33))
        case = base_case(rng, "random", layers, antennas)
        case["dir"] = 1 if rng.random() < 0.2 else 0
        case["n0"] = min(max(case["n0"], 1), (1 << 32) - 1)
        case["new_job"] = 1 if index % 3 == 0 else 0
        if not case["new_job"]:
            # A further channel of the same job keeps every job field
            for field in JOB_FIELDS:
                case[field] = previous[field]
            layers, antennas = case["layers"], case["antennas"]
        h = random_channel(rng, antennas, layers, float(rng.uniform(1.0, 30.0)))
        case["h"] = quantize(h, antennas)
        if case["new_job"] and rng.random() < 0.7:
            energy = np.mean(np.abs(case["h"][:, :layers]) ** 2) * antennas
            case["rho"] = int(min(energy * 10 ** (-rng.uniform(0, 30) / 10) * 256, 2 ** 32 - 1))
        cases.append(case)
        previous = case

    # Ordering counterexample: root must be layer 0
    case = base_case(rng, "ordering", 3, 8)
    case["dir"] = 1
    h = np.zeros((8, LAYERS), dtype=complex)
    h[0, 0] = 1000
    h[1, 1], h[2, 1] = 1198, 751
    h[1, 2], h[2, 2] = 751, 1198
    case["h"] = h
    cases.append(case)

    # Two identical columns, without and with regularization
    for rho_on in (0, 1):
        case = base_case(rng, "identical", 4, 16)
        case["mods"] = [1] * LAYERS
        h = random_channel(rng, 16, 4, 3.0)
        h[:, 2] = h[:, 1]
        case["h"] = quantize(h, 16)
        if rho_on:
            energy = np.sum(np.abs(case["h"][:, 1]) ** 2)
            case["rho"] = min(int(energy * 0.05 * 256), (1 << 32) - 1)
        cases.append(case)

    # Pivot exactly at the threshold and one LSB above it
    for threshold in (1024, 1025):
        case = base_case(rng, "threshold", 2, 8)
        case["dir"] = 1
        h = np.zeros((8, LAYERS), dtype=complex)
        h[0, 0] = 1024
        h[1, 1] = 128
        case["h"] = h
        case["threshold"] = threshold
        case["exact_fail"] = int(threshold == 1025)
        cases.append(case)

    # One layer
    case = base_case(rng, "one_layer", 1, 8)
    case["h"] = quantize(random_channel(rng, 8, 1, 1.0), 8)
    cases.append(case)

    # Stop before the start and during the factorization
    for stop_after in (-1, 20, 150):
        case = base_case(rng, "stop", 8, 32)
        case["h"] = quantize(random_channel(rng, 32, 8, 5.0), 32)
        case["first"] = 1000
        case["stop"] = 1000 if stop_after < 0 else 999
        case["stop_after"] = stop_after
        cases.append(case)

    # Job constants at the ends of their ranges
    for n0, llr_scale, clip in ((1, 65535, 1), ((1 << 32) - 1, 1, 127), (256, 256, 64)):
        case = base_case(rng, "constants", 2, 8)
        case["h"] = quantize(random_channel(rng, 8, 2, 2.0), 8)
        case["n0"], case["llr_scale"], case["clip"] = n0, llr_scale, clip
        cases.append(case)

    # Timing at 8 and 4 layers with 32 antennas, with and without a second
    # factorization
    for layers, second in ((8, False), (4, False), (8, True), (4, True)):
        while True:
            case = base_case(rng, "timing", layers, 32)
            case["h"] = quantize(random_channel(rng, 32, layers, 10.0), 32)
            case["timing"] = 1
            ref = reference(case)
            if ref["fail"] == 0 and ref["second"] == second and ref["root"] >= 0:
                break
        cases.append(case)

    # Reset in mid-channel, then a job that starts in the first cycle after it
    case = base_case(rng, "reset", 8, 32)
    case["h"] = quantize(random_channel(rng, 32, 8, 5.0), 32)
    case["stop_after"] = 120
    cases.append(case)
    case = base_case(rng, "after_reset", 4, 16)
    case["h"] = quantize(random_channel(rng, 16, 4, 5.0), 16)
    cases.append(case)

    # Weights near the diagonal, and far below the Q2.16 LSB of R on 256-QAM
    # layers beside QPSK layers
    for mods, relative in (([3, 2, 3, 1], 50.0), ([0, 3, 0, 3], 1e-3), ([3, 0, 3, 0], 1e-5)):
        case = base_case(rng, "weight", 4, 16)
        case["mods"] = mods + [0] * (LAYERS - 4)
        h = random_channel(rng, 16, 4, 3.0)
        case["h"] = quantize(h / np.max(np.abs(h)) * 200.0, 16)
        energy = np.mean(np.abs(case["h"][:, :4]) ** 2) * 16
        case["rho"] = int(min(energy * relative * 256, 2 ** 32 - 1))
        cases.append(case)
    model = load_model()
    if model is not None:
        cases += prior_weight_cases(rng, model)
    return cases


# Block exponents of the a priori weight cases, from the smallest Gram
# diagonal the formats allow to the largest
PRIOR_EXPONENTS = (-8, -3, 0, 6, 12, 18)
# Shifts 2 exp - w_job.x - 9 at the edges of the conversion: rounding to
# zero, exact, and the last and first saturating left shifts
PRIOR_SHIFTS = (17, 16, 1, 0, -16, -17)


def exponent_channel(rng, exponent):
    """One-layer channel, direction, modulation and rho whose block exponent is given.

    A downlink layer has a unit scale, so its Gram diagonal is |h|^2 + rho/256
    and the exponent is the one that puts it in [4^exp, 4^(exp+1)).
    """
    antennas = 32 if exponent == 18 else 8
    h = np.zeros((antennas, LAYERS), dtype=complex)
    fill = rng.uniform(1.2, 3.5)
    if exponent == -8:
        # Regularization of one LSB on a zero 256-QAM channel
        return h, 0, 3, 1
    if exponent < 0:
        return h, 1, 0, int(round(4.0 ** (exponent + 4) * fill))
    if exponent == 18:
        h[:, 0] = -32768 - 32768j
        return h, 1, 0, 0
    amplitude = round(math.sqrt(4.0 ** exponent * fill / 2.0))
    h[0, 0] = amplitude * (1 + 1j)
    return h, 1, 0, 0


def prior_weight_cases(rng, model):
    """Jobs whose a priori weight hits the ends of N0, llr_scale and the exponent."""
    descriptor, preprocess = model
    extremes = [(1, 65535), ((1 << 32) - 1, 1), (1, 1), ((1 << 32) - 1, 65535), (256, 256)]
    cases = []
    for exponent in PRIOR_EXPONENTS:
        pairs = list(extremes)
        # Draw N0 and llr_scale until the shift sits on each edge it can reach
        for shift in PRIOR_SHIFTS:
            for _ in range(4000):
                n0 = min(int(2 ** rng.uniform(0, 32)), (1 << 32) - 1)
                llr_scale = int(2 ** rng.uniform(0, 16))
                w_job = preprocess.job_constants(descriptor.Descriptor(n0=n0, llr_scale=llr_scale)).w_job
                if 2 * exponent - w_job.x - 9 == shift:
                    pairs.append((n0, llr_scale))
                    break
        # A downlink job need not set N0 or llr_scale, and its weight is zero
        if exponent != -8:
            pairs += [(0, 256), (256, 0)]
        for n0, llr_scale in pairs:
            h, direction, mod, rho = exponent_channel(rng, exponent)
            case = base_case(rng, "prior_w", 1, h.shape[0])
            case["dir"], case["rho"], case["h"] = direction, rho, h
            case["mods"] = [mod] * LAYERS
            case["n0"], case["llr_scale"] = n0, llr_scale
            case["threshold"] = 0
            cases.append(case)
    return cases


def load_model():
    """The bit-exact preprocessing model, or None when it cannot be imported."""
    sys.path.insert(0, str(MODEL_PATH))
    try:
        from kurmodel import descriptor, preprocess
    except ImportError as error:
        print(f"bit-exact model unavailable: {error}")
        return None
    return descriptor, preprocess


def model_line(model, case):
    """Bit-exact expectation: status, then scalars and levels if published."""
    if model is None:
        return "-1"
    descriptor, preprocess = model
    desc = descriptor.Descriptor(
        direction=case["dir"], layers=case["layers"], antennas=case["antennas"],
        mods=list(case["mods"]), n0=case["n0"], rho=case["rho"], llr_scale=case["llr_scale"],
        llr_clip=case["clip"], beta=case["beta"], pivot_threshold=case["threshold"])
    h = [[case["h"][a, l] for l in range(LAYERS)] for a in range(case["antennas"])]
    try:
        context = preprocess.preprocess(desc, h)
    except preprocess.PivotFailure:
        return "1"
    values = [0, context.block_exp, context.scale_mant, context.scale_exp, context.clip_dist,
              context.prior_w]
    for level in context.levels:
        values += [level.layer, level.inv_r, level.e, level.w, level.mod]
        values += [v for pair in level.r for v in pair]
    return " ".join(str(int(v)) for v in values)


def write_cases(cases, path):
    lines = []
    model = load_model()
    for index, case in enumerate(cases):
        ref = reference(case)
        if "exact_fail" in case:
            ref["fail"] = case["exact_fail"]
        head = [index, case["new_job"], case["dir"], case["layers"], case["antennas"]]
        head += case["mods"]
        head += [case["n0"], case["rho"], case["llr_scale"], case["clip"], case["threshold"],
                 case["beta"], case["first"], case["stop"], case["stop_after"], case["timing"],
                 case["ctx"], case["channel"]]
        lines.append(case["kind"] + " " + " ".join(str(int(v)) for v in head))
        h = case["h"]
        lines.append(" ".join(f"{int(h[a, l].real)} {int(h[a, l].imag)}"
                              for a in range(case["antennas"]) for l in range(LAYERS)))
        expect = [ref["fail"], ref["exp"], ref["root"]] + ref["perm"]
        lines.append(" ".join(str(int(v)) for v in expect))
        values = [ref["s"], ref["clip"], ref["prior_w"]] + ref["w"]
        gram = np.zeros((LAYERS, LAYERS), dtype=complex)
        gram[:case["layers"], :case["layers"]] = ref["gram"]
        values += [v for row in gram for z in row for v in (z.real, z.imag)]
        lines.append(" ".join(f"{v:.12e}" for v in values))
        lines.append(model_line(model, case))
    pathlib.Path(path).write_text("\n".join(lines) + "\n")
    print(f"wrote {len(cases)} cases to {path}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=200)
    parser.add_argument("--out", default="build/gram_chol/cases.txt")
    args = parser.parse_args()
    pathlib.Path(args.out).parent.mkdir(parents=True, exist_ok=True)
    write_cases(build_cases(args.seed, args.count), args.out)


if __name__ == "__main__":
    main()
