#!/usr/bin/env python3
"""Run the testbench models against the stand-in block in Verilator.

Good cases must end with exit code 0 and no failed check. Cases named fail_*
and runs with a planted protocol fault must end with a non-zero exit code and
an ERROR line from the expected checker.
"""

import argparse
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed$", re.MULTILINE)

GOOD = ["basic", "errors", "reset", "wildcard", "frames", "prior", "prior_reset"]
BAD = {
    "fail_data": "[sink]",
    "fail_memory": "[memory]",
    "fail_watchdog": "[watchdog]",
    "fail_drain": "[sink]",
    "fail_rate": "[rate]",
    "fail_parse": "[script]",
    "fail_frame_code": "[tb]",
    "fail_frame_short": "[sink]",
    "fail_frame_spread": ("[tb]", "check_frame_spread"),
    "fail_prior_data": "[sink]",
    "fail_prior_count": "[prior source]",
    "fail_prior_parse": "[prior source]",
    "fail_prior_first_gap": ("[prior source]", "offered no beat in the first cycle"),
    "fail_prior_first_untaken": ("[prior source]", "was never taken"),
}
# Planted faults of the stand-in block: case, checker and message that must catch each
FAULTS = {
    1: ("wildcard", "[sink]", "changed while tready was low"),
    2: ("basic", "[memory]", "illegal write burst"),
    3: ("basic", "[apb]", "pready is 1 while rst_ni is low"),
    4: ("basic", "[memory]", "wlast is 1 on beat 0"),
    5: ("basic", "[sink]", "tvalid is 1 while rst_ni is low"),
    6: ("basic", "[memory]", "AR dropped or changed before arready"),
    7: ("basic", "[memory]", "AW dropped or changed before awready"),
    8: ("basic", "[memory]", "W dropped or changed before wready"),
    9: ("basic", "[tb]", "irq_o is 1 while rst_ni is low"),
    10: ("basic", "[tb]", "the run stopped before the end command"),
    11: ("basic", "[prior source]", "s_axis_prior tready is 1 while rst_ni is low"),
    12: ("prior_reset", "[prior source]", "s_axis_prior tready is 1 in the first cycle after reset"),
    13: ("prior_reset", "[prior source]", "took the beat of the first cycle after reset on the edge"),
}
# The stand-in's own wait states, refused once the master is told to expect none
WAIT_STATE_RUN = ("basic", "[apb]", "wait state on")
RANDOM_SEEDS = [1, 2, 3]


def run(command, log, timeout=300):
    # A time-out counts as a failed command, with whatever output it left
    try:
        result = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, text=True, errors="replace",
                                timeout=timeout)
        code, output = result.returncode, result.stdout
    except subprocess.TimeoutExpired as expired:
        output = expired.stdout or ""
        if isinstance(output, bytes):
            output = output.decode(errors="replace")
        code, output = -1, output + f"\ntimed out after {timeout} s\n"
    log.write_text(output)
    return code, output


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", default="build/tb/selftest")
    args = parser.parse_args()
    build = ROOT / args.build
    build.mkdir(parents=True, exist_ok=True)

    # Write the cases and build the testbench around the stand-in block
    subprocess.run([sys.executable, str(ROOT / "dv/tb/make_selftest_cases.py"),
                    "--out", str(build / "cases")], cwd=ROOT, check=True)
    print("building the testbench with the stand-in block", flush=True)
    code, output = run(["verilator", "--binary", "--timing", "--assert", "-Wno-fatal",
                        "--timescale", "1ns/1ps", "--x-initial", "unique", "-DKUR_TB_STUB",
                        "--top-module", "kur_tb", "-f", "dv/tb/tb_stub.f",
                        "-Mdir", str(build / "obj"), "-o", "kur_tb_stub"],
                       build / "build.log", timeout=1800)
    if code != 0:
        print(output)
        print("0 passed, 1 failed")
        return 1
    binary = str(build / "obj" / "kur_tb_stub")

    runs = []
    for name in GOOD:
        runs.append((name, [f"+case={build / 'cases' / name}"], None))
        for seed in RANDOM_SEEDS:
            runs.append((f"{name}_random{seed}", [f"+case={build / 'cases' / name}",
                                                 "+verilator+rand+reset+2",
                                                 f"+verilator+seed+{seed}"], None))
    for name, source in BAD.items():
        expected = source if isinstance(source, tuple) else (source, "")
        runs.append((name, [f"+case={build / 'cases' / name}"], expected))
    for fault, (case, source, text) in FAULTS.items():
        runs.append((f"fault{fault}", [f"+case={build / 'cases' / case}",
                                       f"+stub_fault={fault}"], (source, text)))

    case, source, text = WAIT_STATE_RUN
    runs.append(("wait_states", [f"+case={build / 'cases' / case}", "+apb_no_wait_after=4"],
                 (source, text)))

    passed = failed = 0
    for name, plusargs, source in runs:
        code, output = run([binary] + plusargs, build / f"{name}.log")
        summaries = SUMMARY.findall(output)
        if source is None:
            good = code == 0 and summaries and summaries[-1][1] == "0"
            verdict = "ok" if good else f"FAILED (exit {code})"
        else:
            errors = [line for line in output.splitlines() if line.startswith("ERROR")]
            # A failing run must still end with its tally for the regression runner
            good = (code != 0 and errors and errors[0].startswith(f"ERROR: {source[0]}") and
                    source[1] in errors[0] and summaries and summaries[-1][1] != "0")
            verdict = "ok, failed as it must" if good else f"FAILED (exit {code}, {errors[:1]})"
        print(f"{name}: {verdict}", flush=True)
        if good:
            passed += 1
        else:
            failed += 1
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
