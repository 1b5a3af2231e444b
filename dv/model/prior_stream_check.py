#!/usr/bin/env python3
# Prior stream and flag checks of the job model

import argparse
import os
import subprocess
import sys
import tempfile
import time
from types import SimpleNamespace

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from kurmodel import descriptor as dsc  # noqa: E402
from kurmodel import registers as reg  # noqa: E402
from kurmodel import stream  # noqa: E402
from kurmodel.system import MemoryImage, PivotError, Subsystem, decode_descriptor  # noqa: E402

ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))

RING = 0x1000
CHANNELS = 0x100000
PIVOT_MARK = 0x7FFF


class RecordingDatapath:
    """Stands in for the datapath and records what each detect call gets.

    A channel whose entry h[0][0] has I = PIVOT_MARK fails its pivot.
    """

    def __init__(self):
        self.calls = []

    def preprocess(self, desc, h):
        if int(h[0][0].real) == PIVOT_MARK:
            raise PivotError("marked channel")
        return SimpleNamespace(block_exp=0)

    def detect(self, context, desc, y, cap, prior_llrs=None, posterior=False):
        self.calls.append((prior_llrs, posterior))
        return bytes(desc.bits_per_vector()), 1, False

    def precode(self, context, desc, s):
        return [0] * desc.antennas, 0


class Bench:
    """Descriptors, channels and both streams of a run of jobs."""

    def __init__(self, first_seq=0):
        self.memory = MemoryImage()
        self.datapath = RecordingDatapath()
        self.model = Subsystem(self.memory, self.datapath)
        self.model.seq = first_seq
        self.ingress = []
        self.prior = []
        self.cursor = 0
        self.prior_cursor = 0
        self.slots = 0
        self.channel_pointer = CHANNELS

    def job(self, pivot_channels=(), read_error_channel=None, **fields):
        """Write a descriptor and its channels; return its address."""
        desc = dsc.Descriptor(**fields)
        desc.chan_base = self.channel_pointer
        desc.chan_stride = 32 * desc.antennas
        channels = max(desc.channels(), 1) if desc.group else 1
        for index in range(channels):
            word = PIVOT_MARK if index in pivot_channels else 1
            self.memory.write_bytes(desc.chan_base + index * desc.chan_stride,
                                    word.to_bytes(4, "little") + bytes(32 * desc.antennas - 4))
        if read_error_channel is not None:
            low = desc.chan_base + read_error_channel * desc.chan_stride
            self.memory.add_error("R", low, low + 31)
        self.channel_pointer += 4096 * (channels + 1)
        address = RING + 64 * self.slots
        self.slots += 1
        self.memory.write_bytes(address, desc.pack())
        return address, desc

    def frame(self, desc, seq, fault=None, position=0):
        samples = [[0] * desc.antennas for _ in range(desc.vectors)]
        self.ingress += stream.build_frame(desc, seq, samples, fault, position)

    def prior_frame(self, desc, seq, fault=None, position=0, filler=0):
        values = prior_values(desc, seq)
        self.prior += stream.build_prior_frame(desc, seq, values, fault, position, filler)
        return values

    def run(self, address, abort_at=None):
        result, self.cursor = self.model.run_job(address, self.ingress, self.cursor, abort_at, self.prior,
                                                 self.prior_cursor)
        self.prior_cursor = result.prior_cursor
        calls = self.datapath.calls
        self.datapath.calls = []
        return result, calls


def prior_values(desc, seq):
    """Distinct signed LLRs per job and vector, -128 on the first byte of vector 1."""
    width = desc.bits_per_vector()
    values = []
    for vector in range(desc.vectors):
        row = [((seq * 37 + vector * 11 + index * 3) % 255) - 127 for index in range(width)]
        if vector == 1:
            row[0] = -128
        values.append(row)
    return values


class Checker:
    def __init__(self):
        self.passed = 0
        self.failed = []

    def expect(self, name, got, want):
        if got == want:
            self.passed += 1
            print(f"  pass  {name}", flush=True)
        else:
            self.failed.append(name)
            print(f"  FAIL  {name}: got {got!r}, expected {want!r}", flush=True)

    def raises(self, name, action):
        try:
            action()
        except ValueError as error:
            self.passed += 1
            print(f"  pass  {name} ({error})", flush=True)
            return
        self.failed.append(name)
        print(f"  FAIL  {name}: no error raised", flush=True)


def outcome(result):
    completion = result.completion
    return completion.code, completion.fault, completion.emitted


def record_flags(result):
    return result.completion.pack()[7]


# Descriptor and record flags
def check_flags(check):
    print("descriptor flags", flush=True)
    for value in range(256):
        desc = dsc.Descriptor()
        raw = bytearray(desc.pack())
        raw[2] = value
        decoded = decode_descriptor(bytes(raw))
        if decoded.pack()[2] != value:
            check.expect(f"flags {value:#04x} survive decode and pack", decoded.pack()[2], value)
            break
    else:
        check.expect("every flags byte survives decode and pack", True, True)

    # Legal and malformed flag combinations, as (flags, malformed)
    cases = [
        (0x00, False), (0x01, False), (0x02, False), (0x06, False),
        (0x03, True), (0x07, True), (0x04, True), (0x05, True),
        (0x08, True), (0x0A, True), (0x80, True), (0xF8, True),
    ]
    for value, malformed in cases:
        raw = bytearray(dsc.Descriptor().pack())
        raw[2] = value
        desc = decode_descriptor(bytes(raw))
        check.expect(f"flags {value:#04x}: prior {bool(value & 2)}, posterior {bool(value & 4)}",
                     (desc.prior, desc.posterior), (bool(value & 2), bool(value & 4)))
        check.expect(f"flags {value:#04x} {'malformed' if malformed else 'legal'}",
                     bool(dsc.malformed_reasons(desc)), malformed)

    check.expect("codes 9 to 11 and their names",
                 [(code, dsc.CODE_NAMES[code]) for code in (9, 10, 11)],
                 [(dsc.CODE_PRIOR_TAG, "prior tag"), (dsc.CODE_PRIOR_SHORT, "prior short"),
                  (dsc.CODE_PRIOR_LONG, "prior long")])
    check.expect("register model flag bits", (reg.DESC_FLAG_PRIOR, reg.DESC_FLAG_POSTERIOR, reg.CPL_FLAG_PRIOR,
                                               reg.CPL_FLAG_POSTERIOR), (2, 4, 2, 4))

    # Record flags: legal jobs copy bits 2:0, a job without a readable descriptor reports 0
    bench = Bench()
    for flags in (0x00, 0x02, 0x06):
        address, desc = bench.job(direction=0, prior=bool(flags & 2), posterior=bool(flags & 4), vectors=2, group=2)
        seq = bench.model.seq
        bench.frame(desc, seq)
        if desc.prior:
            bench.prior_frame(desc, seq)
        result, _ = bench.run(address)
        check.expect(f"uplink job with flags {flags:#04x}: code 0, record flags {flags:#04x}",
                     (result.completion.code, record_flags(result)), (0, flags))
    address, desc = bench.job(direction=1, vectors=2, group=2)
    bench.frame(desc, bench.model.seq)
    result, _ = bench.run(address)
    check.expect("plain downlink job: code 0, record flags 0x01", (result.completion.code, record_flags(result)),
                 (0, 0x01))
    address, desc = bench.job(direction=0, prior=True, posterior=True, vectors=2, group=2)
    bench.memory.add_error("R", address, address + 31)
    result, _ = bench.run(address)
    check.expect("descriptor read error with prior and posterior: code 2, record flags 0",
                 (result.completion.code, record_flags(result)), (2, 0))

    # Malformed jobs: the flagged ones copy both bits
    for direction, prior, posterior, flags in ((1, True, False, 0x03), (1, True, True, 0x07), (0, False, True, 0x00),
                                               (1, False, True, 0x01)):
        bench = Bench()
        address, desc = bench.job(direction=direction, prior=prior, posterior=posterior, vectors=2, group=2)
        result, _ = bench.run(address)
        check.expect(f"malformed flags {desc.flags_field():#04x}: code 1, record flags {flags:#04x} "
                     "(posterior copied only beside prior)",
                     (result.completion.code, record_flags(result)), (1, flags))


# Layout of the prior beats
def check_layout(check):
    print("prior beat layout", flush=True)
    desc = dsc.Descriptor(layers=6, mods=[dsc.QAM64] * 8, base_budget=16, vectors=3, group=3)
    width = desc.bits_per_vector()
    values = prior_values(desc, 5)
    beats = stream.build_prior_frame(desc, 5, values, filler=0x80)
    check.expect("B = 36: two beats a vector, six in the frame", (width, len(beats)), (36, 6))
    placed = all(beats[2 * v + i // 32].data[i % 32] == values[v][i] & 0xFF for v in range(3) for i in range(width))
    check.expect("byte i of a vector in beat i div 32, byte i mod 32", placed, True)
    check.expect("filler above B", beats[1].data[width - 32:], bytes([0x80]) * (64 - width))
    check.expect("marker, tag and TLAST", [(b.start, b.tag, b.last) for b in beats],
                 [(True, 5, False)] + [(False, 0, False)] * 4 + [(False, 0, True)])
    frame = stream.take_prior_frame(beats, 0, 5, desc)
    check.expect("taken LLRs are the first B bytes, signed", frame.llrs, values)
    check.expect("A_max: -128 reads as 127, filler ignored",
                 frame.a_max, [max(min(abs(x), 127) for x in row) for row in values])
    check.expect("A_max of vector 1 is 127", frame.a_max[1], 127)
    small = dsc.Descriptor(vectors=2, group=2)
    frame = stream.take_prior_frame(stream.build_prior_frame(small, 0, [[0, 0, 0, 0], [3, -5, 0, 1]], filler=0x80),
                                    0, 0, small)
    check.expect("A_max of an all-zero vector and of max |L_A| 5", frame.a_max, [0, 5])


# Errors of the prior frame in the job model
def flagged(bench, seq=None, fault=None, position=0, prior_fault=None, prior_position=0, abort_at=None,
            prior_frame=True, **fields):
    """Run one flagged uplink job with its ingress and prior frames."""
    fields.setdefault("vectors", 4)
    fields.setdefault("group", 2)
    address, desc = bench.job(prior=True, **fields)
    seq = bench.model.seq if seq is None else seq
    bench.frame(desc, seq, fault, position)
    values = bench.prior_frame(desc, seq, prior_fault, prior_position) if prior_frame else None
    result, calls = bench.run(address, abort_at)
    return result, calls, values


def check_errors(check):
    print("prior frame errors", flush=True)
    wide = {"layers": 8, "mods": [dsc.QAM256] * 8, "base_budget": 16}

    # Whole frame
    bench = Bench()
    result, calls, values = flagged(bench, posterior=True)
    check.expect("whole frame: code 0, emitted 4", outcome(result), (0, 0, 4))
    check.expect("detect gets each vector's LLRs and posterior", calls, [(row, True) for row in values])
    check.expect("the frame is consumed", bench.prior_cursor, len(bench.prior))

    # Prior tag: a later job's marker
    bench = Bench()
    address, desc = bench.job(prior=True, vectors=4, group=2)
    bench.frame(desc, 0)
    bench.prior_frame(desc, 1)
    result, calls = bench.run(address)
    check.expect("later job's marker: prior tag, stop 0, nothing admitted", (outcome(result), len(calls)),
                 ((9, 0, 0), 0))
    check.expect("the marker is left in place", bench.prior_cursor, 0)
    address, desc = bench.job(prior=True, vectors=4, group=2)
    bench.frame(desc, 1)
    result, calls = bench.run(address)
    check.expect("the next job takes that frame", (outcome(result), calls[0][0]), ((0, 0, 4), prior_values(desc, 1)[0]))

    # Prior short at a vector's last beat, inside a vector, by a marker
    bench = Bench()
    result, calls, _ = flagged(bench, prior_fault="early_tlast", prior_position=5, **wide)
    check.expect("TLAST on the last beat of vector 2: prior short, stop 3", (outcome(result), len(calls)),
                 ((10, 3, 3), 3))
    bench = Bench()
    result, calls, _ = flagged(bench, prior_fault="early_tlast", prior_position=4, **wide)
    check.expect("TLAST on the first beat of vector 2: prior short, stop 2", (outcome(result), len(calls)),
                 ((10, 2, 2), 2))
    bench = Bench()
    result, calls, _ = flagged(bench, prior_fault="tlast_inside", prior_position=3, **wide)
    check.expect("TLAST inside the frame on the last beat of vector 1: stop 2", outcome(result), (10, 2, 2))
    check.expect("(a frame of four vectors of B = 64 is eight beats)", len(bench.prior), 8)
    bench = Bench()
    result, calls, _ = flagged(bench, prior_fault="marker_inside", prior_position=3, **wide)
    check.expect("marker on the second beat of vector 1: prior short, stop 1", outcome(result), (10, 1, 1))
    check.expect("that marker is left in place", (bench.prior_cursor, bench.prior[bench.prior_cursor].start), (3, True))
    result, calls, values = flagged(bench, **wide)
    check.expect("the next job drops the rest and takes its own frame", (outcome(result), calls[0][0]),
                 ((0, 0, 4), values[0]))

    # Prior long, then the next job drops the extra beats
    bench = Bench()
    result, calls, _ = flagged(bench, prior_fault="lost_tlast")
    check.expect("no TLAST on the last beat: prior long, stop 4, every vector admitted", (outcome(result), len(calls)),
                 ((11, 4, 4), 4))
    bench = Bench()
    result, calls, _ = flagged(bench, prior_fault="long", prior_position=2)
    check.expect("two beats past the last one: prior long, stop 4", outcome(result), (11, 4, 4))
    check.expect("the job stops after its last beat", bench.prior_cursor, 4)
    result, calls, values = flagged(bench)
    check.expect("the next job drops the extra beats and takes its own frame", (outcome(result), calls[0][0]),
                 ((0, 0, 4), values[0]))

    # A smaller stop of another error wins, and admission stops below it
    bench = Bench()
    result, calls, _ = flagged(bench, fault="early_tlast", position=0, prior_fault="early_tlast", prior_position=2)
    check.expect("stream short at 1 before prior short at 3: code 6, one vector admitted",
                 (outcome(result), len(calls)), ((6, 1, 1), 1))
    check.expect("the job stops taking prior beats after vector 0", bench.prior_cursor, 1)
    bench = Bench()
    result, calls, _ = flagged(bench, prior_fault="early_tlast", prior_position=1, read_error_channel=1)
    check.expect("prior short at 2 ties with channel 1 read error: code 3, fault 1", outcome(result), (3, 1, 2))
    bench = Bench()
    result, calls, _ = flagged(bench, prior_fault="early_tlast", prior_position=0, read_error_channel=1)
    check.expect("prior short at 1 before channel 1 at 2: code 10", outcome(result), (10, 1, 1))


def check_ties(check):
    print("ties of apriori.md", flush=True)

    # Prior tag at 0
    for label, options, want in (
        ("channel 0 read error", {"read_error_channel": 0}, (3, 0, 0)),
        ("channel 0 pivot", {"pivot_channels": (0,)}, (4, 0, 0)),
        ("stream tag", {"fault": "wrong_tag", "position": 1}, (5, 0, 0)),
        ("stream short at 0", {"fault": "tlast_inside", "position": 0}, (6, 0, 0)),
    ):
        bench = Bench()
        address, desc = bench.job(prior=True, vectors=4, group=2, antennas=32,
                                  **{k: v for k, v in options.items() if k in ("read_error_channel", "pivot_channels")})
        bench.frame(desc, 0, options.get("fault"), options.get("position", 0))
        bench.prior_frame(desc, 1)
        result, calls = bench.run(address)
        check.expect(f"prior tag (9) with {label}: code {want[0]}", (outcome(result), len(calls)), (want, 0))

    # Prior short with channel c, stream short at the same count, abort
    wide = {"layers": 8, "mods": [dsc.QAM256] * 8, "base_budget": 16}
    for label, options, want in (
        ("channel 1 read error", {"read_error_channel": 1}, (3, 1, 2)),
        ("channel 1 pivot", {"pivot_channels": (1,)}, (4, 1, 2)),
        ("stream short at 2", {"fault": "early_tlast", "position": 1}, (6, 2, 2)),
        ("abort at 2", {"abort_at": 2}, (8, 0, 2)),
    ):
        bench = Bench()
        result, calls, _ = flagged(bench, prior_fault="early_tlast", prior_position=3, **wide, **options)
        check.expect(f"prior short (10) at 2 with {label}: code {want[0]}", (outcome(result), len(calls)), (want, 2))

    # Prior long with stream long
    bench = Bench()
    result, calls, _ = flagged(bench, fault="lost_tlast", prior_fault="lost_tlast")
    check.expect("prior long (11) with stream long (7): code 7, stop 4", outcome(result), (7, 4, 4))


def check_drops(check):
    print("drops, wrap and jobs stopped early", flush=True)

    # A plain job drops a stale frame, its own (d = 0) and leftovers, and stops at a later job's marker
    bench = Bench(first_seq=10)
    plain_address, plain = bench.job(vectors=2, group=2)
    bench.frame(plain, 10)
    bench.prior += [stream.PriorBeat(data=bytes(32)), stream.PriorBeat(data=bytes(32), last=True)]
    bench.prior_frame(plain, 3)
    bench.prior_frame(plain, 10)
    kept = len(bench.prior)
    flagged_address, desc = bench.job(prior=True, vectors=2, group=2)
    bench.frame(desc, 11)
    values = bench.prior_frame(desc, 11)
    result, calls = bench.run(plain_address)
    check.expect("plain job: code 0, detect without prior", (outcome(result), calls), ((0, 0, 2), [(None, False)] * 2))
    check.expect("plain job drops leftovers, the stale frame and a d = 0 frame, stops at the next job's marker",
                 bench.prior_cursor, kept)
    result, calls = bench.run(flagged_address)
    check.expect("the flagged job after it gets its own frame", (outcome(result), [c[0] for c in calls]),
                 ((0, 0, 2), values))

    # Distance 127 is an older frame, 128 a later one
    bench = Bench(first_seq=300)
    address, desc = bench.job(prior=True, vectors=2, group=2)
    bench.frame(desc, 300)
    bench.prior_frame(desc, 300 - 127)
    values = bench.prior_frame(desc, 300)
    result, calls = bench.run(address)
    check.expect("d = 127 is dropped and the job takes its own frame", (outcome(result), calls[0][0]),
                 ((0, 0, 2), values[0]))
    bench = Bench(first_seq=300)
    address, desc = bench.job(prior=True, vectors=2, group=2)
    bench.frame(desc, 300)
    bench.prior_frame(desc, 300 - 128)
    bench.prior_frame(desc, 300)
    result, calls = bench.run(address)
    check.expect("d = 128 is a later job's marker: prior tag", outcome(result), (9, 0, 0))
    bench = Bench(first_seq=300)
    address, plain = bench.job(vectors=2, group=2)
    bench.frame(plain, 300)
    bench.prior_frame(plain, 300 - 128)
    result, calls = bench.run(address)
    check.expect("a plain job stops at d = 128 and leaves the marker", (outcome(result), bench.prior_cursor),
                 ((0, 0, 2), 0))

    # Tag wrap past 255: flagged jobs 253 to 258, a plain one among them
    bench = Bench(first_seq=253)
    plans = []
    for seq in range(253, 259):
        address, desc = bench.job(prior=seq != 255, vectors=2, group=1)
        bench.frame(desc, seq)
        values = bench.prior_frame(desc, seq) if seq != 255 else None
        plans.append((seq, address, values))
    for seq, address, values in plans:
        result, calls = bench.run(address)
        want = values if values else [None, None]
        check.expect(f"job seq {seq} (tag {seq & 0xFF:#04x}) completes with its own LLRs",
                     (outcome(result), [c[0] for c in calls]), ((0, 0, 2), want))

    # Flagged jobs malformed or stopped at 0, each followed by a flagged job
    for label, options in (
        ("malformed (prior in downlink)", {"direction": 1}),
        ("malformed (layers 0)", {"layers": 0}),
        ("stopped at 0 by stream tag", {"fault": "wrong_tag", "position": 1}),
        ("stopped at 0 by a channel 0 read error", {"read_error_channel": 0}),
        ("stopped at 0 by a channel 0 pivot", {"pivot_channels": (0,)}),
        ("stopped at 0 by an abort", {"abort_at": 0}),
    ):
        bench = Bench(first_seq=254)
        fields = {k: v for k, v in options.items() if k not in ("fault", "position", "abort_at")}
        address, desc = bench.job(prior=True, vectors=3, group=3, **fields)
        if desc.layers:
            bench.frame(desc, 254, options.get("fault"), options.get("position", 0))
            bench.prior_frame(desc, 254)
        else:
            bench.prior += [stream.PriorBeat(data=bytes(32), start=True, tag=254, last=True)]
        next_address, next_desc = bench.job(prior=True, vectors=3, group=3)
        bench.frame(next_desc, 255)
        values = bench.prior_frame(next_desc, 255)
        result, calls = bench.run(address, options.get("abort_at"))
        check.expect(f"flagged job {label}: nothing taken from the prior port", (len(calls), bench.prior_cursor), (0, 0))
        first_code = result.completion.code
        result, calls = bench.run(next_address)
        check.expect(f"after a flagged job {label} (code {first_code}): the next flagged job drops its frame "
                     "and takes its own", (outcome(result), [c[0] for c in calls]), ((0, 0, 3), values))


def check_stream_end(check):
    print("end of the prior stream", flush=True)
    bench = Bench()
    address, desc = bench.job(prior=True, vectors=2, group=2)
    bench.frame(desc, 0)
    check.raises("flagged job with no prior frame at all would wait forever", lambda: bench.run(address))

    bench = Bench()
    address, desc = bench.job(prior=True, vectors=4, group=2)
    bench.frame(desc, 0)
    bench.prior_frame(desc, 0, "truncated", 2)
    check.raises("flagged job whose prior stream ends after two vectors would wait forever", lambda: bench.run(address))

    bench = Bench()
    address, desc = bench.job(prior=True, vectors=4, group=2, read_error_channel=1)
    bench.frame(desc, 0)
    bench.prior_frame(desc, 0, "truncated", 2)
    result, calls = bench.run(address)
    check.expect("the same with channel 1 failing at 2: code 3, no wait", (outcome(result), len(calls)), ((3, 1, 2), 2))

    bench = Bench()
    address, desc = bench.job(prior=True, vectors=4, group=2, read_error_channel=0)
    bench.frame(desc, 0)
    result, calls = bench.run(address)
    check.expect("no prior frame and channel 0 failing: code 3, no wait", outcome(result), (3, 0, 0))

    bench = Bench()
    address, desc = bench.job(vectors=2, group=2)
    bench.frame(desc, 0)
    bench.prior += [stream.PriorBeat(data=bytes(32))]
    result, calls = bench.run(address)
    check.expect("a plain job never waits for the prior port", (outcome(result), bench.prior_cursor), ((0, 0, 2), 1))


# Case files against a reference revision
def write_cases(source, out, jobs):
    started = time.time()
    run = subprocess.run([sys.executable, os.path.join(source, "dv", "model", "gen_case.py"), "--jobs", str(jobs),
                          "--out", out], capture_output=True, text=True)
    if run.returncode:
        print(run.stdout[-2000:] + run.stderr[-2000:])
        raise RuntimeError(f"gen_case.py of {source} failed")
    return time.time() - started


def check_cases(check, revision, jobs):
    print(f"case files against {revision}", flush=True)
    with tempfile.TemporaryDirectory(prefix="prior_check_") as scratch:
        source = os.path.join(scratch, "reference")
        os.makedirs(source)
        archive = subprocess.run(["git", "-C", ROOT, "archive", revision, "dv/model", "dv/tests/cases"],
                                 capture_output=True, check=True)
        subprocess.run(["tar", "-x", "-C", source], input=archive.stdout, check=True)
        seconds = write_cases(source, os.path.join(scratch, "before"), jobs)
        print(f"  reference cases written in {seconds:.0f} s", flush=True)
        seconds = write_cases(ROOT, os.path.join(scratch, "after"), jobs)
        print(f"  working tree cases written in {seconds:.0f} s", flush=True)
        count = len(os.listdir(os.path.join(scratch, "before")))
        diff = subprocess.run(["diff", "-r", "before", "after"], cwd=scratch, capture_output=True, text=True)
        if diff.returncode:
            print(diff.stdout[:4000])
        check.expect(f"all {count} case folders byte-identical (diff -r)", diff.returncode, 0)


def main():
    parser = argparse.ArgumentParser(description="Check the prior stream, flags and codes of the job model")
    parser.add_argument("--against", help="also write every case at this revision and here and compare them "
                                          "(for example the merge base with main)")
    parser.add_argument("--jobs", type=int, default=2, help="case definitions written side by side")
    args = parser.parse_args()
    started = time.time()
    check = Checker()
    groups = [check_flags, check_layout, check_errors, check_ties, check_drops, check_stream_end]
    if args.against:
        groups.append(lambda c: check_cases(c, args.against, args.jobs))
    else:
        print("case files not compared (no --against revision given)")

    # Run every group, so that a crash in one shows as a failure and the rest still run
    for group in groups:
        try:
            group(check)
        except Exception as error:
            name = getattr(group, "__name__", "case files")
            check.failed.append(f"{name} crashed")
            print(f"  FAIL  {name} crashed: {type(error).__name__}: {error}", flush=True)
    print(f"{check.passed} passed, {len(check.failed)} failed, {time.time() - started:.1f} s")
    for name in check.failed:
        print(f"failed: {name}")
    return 1 if check.failed else 0


if __name__ == "__main__":
    sys.exit(main())
