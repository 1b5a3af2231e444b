# Register map

from dataclasses import dataclass

from .descriptor import (  # noqa: F401
    CODE_ABORTED,
    CODE_CHAN_READ_ERROR,
    CODE_DESC_READ_ERROR,
    CODE_MALFORMED,
    CODE_OK,
    CODE_PIVOT,
    CODE_PRIOR_LONG,
    CODE_PRIOR_SHORT,
    CODE_PRIOR_TAG,
    CODE_STREAM_LONG,
    CODE_STREAM_SHORT,
    CODE_STREAM_TAG,
    FLAG_DOWNLINK,
    FLAG_POSTERIOR,
    FLAG_PRIOR,
)

ID = 0x000
VERSION = 0x004
CTRL = 0x008
STATUS = 0x00C
ABORT = 0x010
ACTIVE_SEQ = 0x014
IRQ_STATUS = 0x020
IRQ_ENABLE = 0x024
DESC_BASE_LO = 0x040
DESC_BASE_HI = 0x044
DESC_SIZE = 0x048
DESC_HEAD = 0x04C
DESC_TAIL = 0x050
CPL_BASE_LO = 0x060
CPL_BASE_HI = 0x064
CPL_SIZE = 0x068
CPL_HEAD = 0x06C
CPL_TAIL = 0x070
JOBS_DONE = 0x080
JOBS_FAILED = 0x084
VECTORS_OUT = 0x088
NODES = 0x08C
SATURATED = 0x090

IRQ_DONE = 1 << 0
IRQ_FAILED = 1 << 1
IRQ_CPL_WR_ERR = 1 << 2

ABORT_REQUEST = 1 << 31

# Descriptor and completion record flags
DESC_FLAG_DOWNLINK = CPL_FLAG_DOWNLINK = FLAG_DOWNLINK
DESC_FLAG_PRIOR = CPL_FLAG_PRIOR = FLAG_PRIOR
DESC_FLAG_POSTERIOR = CPL_FLAG_POSTERIOR = FLAG_POSTERIOR


@dataclass(frozen=True)
class Register:
    name: str
    offset: int
    access: str
    reset: int
    writable: int


REGISTERS = [
    Register("ID", ID, "RO", 0x4B55524D, 0),
    Register("VERSION", VERSION, "RO", 0x00010001, 0),
    Register("CTRL", CTRL, "RW", 0, 0x1),
    Register("STATUS", STATUS, "RO", 0, 0),
    Register("ABORT", ABORT, "WO", 0, 0),
    Register("ACTIVE_SEQ", ACTIVE_SEQ, "RO", 0, 0),
    Register("IRQ_STATUS", IRQ_STATUS, "RW1C", 0, 0x7),
    Register("IRQ_ENABLE", IRQ_ENABLE, "RW", 0, 0x7),
    Register("DESC_BASE_LO", DESC_BASE_LO, "RW", 0, 0xFFFFFFC0),
    Register("DESC_BASE_HI", DESC_BASE_HI, "RW", 0, 0xFFFFFFFF),
    Register("DESC_SIZE", DESC_SIZE, "RW", 0, 0xFFFF),
    Register("DESC_HEAD", DESC_HEAD, "RO", 0, 0),
    Register("DESC_TAIL", DESC_TAIL, "RW", 0, 0xFFFF),
    Register("CPL_BASE_LO", CPL_BASE_LO, "RW", 0, 0xFFFFFFE0),
    Register("CPL_BASE_HI", CPL_BASE_HI, "RW", 0, 0xFFFFFFFF),
    Register("CPL_SIZE", CPL_SIZE, "RW", 0, 0xFFFF),
    Register("CPL_HEAD", CPL_HEAD, "RW", 0, 0xFFFF),
    Register("CPL_TAIL", CPL_TAIL, "RO", 0, 0),
    Register("JOBS_DONE", JOBS_DONE, "RO", 0, 0),
    Register("JOBS_FAILED", JOBS_FAILED, "RO", 0, 0),
    Register("VECTORS_OUT", VECTORS_OUT, "RO", 0, 0),
    Register("NODES", NODES, "RO", 0, 0),
    Register("SATURATED", SATURATED, "RO", 0, 0),
]

BY_OFFSET = {register.offset: register for register in REGISTERS}
RING_CONFIG = {DESC_BASE_LO, DESC_BASE_HI, DESC_SIZE, CPL_BASE_LO, CPL_BASE_HI, CPL_SIZE}


class RegisterFile:
    """Software-visible register state while no job runs.

    Tracks what the access rules alone decide. Job effects (head, tail,
    counters, interrupt bits) are applied by the job model.
    """

    def __init__(self):
        self.values = {register.offset: register.reset for register in REGISTERS}

    def read(self, offset):
        """Return (data, slverr)."""
        register = BY_OFFSET.get(offset)
        if register is None or register.access == "WO":
            return 0, register is None
        return self.values[offset], False

    def write(self, offset, data):
        """Apply a full-strobe write and return slverr."""
        register = BY_OFFSET.get(offset)
        if register is None or register.access == "RO":
            return True
        if register.access == "WO":
            return False
        if offset in RING_CONFIG and (self.values[CTRL] & 1 or self.values[STATUS]):
            return True
        if offset == DESC_TAIL and (data & 0xFFFF) >= self.values[DESC_SIZE]:
            return True
        if offset == CPL_HEAD and (data & 0xFFFF) >= self.values[CPL_SIZE]:
            return True
        if register.access == "RW1C":
            self.values[offset] &= ~data
            return False
        self.values[offset] = data & register.writable
        if offset == DESC_SIZE:
            self.values[DESC_HEAD] = 0
            self.values[DESC_TAIL] = 0
        if offset == CPL_SIZE:
            self.values[CPL_HEAD] = 0
            self.values[CPL_TAIL] = 0
        return False
