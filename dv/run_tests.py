#!/usr/bin/env python3
"""Regression runner."""

import argparse
import hashlib
import json
import os
import pathlib
import re
import shlex
import signal
import subprocess
import sys
import threading
import time

SUMMARY = re.compile(r"^(?:\w+:\s*)?(\d+) passed, (\d+) failed", re.MULTILINE)
ERROR = re.compile(r"^ERROR: .*$", re.MULTILINE)
SLOT_HOLD_CHECK = "+slot_hold_check"
# The failures that +slot_hold_check adds at the end of a run, after every other check
SLOT_HOLD_FAILURE = re.compile(
    r"^ERROR: \[slot hold\] case \S+, cycle \d+: (vector \d+ held its reorder slot \d+ cycles, "
    r"above the bound of [0-9.]+|the case gives no slot_hold_bound|no hand-off to measure)$")
# Scripts that start the testbench read the coverage file of their run from here
COVERAGE_VARIABLE = "KUR_COVERAGE_FILE"
COVERAGE_PLUSARG = "+verilator+coverage+file+"


def read_list(path):
    tests = []
    for number, line in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        if "|" not in line:
            sys.exit(f"{path}:{number}: expected 'name | timeout | command'")
        name, timeout, command = (part.strip() for part in line.split("|", 2))
        tests.append((name, int(timeout), command))
    return tests


def read_known(path):
    known = {}
    if path and pathlib.Path(path).exists():
        for line in pathlib.Path(path).read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def execute(command, timeout, environment=None):
    """Run a shell command; returns (exit code or -1 on time-out, output, processor seconds)."""
    process = subprocess.Popen(command, shell=True, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, errors="replace", start_new_session=True, env=environment)
    expired = threading.Event()

    def stop():
        expired.set()
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    timer = threading.Timer(timeout, stop)
    timer.start()
    output = process.stdout.read()
    # Reap the shell here, so that its processor time includes every process it waited for
    _, status, usage = os.wait4(process.pid, 0)
    timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    process.stdout.close()
    if expired.is_set():
        return -1, output + f"\nTIMEOUT after {timeout} s\n", usage.ru_utime + usage.ru_stime
    return process.returncode, output, usage.ru_utime + usage.ru_stime


def judge(output, code):
    """Verdict of a run by exit code and by its own summary line; None is a pass."""
    summaries = SUMMARY.findall(output)
    if code != 0:
        return f"exit code {code}"
    if not summaries:
        return "no summary line"
    if int(summaries[-1][1]) != 0 or int(summaries[-1][0]) == 0:
        return f"summary {summaries[-1][0]} passed, {summaries[-1][1]} failed"
    return None


def judge_without_slot_hold(output, code):
    """Verdict of a run with +slot_hold_check for the entry that runs without it.

    The slot hold is checked after every other check of the run, so a run whose
    only failure is that check has passed everything else."""
    verdict = judge(output, code)
    if verdict is None:
        return None
    summaries = SUMMARY.findall(output)
    errors = ERROR.findall(output)
    if (summaries and int(summaries[-1][0]) > 0 and int(summaries[-1][1]) == 1 and len(errors) == 1
            and SLOT_HOLD_FAILURE.match(errors[0]) and "TIMEOUT after" not in output):
        return None
    return verdict


def plan(tests):
    """Group the entries into runs: (name, timeout, command, [(entry, judge)])."""
    commands = {command: name for name, _, command in tests}
    merged = {}
    for name, _, command in tests:
        if command.endswith(" " + SLOT_HOLD_CHECK):
            plain = commands.get(command[:-len(SLOT_HOLD_CHECK) - 1])
            if plain is not None:
                merged[plain] = name
    by_name = {name: (timeout, command) for name, timeout, command in tests}
    runs = []
    for name, timeout, command in tests:
        if name in merged.values():
            continue
        if name in merged:
            partner = merged[name]
            partner_timeout, partner_command = by_name[partner]
            runs.append((partner, max(timeout, partner_timeout), partner_command,
                         [(name, judge_without_slot_hold), (partner, judge)]))
        else:
            runs.append((name, timeout, command, [(name, judge)]))
    return runs


def digest(path):
    path = pathlib.Path(path)
    return hashlib.sha256(path.read_bytes()).hexdigest() if path.exists() else None


class Coverage:
    """Coverage files of the runs that start the testbench, kept for the runs that pass."""

    def __init__(self, folder, testbench, scripts, stamp):
        self.folder = pathlib.Path(folder)
        self.testbench = os.path.normpath(testbench)
        self.scripts = scripts
        self.stamp = pathlib.Path(stamp)
        self.runs = []
        self.sources = []
        self.lock = threading.Lock()

    def reset(self):
        if self.folder.exists():
            for path in self.folder.iterdir():
                if path.is_file():
                    path.unlink()
        self.folder.mkdir(parents=True, exist_ok=True)

    def note_build(self):
        """Keep the source hashes of the build the runs use, once it is there."""
        text = self.stamp.read_text() if self.stamp.exists() else None
        with self.lock:
            if text not in self.sources:
                self.sources.append(text)

    def expects(self, command):
        words = shlex.split(command)
        starts = bool(words) and os.path.normpath(words[0]) == self.testbench
        return starts or any(script in words for script in self.scripts)

    def prepare(self, name, command):
        """Command and environment of one run, and its data file."""
        data = (self.folder / f"{name}.dat").resolve()
        # Give each run one core, since the runner starts as many runs as there are jobs
        environment = dict(os.environ, **{COVERAGE_VARIABLE: str(data), "JOBS": "1"})
        words = shlex.split(command)
        # Name the file, because runs side by side would all write coverage.dat in the working folder
        if words and os.path.normpath(words[0]) == self.testbench:
            command = f"{command} {shlex.quote(COVERAGE_PLUSARG + str(data))}"
        return command, environment, data

    def finish(self, name, command, data, verdicts, known):
        """Keep the data of a passing run and drop that of a failing one."""
        expected = self.expects(command)
        passed = all(verdict is None for verdict in verdicts.values())
        if passed and data.exists():
            state = "kept"
        elif passed:
            state = "missing" if expected else "none"
        else:
            data.unlink(missing_ok=True)
            state = "dropped"
        with self.lock:
            self.runs.append({"name": name, "command": command, "expected": expected, "data": data.name,
                              "state": state,
                              "entries": {entry: {"verdict": verdict, "known": entry in known}
                                          for entry, verdict in verdicts.items()}})
        if state == "missing":
            print(f"coverage: {name} passed but wrote no coverage data", flush=True)

    def write(self, list_path, selection):
        self.note_build()
        manifest = {"list": str(list_path), "list_sha256": digest(list_path), "selection": selection,
                    "testbench": self.testbench, "scripts": self.scripts, "builds": self.sources,
                    "runs": sorted(self.runs, key=lambda run: run["name"])}
        (self.folder / "manifest.json").write_text(json.dumps(manifest, indent=1) + "\n")


class Scheduler:
    """Hands out runs in list order; a run that needs the prepared build waits for it."""

    def __init__(self, runs, needs):
        self.pending = list(runs)
        self.needs = needs
        self.prepared = not needs
        self.failed_prepare = False
        self.condition = threading.Condition()

    def waits(self, run):
        return any(path in run[2] for path in self.needs)

    def next_run(self):
        with self.condition:
            while self.pending:
                for index, run in enumerate(self.pending):
                    if self.prepared or not self.waits(run):
                        return self.pending.pop(index)
                self.condition.wait()
            return None

    def finish_prepare(self, ok):
        with self.condition:
            self.prepared = True
            self.failed_prepare = not ok
            self.condition.notify_all()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--known")
    parser.add_argument("--build", default="build/tests")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--only", help="run tests whose name contains this")
    parser.add_argument("--prepare", help="command that builds what the entries naming a --needs path use")
    parser.add_argument("--needs", action="append", default=[],
                        help="path whose entries wait for --prepare; the others start beside it")
    parser.add_argument("--testbench", default="build/tb/obj/kur_tb",
                        help="testbench binary built with coverage; each run of it writes its own data file")
    parser.add_argument("--stamp", default="build/tb/sources.sha256",
                        help="source hashes written by the testbench build")
    parser.add_argument("--coverage-script", action="append", default=[],
                        help="script that starts the testbench itself and passes on "
                             f"{COVERAGE_VARIABLE} as the coverage file")
    args = parser.parse_args()

    start = time.monotonic()
    build = pathlib.Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    tests = read_list(args.list)
    if args.only:
        tests = [test for test in tests if args.only in test[0]]
    known = read_known(args.known)
    if not tests:
        sys.exit("no tests selected")
    runs = plan(tests)
    scheduler = Scheduler(runs, args.needs if args.prepare else [])
    coverage = Coverage(build / "coverage", args.testbench, args.coverage_script, args.stamp)
    coverage.reset()
    if not args.prepare:
        coverage.note_build()

    passed, failed, known_failed, fixed = [], [], [], []
    processor = [0.0]
    lock = threading.Lock()

    def record(name, verdict, seconds, cpu, log):
        with lock:
            timing = f"{seconds:.0f} s, {cpu:.0f} s processor"
            if verdict is None and name in known:
                fixed.append(name)
                print(f"PASS  {name} ({timing}), listed as a known failure", flush=True)
            elif verdict is None:
                passed.append(name)
                print(f"PASS  {name} ({timing})", flush=True)
            elif name in known:
                known_failed.append(name)
                print(f"KNOWN {name} ({timing}): {verdict}; {known[name]}", flush=True)
            else:
                failed.append(name)
                print(f"FAIL  {name} ({timing}): {verdict}; log {log}", flush=True)

    def worker():
        while True:
            run = scheduler.next_run()
            if run is None:
                return
            name, timeout, command, entries = run
            if scheduler.waits(run) and scheduler.failed_prepare:
                verdicts = {entry: "not run, the preparation failed" for entry, _ in entries}
                for entry, verdict in verdicts.items():
                    record(entry, verdict, 0.0, 0.0, build / "prepare.log")
                coverage.finish(name, command, build / "coverage" / f"{name}.dat", verdicts, known)
                continue
            began = time.monotonic()
            command, environment, data = coverage.prepare(name, command)
            data.unlink(missing_ok=True)
            try:
                code, output, cpu = execute(command, timeout, environment)
            except OSError as error:
                code, output, cpu = -1, f"cannot run: {error}\n", 0.0
            seconds = time.monotonic() - began
            with lock:
                processor[0] += cpu
            verdicts = {}
            for entry, rule in entries:
                log = build / f"{entry}.log"
                shared = f"shared run: {command}\n" if len(entries) > 1 else ""
                log.write_text(shared + output)
                verdicts[entry] = rule(output, code)
                record(entry, verdicts[entry], seconds, cpu, log)
            coverage.finish(name, command, data, verdicts, known)

    shared = sum(len(run[3]) - 1 for run in runs)
    print(f"running {len(tests)} tests in {len(runs)} runs on {args.jobs} jobs"
          + (f", {shared} of them judged from the run of their slot hold entry" if shared else ""),
          flush=True)
    threads = [threading.Thread(target=worker) for _ in range(args.jobs)]
    for thread in threads:
        thread.start()

    # Build the testbench and the cases beside the runs that do not need them
    if args.prepare:
        print(f"prepare: {args.prepare}", flush=True)
        began = time.monotonic()
        log = build / "prepare.log"
        code, output, cpu = execute(args.prepare, 24 * 3600)
        log.write_text(output)
        processor[0] += cpu
        if code != 0:
            print(output[-4000:], flush=True)
            print(f"FAIL  prepare ({time.monotonic() - began:.0f} s): exit code {code}; log {log}", flush=True)
            failed.append("prepare")
        else:
            print(f"prepare: done ({time.monotonic() - began:.0f} s, {cpu:.0f} s processor)", flush=True)
        if code == 0:
            coverage.note_build()
        scheduler.finish_prepare(code == 0)
    for thread in threads:
        thread.join()

    # Record which runs gave coverage data, for make coverage
    coverage.write(args.list, args.only or "all")
    kept = sum(run["state"] == "kept" for run in coverage.runs)
    print(f"coverage: data of {kept} passing runs in {coverage.folder}", flush=True)

    # Report the known failures plainly; they do not fail the run
    for name in sorted(known_failed):
        print(f"known failure: {name}: {known[name]}")
    for name in sorted(fixed):
        print(f"now passing, remove from the known list: {name}")
    print(f"regression: {time.monotonic() - start:.0f} s, {processor[0]:.0f} s processor time")
    print(f"known failures still failing: {len(known_failed)}")
    print(f"regression: {len(passed) + len(fixed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
