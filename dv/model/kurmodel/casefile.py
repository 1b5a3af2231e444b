# Case folder writer

import os

WORD_BYTES = 32
INGRESS_LANES = 16
EGRESS_BYTES = 32


def pack_words(values, width):
    """Pack unsigned fields of `width` bits, element 0 in the low bits."""
    mask = (1 << width) - 1
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & mask) << (index * width)
    return word


def pack_bytes(data):
    return int.from_bytes(bytes(data), "little")


class Case:
    """Everything one testbench run reads, collected before writing."""

    def __init__(self, name, seed):
        self.name = name
        self.seed = seed
        self.config = {
            "seed": [seed],
            "rd_latency": [2, 20],
            "wr_latency": [2, 20],
            "ingress_gap_pct": [0],
            "egress_stall_pct": [0],
            "timeout_cycles": [200000],
        }
        self.rate_checks = []
        self.memory = {}
        self.axi_errors = []
        self.script = []
        self.ingress = []
        self.prior = []
        self.egress = []
        self.expect_memory = []
        self.notes = []

    # Memory image
    def write_word(self, address, word):
        if address % WORD_BYTES:
            raise ValueError(f"unaligned memory word at {address:#x}")
        self.memory[address] = word & ((1 << 256) - 1)

    def write_bytes(self, address, data):
        data = bytes(data)
        for offset in range(0, len(data), WORD_BYTES):
            base = address + offset
            chunk = data[offset : offset + WORD_BYTES].ljust(WORD_BYTES, b"\0")
            self.write_word(base, pack_bytes(chunk))

    def axi_error(self, kind, low, high, resp):
        self.axi_errors.append((kind, low, high, resp))

    # Register sequencer
    def apb_write(self, address, data):
        self.script.append(f"write {address:03x} {data & 0xFFFFFFFF:08x}")

    def apb_read(self, address, expect, mask=0xFFFFFFFF):
        self.script.append(f"read {address:03x} {expect & mask:08x} {mask:08x}")

    def apb_write_refused(self, address, data):
        self.script.append(f"write_slverr {address:03x} {data & 0xFFFFFFFF:08x}")

    def apb_read_refused(self, address):
        self.script.append(f"read_slverr {address:03x}")

    def apb_poll(self, address, expect, mask, max_cycles):
        self.script.append(f"poll {address:03x} {expect & mask:08x} {mask:08x} {max_cycles}")

    def command(self, *words):
        self.script.append(" ".join(str(word) for word in words))

    def comment(self, text):
        self.script.append(f"# {text}")

    # Streams
    def ingress_beat(self, lanes, last, start=False, tag=0):
        """One ingress beat from 16 complex lanes (I in bits 15:0, Q above)."""
        words = []
        for lane in list(lanes) + [0] * (INGRESS_LANES - len(lanes)):
            words.append(lane & 0xFFFFFFFF)
        user = (int(start) << 8) | (tag & 0xFF)
        self.ingress.append(("beat", user, int(last), pack_words(words, 32)))

    def ingress_gap(self, cycles):
        self.ingress.append(("gap", cycles))

    def prior_beat(self, data_bytes, last, start=False, tag=0):
        """One a priori beat of 32 LLR bytes, byte 0 in bits 7:0."""
        user = (int(start) << 8) | (tag & 0xFF)
        self.prior.append(("beat", user, int(last), pack_bytes(bytes(data_bytes).ljust(EGRESS_BYTES, b"\0"))))

    def prior_gap(self, cycles):
        self.prior.append(("gap", cycles))

    def egress_beat(self, data_bytes, last, user=0, keep=None):
        data_bytes = bytes(data_bytes)
        if keep is None:
            keep = (1 << len(data_bytes)) - 1
        word = pack_bytes(data_bytes.ljust(EGRESS_BYTES, b"\0"))
        self.egress.append(("beat", int(user), int(last), keep, word))

    def egress_any(self, low, high=None):
        """Beats whose content is free: exactly `low`, or `low` to `high`."""
        self.egress.append(("any", low, low if high is None else high))

    def egress_any_frame(self, low, high):
        """Beats up to and including the frame's closing beat, content free."""
        self.egress.append(("any_frame", low, high))

    def egress_reset_mark(self):
        self.egress.append(("reset",))

    def expect_word(self, address, data, mask):
        self.expect_memory.append((address, data & mask, mask))

    def note(self, text):
        self.notes.append(text)

    # Output
    def write(self, root):
        folder = os.path.join(root, self.name)
        os.makedirs(folder, exist_ok=True)

        def emit(filename, lines):
            with open(os.path.join(folder, filename), "w") as handle:
                for line in lines:
                    handle.write(line + "\n")

        config = [f"{key} {' '.join(str(v) for v in values)}" for key, values in self.config.items()]
        for name, limit, vectors in self.rate_checks:
            if limit is None:
                config.append(f"rate_report {name} {vectors}")
            else:
                config.append(f"rate_check {name} {limit} {vectors}")
        emit("config.txt", config)
        emit("memory.txt", [f"{address:016x} {self.memory[address]:064x}" for address in sorted(self.memory)])
        emit("axi_errors.txt", [f"{kind} {low:016x} {high:016x} {resp:x}" for kind, low, high, resp in self.axi_errors])
        emit("script.txt", self.script)
        ingress = []
        for item in self.ingress:
            if item[0] == "gap":
                ingress.append(f"gap {item[1]}")
            elif item[0] == "reset":
                ingress.append("reset")
            else:
                ingress.append(f"{item[1]:03x} {item[2]} {item[3]:0128x}")
        emit("ingress.txt", ingress)
        # Only a case with a priori beats has prior.txt, so plain cases keep their files
        if self.prior:
            prior = []
            for item in self.prior:
                if item[0] == "gap":
                    prior.append(f"gap {item[1]}")
                elif item[0] == "reset":
                    prior.append("reset")
                else:
                    prior.append(f"{item[1]:03x} {item[2]} {item[3]:064x}")
            emit("prior.txt", prior)
        elif os.path.exists(os.path.join(folder, "prior.txt")):
            os.remove(os.path.join(folder, "prior.txt"))
        egress = []
        for item in self.egress:
            if item[0] == "any":
                egress.append(f"any {item[1]}" if item[1] == item[2] else f"any {item[1]} {item[2]}")
            elif item[0] == "any_frame":
                egress.append(f"any_frame {item[1]} {item[2]}")
            elif item[0] == "reset":
                egress.append("reset")
            else:
                egress.append(f"{item[1]} {item[2]} {item[3]:08x} {item[4]:064x}")
        emit("egress.txt", egress)
        emit("expect_memory.txt", [f"{a:016x} {d:064x} {m:064x}" for a, d, m in self.expect_memory])
        emit("notes.txt", self.notes)
        return folder
