#!/usr/bin/env python3
# Unit-level vector files

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from kurmodel import api, pam  # noqa: E402
from kurmodel.descriptor import DOWNLINK, UPLINK, Descriptor  # noqa: E402
from kurmodel.preprocess import PivotFailure  # noqa: E402

ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))


def pairs(values):
    return " ".join(f"{int(re)},{int(im)}" for re, im in values)


def random_job(rng, direction):
    layers = int(rng.integers(1, 9))
    antennas = int(rng.choice([8, 12, 16, 24, 32]))
    mods = [int(m) for m in rng.integers(0, 4, layers)] + [0] * (8 - layers)
    return Descriptor(
        direction=direction,
        layers=layers,
        antennas=antennas,
        mods=mods,
        tuple_size=int(rng.integers(1, 17)),
        n0=int(rng.choice([25, 400, 1600])) * 256,
        rho=int(rng.choice([0, 0, 50, 5000])) * 256,
        llr_scale=int(rng.choice([128, 256, 1024])),
        llr_clip=int(rng.integers(1, 128)),
        base_budget=layers,
        beta=int(rng.integers(1 << 10, 1 << 15)),
        pivot_threshold=int(rng.choice([0, 0, 16, 2000])),
    )


def random_channel(rng, job, snr_db):
    power = job.n0 / 256 * 10 ** (snr_db / 10)
    shape = (job.antennas, job.layers)
    h = np.round((rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) * np.sqrt(power / 2))
    if rng.random() < 0.1 and job.layers > 1:
        h[:, 1] = h[:, 0]
    return np.clip(h.real, -32768, 32767) + 1j * np.clip(h.imag, -32768, 32767)


def received(rng, job, h):
    symbols = []
    for mod in job.layer_mods():
        size = pam.pam_size(mod)
        i, q = rng.integers(0, size, 2)
        symbols.append(complex(pam.level_value(i, size), pam.level_value(q, size)) * pam.unit_energy_scale(mod))
    noise = (rng.standard_normal(job.antennas) + 1j * rng.standard_normal(job.antennas)) * np.sqrt(job.n0 / 512)
    y = np.round(h @ np.array(symbols) + noise)
    return np.clip(y.real, -32768, 32767) + 1j * np.clip(y.imag, -32768, 32767)


def job_lines(job):
    return [
        f"dir {job.direction}",
        f"layers {job.layers}",
        f"antennas {job.antennas}",
        f"layer_mods {' '.join(str(m) for m in job.layer_mods())}",
        f"tuple {job.tuple_size}",
        f"n0 {job.n0}",
        f"rho {job.rho}",
        f"llr_scale {job.llr_scale}",
        f"llr_clip {job.llr_clip}",
        f"beta {job.beta}",
        f"pivot_threshold {job.pivot_threshold}",
    ]


def context_lines(context):
    lines = [
        f"block_exp {context.block_exp}",
        f"scale_mant {context.scale_mant}",
        f"scale_exp {context.scale_exp}",
        f"clip_dist {context.clip_dist}",
        f"factorizations {context.factorizations}",
    ]
    for t, level in enumerate(context.levels):
        lines.append(
            f"level {t} layer {level.layer} mod {level.mod} inv_r {level.inv_r} e {level.e} w {level.w} "
            f"r {pairs(level.r)}"
        )
    return lines


def write_chol(rng, count, handle):
    handle.write("# Channel preprocessing: job, H rows (layer order), then the published levels or a pivot failure\n\n")
    for item in range(count):
        job = random_job(rng, UPLINK if rng.random() < 0.7 else DOWNLINK)
        h = random_channel(rng, job, float(rng.uniform(0, 30)))
        lines = [f"item {item}"] + job_lines(job)
        lines += [f"h {a} {pairs((h[a][l].real, h[a][l].imag) for l in range(job.layers))}" for a in range(job.antennas)]
        try:
            lines += context_lines(api.preprocess(h, job))
        except PivotFailure as failure:
            lines.append(f"pivot_failure factorization {failure.factorization} step {failure.step} layer {failure.layer} value {failure.value}")
        handle.write("\n".join(lines) + "\n\n")


def write_detection(rng, count, handle):
    handle.write("# Uplink vector: job, context, y (antenna order), b, z, cap, search record (tree order), LLR bytes (layer order)\n\n")
    item = 0
    while item < count:
        job = random_job(rng, UPLINK)
        h = random_channel(rng, job, float(rng.uniform(0, 25)))
        try:
            context = api.preprocess(h, job)
        except PivotFailure:
            continue
        y = received(rng, job, h)
        b = api.matched_filter(context, job, y)
        z = api.solve(context, b)
        cap = int(rng.choice([job.layers, job.layers + 5, 40, 65535 if job.layers <= 4 else 300]))
        record = api.search(z, context, job.tuple_size, cap)
        llr = api.soft_output(record, context, job)
        lines = [f"item {item}"] + job_lines(job) + context_lines(context)
        lines += [
            f"y {pairs((v.real, v.imag) for v in y)}",
            f"b {pairs(b[: job.layers])}",
            f"z {pairs(z[: job.layers])}",
            f"cap {cap}",
            f"nodes {record.nodes}",
            f"hyp {' '.join(str(v) for v in record.hyp)}",
            f"has_counter {' '.join(str(v) for v in record.has_counter)}",
            f"diff {' '.join(str(v) for v in record.diff)}",
            f"llr {' '.join(str(v) for v in llr)}",
        ]
        handle.write("\n".join(lines) + "\n\n")
        item += 1


def write_precoder(rng, count, handle):
    handle.write("# Downlink vector: job, context, s (layer order), v, u, w, x (antenna order), saturated\n\n")
    item = 0
    while item < count:
        job = random_job(rng, DOWNLINK)
        h = random_channel(rng, job, float(rng.uniform(20, 40)))
        try:
            context = api.preprocess(h, job)
        except PivotFailure:
            continue
        s = [complex(*rng.integers(-16384, 16384, 2)) for _ in range(job.layers)]
        x, saturated, (v, u, w) = api.precode(context, job, s)
        lines = [f"item {item}"] + job_lines(job) + context_lines(context)
        lines += [
            f"s {pairs((value.real, value.imag) for value in s)}",
            f"v {pairs(v[: job.layers])}",
            f"u {pairs(u[: job.layers])}",
            f"w {pairs(w[: job.layers])}",
            f"x {pairs((value.real, value.imag) for value in x)}",
            f"saturated {saturated}",
        ]
        handle.write("\n".join(lines) + "\n\n")
        item += 1


WRITERS = {"chol": write_chol, "detection": write_detection, "precoder": write_precoder}


def main():
    parser = argparse.ArgumentParser(
        description="Write unit-level vector files from the reference model. Each file holds blocks of "
        "'key value ...' lines in decimal, one block per item and a blank line between blocks. Complex "
        "values are re,im pairs. Lists are in tree order (level 0 first) except y, s and x (antenna or "
        "layer order) and llr (original layer order)."
    )
    parser.add_argument("kind", choices=sorted(WRITERS))
    parser.add_argument("--count", type=int, default=200)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default=None)
    args = parser.parse_args()
    path = args.out or os.path.join(ROOT, "build", "model", f"{args.kind}_vectors.txt")
    os.makedirs(os.path.dirname(path), exist_ok=True)
    rng = np.random.default_rng(args.seed)
    with open(path, "w") as handle:
        WRITERS[args.kind](rng, args.count, handle)
    print(f"{args.kind}: {args.count} items -> {path}")


if __name__ == "__main__":
    main()
