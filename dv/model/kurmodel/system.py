# Job-level model of the subsystem

import struct
from dataclasses import dataclass, field

import numpy as np

from . import descriptor as dsc
from . import stream
from .ledger import Ledger


class MemoryImage:
    """Sparse 256-bit word memory with injected AXI error ranges."""

    def __init__(self):
        self.words = {}
        self.errors = []

    def write_bytes(self, address, data):
        data = bytes(data)
        for offset in range(0, len(data), 32):
            chunk = data[offset : offset + 32].ljust(32, b"\0")
            self.words[address + offset] = int.from_bytes(chunk, "little")

    def read_bytes(self, address, length):
        out = bytearray()
        for offset in range(0, length, 32):
            out += self.words.get(address + offset, 0).to_bytes(32, "little")
        return bytes(out[:length])

    def add_error(self, kind, low, high, resp=2):
        self.errors.append((kind, low, high, resp))

    def read_fails(self, low, high):
        """True when a read of bytes [low, high] touches an error range."""
        return any(kind == "R" and lo <= high and low <= hi for kind, lo, hi, _ in self.errors)

    def write_fails(self, low, high):
        return any(kind == "W" and lo <= high and low <= hi for kind, lo, hi, _ in self.errors)


def read_channel(memory, desc, index):
    """Channel matrix c as an A x N complex integer array, and its read status."""
    base = desc.chan_base + index * desc.chan_stride
    raw = memory.read_bytes(base, 32 * desc.antennas)
    failed = memory.read_fails(base, base + 32 * desc.antennas - 1)
    words = np.frombuffer(raw, dtype="<i2").reshape(desc.antennas, 8, 2)
    h = words[:, : desc.layers, 0].astype(np.int64) + 1j * words[:, : desc.layers, 1].astype(np.int64)
    return h, failed


def lanes_to_samples(words, count):
    halves = np.array(words[:count], dtype="<u4").view("<i2")
    samples = np.empty(len(halves) // 2, dtype=complex)
    samples.real = halves[0::2]
    samples.imag = halves[1::2]
    return samples


@dataclass
class JobResult:
    completion: dsc.Completion
    egress: list = field(default_factory=list)
    stop_reason: str = ""
    descriptor: dsc.Descriptor = None
    caps_reached: int = 0
    vectors_run: int = 0
    exponents: list = field(default_factory=list)
    prior_cursor: int = 0
    prior: stream.PriorFrame = None


class Subsystem:
    """Runs jobs in ring order against a memory image and an ingress stream.

    The datapath object provides preprocess(desc, h) -> context (or raises
    PivotError), detect(context, desc, y, cap) -> (llr bytes, nodes, capped)
    and precode(context, desc, s) -> (samples, saturated). A job with the
    prior flag calls detect with prior_llrs (B signed values in original
    layer order) and posterior as well.
    """

    def __init__(self, memory, datapath):
        self.memory = memory
        self.datapath = datapath
        self.seq = 0
        self.jobs_done = 0
        self.jobs_failed = 0
        self.vectors_out = 0
        self.nodes = 0
        self.saturated = 0
        self.irq_status = 0

    def reset(self):
        self.__init__(self.memory, self.datapath)

    def run_job(self, desc_address, beats, cursor, abort_at=None, prior_beats=(), prior_cursor=0):
        """Run the descriptor at `desc_address`; return (JobResult, cursor).

        abort_at: admitted vector count at which an abort takes effect, or
        None. The case must make that count deterministic. prior_beats and
        prior_cursor are the prior stream and this job's place in it; the
        result's prior_cursor is the place after the job.
        """
        seq = self.seq
        self.seq += 1
        raw = self.memory.read_bytes(desc_address, dsc.DESCRIPTOR_BYTES)
        if self.memory.read_fails(desc_address, desc_address + dsc.DESCRIPTOR_BYTES - 1):
            completion = dsc.Completion(seq, 0, dsc.CODE_DESC_READ_ERROR, 0)
            closed = self._close(completion, [], "descriptor read error")
            closed.prior_cursor = prior_cursor
            return closed, cursor

        # A malformed job takes nothing from the prior port, so a frame it
        # owns is dropped by the next job. Its record copies the posterior
        # bit only beside the prior bit, because a job without the prior flag
        # keeps the record of release 1.0.
        desc = decode_descriptor(raw)
        reasons = dsc.malformed_reasons(desc)
        if reasons:
            completion = dsc.Completion(seq, desc.tag, dsc.CODE_MALFORMED, desc.direction,
                                        prior=desc.prior, posterior=desc.prior and desc.posterior)
            closed = self._close(completion, [], "malformed: " + ", ".join(reasons))
            closed.prior_cursor = prior_cursor
            return closed, cursor

        frame, cursor = stream.take_frame(beats, cursor, seq, desc)
        if not frame.found:
            raise ValueError(f"job seq {seq} finds no start marker and would wait forever")
        errors = []
        if frame.code != dsc.CODE_OK:
            errors.append((frame.stop, frame.code, frame.stop))
        if abort_at is not None:
            errors.append((abort_at, dsc.CODE_ABORTED, 0))

        # Prior frame and its error
        prior = None
        if desc.prior:
            prior = stream.take_prior_frame(prior_beats, prior_cursor, seq, desc)
            if prior.code != dsc.CODE_OK:
                errors.append((prior.stop, prior.code, prior.stop))

        # Fetch and preprocess channels in order up to the kept stop. A channel
        # that starts exactly at the stop is still read while the kept code is
        # above the pivot code, so that its read or pivot error wins the tie
        # whatever the order of detection.
        contexts = []
        for index in range(desc.channels()):
            stop, code, _ = min(errors) if errors else (desc.vectors, dsc.CODE_OK, 0)
            first = index * desc.group
            if first > stop or (first == stop and code <= dsc.CODE_PIVOT):
                break
            h, failed = read_channel(self.memory, desc, index)
            if failed:
                errors.append((index * desc.group, dsc.CODE_CHAN_READ_ERROR, index))
                break
            try:
                contexts.append(self.datapath.preprocess(desc, h))
            except PivotError:
                errors.append((index * desc.group, dsc.CODE_PIVOT, index))
                break

        stop, code, fault = min(errors) if errors else (desc.vectors, dsc.CODE_OK, 0)

        # Where each job leaves the prior stream. A flagged job stops taking
        # beats at its stop, and the next job drops the rest of its frame.
        if prior is None:
            prior_cursor = stream.skip_prior_frames(prior_beats, prior_cursor, seq)
        else:
            if prior.ended and stop > len(prior.llrs):
                raise ValueError(f"job seq {seq} needs the prior of {stop} vectors and the prior stream ends "
                                 f"after {len(prior.llrs)}; it would wait forever")
            prior_cursor = prior.cursor_at(stop)

        caps_reached = 0
        egress = []
        ledger = Ledger(desc.base_budget, desc.credit_limit)
        nodes_total = 0
        saturated_total = 0
        count = stream.beats_per_vector(desc) * stream.INGRESS_LANES
        for vector in range(stop):
            context = contexts[vector // desc.group]
            samples = lanes_to_samples(frame.vectors[vector], count)
            if desc.uplink:
                cap = ledger.cap(vector)
                if desc.prior:
                    llr, nodes, capped = self.datapath.detect(context, desc, samples[: desc.antennas], cap,
                                                              prior_llrs=prior.llrs[vector],
                                                              posterior=desc.posterior)
                else:
                    llr, nodes, capped = self.datapath.detect(context, desc, samples[: desc.antennas], cap)
                ledger.finish(nodes)
                nodes_total += nodes
                caps_reached += int(capped)
                beats_out = stream.llr_beats(llr)
            else:
                out, saturated = self.datapath.precode(context, desc, samples[: desc.layers])
                saturated_total += saturated
                beats_out = stream.sample_beats(out)
            for data, keep in beats_out:
                egress.append((data, keep, 0, 0))

        if code == dsc.CODE_OK:
            data, keep, _, _ = egress[-1]
            egress[-1] = (data, keep, 1, 0)
        completion = dsc.Completion(seq, desc.tag, code, desc.direction, fault, stop, nodes_total, saturated_total,
                                    desc.prior, desc.posterior)
        closed = self._close(completion, egress, dsc.CODE_NAMES[code])
        closed.descriptor = desc
        closed.caps_reached = caps_reached
        closed.vectors_run = stop
        closed.exponents = [context.block_exp for context in contexts]
        closed.prior_cursor = prior_cursor
        closed.prior = prior
        return closed, cursor

    def _close(self, completion, egress, reason):
        if completion.code != dsc.CODE_OK:
            egress = egress + [(bytes(32), 0xFFFFFFFF, 1, 1)]
        self.jobs_done += 1
        self.jobs_failed += int(completion.code != dsc.CODE_OK)
        self.vectors_out += completion.emitted
        self.nodes += completion.nodes
        self.saturated += completion.saturated
        self.irq_status |= 2 if completion.code != dsc.CODE_OK else 0
        return JobResult(completion, egress, reason)

    def record_written(self, address):
        """Interrupt status after the completion write at `address`.

        An error response sets CPL_WR_ERR instead of DONE; the job still
        counts in JOBS_DONE and the ring still advances.
        """
        failed = self.memory.write_fails(address, address + dsc.RECORD_BYTES - 1)
        self.irq_status |= 4 if failed else 1
        return not failed


class PivotError(Exception):
    pass


def decode_descriptor(raw):
    fields = struct.unpack("<HBBBBHIHHQIIIHBBHHHH", raw[:48])
    (tag, flags, layers, antennas, tuple_size, mods, vectors, group, reserved_0e, chan_base, chan_stride, n0, rho,
     llr_scale, llr_clip, reserved_27, base_budget, credit_limit, beta, pivot_threshold) = fields
    mod_list = [(mods >> (2 * k)) & 3 for k in range(8)]
    return dsc.Descriptor(
        tag=tag,
        direction=flags & dsc.FLAG_DOWNLINK,
        prior=bool(flags & dsc.FLAG_PRIOR),
        posterior=bool(flags & dsc.FLAG_POSTERIOR),
        flags_reserved=flags >> dsc.FLAG_RESERVED_SHIFT,
        layers=layers,
        antennas=antennas,
        tuple_size=tuple_size,
        mods=mod_list,
        vectors=vectors,
        group=group,
        reserved_0e=reserved_0e,
        chan_base=chan_base,
        chan_stride=chan_stride,
        n0=n0,
        rho=rho,
        llr_scale=llr_scale,
        llr_clip=llr_clip,
        reserved_27=reserved_27,
        base_budget=base_budget,
        credit_limit=credit_limit,
        beta=beta,
        pivot_threshold=pivot_threshold,
        reserved_30=raw[48:64],
        mods_raw=mods,
    )
