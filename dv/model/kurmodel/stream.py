# Stream framing

from dataclasses import dataclass, field, replace

import numpy as np

from .descriptor import (
    CODE_OK,
    CODE_PRIOR_LONG,
    CODE_PRIOR_SHORT,
    CODE_PRIOR_TAG,
    CODE_STREAM_LONG,
    CODE_STREAM_SHORT,
    CODE_STREAM_TAG,
)

INGRESS_LANES = 16
EGRESS_BYTES = 32
EGRESS_LANES = 8
PRIOR_BYTES = 32


@dataclass
class Beat:
    lanes: list
    last: bool = False
    start: bool = False
    tag: int = 0


@dataclass
class FrameResult:
    code: int
    stop: int
    vectors: list = field(default_factory=list)
    found: bool = True


def sample_word(value):
    """Pack a complex integer sample as 16-bit I (low) and Q (high)."""
    real = int(value.real) & 0xFFFF
    imag = int(value.imag) & 0xFFFF
    return real | (imag << 16)


def sample_words(samples):
    """sample_word of each value, on arrays where the values fit."""
    values = np.asarray(samples, dtype=complex)
    if not values.size or not np.abs(values).max() < 2**62:
        return [sample_word(value) for value in samples]
    real = values.real.astype(np.int64) & 0xFFFF
    imag = values.imag.astype(np.int64) & 0xFFFF
    return (real | (imag << 16)).tolist()


def beats_per_vector(desc):
    return -(-desc.antennas // INGRESS_LANES) if desc.uplink else 1


def vector_beats(desc, samples):
    """Lane words of one vector (antenna samples uplink, layer symbols downlink)."""
    words = sample_words(samples)
    count = beats_per_vector(desc)
    words += [0] * (count * INGRESS_LANES - len(words))
    return [words[b * INGRESS_LANES : (b + 1) * INGRESS_LANES] for b in range(count)]


def build_frame(desc, seq, vectors, fault=None, position=0):
    """Ingress beats of one job's frame, optionally damaged.

    fault: None, "lost_tlast" (no TLAST at all), "long" (extra beats after
    the last one, TLAST at the end), "early_tlast" (frame cut after beat
    `position`), "tlast_inside" (TLAST on beat `position` but the frame goes
    on), "marker_inside" (start marker on beat `position`), "wrong_tag"
    (marker tag of a later job).
    """
    beats = []
    for samples in vectors:
        for lanes in vector_beats(desc, samples):
            beats.append(Beat(lanes=lanes))
    return frame_with_fault(beats, seq, fault, position)


def frame_with_fault(beats, seq, fault=None, position=0):
    """Set the marker and TLAST of a frame's beats and apply one fault of build_frame."""
    beats[0].start = True
    beats[0].tag = seq & 0xFF
    if fault == "wrong_tag":
        beats[0].tag = (seq + position) & 0xFF
    if fault == "lost_tlast":
        return beats
    if fault == "long":
        extra = [replace(beat, last=False, start=False, tag=0) for beat in beats[:position]]
        beats += extra
    if fault == "early_tlast":
        beats = beats[: position + 1]
    if fault == "truncated":
        return beats[:position]
    if fault == "marker_inside":
        beats[position].start = True
        beats[position].tag = seq & 0xFF
    if fault == "tlast_inside":
        beats[position].last = True
    beats[-1].last = True
    return beats


def take_frame(beats, cursor, seq, desc):
    """Run one job's frame search and check from `cursor`.

    Returns (FrameResult, cursor after the beats the job consumed). A
    marker left in place is not consumed. The received vectors are lane
    word lists of the vectors received whole before the stop.
    """
    per_vector = beats_per_vector(desc)
    total = desc.vectors * per_vector
    while True:
        if cursor >= len(beats):
            return FrameResult(CODE_STREAM_TAG, 0, found=False), cursor
        beat = beats[cursor]
        if not beat.start:
            cursor += 1
            continue
        distance = (seq - beat.tag) % 256
        if distance == 0:
            break
        if distance >= 128:
            return FrameResult(CODE_STREAM_TAG, 0), cursor
        cursor += 1
        while cursor < len(beats) and not beats[cursor].start:
            cursor += 1

    received = []
    words = []
    for index in range(total):
        if cursor >= len(beats):
            raise ValueError("ingress ends inside a frame; the job would wait forever")
        beat = beats[cursor]
        if index and beat.start:
            return FrameResult(CODE_STREAM_SHORT, index // per_vector, received), cursor
        cursor += 1
        words += beat.lanes
        if (index + 1) % per_vector == 0:
            received.append(words)
            words = []
        if beat.last and index != total - 1:
            return FrameResult(CODE_STREAM_SHORT, len(received), received), cursor
    if not beats[cursor - 1].last:
        return FrameResult(CODE_STREAM_LONG, desc.vectors, received), cursor
    return FrameResult(CODE_OK, desc.vectors, received), cursor


# Prior stream
@dataclass
class PriorBeat:
    data: bytes
    last: bool = False
    start: bool = False
    tag: int = 0


@dataclass
class PriorFrame:
    """What a flagged job found on the prior port.

    first is the cursor before the job's seek, cursor the one after its own
    end (the fault, the marker left in place or the frame's last beat), and
    vector_ends the cursor after each whole vector. ended is set when the
    stream ran out before the frame's end, with `len(llrs)` whole vectors.
    """

    code: int
    stop: int
    first: int
    cursor: int
    llrs: list = field(default_factory=list)
    a_max: list = field(default_factory=list)
    vector_ends: list = field(default_factory=list)
    ended: bool = False

    def cursor_at(self, stop):
        """Cursor of a job that stopped taking beats at `stop` whole vectors."""
        if self.ended or stop < self.stop:
            return self.vector_ends[stop - 1] if stop else self.first
        return self.cursor


def prior_beats_per_vector(desc):
    return -(-desc.bits_per_vector() // PRIOR_BYTES)


def prior_vector_beats(desc, llrs, filler=0):
    """Data of one vector's prior beats; bytes at or above B hold `filler`."""
    count = prior_beats_per_vector(desc)
    data = bytes(value & 0xFF for value in llrs[: desc.bits_per_vector()])
    data += bytes([filler & 0xFF]) * (count * PRIOR_BYTES - len(data))
    return [data[b * PRIOR_BYTES : (b + 1) * PRIOR_BYTES] for b in range(count)]


def build_prior_frame(desc, seq, llrs, fault=None, position=0, filler=0):
    """Prior beats of one job's frame from per-vector LLR lists.

    The faults and `position` (a beat index) are those of build_frame.
    """
    beats = []
    for values in llrs:
        for data in prior_vector_beats(desc, values, filler):
            beats.append(PriorBeat(data=data))
    return frame_with_fault(beats, seq, fault, position)


def seek_prior_frame(beats, cursor, seq, flagged):
    """Drop leftover beats and older frames from `cursor`.

    Returns the cursor and the marker distance there, or None when the
    stream ran out. A flagged job stops at its own marker (distance 0),
    every job at a later job's marker (distance 128 or more).
    """
    while cursor < len(beats):
        beat = beats[cursor]
        if beat.start:
            distance = (seq - beat.tag) % 256
            if distance >= 128 or (distance == 0 and flagged):
                return cursor, distance
        cursor += 1
    return cursor, None


def skip_prior_frames(beats, cursor, seq):
    """Cursor after a job without the prior flag has dropped what it may."""
    cursor, _ = seek_prior_frame(beats, cursor, seq, False)
    return cursor


def prior_magnitude(value):
    return min(abs(value), 127)


def take_prior_frame(beats, cursor, seq, desc):
    """Seek and check a flagged job's prior frame from `cursor`.

    Returns a PriorFrame with the first B signed LLRs and the A_max of every
    vector received whole before the stop. A marker left in place is not
    consumed.
    """
    first = cursor
    cursor, distance = seek_prior_frame(beats, cursor, seq, True)
    if distance is None:
        return PriorFrame(CODE_OK, 0, first, cursor, ended=True)
    if distance:
        return PriorFrame(CODE_PRIOR_TAG, 0, first, cursor)

    # Take the frame vector by vector
    per_vector = prior_beats_per_vector(desc)
    width = desc.bits_per_vector()
    total = desc.vectors * per_vector
    frame = PriorFrame(CODE_OK, desc.vectors, first, cursor)
    data = b""
    for index in range(total):
        if cursor >= len(beats):
            frame.stop = len(frame.llrs)
            frame.cursor = cursor
            frame.ended = True
            return frame
        beat = beats[cursor]
        if index and beat.start:
            frame.code, frame.stop, frame.cursor = CODE_PRIOR_SHORT, len(frame.llrs), cursor
            return frame
        cursor += 1
        data += bytes(beat.data)
        if (index + 1) % per_vector == 0:
            values = [byte - 256 if byte & 0x80 else byte for byte in data[:width]]
            frame.llrs.append(values)
            frame.a_max.append(max(prior_magnitude(value) for value in values))
            frame.vector_ends.append(cursor)
            data = b""
        if beat.last and index != total - 1:
            frame.code, frame.stop, frame.cursor = CODE_PRIOR_SHORT, len(frame.llrs), cursor
            return frame
    frame.cursor = cursor
    if not beats[cursor - 1].last:
        frame.code = CODE_PRIOR_LONG
    return frame


def llr_beats(llr_bytes):
    """Egress beats of one uplink vector as (data bytes, keep)."""
    data = bytes(b & 0xFF for b in llr_bytes)
    beats = []
    for offset in range(0, len(data), EGRESS_BYTES):
        chunk = data[offset : offset + EGRESS_BYTES]
        beats.append((chunk, (1 << len(chunk)) - 1))
    return beats


def sample_beats(samples):
    """Egress beats of one downlink vector as (data bytes, keep)."""
    beats = []
    for offset in range(0, len(samples), EGRESS_LANES):
        chunk = samples[offset : offset + EGRESS_LANES]
        data = b"".join(sample_word(value).to_bytes(4, "little") for value in chunk)
        beats.append((data, (1 << (4 * len(chunk))) - 1))
    return beats
