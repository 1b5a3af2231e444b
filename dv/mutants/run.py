#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test or its proof."""

import argparse
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import threading
import time

SUMMARY = re.compile(r"^(?:\w+:\s*)?(\d+) passed, (\d+) failed", re.MULTILINE)
EQUIV_STATUS = re.compile(r"Of those cells (\d+) are proven and (\d+) are unproven")
EQUIV_FAILED = re.compile(r"ERROR: Found (\d+) unproven \$equiv cells in 'equiv_status -assert'")
# Words of the test column that name a proof: eqy with dv/mutants/eqy/<id>.eqy,
# or the signal-by-signal Yosys proof of dv/mutants/equiv.ys on the file's module
EQY = "eqy"
EQUIV = "equiv"
PROOFS = (EQY, EQUIV)
EQUIV_SCRIPT = "dv/mutants/equiv.ys"
ELABORATE_SCRIPT = "dv/mutants/elaborate.ys"
# Rows and controls whose equiv proof runs on a wrapper of the module, by id
HARNESS_TABLE = "dv/mutants/harness.tsv"
PROOF_TIMEOUT = 1500
MAX_WAIVERS = 2


def read_table(path):
    lines = pathlib.Path(path).read_text().splitlines()
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:] if line.strip()]


def read_tests(path):
    tests = {}
    for line in pathlib.Path(path).read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            name, timeout, command = (part.strip() for part in line.split("|", 2))
            tests[name] = (int(timeout), command)
    return tests


def read_mutant_tests(path, regression):
    """Return the tests by name, as (timeout, executable, command), and a list of problems."""
    tests = {}
    problems = []
    for number, line in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = [part.strip() for part in line.split("|", 3)]
        if len(parts) != 4:
            problems.append(f"{path}:{number}: expected name | timeout | executable | command")
            continue
        name, timeout, executable, command = parts
        tests[name] = (int(timeout), executable, command)
        # A test named after a regression entry must run the same command
        if name in regression and regression[name][1] != command:
            problems.append(f"{path}:{number}: {name} differs from its regression entry")
    return tests, problems


def child_environment(root):
    """Return the environment of the tests, with the compiler cache and build width set."""
    environment = dict(os.environ)
    if not environment.get("OBJCACHE"):
        environment["OBJCACHE"] = shutil.which("ccache") or ""
    if not environment.get("CCACHE_DIR"):
        environment["CCACHE_DIR"] = str(root / "build" / "ccache")

    # Build every bench on one core, as the regression's entries do. Verilator
    # groups the C++ files by that width, and a group of one build is not a
    # cached object of the other, so the mutated copies then reuse the
    # regression's objects and recompile only the files their line changed.
    environment["JOBS"] = "1"
    environment.pop("BUILD", None)
    return environment


def cache_counts(environment):
    """Return the compiler cache's hits and misses so far, or None without a cache."""
    if not environment.get("OBJCACHE"):
        return None
    result = subprocess.run([environment["OBJCACHE"], "--print-stats"], env=environment,
                            capture_output=True, text=True)
    if result.returncode != 0:
        return None
    counts = dict(line.split("\t", 1) for line in result.stdout.splitlines() if "\t" in line)
    hits = sum(int(counts.get(key, 0)) for key in ("direct_cache_hit", "preprocessed_cache_hit"))
    return hits, int(counts.get("cache_miss", 0))


def read_waivers(path, ids, limit=MAX_WAIVERS):
    """Return the reasons by mutant id and a list of problems with the file."""
    waived = {}
    problems = []
    if not pathlib.Path(path).exists():
        return waived, problems
    for number, line in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#") or line.startswith("id\t"):
            continue
        name, _, reason = line.partition("\t")
        if not reason.strip():
            problems.append(f"{path}:{number}: waiver of {name} has no reason")
        elif name not in ids:
            problems.append(f"{path}:{number}: {name} is not in the table")
        else:
            waived[name] = reason.strip()
    if limit is not None and len(waived) > limit:
        problems.append(f"{path}: {len(waived)} waivers, at most {limit} are allowed")
    return waived, problems


def read_harnesses(path):
    """Return the wrapper file of each row or control that has one, by id."""
    harnesses = {}
    if pathlib.Path(path).exists():
        for line in pathlib.Path(path).read_text().splitlines():
            if line.strip() and not line.startswith("#") and not line.startswith("id\t"):
                name, _, harness = line.partition("\t")
                harnesses[name] = harness.strip()
    return harnesses


HARNESSES = {}


def proof_top(row):
    """Return the module an equiv proof runs on, and the wrapper file that holds it or None."""
    harness = HARNESSES.get(row["id"])
    if harness:
        text = pathlib.Path(harness).read_text()
        return re.search(r"^module\s+(\w+)", text, re.MULTILINE).group(1), harness
    return pathlib.Path(row["file"]).stem, None


def place_harness(root, folder, harness):
    """Copy a wrapper beside the RTL of a proof and return the path that reads it."""
    if harness is None:
        return ""
    target = folder / "harness" / pathlib.Path(harness).name
    target.parent.mkdir(parents=True, exist_ok=True)
    shutil.copy(root / harness, target)
    return str(target.relative_to(folder))


def apply(copy, row):
    """Return None once applied, else the reason the row cannot be applied."""
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return "line gone"
        number = matches[0]
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return None


def builds(tree):
    """Lint the top level of a tree, so a mutant that does not build is no kill."""
    lint = subprocess.run(
        ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
         "--top-module", "kur_top", "-f", "rtl/kur_top.f"],
        cwd=tree, capture_output=True, text=True)
    return lint.returncode == 0


def applies(root, row):
    """Return whether the row's line is still found, without copying the tree."""
    scratch = pathlib.Path(tempfile.mkdtemp())
    try:
        (scratch / row["file"]).parent.mkdir(parents=True)
        shutil.copy(root / row["file"], scratch / row["file"])
        return apply(scratch, row) is None
    finally:
        shutil.rmtree(scratch)


def fresh(folder):
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)


def descendants(root_pid):
    """Return every process below root_pid."""
    listing = subprocess.run(["ps", "-eo", "pid=,ppid="], capture_output=True, text=True).stdout
    children = {}
    for line in listing.splitlines():
        pid, ppid = (int(field) for field in line.split())
        children.setdefault(ppid, []).append(pid)
    found = []
    pending = [root_pid]
    while pending:
        for child in children.get(pending.pop(), []):
            found.append(child)
            pending.append(child)
    return found


def run_command(command, cwd, timeout, shell=False, env=None):
    """Return (return code or None on time-out, output); a time-out ends the whole group."""
    with subprocess.Popen(command, shell=shell, cwd=cwd, env=env, stdout=subprocess.PIPE,
                          stderr=subprocess.STDOUT, text=True, errors="replace",
                          start_new_session=True) as process:
        try:
            output, _ = process.communicate(timeout=timeout)
        except subprocess.TimeoutExpired:
            # The proof tools start their own process groups, so end the whole tree
            for pid in descendants(process.pid):
                try:
                    os.kill(pid, signal.SIGKILL)
                except ProcessLookupError:
                    pass
            os.killpg(process.pid, signal.SIGKILL)
            output, _ = process.communicate()
            return None, output
    return process.returncode, output


def run_test(test, tests, cwd, environment):
    """Run one test in a tree and return (outcome, detail)."""
    if test not in tests:
        return "error", f"test '{test}' is not in the mutant test list"
    timeout, executable, command = tests[test]
    log = cwd / "test.log"
    returncode, output = run_command(command, cwd, timeout, shell=True, env=environment)
    log.write_text(output)
    if returncode is None:
        return "timeout", f"wall-clock time-out after {timeout} s (log {log})"
    summaries = SUMMARY.findall(output)
    if returncode != 0 or not summaries or int(summaries[-1][1]) != 0:
        if not (cwd / executable).exists():
            return "unbuilt", f"{test} did not build {executable} (log {log})"
        return "failed", f"{test} failed (log {log})"
    if not (cwd / executable).exists():
        return "error", f"{test} passed but left no {executable} (log {log})"
    return "passed", f"{test} passed"


def copy_tree(root, copy):
    fresh(copy)
    for folder in ("rtl", "dv"):
        shutil.copytree(root / folder, copy / folder,
                        ignore=shutil.ignore_patterns("__pycache__"))


def run_baseline(test, tests, root, build, environment):
    """Run a test on an unmutated copy, so that a failure can count as a kill."""
    copy = build / "baseline" / test
    copy_tree(root, copy)
    outcome, detail = run_test(test, tests, copy, environment)
    if outcome == "unbuilt":
        return "failed", detail
    return outcome, detail


def elaborate_original(top, harness, root, build):
    """Elaborate the original module once, for every equiv proof on it."""
    folder = build / "gold" / top
    fresh(folder)
    shutil.copytree(root / "rtl", folder / "gold" / "rtl")
    files = place_harness(root, folder, harness)
    script = (root / ELABORATE_SCRIPT).read_text().format(side="gold", top=top, files=files)
    (folder / "elaborate.ys").write_text(script)
    log = folder / "elaborate.log"
    returncode, output = run_command(
        ["yosys", "-q", "-l", log.name, "-p", "script elaborate.ys; write_rtlil gold.il"],
        folder, PROOF_TIMEOUT)
    if returncode == 0 and (folder / "gold.il").exists():
        return "elaborated", f"{top} (log {log})"
    if returncode is None:
        return "failed", f"time-out after {PROOF_TIMEOUT} s (log {log})"
    return "failed", f"{top} ended with return code {returncode} (log {log})"


def original_netlist(build, top):
    return build / "gold" / top / "gold.il"


def run_proof(row, root, build, lint=True):
    """Check an equivalence proof between the original tree and the mutated copy."""
    copy = build / row["id"]
    fresh(copy)
    if row["test"] == EQY:
        shutil.copytree(root / "rtl", copy / "gold" / "rtl")
    shutil.copytree(root / "rtl", copy / "gate" / "rtl")
    reason = apply(copy / "gate", row)
    if reason:
        return "removed", reason
    if row["test"] == EQUIV:
        outcome, detail = run_equiv(row, root, build, copy)
    else:
        outcome, detail = run_eqy(row, root, copy)
    if lint and outcome != "proved" and not builds(copy / "gate"):
        return "removed", "does not build"
    return outcome, detail


def controls_build(controls, root, build, built):
    """Lint the controls in as few copies as hold at most one control per
    file, and each control of a copy that fails in a copy of its own. Fill in
    built by id."""
    folder = build / "controls"
    groups = []
    for row in controls:
        group = next((group for group in groups
                      if row["file"] not in {other["file"] for other in group}), None)
        if group is None:
            groups.append([row])
        else:
            group.append(row)
    for number, group in enumerate(groups):
        copy = folder / f"group{number}"
        fresh(copy)
        shutil.copytree(root / "rtl", copy / "rtl")
        if all(apply(copy, row) is None for row in group) and builds(copy):
            built.update((row["id"], True) for row in group)
            continue
        for row in group:
            copy = folder / row["id"]
            fresh(copy)
            shutil.copytree(root / "rtl", copy / "rtl")
            built[row["id"]] = apply(copy, row) is None and builds(copy)
    failed = sorted(name for name, good in built.items() if not good)
    if failed:
        return "not built", f"{' '.join(failed)} do not build"
    copies = "copy" if len(groups) == 1 else "copies"
    return "built", f"{len(controls)} controls linted in {len(groups)} {copies}"


def run_eqy(row, root, copy):
    """Prove the mutated module equal to the original with the row's own eqy setup."""
    proof = root / "dv" / "mutants" / "eqy" / f"{row['id']}.eqy"
    if not proof.exists():
        return "error", f"proof {proof.relative_to(root)} is missing"
    log = copy / "proof.log"
    returncode, output = run_command(["eqy", "-f", "-d", "proof", str(proof)], copy,
                                     PROOF_TIMEOUT)
    log.write_text(output)
    if returncode is None:
        return "survived", f"proof time-out after {PROOF_TIMEOUT} s, undecided (log {log})"
    done = re.findall(r"DONE \((\w+), rc=(\d+)\)", output)
    if returncode == 0 and done and done[-1][0] == "PASS":
        return "proved", f"{proof.relative_to(root)} passed (log {log})"
    status = done[-1][0] if done else "no result"
    return "survived", f"{proof.relative_to(root)} ended {status}, not proved (log {log})"


def run_equiv(row, root, build, copy):
    """Prove the mutated module equal to the original, signal by signal."""
    top, harness = proof_top(row)
    gold = original_netlist(build, top)
    if not gold.exists():
        return "survived", f"{top} has no elaborated original, not proved"
    files = place_harness(root, copy, harness)
    elaborate = (root / ELABORATE_SCRIPT).read_text().format(side="gate", top=top, files=files)
    (copy / "elaborate.ys").write_text(elaborate)
    script = (root / EQUIV_SCRIPT).read_text().format(top=top, gold=gold)
    (copy / "equiv.ys").write_text(script)
    log = copy / "proof.log"
    returncode, output = run_command(["yosys", "-q", "-l", "proof.log", "equiv.ys"], copy,
                                     PROOF_TIMEOUT)
    text = log.read_text(errors="replace") if log.exists() else output
    status = EQUIV_STATUS.findall(text)
    if returncode == 0 and status and "Equivalence successfully proven!" in text:
        proven, unproven = (int(count) for count in status[-1])
        if proven > 0 and unproven == 0:
            return "proved", f"{top} equal in all {proven} signal pairs (log {log})"
    failed = EQUIV_FAILED.search(text)
    if returncode not in (None, 0) and failed:
        return "differs", f"{top} not proved, unproven signal pairs: {failed.group(1)} (log {log})"
    if returncode is None:
        return "survived", f"proof time-out after {PROOF_TIMEOUT} s, undecided (log {log})"
    return "survived", f"{top} proof ended with return code {returncode} and no result (log {log})"


def timed(function, *args):
    """Return the outcome and detail of a run, with its wall-clock time added."""
    start = time.monotonic()
    outcome, detail = function(*args)
    return outcome, f"{detail}, {time.monotonic() - start:.0f} s"


def run_mutant(row, tests, root, build, environment, lint=True):
    """Return (outcome, detail) of the row's test on a mutated copy."""
    if row["test"] in PROOFS:
        return run_proof(row, root, build, lint)
    copy = build / row["id"]
    copy_tree(root, copy)
    reason = apply(copy, row)
    if reason:
        return "removed", reason

    # A failed test whose bench was never built is a build error, and no kill
    outcome, detail = run_test(row["test"], tests, copy, environment)
    if outcome == "unbuilt":
        return "removed", f"does not build; {detail}"
    return outcome, detail


def verdict(row, outcome, detail, baseline):
    """Combine the mutant run with the baseline of its test."""
    if outcome in ("removed", "error", "proved", "survived"):
        return outcome, detail
    if outcome == "differs":
        return "survived", detail
    if outcome == "passed":
        return "survived", detail
    if outcome == "timeout":
        return "survived", f"{detail}, no kill"
    base_outcome, base_detail = baseline.get(row["test"], ("error", "no baseline"))
    if base_outcome != "passed":
        return "error", f"{detail}, but the test fails without the mutant too ({base_detail})"
    return "killed", detail


class Scheduler:
    """Run tasks on a fixed number of threads, in the order given, each only once
    the task it waits for, given as (kind, name), has finished."""

    def __init__(self, jobs):
        self.jobs = jobs
        self.pending = []
        self.finished = set()
        self.results = []
        self.condition = threading.Condition()

    def add(self, kind, name, after, function, *args):
        self.pending.append((kind, name, after, function, args))

    def next_task(self):
        with self.condition:
            while self.pending:
                for index, task in enumerate(self.pending):
                    if task[2] is None or task[2] in self.finished:
                        return self.pending.pop(index)
                self.condition.wait()
            return None

    def worker(self, report):
        while (task := self.next_task()) is not None:
            kind, name, _, function, args = task
            # Turn a crash into an error, so that the tasks waiting for this one still run
            try:
                outcome, detail = timed(function, *args)
            except Exception as error:
                outcome, detail = "error", f"{type(error).__name__}: {error}"
            with self.condition:
                self.finished.add((kind, name))
                self.results.append((kind, name, outcome, detail))
                report(kind, name, outcome, detail)
                self.condition.notify_all()

    def run(self, report):
        threads = [threading.Thread(target=self.worker, args=(report,))
                   for _ in range(self.jobs)]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()
        return self.results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--tests", default="dv/mutants/tests.list",
                        help="tests that settle the rows, with their bench executables")
    parser.add_argument("--regression", default="dv/tests/regression.list")
    parser.add_argument("--waived", default="dv/mutants/waived.tsv")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--only", nargs="*", help="mutant ids")
    parser.add_argument("--open", default="dv/mutants/open.tsv", help="survivors not yet closed")
    parser.add_argument("--skip-open", action="store_true", help="leave the open survivors out")
    parser.add_argument("--controls", default="dv/mutants/controls.tsv",
                        help="faults the signal-by-signal proof must fail on")
    parser.add_argument("--harness", default=HARNESS_TABLE,
                        help="wrappers that some equiv proofs run on, by id")
    args = parser.parse_args()

    started = time.monotonic()
    root = pathlib.Path.cwd()
    build = root / args.build
    build.mkdir(parents=True, exist_ok=True)
    all_rows = read_table(args.table)
    rows = all_rows
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
        unknown = sorted(set(args.only) - {row["id"] for row in rows})
        if unknown:
            print(f"mutants: not in the table: {' '.join(unknown)}")
            return 1
    tests, problems = read_mutant_tests(args.tests, read_tests(args.regression))
    waived, waiver_problems = read_waivers(args.waived, {row["id"] for row in all_rows})
    problems += waiver_problems
    open_rows, open_problems = read_waivers(args.open, {row["id"] for row in all_rows}, None)
    problems += open_problems
    for problem in problems:
        print(f"mutants: {problem}")

    # Leave out the open survivors on request, and say so for each
    skipped = []
    if args.skip_open:
        skipped = [row for row in rows if row["id"] in open_rows]
        rows = [row for row in rows if row["id"] not in open_rows]

    # Check that the proof can fail on each module it proves a row on
    HARNESSES.update(read_harnesses(args.harness))
    equiv_tops = {proof_top(row)[0] for row in rows if row["test"] == EQUIV}
    controls = [row for row in read_table(args.controls) if proof_top(row)[0] in equiv_tops]

    # Run each test on the unmutated tree, except for rows whose line is gone
    baseline_tests = sorted({row["test"] for row in rows
                             if row["test"] in tests and applies(root, row)},
                            key=list(tests).index)
    proofs = sum(1 for row in rows if row["test"] in PROOFS)
    environment = child_environment(root)
    if not environment["OBJCACHE"]:
        print("mutants: no compiler cache found, every bench builds from scratch")
    cache_before = cache_counts(environment)
    print(f"mutants: running {len(rows)} ({proofs} by proof), {len(controls)} proof controls and "
          f"{len(baseline_tests)} baseline tests on {args.jobs} jobs", flush=True)

    # Start the proofs first, since they take longest, with the controls and
    # the larger modules ahead, each once its original module is elaborated.
    # Then build each baseline before the rows of its test, so that a mutated
    # copy recompiles only what its line changed, with the tests in the order
    # of their list, the largest benches first.
    scheduler = Scheduler(args.jobs)
    proof_rows = [("control", row) for row in controls]
    proof_rows += [("mutant", row) for row in rows if row["test"] in PROOFS]
    proof_rows.sort(key=lambda item: (item[0] != "control",
                                      -(root / item[1]["file"]).stat().st_size))
    originals = []
    for _, row in proof_rows:
        top, harness = proof_top(row)
        if row["test"] == EQUIV and top not in originals:
            originals.append(top)
            scheduler.add("original", top, None, elaborate_original, top, harness, root, build)
    for kind, row in proof_rows:
        after = None
        if row["test"] == EQUIV:
            after = ("original", proof_top(row)[0])
        scheduler.add(kind, row["id"], after, run_mutant, row, tests, root, build, environment,
                      kind != "control")
    built = {}
    if controls:
        scheduler.add("lint", "controls", None, controls_build, controls, root, build, built)
    for test in baseline_tests:
        scheduler.add("baseline", test, None, run_baseline, test, tests, root, build, environment)
    test_rows = [row for row in rows if row["test"] not in PROOFS]
    test_rows.sort(key=lambda row: list(tests).index(row["test"]) if row["test"] in tests
                   else len(tests))
    for row in test_rows:
        after = ("baseline", row["test"]) if row["test"] in baseline_tests else None
        scheduler.add("mutant", row["id"], after, run_mutant, row, tests, root, build, environment)

    def report(kind, name, outcome, detail):
        if kind == "mutant":
            print(f"{name} run: {outcome}; {detail}", flush=True)
        elif kind == "control":
            print(f"control {name} run: {outcome}; {detail}", flush=True)
        else:
            print(f"{kind} {name}: {outcome}; {detail}", flush=True)

    baseline = {}
    outcomes = {}
    checked = {}
    for kind, name, outcome, detail in scheduler.run(report):
        results = {"baseline": baseline, "control": checked, "mutant": outcomes}.get(kind)
        if results is not None:
            results[name] = (outcome, detail)

    counts = {}
    failures = []
    for row in rows:
        name = row["id"]
        result, detail = verdict(row, *outcomes[name], baseline)
        if result == "survived" and name in waived:
            result, detail = "waived", f"{detail}; waived: {waived[name]}"
        counts[result] = counts.get(result, 0) + 1
        if result in ("survived", "error"):
            failures.append(name)
        print(f"{name} {result}: {row['file']}:{row['line']} by {row['test']}; {detail}")

    # A control passes only when its proof runs to the end and finds the fault
    missed = []
    for row in controls:
        outcome, detail = checked[row["id"]]
        if outcome == "differs" and not built.get(row["id"]):
            outcome, detail = "removed", "does not build"
        result = "caught" if outcome == "differs" else "missed"
        if result == "missed":
            missed.append(row["id"])
        print(f"control {row['id']} {result}: {row['file']}:{row['line']} by {row['test']}; {detail}")

    for row in skipped:
        print(f"{row['id']} not run: open survivor; {open_rows[row['id']]}")

    order = ("killed", "proved", "waived", "survived", "error", "removed")
    print("mutants: " + ", ".join(f"{counts.get(key, 0)} {key}" for key in order))
    if controls:
        print(f"mutants: proof controls {len(controls) - len(missed)} caught, {len(missed)} missed")
    passed = sum(counts.get(key, 0) for key in ("killed", "proved", "waived"))
    failed = len(failures) + len(missed) + len(problems)
    cache_after = cache_counts(environment)
    if cache_before and cache_after:
        hits = cache_after[0] - cache_before[0]
        misses = cache_after[1] - cache_before[1]
        print(f"mutants: compiler cache {hits} hits, {misses} misses")
    print(f"mutants: run time {time.monotonic() - started:.0f} s")
    print(f"mutants: {passed} passed, {failed} failed, {len(skipped)} skipped")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
