#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test."""

import argparse
import concurrent.futures
import pathlib
import re
import shutil
import subprocess
import sys

SUMMARY = re.compile(r"^(?:\w+:\s*)?(\d+) passed, (\d+) failed", re.MULTILINE)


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


def run_mutant(row, tests, root, build):
    copy = build / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for folder in ("rtl", "dv"):
        shutil.copytree(root / folder, copy / folder,
                        ignore=shutil.ignore_patterns("__pycache__"))
    reason = apply(copy, row)
    if reason:
        return row, "removed", reason

    # A mutant that does not build is no kill
    lint = subprocess.run(
        ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
         "--top-module", "kur_top", "-f", "rtl/kur_top.f"],
        cwd=copy, capture_output=True, text=True)
    if lint.returncode != 0:
        return row, "removed", "does not build"

    test = row["test"]
    if test not in tests:
        return row, "error", f"test '{test}' is not in the regression list"
    timeout, command = tests[test]
    log = copy / "test.log"
    try:
        result = subprocess.run(command, shell=True, cwd=copy, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, text=True, errors="replace",
                                timeout=timeout)
    except subprocess.TimeoutExpired:
        return row, "survived", "wall-clock time-out (no kill)"
    log.write_text(result.stdout)
    summaries = SUMMARY.findall(result.stdout)
    failed = result.returncode != 0 or not summaries or int(summaries[-1][1]) != 0
    if failed:
        return row, "killed", f"{test} failed (log {log})"
    return row, "survived", f"{test} passed"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--tests", default="dv/tests/regression.list")
    parser.add_argument("--waived", default="dv/mutants/waived.tsv")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--only", nargs="*", help="mutant ids")
    args = parser.parse_args()

    root = pathlib.Path.cwd()
    build = root / args.build
    build.mkdir(parents=True, exist_ok=True)
    rows = read_table(args.table)
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
    tests = read_tests(args.tests)
    waived = {}
    if pathlib.Path(args.waived).exists():
        for line in pathlib.Path(args.waived).read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                name, _, reason = line.partition("\t")
                waived[name] = reason

    results = {}
    print(f"mutants: running {len(rows)} on {args.jobs} jobs", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_mutant, row, tests, root, build) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, verdict, detail = future.result()
            results[row["id"]] = verdict
            print(f"{row['id']} {verdict}: {row['file']}:{row['line']} by {row['test']}; {detail}",
                  flush=True)

    killed = sum(1 for verdict in results.values() if verdict == "killed")
    removed = sum(1 for verdict in results.values() if verdict == "removed")
    survivors = [name for name, verdict in results.items() if verdict in ("survived", "error")]
    unwaived = [name for name in survivors if name not in waived]
    for name in sorted(survivors):
        note = f"waived: {waived[name]}" if name in waived else "not waived"
        print(f"survivor {name}: {note}")
    print(f"mutants: {killed} killed, {len(survivors)} survived, {removed} removed")
    if len(waived) > 2:
        print("mutants: more than two waivers")
        return 1
    print(f"mutants: {killed + len(survivors) - len(unwaived)} passed, {len(unwaived)} failed")
    return 1 if unwaived else 0


if __name__ == "__main__":
    sys.exit(main())
