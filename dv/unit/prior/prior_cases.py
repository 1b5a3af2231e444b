#!/usr/bin/env python3
"""Stimulus and expected outcomes for the a priori unit bench."""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from kurmodel import descriptor as dsc  # noqa: E402
from kurmodel import stream  # noqa: E402

QPSK, QAM16, QAM64, QAM256 = dsc.QPSK, dsc.QAM16, dsc.QAM64, dsc.QAM256
DEPTH = 128
VECTOR_BYTES = 64
BEAT_BYTES = stream.PRIOR_BYTES

# Outcomes a job's error report may have
ERR_NONE, ERR_REQUIRED, ERR_OPTIONAL = 0, 1, 2


class Job:
    """One job of a segment: its descriptor fields, how the bench drives it, and the model's outcome."""

    def __init__(self, name, seq, prior=True, layers=1, mods=(QPSK,), vectors=4, malformed=False, stop=None,
                 lower=None, pop_hold=0, pop_gap=0, idle=3, tail=12, expect_full=False):
        self.name = name
        self.seq = seq
        self.prior = prior
        self.desc = dsc.Descriptor(layers=layers, mods=list(mods) + [QPSK] * (8 - len(mods)), vectors=vectors,
                                   prior=prior)
        self.malformed = malformed
        # Stop position set when the job starts (another unit's early error), and a
        # later drop of the stop to the pop count (an abort), as (pops, stop)
        self.stop = 0 if malformed else (vectors if stop is None else stop)
        self.lower = lower
        self.pop_hold = pop_hold
        self.pop_gap = pop_gap
        self.idle = idle
        self.tail = tail
        self.expect_full = expect_full


class Segment:
    """A stretch of the bench between resets: one a priori stream and the jobs that read it."""

    def __init__(self, name, rng, gap=0):
        self.name = name
        self.rng = rng
        self.gap = gap
        self.beats = []
        self.jobs = []
        self.reset = None

    def tail_beats(self, count):
        """Leftover beats of no frame: no marker, no TLAST but on the last."""
        for index in range(count):
            data = bytes(self.rng.randrange(256) for _ in range(BEAT_BYTES))
            self.beats.append(stream.PriorBeat(data=data, last=index == count - 1))

    def frame(self, seq, layers, mods, vectors, fault=None, position=0, values=None):
        """Append a frame built by the model, with random bytes past B."""
        desc = dsc.Descriptor(layers=layers, mods=list(mods) + [QPSK] * (8 - len(mods)), vectors=vectors)
        llrs = values if values is not None else [random_llrs(self.rng, desc) for _ in range(vectors)]
        beats = stream.build_prior_frame(desc, seq, llrs, fault, position, filler=self.rng.randrange(256))
        width = desc.bits_per_vector()
        per_vector = stream.prior_beats_per_vector(desc)
        for index, beat in enumerate(beats):
            data = bytearray(beat.data)
            for offset in range(BEAT_BYTES):
                if (index % per_vector) * BEAT_BYTES + offset >= width:
                    data[offset] = self.rng.randrange(256)
            beat.data = bytes(data)
        self.beats += beats
        return llrs


def random_llrs(rng, desc):
    """Signed LLRs of one vector, with the extreme values often."""
    values = []
    for _ in range(desc.bits_per_vector()):
        pick = rng.random()
        if pick < 0.04:
            values.append(-128)
        elif pick < 0.07:
            values.append(127)
        elif pick < 0.10:
            values.append(0)
        elif pick < 0.55:
            values.append(rng.randrange(-20, 21))
        else:
            values.append(rng.randrange(-128, 128))
    return values


# ---------------------------------------------------------------------------
# Expected outcome of each job
# ---------------------------------------------------------------------------

def outcome(job, beats, start):
    """What the unit must do for `job` starting at cursor `start`, from the model's stream functions.

    Returns a dict of the seek target, the range of cursors where the job may
    leave the stream, the error and the vectors the dispatcher pops.
    """
    result = {"marker": -1, "per_vector": 1, "error": (ERR_NONE, 0, 0), "vectors": []}
    if job.malformed:
        result["end"] = (start, start)
        return result
    if not job.prior:
        end = stream.skip_prior_frames(beats, start, job.seq)
        result["end"] = (end, end)
        return result

    frame = stream.take_prior_frame(beats, start, job.seq, job.desc)
    if frame.ended:
        raise ValueError(f"{job.name}: the a priori stream ends before the job's frame does")
    cursor, distance = stream.seek_prior_frame(beats, start, job.seq, True)
    if distance == 0:
        result["marker"] = cursor
    result["per_vector"] = stream.prior_beats_per_vector(job.desc)

    # Stop before and after the lowering, where a stop of `vectors` is no kept error
    first_stop = job.stop
    last_stop = min(first_stop, job.lower[1]) if job.lower else first_stop
    vectors = job.desc.vectors
    first_kept = first_stop if first_stop < vectors else vectors + 1
    last_kept = last_stop if last_stop < first_stop else first_kept
    failed = frame.code != dsc.CODE_OK
    if failed and frame.stop < last_kept:
        result["error"] = (ERR_REQUIRED, frame.code, frame.stop)
    elif failed and frame.stop <= first_kept:
        # Ties with a kept error, or at or past a stop lowered while the unit
        # may already have seen the fault
        result["error"] = (ERR_OPTIONAL, frame.code, frame.stop)
    pops = min(last_stop, frame.stop)
    result["vectors"] = list(zip(frame.a_max[:pops], frame.llrs[:pops]))

    # The unit takes no beat once the vectors below the kept stop are whole, so
    # on a tie with a cut vector it stops before the beat that cut it
    def stops_at(stop, latest):
        if failed and (frame.stop < stop or (latest and frame.stop == stop)):
            return frame.cursor
        if stop == 0:
            return start
        return frame.vector_ends[stop - 1]

    if job.lower and last_stop < first_stop:
        result["end"] = (stops_at(last_stop, False), stops_at(first_stop, True))
    else:
        end = stops_at(first_stop, False)
        result["end"] = (end, end)
    return result


def resolve(segment):
    """Outcome of every job; a job's start is wherever the previous one may have left."""
    starts = (0, 0)
    results = []
    for job in segment.jobs:
        options = [outcome(job, segment.beats, start) for start in range(starts[0], starts[1] + 1)]
        if any(option != options[0] for option in options):
            raise ValueError(f"{segment.name}, {job.name}: the outcome depends on where the last job left")
        results.append(dict(options[0], first=starts))
        starts = options[0]["end"]
    return results


# ---------------------------------------------------------------------------
# Directed segments
# ---------------------------------------------------------------------------

MIXES = {
    "1x qpsk": (1, (QPSK,)),
    "3x qpsk 256 16": (3, (QPSK, QAM256, QAM16)),
    "4x 64 16 qpsk 256": (4, (QAM64, QAM16, QPSK, QAM256)),
    "4x 256": (4, (QAM256,) * 4),
    "5x 256 256 256 256 qpsk": (5, (QAM256,) * 4 + (QPSK,)),
    "6x 64": (6, (QAM64,) * 6),
    "8x 64": (8, (QAM64,) * 8),
    "8x 256": (8, (QAM256,) * 8),
    "8x mixed": (8, (QPSK, QAM16, QAM64, QAM256, QAM256, QAM64, QAM16, QPSK)),
}


def add_job(segment, name, seq, mix, vectors, fault=None, position=0, frame=True, **options):
    layers, mods = MIXES[mix]
    job = Job(f"{name} ({mix})", seq, layers=layers, mods=mods, vectors=vectors, **options)
    segment.jobs.append(job)
    if frame:
        segment.frame(seq, layers, mods, vectors, fault, position)
    return job


def good_frames(rng):
    segment = Segment("good frames", rng)
    seq = 10
    for mix, vectors in [("1x qpsk", 6), ("4x 64 16 qpsk 256", 9), ("4x 256", 10), ("5x 256 256 256 256 qpsk", 7),
                         ("8x 64", 8), ("8x 256", 12), ("3x qpsk 256 16", 1), ("8x mixed", 1), ("6x 64", 33)]:
        add_job(segment, "good", seq, mix, vectors, idle=1 + rng.randrange(4))
        seq += 1
    return segment


def backpressure(rng):
    segment = Segment("random gaps and backpressure", rng, gap=35)
    seq = 40
    for mix, vectors, pop_gap in [("4x 256", 20, 0), ("8x mixed", 20, 4), ("1x qpsk", 300, 3), ("8x 256", 260, 3),
                                  ("3x qpsk 256 16", 50, 9)]:
        add_job(segment, "gaps", seq, mix, vectors, pop_gap=pop_gap, idle=rng.randrange(1, 8))
        seq += 1
    return segment


def errors(rng):
    segment = Segment("errors", rng, gap=10)
    seq = 60

    # Find a later job's marker first (d = 255, then d = 128 exactly)
    add_job(segment, "tag, d 255", seq, "4x 256", 5, frame=False)
    add_job(segment, "frame left by the tag error", seq + 1, "4x 256", 5)
    add_job(segment, "tag, d 128", seq + 2, "8x 64", 4, frame=False)
    segment.frame(seq + 2 + 128, 1, (QPSK,), 2)
    segment.jobs.append(Job("plain job dropping a frame of its own tag", seq + 2 + 128, prior=False))
    seq += 2 + 128 + 1

    # Early TLAST at the end of a vector and inside one
    add_job(segment, "early TLAST after vector 3", seq, "1x qpsk", 8, fault="early_tlast", position=3)
    add_job(segment, "early TLAST after vector 2", seq + 1, "8x 64", 6, fault="early_tlast", position=5)
    add_job(segment, "early TLAST inside vector 2", seq + 2, "8x 256", 6, fault="early_tlast", position=4)
    add_job(segment, "TLAST on vector 1's end, frame goes on", seq + 3, "4x 256", 6, fault="tlast_inside",
            position=1)
    add_job(segment, "TLAST inside vector 3, frame goes on", seq + 4, "8x mixed", 6, fault="tlast_inside",
            position=6)
    add_job(segment, "TLAST on the marker beat", seq + 5, "3x qpsk 256 16", 4, fault="early_tlast", position=0)
    add_job(segment, "TLAST on a two-beat marker beat", seq + 6, "8x 64", 3, fault="early_tlast", position=0)
    seq += 7

    # Put a start marker inside the frame, with the own tag and then a later job's
    add_job(segment, "marker at vector 3", seq, "1x qpsk", 7, fault="marker_inside", position=3)
    add_job(segment, "marker inside vector 2", seq + 1, "8x 256", 5, fault="marker_inside", position=5)
    add_job(segment, "frame cut by the next job's marker", seq + 2, "6x 64", 6, fault="truncated", position=7)
    add_job(segment, "frame after a cut one", seq + 3, "6x 64", 3)
    seq += 4

    # Leave out TLAST, then add beats past the last one
    add_job(segment, "no TLAST", seq, "4x 64 16 qpsk 256", 5, fault="lost_tlast")
    add_job(segment, "three beats too many", seq + 1, "8x mixed", 4, fault="long", position=3)
    add_job(segment, "one-vector frame too long", seq + 2, "1x qpsk", 1, fault="long", position=1)
    add_job(segment, "frame after a long one", seq + 3, "5x 256 256 256 256 qpsk", 3)
    return segment


def stale_frames(rng):
    segment = Segment("stale frames and plain jobs", rng, gap=20)
    seq = 200

    # Leftover beats, then frames of older jobs at d = 1, 5 and 127
    segment.tail_beats(3)
    segment.frame(seq - 1, 4, (QAM256,) * 4, 3)
    segment.tail_beats(2)
    segment.frame(seq - 5, 8, (QAM64,) * 8, 2, fault="lost_tlast")
    segment.frame(seq - 127, 1, (QPSK,), 4)
    add_job(segment, "after stale frames", seq, "8x 256", 5)

    # A plain job drops its own frame (d = 0), an older one and the rest of a
    # long one, and stops at a later job's marker
    segment.frame(seq + 1, 1, (QPSK,), 3)
    segment.frame(seq - 3, 4, (QAM256,) * 4, 2)
    segment.jobs.append(Job("plain job over its own and older frames", seq + 1, prior=False, tail=30))
    add_job(segment, "flagged job after the plain one", seq + 2, "4x 64 16 qpsk 256", 4)

    # Plain jobs whose next marker is a later job's leave it in place
    segment.jobs.append(Job("plain job at a later marker", seq + 3, prior=False, tail=30))
    segment.jobs.append(Job("second plain job at that marker", seq + 4, prior=False, tail=30))
    add_job(segment, "flagged job two ahead", seq + 5, "8x mixed", 3)
    segment.frame(seq + 6, 1, (QPSK,), 2)

    # Frames of plain jobs are dropped by the next flagged job
    segment.jobs.append(Job("plain job", seq + 6, prior=False, tail=20))
    segment.frame(seq + 7, 1, (QPSK,), 2)
    segment.jobs.append(Job("plain job over a frame of its own", seq + 7, prior=False, tail=20))
    segment.tail_beats(4)
    add_job(segment, "flagged job after two plain ones", seq + 8, "4x 256", 4)

    # A plain job with no later marker drops everything
    segment.frame(seq + 4, 4, (QAM256,) * 4, 2)
    segment.tail_beats(5)
    segment.jobs.append(Job("plain job to the end of the stream", seq + 9, prior=False, tail=40))
    return segment


def fifo_full(rng):
    segment = Segment("FIFO full", rng, gap=5)
    add_job(segment, "two-beat frame 128 vectors ahead", 300, "8x 256", 400, pop_hold=3000, pop_gap=2,
            expect_full=True)
    add_job(segment, "one-beat frame 128 vectors ahead", 301, "4x 64 16 qpsk 256", 300, pop_hold=1500, pop_gap=1,
            expect_full=True)
    add_job(segment, "pops every cycle", 302, "8x 64", 200, pop_hold=400, pop_gap=0, expect_full=True)
    return segment


def stops(rng):
    segment = Segment("kept stops and the FIFO emptied at job start", rng, gap=15)
    seq = 400

    # Abort with the stream far ahead, so that the next job starts on a FIFO holding
    # up to 128 vectors and on the rest of this frame
    add_job(segment, "abort after 20 pops", seq, "8x 256", 300, lower=(20, 20), pop_hold=800, pop_gap=1)
    add_job(segment, "job after the abort", seq + 1, "4x 256", 6)
    add_job(segment, "abort before any pop", seq + 2, "1x qpsk", 200, lower=(0, 0), pop_hold=300)
    add_job(segment, "job after the second abort", seq + 3, "8x 64", 5)

    # A stop known from the start, such as a channel error at 5
    job = add_job(segment, "kept stop 5", seq + 4, "8x 256", 12, stop=5)
    job.stop_code = dsc.CODE_CHAN_READ_ERROR
    add_job(segment, "job after a kept stop", seq + 5, "1x qpsk", 4)

    # Ties of a prior error with the kept stop
    job = add_job(segment, "short at 3 tied with kept stop 3", seq + 6, "1x qpsk", 8, fault="early_tlast",
                  position=2, stop=3)
    job.stop_code = dsc.CODE_PIVOT
    job = add_job(segment, "cut vector 3 tied with kept stop 3", seq + 7, "8x 64", 8, fault="early_tlast",
                  position=6, stop=3)
    job.stop_code = dsc.CODE_PIVOT
    job = add_job(segment, "marker inside vector 2 tied with kept stop 2", seq + 8, "8x 256", 6,
                  fault="marker_inside", position=5, stop=2)
    job.stop_code = dsc.CODE_CHAN_READ_ERROR
    add_job(segment, "job after the ties", seq + 9, "4x 256", 3)

    # A prior error below the kept stop still counts
    job = add_job(segment, "short at 2 below kept stop 6", seq + 10, "4x 256", 9, fault="marker_inside", position=2,
                  stop=6)
    job.stop_code = dsc.CODE_CHAN_READ_ERROR

    # Malformed jobs take nothing, and the next job drops the flagged one's frame
    segment.tail_beats(2)
    add_job(segment, "malformed flagged job", seq + 11, "8x 64", 3, malformed=True)
    segment.jobs.append(Job("malformed plain job", seq + 12, prior=False, malformed=True, tail=25))
    add_job(segment, "job after two malformed ones", seq + 13, "8x 64", 3)
    return segment


def wrap(rng):
    segment = Segment("sequence wrap", rng, gap=25)
    segment.frame(253, 1, (QPSK,), 2)
    for seq in (254, 255, 256, 257):
        add_job(segment, f"seq {seq}", seq, "8x mixed" if seq % 2 else "4x 256", 3 + seq % 3)
    segment.frame(257 - 127, 1, (QPSK,), 2)
    add_job(segment, "after a frame of d 127 across the wrap", 258, "1x qpsk", 2)
    return segment


def reset_mid_frame(rng):
    segment = Segment("reset in mid-frame", rng, gap=10)
    add_job(segment, "frame cut by reset", 500, "8x 256", 40, pop_gap=2)
    segment.reset = (0, 13)
    after = Segment("after the reset", rng, gap=0)
    add_job(after, "first job after reset", 7, "8x 64", 5, idle=6)
    add_job(after, "second job after reset", 8, "1x qpsk", 5)
    return [segment, after]


def random_segment(rng, index):
    """Jobs of random flags, sizes and faults, with stale frames and leftovers between frames."""
    segment = Segment(f"random {index}", rng, gap=rng.choice([0, 10, 30, 60]))
    seq = rng.randrange(1 << 16)
    faults = [None] * 6 + ["early_tlast", "tlast_inside", "marker_inside", "lost_tlast", "long", "truncated"]
    for number in range(rng.randrange(6, 14)):
        mix = rng.choice(sorted(MIXES))
        layers, mods = MIXES[mix]
        vectors = rng.choice([1, 2, 3, rng.randrange(4, 40), rng.randrange(100, 200)])
        per_vector = -(-sum(dsc.BITS_PER_SYMBOL[m] for m in mods) // BEAT_BYTES)
        total = vectors * per_vector
        if rng.random() < 0.3:
            segment.tail_beats(rng.randrange(1, 4))
        if rng.random() < 0.3:
            segment.frame(seq - rng.randrange(1, 128), 1, (QPSK,), rng.randrange(1, 4))
        kind = rng.random()
        if kind < 0.2:
            # Plain job, sometimes over a frame with its own tag
            if rng.random() < 0.5:
                segment.frame(seq, layers, mods, rng.randrange(1, 4))
            segment.jobs.append(Job(f"random plain {number}", seq, prior=False, tail=rng.randrange(5, 30)))
        elif kind < 0.27:
            add_job(segment, f"random malformed {number}", seq, mix, vectors, malformed=True, tail=rng.randrange(5, 30))
        else:
            fault = rng.choice(faults)
            position = rng.randrange(1, total) if total > 1 else 0
            if fault == "early_tlast" or fault == "long":
                position = rng.randrange(total)
            if fault in ("marker_inside", "tlast_inside", "truncated") and total < 2:
                fault = None
            options = {"pop_gap": rng.choice([0, 0, 1, 3, 8]), "idle": rng.randrange(1, 10),
                       "tail": rng.randrange(5, 30)}
            if rng.random() < 0.2:
                options["stop"] = rng.randrange(0, vectors + 1)
            if rng.random() < 0.15:
                pops = rng.randrange(0, vectors + 1)
                options["lower"] = (pops, pops)
            if vectors > 100 and rng.random() < 0.5:
                options["pop_hold"] = rng.randrange(100, 1500)
            job = add_job(segment, f"random {number}", seq, mix, vectors, fault=fault, position=position, **options)
            job.stop_code = dsc.CODE_CHAN_READ_ERROR
        seq += 1
    return segment


# ---------------------------------------------------------------------------
# Output
# ---------------------------------------------------------------------------

def write(segments, path):
    lines = [f"segments {len(segments)}"]
    for segment in segments:
        results = resolve(segment)
        reset_job, reset_at = segment.reset if segment.reset else (-1, 0)
        if segment.reset:
            reset_at += max(results[reset_job]["marker"], results[reset_job]["first"][1])
        lines.append(f"segment {segment.name.replace(' ', '_')} {len(segment.beats)} {len(segment.jobs)} "
                     f"{segment.gap} {reset_job} {reset_at}")
        for beat in segment.beats:
            lines.append(f"b {int(beat.start)} {beat.tag} {int(beat.last)} "
                         f"{int.from_bytes(beat.data, 'little'):064x}")
        for job, result in zip(segment.jobs, results):
            code = (dsc.CODE_MALFORMED if job.malformed else
                    getattr(job, "stop_code", dsc.CODE_CHAN_READ_ERROR) if job.stop < job.desc.vectors else
                    dsc.CODE_OK)
            lower_after, lower_to = job.lower if job.lower else (-1, 0)
            mode, err_code, err_stop = result["error"]
            mods = " ".join(str(m) for m in job.desc.mods[:8])
            lines.append(
                f"job {job.name.replace(' ', '_')} {job.seq} {int(job.prior)} {code} {job.desc.layers} {mods} "
                f"{job.desc.vectors} {job.stop} {lower_after} {lower_to} {job.pop_hold} {job.pop_gap} {job.idle} "
                f"{job.tail} {int(job.expect_full)} {result['first'][0]} {result['first'][1]} {result['marker']} "
                f"{result['per_vector']} "
                f"{result['end'][0]} {result['end'][1]} {mode} {err_code} {err_stop} {len(result['vectors'])}")
            for a_max, values in result["vectors"]:
                row = bytes(value & 0xFF for value in values) + bytes(VECTOR_BYTES - len(values))
                lines.append(f"v {a_max} {int.from_bytes(row, 'little'):0128x}")
            describe(segment, job, result)
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def describe(segment, job, result):
    mode, code, stop = result["error"]
    error = {ERR_NONE: "no error", ERR_REQUIRED: f"{dsc.CODE_NAMES[code]} at {stop}",
             ERR_OPTIONAL: f"{dsc.CODE_NAMES[code]} at {stop} or none (tie)"}[mode]
    kind = "malformed" if job.malformed else "flagged" if job.prior else "plain"
    low, high = result["end"]
    leaves = f"leaves at beat {low}" if low == high else f"leaves between beats {low} and {high}"
    print(f"cases: {segment.name}: {job.name}: {kind}, {len(result['vectors'])} vectors popped, {error}, {leaves}",
          flush=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=6, help="random segments")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    segments = [good_frames(rng), backpressure(rng), errors(rng), stale_frames(rng), fifo_full(rng), stops(rng),
                wrap(rng)]
    segments += reset_mid_frame(rng)
    index = 0
    while index < args.random:
        segment = random_segment(rng, index)
        try:
            resolve(segment)
        except ValueError as error:
            print(f"cases: random {index} drawn again: {error}", flush=True)
            continue
        segments.append(segment)
        index += 1
    write(segments, args.out)
    print(f"cases: {len(segments)} segments, {sum(len(s.jobs) for s in segments)} jobs, "
          f"{sum(len(s.beats) for s in segments)} beats written to {args.out}", flush=True)


if __name__ == "__main__":
    main()
