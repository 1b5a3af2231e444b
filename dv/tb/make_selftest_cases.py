#!/usr/bin/env python3
"""Write the case folders that test the testbench against its stand-in block.

The stand-in block (kur_tb_stub_top) copies memory words over AXI when its
control register is written and loops every 512-bit ingress beat back as two
256-bit egress beats, or, once its loop select register is set, every
256-bit a priori beat as one egress beat, after a beat with the marker tag
when it carries a start marker.
The expected files below follow from that behavior alone. Cases whose name
starts with fail_ must make the testbench fail.
"""

import argparse
import os
import random

STATUS = 0x040
CONTROL = 0x044
SOURCE_LOW = 0x048
SOURCE_HIGH = 0x04C
TARGET_LOW = 0x050
TARGET_HIGH = 0x054
COUNT = 0x058
LOOP_SELECT = 0x05C
WORD_BYTES = 32
MASK256 = (1 << 256) - 1


class Case:
    def __init__(self, name, seed):
        self.name = name
        self.rng = random.Random(seed)
        self.config = [f"seed {seed}", "rd_latency 1 24", "wr_latency 1 12",
                       "ingress_gap_pct 25", "prior_gap_pct 30", "egress_stall_pct 35",
                       "timeout_cycles 200000"]
        self.memory = {}
        self.errors = []
        self.script = []
        self.ingress = []
        self.prior = []
        self.egress = []
        self.expect = []
        self.notes = []

    def word(self):
        return self.rng.getrandbits(256)

    def copy(self, source, target, count, target_before=None, skip_write=None):
        """Fill source words, script a copy and expect the target words."""
        for index in range(count):
            self.memory[source + index * WORD_BYTES] = self.word()
        self.script += [
            f"write {SOURCE_LOW:03x} {source & 0xFFFFFFFF:08x}",
            f"write {SOURCE_HIGH:03x} {source >> 32:08x}",
            f"write {TARGET_LOW:03x} {target & 0xFFFFFFFF:08x}",
            f"write {TARGET_HIGH:03x} {target >> 32:08x}",
            f"write {COUNT:03x} {count:08x}",
            f"write {CONTROL:03x} 00000001",
        ]
        for index in range(count):
            address = target + index * WORD_BYTES
            data = self.memory[source + index * WORD_BYTES]
            if skip_write and skip_write(address):
                data = self.memory.get(address, 0)
            self.expect.append((address, data, MASK256))

    def frame(self, tag, beats, gap_every=0):
        """One ingress frame and the egress beats the loopback makes of it."""
        for index in range(beats):
            data = self.rng.getrandbits(512)
            start = index == 0
            last = index == beats - 1
            user = (0x100 if start else 0) | (tag & 0xFF)
            self.ingress.append(f"{user:03x} {int(last)} {data:0128x}")
            if gap_every and index % gap_every == gap_every - 1:
                self.ingress.append(f"gap {self.rng.randint(1, 20)}")
            low = data & MASK256
            high = data >> 256
            self.egress.append(f"{int(start)} 0 ffffffff {low:064x}")
            keep = 0x0000FFFF if last else 0xFFFFFFFF
            self.egress.append(f"0 {int(last)} {keep:08x} {high:064x}")

    def prior_frame(self, tag, beats, gap_every=0):
        """One a priori frame and the egress beats the loopback makes of it."""
        for index in range(beats):
            data = self.rng.getrandbits(256)
            start = index == 0
            last = index == beats - 1
            user = (0x100 | (tag & 0xFF)) if start else 0
            self.prior.append(f"{user:03x} {int(last)} {data:064x}")
            if gap_every and index % gap_every == gap_every - 1:
                self.prior.append(f"gap {self.rng.randint(1, 30)}")
            if start:
                self.egress.append(f"1 0 ffffffff {tag & 0xFF:064x}")
            self.egress.append(f"0 {int(last)} ffffffff {data:064x}")

    def write(self, root):
        folder = os.path.join(root, self.name)
        os.makedirs(folder, exist_ok=True)

        def put(name, lines):
            with open(os.path.join(folder, name), "w") as handle:
                for line in lines:
                    handle.write(line + "\n")

        put("config.txt", self.config)
        put("memory.txt", [f"{a:016x} {d:064x}" for a, d in sorted(self.memory.items())])
        put("axi_errors.txt", ["# kind low high resp"] + self.errors)
        put("script.txt", self.script)
        put("ingress.txt", self.ingress)
        put("prior.txt", self.prior)
        put("egress.txt", self.egress)
        put("expect_memory.txt", [f"{a:016x} {d:064x} {m:064x}" for a, d, m in self.expect])
        put("notes.txt", self.notes)


def basic(root):
    case = Case("basic", 11)
    case.notes.append("Registers, a copy across a 4 KB boundary, and 40 looped-back beats.")
    case.config.append("rate_check loopback 40 40")
    case.config.append("axi_stall_pct 30")
    for index in range(16):
        value = case.rng.getrandbits(32)
        case.script.append(f"write {index * 4:03x} {value:08x}")
        case.script.append(f"read {index * 4:03x} {value:08x} ffffffff")
    case.script.append("read 004 00000000 00000000")
    case.script.append("stream_start")
    case.copy(0x1F80, 0x2_0000_0FA0, 40)
    case.script += ["wait_irq 5000", f"read {STATUS:03x} 00000001 00000003",
                    f"write {STATUS:03x} 00000001", f"poll {STATUS:03x} 00000000 00000001 100",
                    "check_memory"]
    case.frame(1, 12, gap_every=5)
    case.frame(2, 8)
    case.frame(3, 20, gap_every=7)
    case.script += ["drain 20000", "wait 50", "end"]
    case.write(root)


def errors(root):
    case = Case("errors", 12)
    case.notes.append("A read error on the copy source and a write error on part of the target.")
    case.errors.append(f"R {0x8000 + 5 * WORD_BYTES:016x} {0x8000 + 5 * WORD_BYTES:016x} 2")
    target = 0x9000
    for index in range(8):
        case.memory[target + index * WORD_BYTES] = case.word()
    low = target + 4 * WORD_BYTES
    high = target + 7 * WORD_BYTES + 31
    case.errors.append(f"W {low:016x} {high:016x} 3")
    case.copy(0x8000, target, 8, skip_write=lambda a: low <= a <= high)
    case.script += ["wait_irq 5000", f"read {STATUS:03x} 00000003 00000003", "check_memory",
                    "end"]
    case.write(root)


def reset(root):
    case = Case("reset", 13)
    case.notes.append("Reset with reads outstanding and the stream running, then an access in "
                      "the first cycle after reset.")
    case.config[1] = "rd_latency 30 60"
    case.frame(1, 60)
    case.ingress.append("reset")
    case.egress.append("reset")
    for index in range(64):
        case.memory[0x4000 + index * WORD_BYTES] = case.word()
    case.script += [
        f"write {SOURCE_LOW:03x} 00004000", f"write {SOURCE_HIGH:03x} 00000000",
        f"write {TARGET_LOW:03x} 00006000", f"write {TARGET_HIGH:03x} 00000000",
        f"write {COUNT:03x} 00000040", f"write {CONTROL:03x} 00000001", "stream_start",
        "wait 40", "reset 3", "write 008 12345678", "read 008 12345678 ffffffff",
        f"read {STATUS:03x} 00000000 00000003"]
    case.frame(2, 10)
    case.script.append("stream_start")
    case.copy(0x5000, 0x7000, 20)
    case.script += ["wait_irq 5000", "drain 20000", "check_memory", "end"]
    case.write(root)


def wildcard(root):
    case = Case("wildcard", 14)
    case.notes.append("Egress groups of 'any N' and 'any MIN MAX'.")
    case.frame(5, 6)
    case.frame(6, 4)
    first = case.egress[:12]
    second = case.egress[12:]
    # Frame of 12 beats: exact first beat, a range group closed by the tlast beat
    case.egress = [first[0], "any 3 20", first[11]]
    # Frame of 8 beats: exact first beat, six free beats, exact last beat
    case.egress += [second[0], "any 6", second[7]]
    case.script += ["stream_start", "drain 20000", "end"]
    case.write(root)


def record_word(code, emitted):
    """Completion record word with only the code and emitted fields set."""
    return (code << 48) | (emitted << 96)


def frame_pair(root, name, seed, note, frame_beats, groups, emitted, base, extra_checks=()):
    """Two looped-back frames, each taken by an 'any_frame' group and checked
    against its completion record."""
    case = Case(name, seed)
    case.notes.append(note)
    for tag, beats in frame_beats:
        case.frame(tag, beats)

    # The loopback sets TUSER on a frame's first beat, so that beat is exact
    second_start = 2 * frame_beats[0][1]
    case.egress = [case.egress[0], f"any_frame {groups[0]}",
                   case.egress[second_start], f"any_frame {groups[1]}"]

    case.memory[0x9000] = record_word(0, emitted[0])
    case.memory[0x9020] = record_word(0, emitted[1])
    case.script += ["stream_start", "drain 20000", f"check_frame 9000 {base} 1 8",
                    f"check_frame 9020 {base} 1 8", *extra_checks, "end"]
    case.write(root)


def frames(root):
    frame_pair(root, "frames", 21,
               "Frames taken whole by 'any_frame' groups, each checked against a "
               "completion record in memory by check_frame.",
               frame_beats=[(10, 6), (11, 4)], groups=["3 20", "7 7"], emitted=[12, 8], base=1)


def fail_frame_code(root):
    case = Case("fail_frame_code", 22)
    case.notes.append("Must fail: the frame closes on a data beat but the record holds code 8.")
    case.frame(12, 3)
    case.egress = [case.egress[0], "any_frame 1 6"]
    case.memory[0x9000] = record_word(8, 6)
    case.script += ["stream_start", "drain 20000", "check_frame 9000 0 1 8", "end"]
    case.write(root)


def fail_frame_spread(root):
    frame_pair(root, "fail_frame_spread", 25,
               "Must fail: both checked frames hold data beats, so the spread check finds "
               "no frame closed without them.",
               frame_beats=[(14, 3), (15, 2)], groups=["1 6", "1 6"], emitted=[5, 3], base=0,
               extra_checks=["check_frame_spread"])


def fail_frame_short(root):
    case = Case("fail_frame_short", 23)
    case.notes.append("Must fail: the frame closes before the group's minimum beat count.")
    case.frame(13, 3)
    case.egress = [case.egress[0], "any_frame 7 9"]
    case.script += ["stream_start", "drain 20000", "end"]
    case.write(root)


def fail_data(root):
    case = Case("fail_data", 15)
    case.notes.append("Must fail: one egress byte differs.")
    case.frame(7, 4)
    line = case.egress[3].split()
    data = int(line[3], 16) ^ (1 << 40)
    case.egress[3] = f"{line[0]} {line[1]} {line[2]} {data:064x}"
    case.script += ["stream_start", "drain 20000", "end"]
    case.write(root)


def fail_memory(root):
    case = Case("fail_memory", 16)
    case.notes.append("Must fail: one expected memory bit differs.")
    case.copy(0x1000, 0x3000, 4)
    address, data, mask = case.expect[2]
    case.expect[2] = (address, data ^ 1, mask)
    case.script += ["wait_irq 5000", "check_memory", "end"]
    case.write(root)


def fail_watchdog(root):
    case = Case("fail_watchdog", 17)
    case.notes.append("Must fail: the watchdog expires during a long wait.")
    case.config[-1] = "timeout_cycles 500"
    case.script += ["wait 1000", "end"]
    case.write(root)


def fail_drain(root):
    case = Case("fail_drain", 18)
    case.notes.append("Must fail: one more egress beat is expected than the loopback makes.")
    case.frame(8, 3)
    case.egress.append("0 0 ffffffff " + "0" * 64)
    case.script += ["stream_start", "drain 2000", "end"]
    case.write(root)


def fail_rate(root):
    case = Case("fail_rate", 19)
    case.notes.append("Must fail: the rate limit is below what the loopback can reach.")
    case.config.append("rate_check loopback 1.5 10")
    case.frame(9, 10)
    case.script += ["stream_start", "drain 20000", "end"]
    case.write(root)


def fail_parse(root):
    case = Case("fail_parse", 20)
    case.notes.append("Must fail: an unknown script command.")
    case.script += ["jump 10", "end"]
    case.write(root)


def prior(root):
    case = Case("prior", 24)
    case.notes.append("An ingress frame while the a priori port is closed, then a priori frames "
                      "with gaps once the loop select register opens it.")
    case.frame(3, 10)
    ingress_beats = len(case.egress)
    case.prior_frame(0x40, 9, gap_every=4)
    case.prior_frame(0xC1, 1)
    case.prior_frame(0x02, 30, gap_every=11)
    prior_beats = len(case.prior) - sum(line.startswith("gap") for line in case.prior)
    case.script += ["stream_start", "prior_start", f"wait_egress {ingress_beats} 20000", "wait 100",
                    "check_prior 0", f"write {LOOP_SELECT:03x} 00000001",
                    f"read {LOOP_SELECT:03x} 00000001 ffffffff", "wait_prior 5 5000", "drain 20000",
                    f"check_prior {prior_beats}", "wait 50", "end"]
    case.write(root)


def prior_reset(root):
    case = Case("prior_reset", 25)
    case.notes.append("Reset in the middle of an a priori frame, then the next frame offered from "
                      "the first cycle after reset while the port is still closed.")
    case.prior_frame(0x11, 60)
    case.prior.append("reset")
    case.egress.append("reset")
    case.prior_frame(0x12, 12, gap_every=5)
    case.script += [f"write {LOOP_SELECT:03x} 00000001", "prior_start", "wait_prior 12 5000",
                    "reset 3", "prior_start at_once", "wait 30", "check_prior 0",
                    f"write {LOOP_SELECT:03x} 00000001", "drain 20000", "check_prior 12", "end"]
    case.write(root)


def fail_prior_data(root):
    case = Case("fail_prior_data", 26)
    case.notes.append("Must fail: one byte of a looped-back a priori beat differs.")
    case.prior_frame(0x21, 5)
    line = case.egress[3].split()
    data = int(line[3], 16) ^ (1 << 250)
    case.egress[3] = f"{line[0]} {line[1]} {line[2]} {data:064x}"
    case.script += [f"write {LOOP_SELECT:03x} 00000001", "prior_start", "drain 20000", "end"]
    case.write(root)


def fail_prior_count(root):
    case = Case("fail_prior_count", 27)
    case.notes.append("Must fail: check_prior expects one beat more than the source sent.")
    case.prior_frame(0x22, 5)
    case.script += [f"write {LOOP_SELECT:03x} 00000001", "prior_start", "drain 20000", "check_prior 6",
                    "end"]
    case.write(root)


def fail_prior_parse(root):
    case = Case("fail_prior_parse", 28)
    case.notes.append("Must fail: an a priori beat with the 128 data digits of an ingress beat.")
    case.prior.append("100 1 " + "0" * 128)
    case.script += ["end"]
    case.write(root)


def fail_prior_first_gap(root):
    case = Case("fail_prior_first_gap", 29)
    case.notes.append("Must fail: a start at once after reset whose next item is a gap, so no beat "
                      "comes in the first cycle.")
    case.prior_frame(0x23, 4)
    case.prior.append("reset")
    case.egress.append("reset")
    case.prior.append("gap 5")
    case.prior_frame(0x24, 4)
    case.script += [f"write {LOOP_SELECT:03x} 00000001", "prior_start", "wait_prior 4 5000",
                    "reset 3", "prior_start at_once", "wait 30", "end"]
    case.write(root)


def fail_prior_first_untaken(root):
    case = Case("fail_prior_first_untaken", 30)
    case.notes.append("Must fail: the beat offered in the first cycle after reset is never taken, "
                      "because the loop select register stays clear.")
    case.prior_frame(0x24, 4)
    case.egress = []
    case.script += ["reset 3", "prior_start at_once", "wait 30", "check_prior 0", "end"]
    case.write(root)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default="build/tb/selftest")
    root = parser.parse_args().out
    for make in (basic, errors, reset, wildcard, frames, prior, prior_reset, fail_data, fail_memory,
                 fail_watchdog, fail_drain, fail_rate, fail_parse, fail_frame_code, fail_frame_short,
                 fail_frame_spread,
                 fail_prior_data, fail_prior_count, fail_prior_parse, fail_prior_first_gap,
                 fail_prior_first_untaken):
        make(root)
        print(f"wrote {os.path.join(root, make.__name__)}")


if __name__ == "__main__":
    main()
