#!/usr/bin/env python3
"""Regression runner."""

import argparse
import concurrent.futures
import pathlib
import re
import subprocess
import sys
import time

SUMMARY = re.compile(r"^(?:\w+:\s*)?(\d+) passed, (\d+) failed", re.MULTILINE)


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


def run_one(test, build):
    name, timeout, command = test
    log = build / f"{name}.log"
    start = time.monotonic()
    try:
        result = subprocess.run(command, shell=True, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, timeout=timeout,
                                text=True, errors="replace")
        output, code = result.stdout, result.returncode
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode(errors="replace") if isinstance(
            expired.stdout, bytes) else (expired.stdout or "")
        output += f"\nTIMEOUT after {timeout} s\n"
        code = -1
    log.write_text(output)
    seconds = time.monotonic() - start

    # Judge by exit code and by the test's own summary line
    summaries = SUMMARY.findall(output)
    if code != 0:
        verdict = f"exit code {code}"
    elif not summaries:
        verdict = "no summary line"
    elif int(summaries[-1][1]) != 0 or int(summaries[-1][0]) == 0:
        verdict = f"summary {summaries[-1][0]} passed, {summaries[-1][1]} failed"
    else:
        verdict = None
    return name, verdict, seconds, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--known")
    parser.add_argument("--build", default="build/tests")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--only", help="run tests whose name contains this")
    args = parser.parse_args()

    build = pathlib.Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    tests = read_list(args.list)
    if args.only:
        tests = [test for test in tests if args.only in test[0]]
    known = read_known(args.known)
    if not tests:
        sys.exit("no tests selected")

    passed, failed, known_failed, fixed = [], [], [], []
    print(f"running {len(tests)} tests on {args.jobs} jobs", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, test, build) for test in tests]
        for future in concurrent.futures.as_completed(futures):
            name, verdict, seconds, log = future.result()
            if verdict is None and name in known:
                fixed.append(name)
                print(f"PASS  {name} ({seconds:.0f} s), listed as a known failure", flush=True)
            elif verdict is None:
                passed.append(name)
                print(f"PASS  {name} ({seconds:.0f} s)", flush=True)
            elif name in known:
                known_failed.append(name)
                print(f"KNOWN {name} ({seconds:.0f} s): {verdict}; {known[name]}", flush=True)
            else:
                failed.append(name)
                print(f"FAIL  {name} ({seconds:.0f} s): {verdict}; log {log}", flush=True)

    # Report the known failures plainly; they do not fail the run
    for name in sorted(known_failed):
        print(f"known failure: {name}: {known[name]}")
    for name in sorted(fixed):
        print(f"now passing, remove from the known list: {name}")
    print(f"known failures still failing: {len(known_failed)}")
    print(f"regression: {len(passed) + len(fixed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
