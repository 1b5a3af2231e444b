# Descriptors and completion records

import struct
from dataclasses import dataclass, field, replace

UPLINK = 0
DOWNLINK = 1

QPSK, QAM16, QAM64, QAM256 = 0, 1, 2, 3
BITS_PER_SYMBOL = {QPSK: 2, QAM16: 4, QAM64: 6, QAM256: 8}

CODE_OK = 0
CODE_MALFORMED = 1
CODE_DESC_READ_ERROR = 2
CODE_CHAN_READ_ERROR = 3
CODE_PIVOT = 4
CODE_STREAM_TAG = 5
CODE_STREAM_SHORT = 6
CODE_STREAM_LONG = 7
CODE_ABORTED = 8
CODE_PRIOR_TAG = 9
CODE_PRIOR_SHORT = 10
CODE_PRIOR_LONG = 11

CODE_NAMES = {
    CODE_OK: "ok",
    CODE_MALFORMED: "malformed",
    CODE_DESC_READ_ERROR: "descriptor read error",
    CODE_CHAN_READ_ERROR: "channel read error",
    CODE_PIVOT: "pivot",
    CODE_STREAM_TAG: "stream tag",
    CODE_STREAM_SHORT: "stream short",
    CODE_STREAM_LONG: "stream long",
    CODE_ABORTED: "aborted",
    CODE_PRIOR_TAG: "prior tag",
    CODE_PRIOR_SHORT: "prior short",
    CODE_PRIOR_LONG: "prior long",
}

# Flag bits of the descriptor and the completion record
FLAG_DOWNLINK = 1 << 0
FLAG_PRIOR = 1 << 1
FLAG_POSTERIOR = 1 << 2
FLAG_RESERVED_SHIFT = 3

DESCRIPTOR_BYTES = 64
RECORD_BYTES = 32


@dataclass
class Descriptor:
    tag: int = 0
    direction: int = UPLINK
    prior: bool = False
    posterior: bool = False
    flags_reserved: int = 0
    layers: int = 2
    antennas: int = 8
    tuple_size: int = 4
    mods: list = field(default_factory=lambda: [QPSK] * 8)
    vectors: int = 4
    group: int = 4
    reserved_0e: int = 0
    chan_base: int = 0x10000
    chan_stride: int = 0x400
    n0: int = 256
    rho: int = 0
    llr_scale: int = 256
    llr_clip: int = 127
    reserved_27: int = 0
    base_budget: int = 16
    credit_limit: int = 0
    beta: int = 1 << 14
    pivot_threshold: int = 0
    reserved_30: bytes = bytes(16)
    mods_raw: int = None

    def copy(self, **changes):
        return replace(self, **changes)

    @property
    def uplink(self):
        return self.direction == UPLINK

    def layer_mods(self):
        return [self.mods[k] for k in range(self.layers)]

    def mods_field(self):
        if self.mods_raw is not None:
            return self.mods_raw
        value = 0
        for k in range(min(self.layers, 8)):
            value |= (self.mods[k] & 3) << (2 * k)
        return value

    def bits_per_vector(self):
        return sum(BITS_PER_SYMBOL[m] for m in self.layer_mods())

    def channels(self):
        return -(-self.vectors // self.group)

    def flags_field(self):
        flags = self.direction & 1
        flags |= FLAG_PRIOR if self.prior else 0
        flags |= FLAG_POSTERIOR if self.posterior else 0
        return flags | (self.flags_reserved << FLAG_RESERVED_SHIFT)

    def pack(self):
        flags = self.flags_field()
        head = struct.pack(
            "<HBBBBHIHHQIIIHBBHHHH",
            self.tag & 0xFFFF,
            flags & 0xFF,
            self.layers & 0xFF,
            self.antennas & 0xFF,
            self.tuple_size & 0xFF,
            self.mods_field() & 0xFFFF,
            self.vectors & 0xFFFFFFFF,
            self.group & 0xFFFF,
            self.reserved_0e & 0xFFFF,
            self.chan_base & (2**64 - 1),
            self.chan_stride & 0xFFFFFFFF,
            self.n0 & 0xFFFFFFFF,
            self.rho & 0xFFFFFFFF,
            self.llr_scale & 0xFFFF,
            self.llr_clip & 0xFF,
            self.reserved_27 & 0xFF,
            self.base_budget & 0xFFFF,
            self.credit_limit & 0xFFFF,
            self.beta & 0xFFFF,
            self.pivot_threshold & 0xFFFF,
        )
        data = head + bytes(self.reserved_30)
        assert len(data) == DESCRIPTOR_BYTES
        return data


def malformed_reasons(desc):
    """Every rule of the descriptor table that this descriptor breaks."""
    reasons = []
    if desc.flags_reserved:
        reasons.append("flags bits 7:3 set")
    if desc.prior and not desc.uplink:
        reasons.append("prior set in a downlink job")
    if desc.posterior and not desc.prior:
        reasons.append("posterior set without prior")
    if not 1 <= desc.layers <= 8:
        reasons.append("layers out of 1..8")
    if not 8 <= desc.antennas <= 32:
        reasons.append("antennas out of 8..32")
    if not 1 <= desc.vectors <= 2**24 - 1:
        reasons.append("vectors out of 1..2^24-1")
    if desc.group == 0:
        reasons.append("group zero")
    if desc.reserved_0e:
        reasons.append("reserved 0x0E set")
    if desc.chan_base % 32:
        reasons.append("chan_base not a multiple of 32")
    if desc.chan_stride % 32:
        reasons.append("chan_stride not a multiple of 32")
    if desc.reserved_27:
        reasons.append("reserved 0x27 set")
    if any(desc.reserved_30):
        reasons.append("reserved 0x30 set")
    if desc.uplink:
        if not 1 <= desc.tuple_size <= 16:
            reasons.append("tuple out of 1..16")
        layers = min(max(desc.layers, 0), 8)
        if desc.mods_field() >> (2 * layers):
            reasons.append("mods set above layer N-1")
        if desc.n0 == 0:
            reasons.append("n0 zero")
        if desc.llr_scale == 0:
            reasons.append("llr_scale zero")
        if not 1 <= desc.llr_clip <= 127:
            reasons.append("llr_clip out of 1..127")
        if desc.base_budget < desc.layers:
            reasons.append("base_budget below N")
    return reasons


@dataclass
class Completion:
    seq: int
    tag: int
    code: int
    direction: int
    fault: int = 0
    emitted: int = 0
    nodes: int = 0
    saturated: int = 0
    prior: bool = False
    posterior: bool = False

    def flags_field(self):
        flags = self.direction & 1
        flags |= FLAG_PRIOR if self.prior else 0
        return flags | (FLAG_POSTERIOR if self.posterior else 0)

    def pack(self):
        return struct.pack(
            "<IHBBIIII8x",
            self.seq & 0xFFFFFFFF,
            self.tag & 0xFFFF,
            self.code,
            self.flags_field(),
            self.fault & 0xFFFFFFFF,
            self.emitted & 0xFFFFFFFF,
            self.nodes & 0xFFFFFFFF,
            self.saturated & 0xFFFFFFFF,
        )

    def mask(self):
        return b"\xff" * RECORD_BYTES

    def describe(self):
        return (
            f"seq {self.seq} tag {self.tag:#06x} code {self.code} ({CODE_NAMES[self.code]}) "
            f"fault {self.fault} emitted {self.emitted} nodes {self.nodes} saturated {self.saturated}"
        )
