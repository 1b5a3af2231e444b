#!/usr/bin/env python3
# Coverage report from a merged database

import argparse
import collections
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
DEFAULT_EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
TARGET = 90.0

# Arms of a decision among the line points; "block" points are plain statements
ARM_KINDS = {"if", "elsif", "else", "case"}
COVER_FILES = ("dv/coverage/", "dv/tb/", "rtl/")
EXCLUSION = re.compile(r'^(?P<file>\S+)\s+"(?P<text>[^"]+)"(?:\s+(?P<first>[+-]\d+)\.\.(?P<last>[+-]\d+))?\s+'
                       r'(?P<kind>unreachable|unmeasured)\s+(?P<reason>\S.*)$')


class Point:
    __slots__ = ("file", "line", "column", "kind", "arm", "lines", "count", "label")

    def __init__(self, fields, count):
        self.file = fields.get("f", "")
        self.line = int(fields.get("l", 0))
        self.column = fields.get("n", "")
        self.kind = fields.get("t", "")
        self.arm = fields.get("o", "")
        self.lines = parse_lines(fields.get("S", ""))
        self.count = count
        self.label = fields.get("o", "")


def parse_lines(spec):
    lines = set()
    for part in filter(None, spec.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_database(path):
    """Points of a Verilator coverage file, merged over instances."""
    merged = {}
    for number, text in enumerate(pathlib.Path(path).read_text(errors="replace").splitlines(), 1):
        if not text.startswith("C '"):
            continue
        match = re.match(r"^C '(.*)' (\d+)$", text)
        if not match:
            raise ValueError(f"{path}:{number}: line does not parse")
        fields = {}
        for item in match.group(1).split("\x01"):
            if item:
                key, _, value = item.partition("\x02")
                fields[key] = value
        point = Point(fields, int(match.group(2)))
        key = (point.file, point.line, point.column, point.kind, point.arm)
        if key in merged:
            merged[key].count += point.count
            merged[key].lines |= point.lines
        else:
            merged[key] = point
    return list(merged.values())


def read_exclusions(path):
    """Exclusions that still find their code, and the errors of those that do not."""
    exclusions, errors = [], []
    for number, text in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        match = EXCLUSION.match(text)
        if not match:
            errors.append(f"{path}:{number}: line does not parse")
            continue
        where = f"{match.group('file')} \"{match.group('text')}\""
        source = ROOT / match.group("file")
        if not source.exists():
            errors.append(f"{where}: file is missing")
            continue
        anchors = [index for index, line in enumerate(source.read_text(errors="replace").splitlines(), 1)
                   if match.group("text") in line]
        if len(anchors) != 1:
            errors.append(f"{where}: text found on {len(anchors)} lines, expected exactly one")
            continue
        first = anchors[0] + int(match.group("first") or 0)
        last = anchors[0] + int(match.group("last") or 0)
        if last < first:
            errors.append(f"{where}: region ends before it starts")
            continue
        exclusions.append({
            "where": f"{match.group('file')}:{first}" + (f"-{last}" if last != first else ""),
            "file": match.group("file"),
            "first": first,
            "last": last,
            "kind": match.group("kind"),
            "reason": match.group("reason"),
            "points": 0,
        })
    return exclusions, errors


def excluded_by(exclusions, file, line):
    for exclusion in exclusions:
        if exclusion["file"] == file and exclusion["first"] <= line <= exclusion["last"]:
            return exclusion
    return None


def ranges(numbers):
    numbers = sorted(numbers)
    spans = []
    for number in numbers:
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ",".join(f"{a}" if a == b else f"{a}-{b}" for a, b in spans)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(database, exclusions_path, out_dir, print_holes=10):
    """Print the tables, write the hole list, and return (passed, failed)."""
    passed = failed = 0
    out_dir = pathlib.Path(out_dir)
    out_dir.mkdir(parents=True, exist_ok=True)
    points = read_database(database)
    exclusions, errors = read_exclusions(exclusions_path)
    for error in errors:
        print(f"FAIL  exclusion {error}")
        failed += 1

    # Lines and branches of each RTL file
    line_hits = collections.defaultdict(dict)
    branches = collections.defaultdict(lambda: [0, 0])
    branch_holes = collections.defaultdict(list)
    excluded = collections.Counter()
    raw_lines = collections.defaultdict(int)
    raw_branches = [0, 0]
    for point in points:
        if not point.file.startswith("rtl/") or point.kind not in ("line", "branch"):
            continue
        for line in point.lines:
            raw_lines[(point.file, line)] += point.count
        if point.kind == "branch" or point.arm in ARM_KINDS:
            raw_branches[1] += 1
            raw_branches[0] += point.count > 0
        exclusion = excluded_by(exclusions, point.file, point.line)
        if exclusion:
            exclusion["points"] += 1
            excluded[point.file] += 1
            continue
        for line in point.lines:
            if excluded_by(exclusions, point.file, line):
                continue
            line_hits[point.file][line] = line_hits[point.file].get(line, 0) + point.count
        if point.kind == "branch" or point.arm in ARM_KINDS:
            branches[point.file][1] += 1
            if point.count > 0:
                branches[point.file][0] += 1
            else:
                branch_holes[point.file].append(f"{point.line}:{point.arm}")

    files = sorted(set(line_hits) | set(branches))
    print(f"{'RTL file':<30} {'lines':>15} {'branches':>15} {'excluded':>9}")
    total_lines = [0, 0]
    total_branches = [0, 0]
    holes_text = []
    shortfalls = []
    for file in files:
        hits = line_hits[file]
        lines_hit = sum(1 for count in hits.values() if count > 0)
        lines_total = len(hits)
        branch_hit, branch_total = branches[file]
        total_lines[0] += lines_hit
        total_lines[1] += lines_total
        total_branches[0] += branch_hit
        total_branches[1] += branch_total
        line_pct = percent(lines_hit, lines_total)
        branch_pct = percent(branch_hit, branch_total)
        mark = "  below 90" if min(line_pct, branch_pct) < TARGET else ""
        print(f"{pathlib.Path(file).name:<30} {lines_hit:>5}/{lines_total:<5} {line_pct:5.1f}% "
              f"{branch_hit:>5}/{branch_total:<5} {branch_pct:5.1f}% {excluded[file]:>5}{mark}")
        missed = [line for line, count in hits.items() if count == 0]
        if missed or branch_holes[file]:
            holes_text.append(f"{file}: {len(missed)} lines missed: {ranges(missed)}")
            holes_text.append(f"{file}: {len(branch_holes[file])} arms missed: "
                              + " ".join(branch_holes[file]))
        shortfalls.append((lines_total - lines_hit + branch_total - branch_hit, file, len(missed),
                           len(branch_holes[file])))
    line_pct = percent(*total_lines)
    branch_pct = percent(*total_branches)
    print(f"{'total':<30} {total_lines[0]:>5}/{total_lines[1]:<5} {line_pct:5.1f}% "
          f"{total_branches[0]:>5}/{total_branches[1]:<5} {branch_pct:5.1f}% {sum(excluded.values()):>5}")
    raw_hit = sum(1 for count in raw_lines.values() if count > 0)
    print(f"{'total without exclusions':<30} {raw_hit:>5}/{len(raw_lines):<5} "
          f"{percent(raw_hit, len(raw_lines)):5.1f}% {raw_branches[0]:>5}/{raw_branches[1]:<5} "
          f"{percent(*raw_branches):5.1f}%")
    (out_dir / "holes.txt").write_text("\n".join(holes_text) + "\n")

    print("largest holes (missed lines, missed arms), listed in full in holes.txt:")
    for _, file, missed_lines, missed_arms in sorted(shortfalls, reverse=True)[:print_holes]:
        if missed_lines or missed_arms:
            print(f"  {file}: {missed_lines} lines, {missed_arms} arms")

    if not files:
        print("FAIL  no RTL coverage point in the database")
        failed += 1
    for name, value in (("line", line_pct), ("branch", branch_pct)):
        if files and value >= TARGET:
            print(f"PASS  {name} coverage {value:.1f}% (target {TARGET:.0f}%)")
            passed += 1
        else:
            print(f"FAIL  {name} coverage {value:.1f}% (target {TARGET:.0f}%)")
            failed += 1

    # Exclusions
    kinds = collections.Counter()
    for exclusion in exclusions:
        kinds[exclusion["kind"]] += exclusion["points"]
    print(f"exclusions: {len(exclusions)} regions, {kinds['unreachable']} points unreachable, "
          f"{kinds['unmeasured']} points unmeasured")
    for exclusion in exclusions:
        if exclusion["points"] == 0:
            print(f"FAIL  exclusion {exclusion['where']}: no coverage point lies in the region")
            failed += 1
        else:
            print(f"  {exclusion['where']} {exclusion['kind']} ({exclusion['points']} points): "
                  f"{exclusion['reason']}")

    # Cover points of the test plan and of the bus-functional models
    covers = sorted((point for point in points
                     if point.kind == "user" and point.file.startswith(COVER_FILES)),
                    key=lambda point: (point.file, point.line))
    if not covers:
        print("FAIL  no cover point in the database")
        failed += 1
    print(f"cover points: {sum(1 for point in covers if point.count > 0)} of {len(covers)} hit")
    for point in covers:
        name = f"{pathlib.Path(point.file).stem}.{point.label}"
        if point.count > 0:
            print(f"PASS  cover {name:<44} {point.count}")
            passed += 1
        else:
            print(f"FAIL  cover {name:<44} 0")
            failed += 1
    return passed, failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("database")
    parser.add_argument("--exclusions", default=str(DEFAULT_EXCLUSIONS))
    parser.add_argument("--out", default="build/coverage")
    args = parser.parse_args()
    passed, failed = report(args.database, args.exclusions, args.out)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
