#!/usr/bin/env python3
"""Stimulus and expected reorder writes for the soft-output bench."""

import argparse
import random
import sys
from fractions import Fraction

ROB_DEPTH = 128
MAX_BITS = 64
MAX_LAYERS = 8
LANES = 16
CONTEXTS = 4
DIFF_BITS = 25
BITS_PER_SYMBOL = {0: 2, 1: 4, 2: 6, 3: 8}

PLAIN, POSTERIOR, EXTRINSIC = "plain", "posterior", "extrinsic"

# Bits of the records by the case of the table that decides them
tally = {}


def count(case):
    tally[case] = tally.get(case, 0) + 1


# ---------------------------------------------------------------------------
# Expected LLRs
# ---------------------------------------------------------------------------

# The rules of Dispatch, node budget and soft output (Soft output, LLR of one
# bit), in exact fractions rather than the unit's shifts
def posterior_magnitude(diff, mant, exp):
    """D = floor(d * m * 2^(e - 31) + 1/2)."""
    value = Fraction(diff * mant) * Fraction(2) ** (exp - 31) + Fraction(1, 2)
    return value.numerator // value.denominator


def llr(mode, clip, mant, exp, empty, hyp, has_counter, diff, prior):
    """Signed LLR of one bit; prior is the signed a priori byte."""
    if empty:
        count("empty")
        return 0
    sign = -1 if hyp else 1
    if not has_counter:
        count("no counter")
        return sign * clip
    magnitude = posterior_magnitude(diff, mant, exp)
    if magnitude >= 254:
        count(f"D at or above 254, {mode}")
    if magnitude in (254, 255):
        count(f"D {magnitude}, {mode}")
    if mode != EXTRINSIC:
        count(f"{mode}, D {'below' if magnitude < clip else 'at or above'} the clip")
        return sign * min(clip, magnitude)
    if prior in (-128, 127, 0):
        count(f"extrinsic, La {prior}")
    if prior == -128 and abs(sign * magnitude + 127) < clip:
        count("extrinsic, La -128 inside the clip")
    prior = -127 if prior == -128 else prior
    value = sign * magnitude - prior
    count(f"extrinsic, {'inside' if abs(value) < clip else 'at or beyond'} the clip")
    return max(-clip, min(clip, value))


def layer_offsets(mods, layers):
    offsets = [0]
    for layer in range(layers):
        offsets.append(offsets[-1] + BITS_PER_SYMBOL[mods[layer]])
    return offsets


def tree_positions(mods, layers, perm):
    """Row byte of every record entry, tree order (leaf level first)."""
    offsets = layer_offsets(mods, layers)
    positions = []
    for level in range(layers):
        layer = perm[level]
        positions += [offsets[layer] + bit for bit in range(BITS_PER_SYMBOL[mods[layer]])]
    return positions


def expected_row(job, ctx, record, prior_row):
    mant, exp, perm = job["contexts"][ctx]
    row = [0] * MAX_BITS
    for entry, byte in enumerate(tree_positions(job["mods"], job["layers"], perm)):
        prior = signed_byte(prior_row[byte]) if prior_row is not None else 0
        value = llr(job["mode"], job["clip"], mant, exp, record["empty"], record["hyp"][entry],
                    record["has"][entry], record["diff"][entry], prior)
        row[byte] = value & 0xFF
    return row


# ---------------------------------------------------------------------------
# Random records
# ---------------------------------------------------------------------------

def signed_byte(value):
    return value - 256 if value >= 128 else value


def diff_for(rng, mant, exp, clip, prior, sign):
    """A difference that often lands D near the clip, near the a priori LLR or at 254 and above."""
    pick = rng.random()
    if mant == 0x8000 and exp == 16:
        # D equals the difference in this context
        if pick < 0.25:
            return rng.choice([253, 254, 255, 256, 257, 300, 511, 512, (1 << DIFF_BITS) - 1])
        if pick < 0.6:
            target = sign * prior + rng.randint(-clip - 2, clip + 2)
            return max(0, target)
        if pick < 0.75:
            return rng.choice([0, 1, clip - 1, clip, clip + 1, 127, 128])
        return rng.randrange(0, 400)
    if pick < 0.3:
        return rng.randrange(0, 1 << DIFF_BITS)
    if pick < 0.6:
        return rng.randrange(0, 1 << 18)
    if pick < 0.7:
        return 0
    return rng.randrange(0, 1 << 22)


def prior_byte(rng, extremes):
    pick = rng.random()
    if pick < extremes:
        return rng.choice([-128, -127, 127, 0, -1, 1, 126])
    if pick < extremes + 0.1:
        return 0
    return rng.randint(-128, 127)


def make_contexts(rng, layers, spec):
    contexts = []
    for index in range(CONTEXTS):
        perm = list(range(layers))
        rng.shuffle(perm)
        if index == 0:
            mant, exp = 0x8000, 16
        elif index == 1:
            # A power-of-two mantissa lets the bench place exact rounding ties
            mant, exp = 0x8000, rng.randrange(-6, 14)
        elif index >= 2 and spec.get("extreme_scale"):
            # Scales past the shifter's range and just inside it
            mant, exp = spec["extreme_scale"][index - 2]
        else:
            mant, exp = rng.randrange(1 << 15, 1 << 16), rng.randrange(-6, 20)
        contexts.append((mant, exp, perm))
    return contexts


def make_record(rng, job, ctx, prior_row):
    mant, exp, perm = job["contexts"][ctx]
    bits = job["bits"]
    beats = (bits + LANES - 1) // LANES
    entries = beats * LANES
    positions = tree_positions(job["mods"], job["layers"], perm)
    junk = job.get("junk", False)
    hyp, has, diff = [], [], []
    for entry in range(entries):
        if entry >= bits:
            # Entries past the record's bits are never placed in the row
            hyp.append(rng.randrange(2) if junk else 0)
            has.append(rng.randrange(2) if junk else 0)
            diff.append(rng.randrange(1 << DIFF_BITS) if junk else 0)
            continue
        bit = rng.randrange(2)
        prior = signed_byte(prior_row[positions[entry]]) if prior_row is not None else 0
        hyp.append(bit)
        has.append(1 if rng.random() < 0.9 else 0)
        diff.append(diff_for(rng, mant, exp, job["clip"], prior, -1 if bit else 1))
    if mant == 0x8000 and 31 - exp >= 16:
        for entry in range(bits):
            tie = (2 * rng.randrange(0, 256) + 1) << (31 - exp - 16)
            if rng.random() < 0.3 and tie < (1 << DIFF_BITS):
                diff[entry] = tie
    empty = 0
    if rng.random() < job.get("empty", 0.03):
        # No leaf: every beat carries empty, and the rest of the record
        # either follows the engine (counter set, zero difference) or is random
        empty = 1
        if rng.random() < 0.5:
            has = [1 if entry < bits else 0 for entry in range(entries)]
            diff = [0] * entries
            hyp = [0] * entries
    return dict(hyp=hyp, has=has, diff=diff, empty=empty, beats=beats)


def make_prior_row(rng, job):
    row = []
    for byte in range(MAX_BITS):
        if byte < job["bits"]:
            row.append(prior_byte(rng, job.get("extremes", 0.3)) & 0xFF)
        else:
            # The dispatcher writes zero past B; a job may put junk there instead
            row.append(rng.randrange(256) if job.get("junk") else 0)
    return row


# ---------------------------------------------------------------------------
# Schedule: hand-off writes in vector order, records in any order
# ---------------------------------------------------------------------------

def schedule(rng, job, store):
    """Cycle-stamped writes and beats, and the expected reorder writes.

    store maps a slot to the row the slot store holds at the job's start, or
    None when unknown; it is updated with the job's writes.
    """
    vectors = job["vectors"]
    writes_store = job["mode"] != PLAIN or job.get("plain_writes", False)
    write_rate = job.get("write_rate", 0.6)
    beat_rate = job.get("beat_rate", 0.8)
    lead = job.get("lead", 1)

    written_at = {}
    finished_at = {}
    rows = {}
    waiting = []
    writes, beats, expected = [], [], []
    next_vector = 0
    current = None
    cycle = 0
    while len(finished_at) < vectors:
        # Hand off the next vector once its slot's previous owner has been read
        if next_vector < vectors:
            previous = next_vector - ROB_DEPTH
            free = previous < 0 or (previous in finished_at and finished_at[previous] < cycle)
            if free and rng.random() < write_rate:
                slot = next_vector % ROB_DEPTH
                if writes_store:
                    row = make_prior_row(rng, job)
                    writes.append((cycle, slot, row))
                    store[slot] = row
                rows[next_vector] = store.get(slot)
                written_at[next_vector] = cycle
                waiting.append(next_vector)
                next_vector += 1

        # Send one beat: go on with the record or start one whose write is done
        if current is None:
            ready = [vector for vector in waiting if written_at[vector] + lead <= cycle]
            if ready and rng.random() < beat_rate:
                vector = rng.choice(ready[:job.get("window", ROB_DEPTH)])
                waiting.remove(vector)
                ctx = rng.randrange(CONTEXTS)
                prior_row = rows[vector] if job["mode"] == EXTRINSIC else None
                record = make_record(rng, job, ctx, prior_row)
                credit = rng.choice([0, 1, 65535, rng.randrange(65536)])
                current = dict(vector=vector, ctx=ctx, record=record, credit=credit, beat=0)
                expected.append((vector % ROB_DEPTH, ctx, credit, expected_row(job, ctx, record, prior_row)))
        if current is not None and (current["beat"] == 0 or rng.random() < job.get("gapless", 0.9)):
            record = current["record"]
            beat = current["beat"]
            lanes = slice(beat * LANES, (beat + 1) * LANES)
            beats.append(dict(
                at=cycle, slot=current["vector"] % ROB_DEPTH, ctx=current["ctx"],
                nodes=current["credit"] if beat == 0 else rng.randrange(65536),
                first=int(beat == 0), last=int(beat == record["beats"] - 1), empty=record["empty"],
                hyp=record["hyp"][lanes], has=record["has"][lanes], diff=record["diff"][lanes]))
            current["beat"] += 1
            if current["beat"] == record["beats"]:
                finished_at[current["vector"]] = cycle
                current = None
        cycle += 1
    return writes, beats, expected, cycle


# ---------------------------------------------------------------------------
# Jobs
# ---------------------------------------------------------------------------

JOBS = [
    dict(name="plain_from_random_state", mode=PLAIN, layers=4, mods=[2, 3, 0, 1], clip=127,
         vectors=200),
    dict(name="extrinsic_every_slot_256qam", mode=EXTRINSIC, layers=8, mods=[3] * 8, clip=127,
         vectors=400, beat_rate=1.0, gapless=1.0, write_rate=0.9),
    dict(name="extrinsic_clip_1", mode=EXTRINSIC, layers=3, mods=[1, 2, 0], clip=1, vectors=300,
         extremes=0.5),
    dict(name="posterior_store_written", mode=POSTERIOR, layers=5, mods=None, clip=90, vectors=300,
         junk=True,
         extreme_scale=[(0xC001, -12), (0x8000, 40)]),
    dict(name="extrinsic_extremes_junk_lanes", mode=EXTRINSIC, layers=6, mods=None, clip=127,
         vectors=400, extremes=0.7, junk=True, empty=0.08,
         extreme_scale=[(0xFFFF, 38), (0xFFFF, -128)]),
    dict(name="plain_after_extrinsic", mode=PLAIN, layers=6, mods=None, clip=127, vectors=300),
    dict(name="extrinsic_one_beat_back_to_back", mode=EXTRINSIC, layers=2, mods=[1, 1], clip=100,
         vectors=700, beat_rate=1.0, write_rate=1.0, window=1),
    dict(name="posterior_clip_127_after_plain", mode=POSTERIOR, layers=1, mods=[3], clip=127,
         vectors=200, extremes=0.5),
    dict(name="extrinsic_gaps_mixed", mode=EXTRINSIC, layers=7, mods=None, clip=64, vectors=300,
         beat_rate=0.5, gapless=0.6, write_rate=0.3, lead=1),
    dict(name="extrinsic_late_writes_clip_127", mode=EXTRINSIC, layers=8, mods=None, clip=127,
         vectors=300, write_rate=0.2, beat_rate=1.0,
         extreme_scale=[(1, 35), (0xFFFF, 127)]),
]


def hex_bits(bits):
    return "%04x" % sum(bit << index for index, bit in enumerate(bits))


def hex_row(row):
    return "".join("%02x" % value for value in reversed(row))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    store = {}
    with open(args.out, "w") as out:
        out.write("jobs %d\n" % len(JOBS))
        for number, spec in enumerate(JOBS):
            job = dict(spec)
            layers = job["layers"]
            mods = job["mods"] or [rng.randrange(4) for _ in range(layers)]
            job["mods"] = mods + [0] * (MAX_LAYERS - len(mods))
            job["bits"] = sum(BITS_PER_SYMBOL[mod] for mod in mods)
            job["contexts"] = make_contexts(rng, layers, job)
            writes, beats, expected, cycles = schedule(rng, job, store)
            out.write("job %s %d %s %d %d %d %d %d %d %d\n" % (
                job["name"], layers, " ".join(str(mod) for mod in job["mods"]), job["clip"],
                int(job["mode"] != PLAIN), int(job["mode"] == POSTERIOR), cycles, len(writes),
                len(beats), len(expected)))
            for mant, exp, perm in job["contexts"]:
                levels = perm + [0] * (MAX_LAYERS - len(perm))
                out.write("ctx %d %d %s\n" % (mant, exp, " ".join(str(layer) for layer in levels)))
            for cycle, slot, row in writes:
                out.write("w %d %d %s\n" % (cycle, slot, hex_row(row)))
            for beat in beats:
                out.write("b %d %d %d %d %d %d %d %s %s %s\n" % (
                    beat["at"], beat["slot"], beat["ctx"], beat["nodes"], beat["first"], beat["last"],
                    beat["empty"], hex_bits(beat["hyp"]), hex_bits(beat["has"]),
                    " ".join("%07x" % value for value in beat["diff"])))
            for slot, ctx, credit, row in expected:
                out.write("e %d %d %d %s\n" % (slot, ctx, credit, hex_row(row)))
            print("cases: job %d (%s, %s): %d bytes a vector, %d records, %d store writes, %d cycles" % (
                number, job["name"], job["mode"], job["bits"], len(expected), len(writes), cycles))
    for case in sorted(tally):
        print("cases: %6d bits: %s" % (tally[case], case))
    return 0


if __name__ == "__main__":
    sys.exit(main())
