#!/usr/bin/env python3
"""Layout report check of one or more units."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

PATTERNS = {
    "cells": re.compile(
        r"^signoff: cells (\d+), macros (\d+), core area (\d+) um2, die (\S+) x (\S+) um$"
    ),
    "nets": re.compile(r"^signoff: signal nets (\d+), unrouted (\d+)$"),
    "drc": re.compile(r"^signoff: router DRC violations (\d+)$"),
    "slack": re.compile(
        r"^signoff: corner (\w+) setup slack (-?[\d.]+) ps, hold slack (-?[\d.]+) ps$"
    ),
    "reset": re.compile(
        r"^signoff: corner (\w+) recovery slack (-?[\d.]+|none) ps, removal slack (-?[\d.]+|none) ps, "
        r"reset pins (\d+), untimed (\d+)$"
    ),
    "tree": re.compile(
        r"^signoff: clock tree (-?[\d.]+) to (-?[\d.]+) ps, figure (\d+) ps$"
    ),
    "parasitics": re.compile(
        r"^signoff: corner (\w+) parasitics missing on (\d+) drivers and partly on (\d+), "
        r"(\d+) of them with loads$"
    ),
    "names": re.compile(
        r"^signoff: part paths escaped in (\d+) instances and (\d+) nets, (\d+) refused$"
    ),
    "verdict": re.compile(r"^signoff: (pass|FAIL) \((\d+) failed checks\)$"),
}


class CheckError(Exception):
    pass


def read_signoff(path, corner):
    """Parse one corner's sign-off log; every figure must be there."""
    if not path.is_file():
        raise CheckError(f"{path.name} missing")
    found = {}
    for line in path.read_text(errors="replace").splitlines():
        if not line.startswith("signoff:"):
            continue
        for name, pattern in PATTERNS.items():
            match = pattern.match(line)
            if match:
                found[name] = match.groups()
                break
        else:
            raise CheckError(f"{path.name}: unparsed line '{line}'")
    missing = [name for name in PATTERNS if name not in found]
    if missing:
        raise CheckError(f"{path.name}: no {', '.join(missing)} figure")
    for name in ("slack", "reset", "parasitics"):
        if found[name][0] != corner:
            raise CheckError(f"{path.name}: corner {found[name][0]}, expected {corner}")
    return found


def count_drc(path):
    """Count the router's violations; any other text is not read as clean."""
    if not path.is_file():
        raise CheckError(f"router DRC report {path.name} missing")
    violations = 0
    other = 0
    for line in path.read_text(errors="replace").splitlines():
        if not line.strip():
            continue
        if re.match(r"^\s*violation type", line, re.IGNORECASE):
            violations += 1
        else:
            other += 1
    if other and not violations:
        raise CheckError(f"{path.name}: {other} lines that name no violation")
    return violations


def kept_modules(unit):
    """Parts that the unit's layout settings keep, from SYNTH_KEEP_MODULES."""
    config = Path(__file__).resolve().parent / unit / "config.mk"
    if not config.is_file():
        return []
    parts = []
    for line in config.read_text().splitlines():
        match = re.match(r"^export SYNTH_KEEP_MODULES *\+?= *(.*)$", line)
        if match:
            parts += match.group(1).split()
    return parts


def read_equivalence(path, unit):
    """One verdict for the unit, or one a part under a line that names the parts."""
    if not path.is_file():
        raise CheckError("equivalence result missing")
    lines = path.read_text().strip().splitlines()
    parts = kept_modules(unit)
    match = re.fullmatch(r"equivalence: (proved|failed|undecided)( .*)?", lines[0] if lines else "")
    if match and len(lines) == 1 and not parts:
        return match.group(1)
    match = re.fullmatch(r"equivalence parts: (\S+( \S+)*)", lines[0] if lines else "")
    if not match:
        raise CheckError(f"equivalence result unparsed: '{lines[0] if lines else ''}'")
    verdicts = {name: "missing" for name in match.group(1).split()}
    # Every part of the settings needs a verdict, whatever the result lists
    for name in [unit] + parts:
        verdicts.setdefault(name, "missing")
    for line in lines[1:]:
        match = re.fullmatch(r"equivalence (\S+): (proved|failed|undecided) \(exit \d+\)", line)
        if not match or match.group(1) not in verdicts:
            raise CheckError(f"equivalence result unparsed: '{line}'")
        verdicts[match.group(1)] = match.group(2)
    open_parts = [f"{name} {verdict}" for name, verdict in verdicts.items() if verdict != "proved"]
    if open_parts:
        return "not proved (" + ", ".join(open_parts) + ")"
    return "proved"


def check_unit(unit, build):
    flow = build / "pnr" / unit
    failures = []
    figures = {}

    # Sign-off logs of both corners
    for corner in CORNERS:
        try:
            found = read_signoff(flow / f"signoff_{corner}.log", corner)
        except CheckError as error:
            failures.append(str(error))
            continue
        figures[corner] = found
        setup, hold = (float(value) for value in found["slack"][1:])
        if setup < 0:
            failures.append(f"{corner} setup slack {setup:g} ps")
        if hold < 0:
            failures.append(f"{corner} hold slack {hold:g} ps")
        _, recovery, removal, pins, untimed = found["reset"]
        for check, slack in (("recovery", recovery), ("removal", removal)):
            if slack == "none":
                failures.append(f"{corner} no {check} path")
            elif float(slack) < 0:
                failures.append(f"{corner} {check} slack {float(slack):g} ps")
        if int(pins) == 0:
            failures.append(f"{corner} no reset pin driven by logic")
        if int(untimed):
            failures.append(f"{corner} {untimed} reset pins without recovery or removal check")
        _, _, _, bare = found["parasitics"]
        if int(bare):
            failures.append(f"{corner} {bare} drivers with loads have no parasitics")
        refused = found["names"][2]
        if int(refused):
            failures.append(f"{corner} {refused} part paths not escaped")
        early, _, figure = found["tree"]
        if float(early) < float(figure):
            failures.append(
                f"{corner} clock tree from {early} ps, before its figure of {figure} ps"
            )

    # Wiring, placement figures and DRC, read from the slow corner's log
    base = figures.get("WC") or figures.get("BC")
    if base:
        nets, unrouted = (int(value) for value in base["nets"])
        if nets == 0:
            failures.append("no signal nets")
        if unrouted:
            failures.append(f"{unrouted} unrouted nets")
    report = flow / "reports" / "asap7" / unit / "base" / "5_route_drc.rpt"
    try:
        drc = count_drc(report)
        if drc:
            failures.append(f"{drc} router DRC violations")
    except CheckError as error:
        drc = None
        failures.append(str(error))

    try:
        equivalence = read_equivalence(flow / "equivalence.txt", unit)
        if equivalence != "proved":
            failures.append(f"equivalence {equivalence}")
    except CheckError as error:
        equivalence = "missing"
        failures.append(str(error))

    # One summary line
    parts = [f"{unit}:", "pass" if not failures else "FAIL"]
    if base:
        cells, macros, core, die_x, die_y = base["cells"]
        parts.append(f"cells {cells}, macros {macros}, core {core} um2,")
        parts.append(f"nets {nets}, unrouted {unrouted},")
    for corner in CORNERS:
        if corner in figures:
            setup, hold = figures[corner]["slack"][1:]
            recovery, removal = figures[corner]["reset"][1:3]
            parts.append(f"{corner} {setup} / {hold} ps, reset {recovery} / {removal} ps,")
    trees = [
        f"{corner} {figures[corner]['tree'][0]} to {figures[corner]['tree'][1]}"
        for corner in CORNERS
        if corner in figures
    ]
    if trees:
        parts.append(f"tree {', '.join(trees)} ps,")
    parts.append(f"DRC {drc if drc is not None else '?'},")
    parts.append(f"equivalence {equivalence}")
    line = " ".join(parts)
    if failures:
        line += " (" + "; ".join(failures) + ")"
    return not failures, line


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=Path, default=Path("build/pd"))
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    passed = 0
    lines = []
    for unit in args.units:
        print(f"check_layout: reading {unit}", file=sys.stderr)
        ok, line = check_unit(unit, args.build)
        passed += ok
        lines.append(line)
    for line in lines:
        print(line)
    print(f"{passed} passed, {len(args.units) - passed} failed")
    return 0 if passed == len(args.units) else 1


if __name__ == "__main__":
    sys.exit(main())
