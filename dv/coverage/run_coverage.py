#!/usr/bin/env python3
# Line, branch and cover point coverage over the regression

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "coverage"))

import cov_report  # noqa: E402

SUMMARY = re.compile(r"^(?:\w+:\s*)?(\d+) passed, (\d+) failed", re.MULTILINE)
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]
VERILATOR = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style"]
VALUE_OPTIONS = {"--timescale", "--x-initial", "-CFLAGS", "-LDFLAGS"}
TOP_SOURCES = ["--timescale", "1ns/1ps", "--x-initial", "unique",
               "-f", "rtl/kur_top.f", "-f", "dv/tb/tb.f", "-f", "dv/coverage/cov.f"]


def sources_of(arguments):
    """Files named by Verilator arguments, following -f lists."""
    sources = []
    words = list(arguments)
    while words:
        word = words.pop(0)
        if word == "-f":
            listing = words.pop(0)
            sources.append(listing)
            for line in (ROOT / listing).read_text().splitlines():
                line = line.split("//")[0].strip()
                if line and not line.startswith("#"):
                    words = line.split() + words
        elif word in VALUE_OPTIONS:
            words.pop(0)
        elif not word.startswith(("-", "+")):
            sources.append(word)
    return sources


def stale(binary, arguments):
    """Rebuild unless every source is older than the start of the last good build."""
    stamp = binary.parent / "build_started"
    if not binary.exists() or not stamp.exists():
        return True
    built = stamp.stat().st_mtime
    sources = [ROOT / source for source in sources_of(arguments)]
    return any(not source.exists() or source.stat().st_mtime >= built for source in sources)


def build(name, top, arguments, obj, jobs):
    """Build one simulation with coverage; returns the binary or None."""
    binary = obj / top
    if not stale(binary, arguments):
        print(f"{name}: coverage build is up to date", flush=True)
        return binary
    print(f"{name}: building {top} with coverage", flush=True)
    command = VERILATOR + COVERAGE_FLAGS + ["-j", str(jobs), "--top-module", top, "-Mdir", str(obj),
                                            "-o", top] + list(arguments)
    start = time.monotonic()
    log = obj.parent / f"{obj.name}.build.log"
    obj.mkdir(parents=True, exist_ok=True)
    stamp = obj / "build_started"
    stamp.unlink(missing_ok=True)
    binary.unlink(missing_ok=True)
    started = time.time()
    with open(log, "w") as handle:
        result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    if result.returncode != 0 or not binary.exists():
        print(f"{name}: build failed, see {log}", flush=True)
        print("".join(log.read_text(errors="replace").splitlines(True)[-20:]), flush=True)
        return None
    # Date the stamp to the start, so a source edited during the build forces the next one
    stamp.touch()
    os.utime(stamp, (started, started))
    print(f"{name}: built in {time.monotonic() - start:.0f} s", flush=True)
    return binary


def run(name, command, log, timeout, cwd=ROOT):
    """Run one simulation; returns (name, verdict or None, seconds)."""
    start = time.monotonic()
    try:
        result = subprocess.run(command, cwd=cwd, shell=isinstance(command, str), stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, timeout=timeout, text=True, errors="replace")
        output, code = result.stdout, result.returncode
    except subprocess.TimeoutExpired as expired:
        output = expired.stdout if isinstance(expired.stdout, str) else ""
        output += f"\nTIMEOUT after {timeout} s\n"
        code = -1
    log.write_text(output)
    summaries = SUMMARY.findall(output)
    if code != 0:
        verdict = f"exit code {code}"
    elif not summaries:
        verdict = "no summary line"
    elif int(summaries[-1][1]) != 0 or int(summaries[-1][0]) == 0:
        verdict = f"summary {summaries[-1][0]} passed, {summaries[-1][1]} failed"
    else:
        verdict = None
    return name, verdict, time.monotonic() - start


def read_known(path):
    known = {}
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def read_units(path):
    """Unit benches: name | top | Verilator sources and options | timeout | stimulus command | plusargs."""
    units = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        parts = [part.strip() for part in line.split("|")]
        if len(parts) != 6:
            sys.exit(f"{path}:{number}: expected six fields separated by '|'")
        name, top, sources, timeout, prepare, plusargs = parts
        units.append((name, top, sources.split(), int(timeout), prepare, plusargs))
    return units


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--only", help="run only top-level cases whose name contains this")
    parser.add_argument("--no-units", action="store_true", help="leave out the unit benches")
    args = parser.parse_args()

    start = time.monotonic()
    build_dir = (ROOT / args.build).resolve()
    data_dir = build_dir / "data"
    log_dir = build_dir / "logs"
    for folder in (data_dir, log_dir):
        shutil.rmtree(folder, ignore_errors=True)
        folder.mkdir(parents=True)
    known = read_known(ROOT / "dv" / "tests" / "known_failures.list")
    passed = failed = 0
    results = {}
    builds = []

    # Top-level testbench with the cover point binds
    top_binary = build("top", "kur_tb", TOP_SOURCES, build_dir / "obj", args.jobs)
    if top_binary is None:
        failed += 1
    else:
        builds.append(("top", top_binary, TOP_SOURCES))

    # Cases from the reference model
    print("cases: generating", flush=True)
    case_dir = build_dir / "cases"
    shutil.rmtree(case_dir, ignore_errors=True)
    generated = subprocess.run([sys.executable, "dv/model/gen_case.py", "--skip-long", "--out", str(case_dir)],
                               cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    (log_dir / "cases.log").write_text(generated.stdout)
    if generated.returncode != 0:
        print(generated.stdout[-2000:])
        print("FAIL  case generation, see logs/cases.log", flush=True)
        failed += 1
    cases = sorted(path.name for path in case_dir.iterdir() if (path / "script.txt").exists()) \
        if case_dir.exists() else []
    if args.only:
        cases = [case for case in cases if args.only in case]

    runs = []
    if top_binary is not None:
        for case in cases:
            data = data_dir / f"top_{case}.dat"
            runs.append((f"top_{case}", [str(top_binary), f"+case={case_dir / case}",
                                         f"+verilator+coverage+file+{data}"], 900, data))

    # Unit benches, where they reach lines the top level does not
    if not args.no_units and not args.only:
        for name, top, sources, timeout, prepare, plusargs in read_units(ROOT / "dv" / "coverage" / "units.list"):
            unit_dir = build_dir / "unit" / name
            unit_dir.mkdir(parents=True, exist_ok=True)
            if prepare != "-":
                print(f"unit_{name}: writing stimulus", flush=True)
                prepared = subprocess.run(prepare.replace("{dir}", str(unit_dir)), shell=True, cwd=ROOT,
                                          stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
                (log_dir / f"unit_{name}.prepare.log").write_text(prepared.stdout)
                if prepared.returncode != 0:
                    print(f"FAIL  unit_{name}: stimulus, see logs/unit_{name}.prepare.log", flush=True)
                    failed += 1
                    continue
            binary = build(f"unit_{name}", top, sources, unit_dir / "obj", args.jobs)
            if binary is None:
                failed += 1
                continue
            builds.append((f"unit_{name}", binary, sources))
            data = data_dir / f"unit_{name}.dat"
            command = f"{binary} {plusargs.replace('{dir}', str(unit_dir))} +verilator+coverage+file+{data}"
            runs.append((f"unit_{name}", command, timeout, data))

    # Run everything; only passing runs count towards coverage
    print(f"running {len(runs)} simulations on {args.jobs} jobs", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run, name, command, log_dir / f"{name}.log", timeout): (name, data)
                   for name, command, timeout, data in runs}
        for future in concurrent.futures.as_completed(futures):
            name, verdict, seconds = future.result()
            data = futures[future][1]
            results[name] = verdict
            if verdict is None and data.exists():
                passed += 1
                print(f"PASS  {name} ({seconds:.0f} s)", flush=True)
            elif verdict is None:
                failed += 1
                print(f"FAIL  {name} ({seconds:.0f} s): no coverage file written", flush=True)
            else:
                data.unlink(missing_ok=True)
                if name in known:
                    print(f"KNOWN {name} ({seconds:.0f} s): {verdict}; {known[name]}; not counted", flush=True)
                else:
                    failed += 1
                    print(f"FAIL  {name} ({seconds:.0f} s): {verdict}; log {log_dir / (name + '.log')}",
                          flush=True)

    # Data from a build whose sources changed since would mix two versions of the RTL
    for name, binary, sources in builds:
        if stale(binary, sources):
            print(f"FAIL  {name}: a source changed after its build started, so the figures mix versions; "
                  "run again", flush=True)
            failed += 1

    # Merge and annotate
    databases = sorted(str(path) for path in data_dir.glob("*.dat"))
    merged = build_dir / "merged.dat"
    merged.unlink(missing_ok=True)
    if databases:
        print(f"merging {len(databases)} coverage files", flush=True)
        merge = subprocess.run(["verilator_coverage", "--write", str(merged)] + databases, cwd=ROOT,
                               stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        if merge.returncode != 0 or not merged.exists():
            print(merge.stdout[-2000:])
            print("FAIL  merge", flush=True)
            failed += 1
        else:
            annotated = build_dir / "annotated"
            shutil.rmtree(annotated, ignore_errors=True)
            subprocess.run(["verilator_coverage", "--annotate", str(annotated), "--annotate-min", "1",
                            str(merged)], cwd=ROOT, stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT)
    else:
        print("FAIL  no coverage file to merge", flush=True)
        failed += 1

    if merged.exists():
        report_passed, report_failed = cov_report.report(merged, cov_report.DEFAULT_EXCLUSIONS, build_dir)
        passed += report_passed
        failed += report_failed

    known_failed = sorted(name for name, verdict in results.items() if verdict and name in known)
    if known_failed:
        print("runs left out as known failures: " + ", ".join(known_failed))
    print(f"coverage: annotated sources in {build_dir / 'annotated'}, holes in {build_dir / 'holes.txt'}")
    print(f"coverage: {time.monotonic() - start:.0f} s on {args.jobs} jobs")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    os.chdir(ROOT)
    sys.exit(main())
