#!/usr/bin/env python3
"""Draw one-line RTL mutants and append them to the mutant table."""

import argparse
import pathlib
import re
import subprocess
import sys

CONTROL = re.compile(
    r"valid|ready|state|count|ptr|busy|idle|done|last|first|start|abort|stop|"
    r"credit|grant|pool|err|full|empty|frozen|active|seq|slot")

# Fixed operator list, tried in this order on each drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    (" > ", " >= "),
    (" < ", " <= "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("'0", "'1"),
    ("!", ""),
    ("~", ""),
]

SKIP_FILES = re.compile(r"_pkg\.sv$|kur_top\.sv$")
CONTROL_UNITS = re.compile(
    r"kur_(regs|job|job_desc|dma|stream\w*|context|dispatch|ledger|rob|result_arb|fifo|"
    r"reset_sync)\.sv$")
# Clearing a data register in reset is seldom observable; such lines are not drawn
DATA_CLEAR = re.compile(r"<=\s*'[01]\s*;")


def candidate_lines(path):
    """Yield (number, text) of logic lines outside assertions and comments."""
    in_assertions = False
    for number, text in enumerate(path.read_text().splitlines(), 1):
        stripped = text.strip()
        if stripped.startswith("`ifndef SYNTHESIS"):
            in_assertions = True
        if in_assertions:
            if stripped.startswith("`endif"):
                in_assertions = False
            continue
        if not stripped or stripped.startswith("//"):
            continue
        if re.match(r"(input|output|logic|localparam|parameter|typedef|module|import)\b", stripped):
            continue
        if "<=" not in stripped and "=" not in stripped and "if (" not in stripped:
            continue
        yield number, text


def changed_lines(path, revision):
    """Return the numbers of the lines of path that differ from the given git revision."""
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", str(path)],
                          capture_output=True, text=True, check=True).stdout
    numbers = set()
    for start, length in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        first = int(start)
        numbers.update(range(first, first + (1 if length == "" else int(length))))
    return numbers


def mutate(text):
    code, _, comment = text.partition("//")
    for old, new in OPERATORS:
        if old == "!" and ("!=" in code or "!" not in code):
            continue
        if old in code:
            return code.replace(old, new, 1) + (("//" + comment) if comment else "")
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="kuressaare-mimo")
    parser.add_argument("--since", help="draw only lines added or changed since this git revision")
    parser.add_argument("files", nargs="*", help="draw only from these files of --rtl")
    args = parser.parse_args()

    table = pathlib.Path(args.table)
    existing = table.read_text().splitlines() if table.exists() else []
    taken = {tuple(line.split("\t")[1:3]) for line in existing[1:]}

    pools = {"control": [], "data": []}
    paths = sorted(pathlib.Path(args.rtl).glob("kur_*.sv"))
    if args.files:
        chosen = {pathlib.Path(name) for name in args.files}
        missing = chosen - set(paths)
        if missing:
            print(f"mutants: not RTL files of {args.rtl}: {' '.join(map(str, sorted(missing)))}")
            return 1
        paths = [path for path in paths if path in chosen]
    for path in paths:
        if SKIP_FILES.search(path.name):
            continue
        changed = changed_lines(path, args.since) if args.since else None
        for number, text in candidate_lines(path):
            if (str(path), str(number)) in taken or mutate(text) is None:
                continue
            if changed is not None and number not in changed:
                continue
            if DATA_CLEAR.search(text):
                continue
            control = CONTROL_UNITS.search(path.name) or CONTROL.search(text)
            kind = "control" if control else "data"
            pools[kind].append(f"{path}:{number}")

    print(f"mutants: {len(pools['control'])} control and {len(pools['data'])} data lines "
          "to draw from")

    # Draw half from control and half from datapath lines with shuf
    random_source = pathlib.Path("build/mutants/random_source")
    random_source.parent.mkdir(parents=True, exist_ok=True)
    random_source.write_bytes((args.seed.encode() * 65536)[:1 << 20])
    rows = []
    for kind, share in (("control", args.count // 2), ("data", args.count - args.count // 2)):
        drawn = subprocess.run(
            ["shuf", "-n", str(share), f"--random-source={random_source}"],
            input="\n".join(pools[kind]) + "\n", capture_output=True, text=True,
            check=True).stdout.split()
        for item in drawn:
            file_name, number = item.rsplit(":", 1)
            text = pathlib.Path(file_name).read_text().splitlines()[int(number) - 1]
            rows.append((kind, file_name, number, text.strip(), mutate(text).strip()))

    header = "id\tfile\tline\tkind\told\tnew\ttest"
    lines = existing if existing else [header]
    next_id = len(lines)
    for kind, file_name, number, old, new in rows:
        lines.append(f"m{next_id:02d}\t{file_name}\t{number}\t{kind}\t{old}\t{new}\t-")
        next_id += 1
    table.write_text("\n".join(lines) + "\n")
    print(f"mutants: {len(rows)} drawn, table {table} has {len(lines) - 1} rows")
    return 0


if __name__ == "__main__":
    sys.exit(main())
