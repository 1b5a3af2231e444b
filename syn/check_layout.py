#!/usr/bin/env python3
"""Layout report check of one or more units."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CLOCK_PORT = "clk_i"
CLOCK_PERIOD = 3000.0
TIME = r"-?\d+(?:\.\d+)?"

PATTERNS = {
    "cells": re.compile(
        rf"^signoff: cells (\d+), macros (\d+), core area (\d+) um2, die ({TIME}) x ({TIME}) um$"
    ),
    "nets": re.compile(r"^signoff: signal nets (\d+), unrouted (\d+)$"),
    "drc": re.compile(r"^signoff: router DRC violations (\d+)$"),
    "slack": re.compile(
        rf"^signoff: corner (\w+) setup slack ({TIME}) ps, hold slack ({TIME}) ps$"
    ),
    "reset": re.compile(
        rf"^signoff: corner (\w+) recovery slack ({TIME}|none) ps, removal slack ({TIME}|none) ps, "
        r"reset pins (\d+), untimed (\d+)$"
    ),
    "tree": re.compile(rf"^signoff: clock tree ({TIME}) to ({TIME}) ps, figure (\d+) ps$"),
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
                if name in found:
                    raise CheckError(f"{path.name}: second {name} line '{line}'")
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


def negative(value):
    """A slack printed with a sign is negative, -0.00 too."""
    return value.startswith("-")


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


def final_route_count(path):
    """The router's last count of violations in its log."""
    if not path.is_file():
        raise CheckError(f"route log {path.name} missing")
    counts = re.findall(
        r"^\[INFO DRT-0199\]\s+Number of violations = (\d+)\.$",
        path.read_text(errors="replace"),
        re.MULTILINE,
    )
    if not counts:
        raise CheckError(f"{path.name}: no count of violations")
    return int(counts[-1])


def read_layout(path):
    """Signal ports by direction, and nets with two or more pins and no wire, from the DEF."""
    if not path.is_file():
        raise CheckError(f"{path.name} missing")
    stated = {}
    read = {"PINS": 0, "NETS": 0}
    closed = set()
    ports = {}
    unwired = []
    section = None
    entry = None
    net = None

    def close_net():
        if net and net["pins"] >= 2 and not net["wired"] and net["use"] not in ("POWER", "GROUND"):
            unwired.append(entry)

    with path.open(errors="replace") as handle:
        for line in handle:
            if section is None:
                match = re.match(r"^(PINS|NETS) (\d+) ;", line)
                if match:
                    section = match.group(1)
                    stated[section] = int(match.group(2))
                    entry = None
                    net = None
                continue
            if line.startswith("END "):
                close_net()
                net = None
                if line.split()[1:2] == [section]:
                    closed.add(section)
                section = None
                continue
            if net and net["wired"] and not net["head"] and not line.lstrip().startswith("- "):
                continue
            fields = line.split()
            if fields[:1] == ["-"] and len(fields) > 1:
                close_net()
                entry = fields[1].replace("\\", "")
                fields = fields[2:]
                read[section] += 1
                if section == "PINS":
                    ports[entry] = {}
                else:
                    net = {"pins": 0, "head": True, "wired": False, "use": "SIGNAL"}
            if entry is None:
                continue
            if section == "PINS":
                for key, value in zip(fields, fields[1:]):
                    if key in ("DIRECTION", "USE"):
                        ports[entry][key] = value
                continue

            # Count the pins ahead of the first option, then look for wiring
            for index, token in enumerate(fields):
                if net["head"]:
                    if token in ("+", ";"):
                        net["head"] = False
                    elif token == "(":
                        net["pins"] += 1
                    continue
                if token in ("ROUTED", "FIXED", "COVER") and fields[index - 1] in ("+", "NEW"):
                    net["wired"] = True
                elif token == "USE" and index + 1 < len(fields):
                    net["use"] = fields[index + 1]
    for name in ("PINS", "NETS"):
        if name not in closed:
            raise CheckError(f"{path.name}: no complete {name} section")
        if read[name] != stated[name]:
            raise CheckError(f"{path.name}: {read[name]} {name.lower()} read of {stated[name]}")
    signals = {}
    for name, fields in ports.items():
        if fields.get("USE") in ("POWER", "GROUND"):
            continue
        if "DIRECTION" not in fields:
            raise CheckError(f"{path.name}: pin {name} has no direction")
        signals[name] = fields["DIRECTION"]
    return signals, sorted(unwired)


def check_constraints(path, unit, ports):
    """The clock and a separate minimum and maximum delay at every port."""
    if not path.is_file():
        raise CheckError(f"{path.name} missing")
    faults = []
    clocks = []
    delays = {}
    exceptions = (
        "set_false_path", "set_multicycle_path", "set_max_delay", "set_min_delay",
        "set_disable_timing", "set_case_analysis", "set_clock_groups",
    )
    environment = (
        "set_load", "set_driving_cell", "set_input_transition", "set_max_transition",
        "set_max_capacitance", "set_max_fanout", "set_clock_uncertainty",
    )
    text = path.read_text(errors="replace").replace("\\\n", " ")
    for line in text.splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        command = line.split()[0]
        objects = re.findall(r"\[get_(\w+) (?:\{([^}]*)\}|([^\]\s]+))\]", line)
        names = {}
        for kind, braced, bare in objects:
            names.setdefault(kind, []).extend((braced or bare).replace("\\", "").split())
        if command == "current_design":
            if line.split()[1:] != [unit]:
                faults.append(f"design {' '.join(line.split()[1:])}")
        elif command == "create_clock":
            period = re.search(rf"-period ({TIME}) ", line)
            label = re.search(r"-name (\S+)", line)
            if not period or not label or names.get("ports") is None:
                faults.append(f"unparsed clock '{line}'")
                continue
            clocks.append((label.group(1), float(period.group(1)), names["ports"]))
        elif command == "set_propagated_clock":
            continue
        elif command in ("set_input_delay", "set_output_delay"):
            flags = set(line.split()) & {"-min", "-max"}
            parsed = re.match(rf"^{command} {TIME} ", line) and names.get("ports")
            if not parsed or len(flags) != 1:
                faults.append(f"unparsed or shared delay '{line}'")
                continue
            references = {f"clock {clock}" for clock in names.get("clocks", [])}
            for name in names["ports"]:
                delays.setdefault((command, name), set()).update(flags | references)
        elif command == "set_timing_derate":
            if set(names) != {"lib_cells"}:
                faults.append(f"derate beyond library cells '{line}'")
        elif command in exceptions:
            faults.append(f"timing exception '{line}'")
        elif command not in environment:
            faults.append(f"unexpected command '{line}'")

    # Check the one clock
    if len(clocks) != 1:
        faults.append(f"{len(clocks)} clocks")
        clock_name = None
    else:
        clock_name, period, sources = clocks[0]
        if sources != [CLOCK_PORT]:
            faults.append(f"clock on {' '.join(sources)}, not {CLOCK_PORT}")
        if period != CLOCK_PERIOD:
            faults.append(f"clock period {period:g} ps, not the stated {CLOCK_PERIOD:g} ps")

    # Check both delays at each port, against that clock
    bare = []
    for name, direction in sorted(ports.items()):
        if name == CLOCK_PORT:
            continue
        if direction not in ("INPUT", "OUTPUT"):
            bare.append(f"{name} ({direction})")
            continue
        command = "set_input_delay" if direction == "INPUT" else "set_output_delay"
        flags = delays.pop((command, name), set())
        if {"-min", "-max", f"clock {clock_name}"} - flags or len(flags) != 3:
            bare.append(name)
    if bare:
        faults.append(
            f"{len(bare)} ports without a separate minimum and maximum delay on the clock "
            f"({', '.join(bare[:5])}{' ..' if len(bare) > 5 else ''})"
        )
    if delays:
        faults.append(f"delays on {len(delays)} ports that the layout lacks or has reversed")
    if faults:
        raise CheckError(f"{path.name}: " + "; ".join(faults))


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


def job_verdict(line, text):
    """A job's verdict, which must agree with its exit code."""
    match = re.fullmatch(r"(proved|failed|undecided) \(exit (\d+)\)", text)
    if not match:
        raise CheckError(f"equivalence result unparsed: '{line}'")
    verdict, code = match.group(1), int(match.group(2))
    expected = {0: "proved", 2: "undecided"}.get(code, "failed")
    if verdict != expected:
        raise CheckError(f"equivalence result '{line}' does not match its exit code")
    return verdict


def netlist_modules(path):
    """Modules that the routed netlist defines, variants of parts included."""
    if not path.is_file():
        raise CheckError(f"routed netlist {path.name} missing")
    modules = []
    with path.open(errors="replace") as handle:
        for line in handle:
            match = re.match(r"^module\s+\\?([A-Za-z_][\w$]*)", line)
            if match:
                modules.append(match.group(1))
    return modules


def read_equivalence(path, unit, netlist):
    """One verdict for the unit, or one a part under a line that names the parts."""
    if not path.is_file():
        raise CheckError("equivalence result missing")
    lines = path.read_text(errors="replace").strip().splitlines()
    parts = kept_modules(unit)
    first = lines[0] if lines else ""
    match = re.fullmatch(r"equivalence: (.*)", first)
    if match and len(lines) == 1 and not parts:
        return job_verdict(first, match.group(1))
    match = re.fullmatch(r"equivalence parts: (\S+( \S+)*)", first)
    if not match:
        raise CheckError(f"equivalence result unparsed: '{first}'")
    verdicts = {name: "missing" for name in match.group(1).split()}

    # Every part of the settings and every module of the routed netlist needs
    # a verdict, whatever the result lists
    for name in [unit] + parts + netlist_modules(netlist):
        verdicts.setdefault(name, "missing")
    for line in lines[1:]:
        match = re.fullmatch(r"equivalence (\S+): (.*)", line)
        if not match or match.group(1) not in verdicts:
            raise CheckError(f"equivalence result unparsed: '{line}'")
        if verdicts[match.group(1)] != "missing":
            raise CheckError(f"equivalence result names {match.group(1)} twice")
        verdicts[match.group(1)] = job_verdict(line, match.group(2))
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
        verdict, count = found["verdict"]
        if verdict != "pass" or int(count):
            failures.append(f"{corner} sign-off {verdict} ({count} failed checks)")
        setup, hold = found["slack"][1:]
        if negative(setup):
            failures.append(f"{corner} setup slack {setup} ps")
        if negative(hold):
            failures.append(f"{corner} hold slack {hold} ps")
        _, recovery, removal, pins, untimed = found["reset"]
        for check, slack in (("recovery", recovery), ("removal", removal)):
            if slack == "none":
                failures.append(f"{corner} no {check} path")
            elif negative(slack):
                failures.append(f"{corner} {check} slack {slack} ps")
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
        if int(base["drc"][0]):
            failures.append(f"sign-off counts {base['drc'][0]} router DRC violations")
    if len(figures) == 2 and any(
        figures["WC"][name] != figures["BC"][name] for name in ("cells", "nets", "drc")
    ):
        failures.append("WC and BC logs give different layout figures")
    reports = flow / "reports" / "asap7" / unit / "base"
    try:
        drc = count_drc(reports / "5_route_drc.rpt")
        if drc:
            failures.append(f"{drc} router DRC violations")
    except CheckError as error:
        drc = None
        failures.append(str(error))
    try:
        left = final_route_count(flow / "logs" / "asap7" / unit / "base" / "5_2_route.log")
        if left:
            failures.append(f"route log ends with {left} violations")
    except CheckError as error:
        failures.append(str(error))

    # Nets without wires, clock nets included, and the clock and port delays
    # that the layout was timed against
    results = flow / "results" / "asap7" / unit / "base"
    try:
        ports, unwired = read_layout(results / "6_final.def")
        if unwired:
            failures.append(
                f"6_final.def: {len(unwired)} nets without wires "
                f"({', '.join(unwired[:5])}{' ..' if len(unwired) > 5 else ''})"
            )
        check_constraints(results / "6_final.sdc", unit, ports)
    except CheckError as error:
        failures.append(str(error))

    try:
        equivalence = read_equivalence(flow / "equivalence.txt", unit, results / "6_final.v")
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
        try:
            ok, line = check_unit(unit, args.build)
        except (OSError, ValueError) as error:
            ok, line = False, f"{unit}: FAIL (check stopped: {error})"
        passed += ok
        lines.append(line)
    for line in lines:
        print(line)
    print(f"{passed} passed, {len(args.units) - passed} failed")
    return 0 if passed == len(args.units) else 1


if __name__ == "__main__":
    sys.exit(main())
