#!/usr/bin/env python3
"""Precoder EVM sweep on the downlink bench"""

import argparse
import collections
import multiprocessing
import os
import pathlib
import re
import subprocess
import sys
import time

import numpy as np

import linear_ref

RMS_GRID = [640, 1024, 1536, 2048, 3072, 4096, 6144, 8192, 16384, 24576]
ORTHOGONAL_SHAPES = [(1, 8), (1, 32), (8, 32)]
ORTHOGONAL_RMS = (2048, 6144)
# Jobs a bench run, well inside the bench's watchdog of 2,000,000 cycles
CHUNK = 500
EVM_LIMIT = -40.0
CASE_LINE = re.compile(r"^case (\S+): .*symbols (\d+) LSB rms, EVM (\S+) dB")


def jobs_to_write(draws):
    """(name, symbol rms, generator spec, description) of every job."""
    jobs = []
    for kind_index, kind in enumerate(linear_ref.SWEEP_KINDS):
        for draw in range(draws):
            seed = 100000 * (kind_index + 1) + draw
            for symbol_rms in RMS_GRID:
                jobs.append((f"sweep_{kind}_{symbol_rms}_{draw:04d}", symbol_rms,
                             ("sweep", kind, seed), f"sweep_{kind}"))
    low = int(round(ORTHOGONAL_RMS[0] / np.sqrt(2)))
    high = int(round(ORTHOGONAL_RMS[1] / np.sqrt(2)))
    for layers, antennas in ORTHOGONAL_SHAPES:
        for component in range(low, high + 1):
            symbol_rms = linear_ref.qpsk_rms(component)
            jobs.append((f"orth_{layers}x{antennas}_{component}", symbol_rms,
                         ("orthogonal", layers, antennas, component), f"orth_{layers}x{antennas}"))
    return jobs


def write_chunk(args):
    folder, chunk = args
    folder.mkdir(parents=True, exist_ok=True)
    rows = []
    for name, symbol_rms, spec, kind in chunk:
        job = linear_ref.generated_job(symbol_rms, spec)
        linear_ref.write_dl_job(folder / f"{name}.txt", name, job["layers"], job["antennas"],
                                job["chans"], job["rho"], job["beta"], symbol_rms)
        rows.append(f"{name} {kind} {symbol_rms} {job['layers']} "
                    f"{job['antennas']} {job['condition']:.2f} {job['s_max']:.0f} {job['rho']} "
                    f"{job['beta']}")
    (folder / "dl_cases.txt").write_text("".join(f"{row.split()[0]}\n" for row in rows))
    (folder / "cases.txt").write_text("")
    return rows


def summarize(draws, results):
    """Tables of the worst EVM by kind and rms, and the overall figures."""
    lines = []
    by_kind = collections.defaultdict(list)
    for name, (kind, symbol_rms, params, evm) in results.items():
        by_kind[(kind, symbol_rms)].append((evm, name, params))
    present = {kind for kind, _ in by_kind}
    sweep_kinds = [f"sweep_{kind}" for kind in linear_ref.SWEEP_KINDS if f"sweep_{kind}" in present]
    other_kinds = sorted(present - set(sweep_kinds))
    lines.append("Worst EVM in dB (jobs above -40 dB) by kind and symbol rms")
    lines.append("rms    " + "".join(f"{kind:>22}" for kind in sweep_kinds))
    for symbol_rms in RMS_GRID:
        cells = []
        for kind in sweep_kinds:
            entries = by_kind.get((kind, symbol_rms), [])
            worst = max(entries)[0]
            misses = sum(evm > EVM_LIMIT for evm, _, _ in entries)
            cells.append(f"{worst:>8.2f} ({misses:>3} of {len(entries):>3})")
        lines.append(f"{symbol_rms:<7}" + "".join(f"{cell:>22}" for cell in cells))
    lines.append("")
    lines.append("Worst random job of each kind at each rms: "
                 "name layers antennas condition s_max rho beta EVM")
    for kind in sweep_kinds:
        for symbol_rms in RMS_GRID:
            evm, name, params = max(by_kind[(kind, symbol_rms)])
            lines.append(f"  {name} {params} {evm:.2f}")
    lines.append("")
    lines.append("Orthogonal jobs, QPSK from "
                 f"{ORTHOGONAL_RMS[0]} to {ORTHOGONAL_RMS[1]} LSB rms a component step")
    for kind in other_kinds:
        entries = [(symbol_rms, evm) for (k, symbol_rms), values in by_kind.items() if k == kind
                   for evm, _, _ in values]
        misses = [symbol_rms for symbol_rms, evm in entries if evm > EVM_LIMIT]
        worst = max(entries, key=lambda entry: entry[1])
        above = [entry for entry in entries if entry[0] >= linear_ref.MIN_SYMBOL_RMS]
        worst_above = max(above, key=lambda entry: entry[1])
        lines.append(f"  {kind}: {len(entries)} jobs, {len(misses)} above -40 dB, the largest at "
                     f"{max(misses) if misses else '-'} LSB rms; worst {worst[1]:.2f} dB at "
                     f"{worst[0]}; worst at {linear_ref.MIN_SYMBOL_RMS} or more "
                     f"{worst_above[1]:.2f} dB at {worst_above[0]}")
    misses = [symbol_rms for kind, symbol_rms, _, evm in results.values() if evm > EVM_LIMIT]
    checked = [evm for _, symbol_rms, _, evm in results.values()
               if symbol_rms >= linear_ref.MIN_SYMBOL_RMS]
    lines.append("")
    lines.append(f"{len(results)} jobs ({draws} random draws of each kind at each rms); "
                 f"{len(misses)} above -40 dB, the largest at "
                 f"{max(misses) if misses else '-'} LSB rms; worst of the "
                 f"{len(checked)} jobs at {linear_ref.MIN_SYMBOL_RMS} LSB rms or more: "
                 f"{max(checked):.2f} dB")
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="build folder")
    parser.add_argument("--draws", type=int, default=256,
                        help="random jobs of each kind at each rms")
    parser.add_argument("--jobs", type=int, default=os.cpu_count(), help="processes that write")
    args = parser.parse_args()
    out = pathlib.Path(args.out).resolve()

    # Write the jobs in folders the bench runs one after another
    jobs = jobs_to_write(args.draws)
    chunks = [(out / f"cases_{index:03d}", jobs[start:start + CHUNK])
              for index, start in enumerate(range(0, len(jobs), CHUNK))]
    print(f"sweep: writing {len(jobs)} jobs in {len(chunks)} folders")
    began = time.monotonic()
    with multiprocessing.Pool(args.jobs) as pool:
        written = pool.map(write_chunk, chunks, chunksize=1)
    rows = [row for chunk_rows in written for row in chunk_rows]
    print(f"sweep: jobs written in {time.monotonic() - began:.0f} s")
    params = {row.split()[0]: row.split() for row in rows}

    # Run the bench, showing its progress lines
    env = dict(os.environ, BUILD=str(out), CASES=" ".join(str(folder) for folder, _ in chunks))
    root = pathlib.Path(__file__).resolve().parents[3]
    print("sweep: running tb_downlink")
    output = []
    with subprocess.Popen(["bash", "dv/unit/linear/run_linear.sh", "tb_downlink"], cwd=root,
                          env=env, stdout=subprocess.PIPE, text=True) as run:
        for line in run.stdout:
            output.append(line.rstrip("\n"))
            if line.startswith("linear:"):
                print(line, end="", flush=True)
    (out / "run.log").write_text("\n".join(output) + "\n")

    # Collect each job's EVM
    results = {}
    for line in output:
        match = CASE_LINE.match(line)
        if match and match.group(1) in params:
            name = match.group(1)
            row = params[name]
            results[name] = (row[1], int(match.group(2)), " ".join(row[3:]),
                             float(match.group(3)))
    missing = len(params) - len(results)
    failed = run.returncode != 0 or missing != 0
    if missing:
        print(f"sweep: {missing} jobs printed no EVM")
    if results and not missing:
        lines = summarize(args.draws, results)
        (out / "summary.txt").write_text("\n".join(lines) + "\n")
        print("\n".join(lines))
    print(f"sweep: {'FAIL' if failed else 'pass'}, log in {out / 'run.log'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
