#!/usr/bin/env python3
# Line, branch and cover point coverage over the regression

import argparse
import hashlib
import heapq
import json
import os
import pathlib
import shlex
import shutil
import subprocess
import sys
import threading
import time
import traceback

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "coverage"))
sys.path.insert(0, str(ROOT / "dv"))

import cov_report  # noqa: E402
from run_tests import Coverage, digest, execute, judge, plan, read_list  # noqa: E402

COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]
VERILATOR = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style"]
VALUE_OPTIONS = {"--timescale", "--x-initial", "-CFLAGS", "-LDFLAGS", "-MAKEFLAGS"}
TOP_LISTS = ["-f", "rtl/kur_top.f", "-f", "dv/tb/tb.f", "-f", "dv/coverage/cov.f"]
REGRESSION_LIST = ROOT / "dv" / "tests" / "regression.list"
RANDOM_START = "+verilator+rand+reset+"
BUILD_TIMEOUT = 4 * 3600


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
    code, output, cpu = execute(shlex.join(command), BUILD_TIMEOUT)
    log.write_text(output)
    if code != 0 or not binary.exists():
        print(f"{name}: build failed, see {log}", flush=True)
        print("".join(output.splitlines(True)[-20:]), flush=True)
        return None
    # Date the stamp to the start, so a source edited during the build forces the next one
    stamp.touch()
    os.utime(stamp, (started, started))
    print(f"{name}: built in {time.monotonic() - start:.0f} s, {cpu:.0f} s processor", flush=True)
    return binary


def run(name, command, log, timeout):
    """Run one simulation; returns (verdict or None, seconds, processor seconds)."""
    start = time.monotonic()
    code, output, cpu = execute(command, timeout)
    log.write_text(output)
    return judge(output, code), time.monotonic() - start, cpu


class Scheduler:
    """Runs tasks on a fixed number of workers, the lowest rank first; a task may add tasks."""

    def __init__(self, jobs):
        self.jobs = jobs
        self.queue = []
        self.count = 0
        self.active = 0
        self.errors = 0
        self.condition = threading.Condition()

    def submit(self, rank, function, *args):
        with self.condition:
            heapq.heappush(self.queue, (rank, self.count, function, args))
            self.count += 1
            self.condition.notify()

    def worker(self):
        while True:
            with self.condition:
                while not self.queue and self.active:
                    self.condition.wait()
                if not self.queue:
                    self.condition.notify_all()
                    return
                _, _, function, args = heapq.heappop(self.queue)
                self.active += 1
            try:
                function(*args)
            except Exception:  # noqa: BLE001
                # A task that breaks is a failure of the run, never a silent gap
                traceback.print_exc()
                with self.condition:
                    self.errors += 1
            finally:
                with self.condition:
                    self.active -= 1
                    self.condition.notify_all()

    def run(self):
        threads = [threading.Thread(target=self.worker) for _ in range(self.jobs)]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()


def read_hashes(text):
    """File names and hashes of a sha256sum listing."""
    hashes = {}
    for line in text.splitlines():
        value, _, name = line.partition(" ")
        hashes[name.strip().lstrip("*")] = value
    return hashes


def build_problems(manifest, stamp):
    """Reasons the regression's testbench build does not match the current sources."""
    builds = manifest.get("builds", [])
    if len(builds) != 1 or builds[0] is None:
        return [f"the regression ran {len(builds)} testbench builds with recorded sources, not exactly one"]
    if not stamp.exists():
        return [f"{stamp} is missing, so the current testbench build is not known"]
    if stamp.read_text() != builds[0]:
        return ["the testbench was built again after the regression ran"]
    hashes = read_hashes(builds[0])
    wanted = set(sources_of(TOP_LISTS))
    problems = [f"{name} is a source now but was not in the build" for name in sorted(wanted - set(hashes))]
    problems += [f"{name} was in the build but is no source now" for name in sorted(set(hashes) - wanted)]
    for name, value in sorted(hashes.items()):
        if (ROOT / name).exists() and hashlib.sha256((ROOT / name).read_bytes()).hexdigest() == value:
            continue
        problems.append(f"{name} changed after the testbench build started")
    if len(problems) > 6:
        problems = problems[:5] + [f"and {len(problems) - 5} more differences from the testbench build"]
    return problems


def regression_data(folder, stamp, only):
    """Top-level data files of the last make test: (kept runs, known failures left out, problems)."""
    path = folder / "coverage" / "manifest.json"
    if not path.exists():
        return [], [], [f"no regression data ({path} is missing); run make test first"]
    manifest = json.loads(path.read_text())
    problems = []
    if manifest.get("selection") != "all":
        problems.append(f"make test ran only the entries containing '{manifest.get('selection')}'")
    if manifest.get("list_sha256") != digest(REGRESSION_LIST):
        problems.append(f"{REGRESSION_LIST.relative_to(ROOT)} changed after make test ran")
    problems += build_problems(manifest, stamp)

    # Every run that starts the testbench must have given its data or failed as a known failure
    coverage = Coverage(folder / "coverage", manifest["testbench"], manifest.get("scripts", []), stamp)
    recorded = {run["name"]: run for run in manifest.get("runs", [])}
    expected = {name for name, _, command, _ in plan(read_list(REGRESSION_LIST)) if coverage.expects(command)}
    kept, left_out = [], []
    for name in sorted(expected | set(recorded)):
        if only and only not in name:
            continue
        run = recorded.get(name)
        if run is None:
            problems.append(f"{name} did not run in the regression")
            continue
        failed = {entry: result for entry, result in run["entries"].items() if result["verdict"]}
        if run["state"] == "kept":
            data = folder / "coverage" / run["data"]
            # A run that gives data but is not expected to would go unnoticed without them
            if name not in expected:
                problems.append(f"{name} wrote coverage data, but no --coverage-script of make test names its "
                                "script, so missing data from it would not be refused")
            if data.exists():
                kept.append((name, data, run["command"]))
            else:
                problems.append(f"{name}: its data file {data} is gone")
        elif run["state"] == "missing" or (run["state"] == "none" and name in expected):
            problems.append(f"{name} passed in the regression but wrote no coverage data")
        elif failed and all(result["known"] for result in failed.values()):
            left_out.append((name, "; ".join(f"{entry}: {result['verdict']}" for entry, result in failed.items())))
        elif failed:
            problems.append(f"{name} failed in the regression: "
                            + "; ".join(f"{entry}: {result['verdict']}" for entry, result in failed.items()))
    return kept, left_out, problems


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
    parser.add_argument("--regression", default="build/tests",
                        help="build folder of the make test whose top-level runs give their data")
    parser.add_argument("--stamp", default="build/tb/sources.sha256",
                        help="source hashes written by the testbench build")
    parser.add_argument("--only", help="take only top-level runs whose name contains this, and no unit bench")
    parser.add_argument("--no-units", action="store_true", help="leave out the unit benches")
    parser.add_argument("--build-only", action="store_true", help="build the unit benches for a later run")
    args = parser.parse_args()

    start = time.monotonic()
    build_dir = (ROOT / args.build).resolve()
    regression_dir = (ROOT / args.regression).resolve()
    stamp = (ROOT / args.stamp).resolve()
    data_dir = build_dir / "data"
    log_dir = build_dir / "logs"
    if not args.build_only:
        for folder in (data_dir, log_dir):
            shutil.rmtree(folder, ignore_errors=True)
            folder.mkdir(parents=True)
    log_dir.mkdir(parents=True, exist_ok=True)
    known = read_known(ROOT / "dv" / "tests" / "known_failures.list")
    lock = threading.Lock()
    tally = {"passed": 0, "failed": 0, "processor": 0.0}
    results = {}
    builds = []
    scheduler = Scheduler(args.jobs)

    def count(key, amount=1):
        with lock:
            tally[key] += amount

    # Take the top-level data of the regression, refusing them when incomplete or stale
    problems = []
    if not args.build_only:
        kept, left_out, problems = regression_data(regression_dir, stamp, args.only)
        for problem in problems:
            print(f"FAIL  regression data: {problem}", flush=True)
        if any("run make test first" in problem for problem in problems):
            print("0 passed, 1 failed")
            return 1
        count("failed", len(problems))
        # Leave out the runs from a random initial state, because before the reset
        # they evaluate logic on register values the design cannot reach
        for name, data, command in kept:
            if RANDOM_START in command:
                print(f"LEFT  {name}: random initial state, passed but not counted", flush=True)
                continue
            shutil.copyfile(data, data_dir / data.name)
            count("passed")
            print(f"PASS  {name} (from the regression)", flush=True)
        for name, reason in left_out:
            results[name] = reason
            print(f"KNOWN {name}: {reason}; not counted", flush=True)
        counted = sum(RANDOM_START not in command for _, _, command in kept)
        print(f"regression: data of {counted} top-level runs taken from {regression_dir / 'coverage'}",
              flush=True)

    # Run one simulation; only passing runs count towards coverage
    def simulate(name, command, timeout, data):
        verdict, seconds, cpu = run(name, command, log_dir / f"{name}.log", timeout)
        count("processor", cpu)
        timing = f"{seconds:.0f} s, {cpu:.0f} s processor"
        if verdict is None and data.exists():
            count("passed")
            print(f"PASS  {name} ({timing})", flush=True)
        elif verdict is None:
            count("failed")
            print(f"FAIL  {name} ({timing}): no coverage file written", flush=True)
        else:
            data.unlink(missing_ok=True)
            if name in known:
                results[name] = verdict
                print(f"KNOWN {name} ({timing}): {verdict}; {known[name]}; not counted", flush=True)
            else:
                count("failed")
                print(f"FAIL  {name} ({timing}): {verdict}; log {log_dir / (name + '.log')}", flush=True)

    # Unit benches, where they reach lines the top level does not
    def unit(name, top_module, sources, timeout, prepare, plusargs):
        unit_dir = build_dir / "unit" / name
        unit_dir.mkdir(parents=True, exist_ok=True)
        if prepare != "-":
            print(f"unit_{name}: writing stimulus", flush=True)
            code, output, cpu = execute(prepare.replace("{dir}", str(unit_dir)), BUILD_TIMEOUT)
            count("processor", cpu)
            (log_dir / f"unit_{name}.prepare.log").write_text(output)
            if code != 0:
                print(f"FAIL  unit_{name}: stimulus, see logs/unit_{name}.prepare.log", flush=True)
                count("failed")
                return
        binary = build(f"unit_{name}", top_module, sources, unit_dir / "obj", 1)
        if binary is None:
            count("failed")
            return
        with lock:
            builds.append((f"unit_{name}", binary, sources))
        if args.build_only:
            return
        data = data_dir / f"unit_{name}.dat"
        command = f"{binary} {plusargs.replace('{dir}', str(unit_dir))} +verilator+coverage+file+{data}"
        scheduler.submit((1, -timeout), simulate, f"unit_{name}", command, timeout, data)

    # Build each bench on one job; the runs start once no build waits, the longest first
    if not args.no_units and not args.only:
        for entry in read_units(ROOT / "dv" / "coverage" / "units.list"):
            scheduler.submit((0,), unit, *entry)
    print(f"coverage: building and running the unit benches on {args.jobs} jobs", flush=True)
    scheduler.run()
    passed, failed = tally["passed"], tally["failed"] + scheduler.errors
    if args.build_only:
        print(f"coverage: {len(builds)} builds in {time.monotonic() - start:.0f} s")
        print(f"{len(builds)} passed, {failed} failed")
        return 1 if failed else 0

    # Data from a build whose sources changed since would mix two versions of the RTL
    for name, binary, sources in builds:
        if stale(binary, sources):
            print(f"FAIL  {name}: a source changed after its build started, so the figures mix versions; "
                  "run again", flush=True)
            failed += 1
    manifest = json.loads((regression_dir / "coverage" / "manifest.json").read_text())
    changed = [problem for problem in build_problems(manifest, stamp) if problem not in problems]
    for problem in changed:
        print(f"FAIL  regression data: {problem}", flush=True)
    failed += len(changed)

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

    # Compare the engine bench's skip and widened visit counts with the engine model's
    if not args.no_units and not args.only:
        print("engine counts: the engine model on the engine bench's stimulus", flush=True)
        engine = subprocess.run([sys.executable, str(ROOT / "dv" / "coverage" / "engine_counts.py"),
                                 "--database", str(data_dir / "unit_tse.dat")], cwd=ROOT,
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True, errors="replace")
        lines = engine.stdout.splitlines()
        for line in lines:
            if line.startswith(("PASS", "FAIL")):
                print(line, flush=True)
        verdict = judge(engine.stdout, engine.returncode)
        if verdict is None:
            passed += 1
        else:
            print("\n".join(lines[-10:]))
            print(f"FAIL  engine counts: {verdict}", flush=True)
            failed += 1

    known_failed = sorted(name for name, verdict in results.items() if verdict)
    if known_failed:
        print("runs left out as known failures: " + ", ".join(known_failed))
    print(f"coverage: annotated sources in {build_dir / 'annotated'}, holes in {build_dir / 'holes.txt'}")
    print(f"coverage: {time.monotonic() - start:.0f} s on {args.jobs} jobs, "
          f"{tally['processor']:.0f} s processor time")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    os.chdir(ROOT)
    sys.exit(main())
