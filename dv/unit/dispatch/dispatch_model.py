#!/usr/bin/env python3
"""Stimulus and expected results for the dispatch and soft-output bench.

The node-budget ledger, the LLR arithmetic, the a priori hand-off and the
egress byte order follow the dispatch chapter of the specification. Each job
is written as one block of text lines that the bench reads with $fscanf.
"""

import argparse
import random
import sys

ROB_DEPTH = 128
MAX_BITS = 64
MAX_LAYERS = 8
BITS_PER_SYMBOL = {0: 2, 1: 4, 2: 6, 3: 8}


def ledger(count, base, limit, want):
    """Caps, nodes used and unused credit for every vector of a job."""
    pool = 0
    caps, nodes, credit = [], [], []
    for vector in range(count):
        added = credit[vector - ROB_DEPTH] if vector >= ROB_DEPTH else 0
        available = pool + added
        grant = min(available, limit)
        pool = available - grant
        cap = min(base + grant, 65535)
        used = min(cap, want[vector])
        caps.append(cap)
        nodes.append(used)
        credit.append(cap - used)
    return caps, nodes


def scaled_diff(diff, mant, exp):
    """D, the difference times the context scale, rounded half up."""
    shift = exp - 31
    product = diff * mant
    if shift >= 0:
        return product << shift
    return (product + (1 << (-shift - 1))) >> -shift


def llr_value(diff, has_counter, hyp, mant, exp, clip, prior, extrinsic):
    """One LLR as a signed integer; prior is the bit's a priori byte."""
    sign = -1 if hyp else 1
    if not has_counter:
        return sign * clip
    value = scaled_diff(diff, mant, exp)
    if not extrinsic:
        return sign * min(clip, value)
    prior = max(prior, -127)
    return max(-clip, min(clip, sign * value - prior))


def signed_byte(value):
    return value - 256 if value >= 128 else value


def vector_bytes(layers, mods, perm, hyp, has, diff, mant, exp, clip, empty=False,
                 prior=None, extrinsic=False):
    """Output row in original layer order; prior holds the row's a priori bytes."""
    if empty:
        return [0] * MAX_BITS
    prior = prior or [0] * MAX_BITS
    tree_start = []
    position = 0
    for level in range(layers):
        tree_start.append(position)
        position += BITS_PER_SYMBOL[mods[perm[level]]]
    out = [0] * MAX_BITS
    row = 0
    for layer in range(layers):
        level = perm.index(layer)
        for bit in range(BITS_PER_SYMBOL[mods[layer]]):
            entry = tree_start[level] + bit
            value = llr_value(diff[entry], has[entry], hyp[entry], mant, exp, clip,
                              signed_byte(prior[row + bit]), extrinsic)
            out[row + bit] = value & 0xFF
        row += BITS_PER_SYMBOL[mods[layer]]
    return out


def random_diff(rng):
    pick = rng.random()
    if pick < 0.25:
        return rng.randrange(0, 1 << 24)
    if pick < 0.5:
        return rng.randrange(0, 1 << 16)
    if pick < 0.6:
        return 0
    return rng.randrange(0, 1 << 20)


def prior_bytes(rng, bits):
    """A priori row of a vector: zeros, extremes and random bytes, zero at and above B."""
    row = [0] * MAX_BITS
    for index in range(bits):
        pick = rng.random()
        if pick < 0.25:
            row[index] = 0
        elif pick < 0.35:
            row[index] = rng.choice([0x80, 0x81, 0x7F, 0x01, 0xFF])
        else:
            row[index] = rng.randrange(256)
    return row


def prior_max(row):
    return max(min(127, abs(signed_byte(value))) for value in row)


def make_job(rng, prior_rng, spec):
    layers = spec["layers"]
    mods = spec.get("mods") or [rng.randrange(4) for _ in range(layers)]
    mods = mods + [0] * (MAX_LAYERS - len(mods))
    count = spec["vectors"]
    group = spec["group"]
    prior = spec.get("prior", False)
    extrinsic = prior and not spec.get("posterior", False)
    contexts = []
    for index in range(4):
        perm = list(range(layers))
        rng.shuffle(perm)
        if index == 3 and spec.get("extreme_scale"):
            mant, exp = rng.choice([(0xFFFF, 127), (0x8000, -128), (0, 0)])
        elif index == 2:
            # A power-of-two mantissa lets the bench place exact rounding ties
            mant, exp = 0x8000, rng.randrange(-6, 14)
        else:
            mant = rng.randrange(1 << 15, 1 << 16)
            exp = rng.randrange(-6, 14)
        contexts.append((mant, exp, perm))
    bits = sum(BITS_PER_SYMBOL[mods[layer]] for layer in range(layers))
    low, high = spec["want"]
    want = [rng.randrange(low, high + 1) for _ in range(count)]
    caps, nodes = ledger(count, spec["base"], spec["limit"], want)
    vectors = []
    for vector in range(count):
        ctx = (vector // group) % 4
        mant, exp, perm = contexts[ctx]
        hyp = [rng.randrange(2) if e < bits else 0 for e in range(MAX_BITS)]
        has = [(1 if rng.random() < 0.9 else 0) if e < bits else 0 for e in range(MAX_BITS)]
        diff = [random_diff(rng) if e < bits else 0 for e in range(MAX_BITS)]
        if mant == 0x8000 and 31 - exp >= 16:
            for e in range(bits):
                tie = (2 * rng.randrange(0, 64) + 1) << (31 - exp - 16)
                if rng.random() < 0.3 and tie < (1 << 24):
                    diff[e] = tie
        empty = rng.random() < 0.02
        if empty:
            # Aborted with no leaf: every bit has a counter and a zero difference
            has = [1 if e < bits else 0 for e in range(MAX_BITS)]
            diff = [0] * MAX_BITS
        if prior:
            # Differences above 2^24 come only with the extrinsic widening
            for e in range(bits):
                if not empty and prior_rng.random() < 0.05:
                    diff[e] = prior_rng.randrange(1 << 24, 1 << 25)
            la = prior_bytes(prior_rng, bits)
            a_max = prior_max(la)
        else:
            # A plain job must ignore whatever the FIFO head shows
            la = [prior_rng.randrange(256) for _ in range(MAX_BITS)]
            a_max = prior_rng.randrange(128)
        out = vector_bytes(layers, mods, perm, hyp, has, diff, mant, exp, spec["clip"], empty,
                           la if prior else None, extrinsic)
        vectors.append((ctx, want[vector], caps[vector], nodes[vector], hyp, has, diff, out,
                        empty, la, a_max))
    return layers, mods, bits, contexts, vectors


def bits_to_hex(bits):
    return "%016x" % sum(bit << index for index, bit in enumerate(bits))


JOBS = [
    dict(name="eight layers, credit", layers=8, mods=[2] * 8, vectors=700, group=96,
         base=48, limit=40, clip=127, want=(8, 90)),
    dict(name="mixed QPSK and 256-QAM", layers=4, mods=[0, 3, 3, 0], vectors=400, group=50,
         base=24, limit=16, clip=100, want=(4, 60), reset_at=600),
    dict(name="one layer QPSK", layers=1, mods=[0], vectors=300, group=7,
         base=2, limit=3, clip=31, want=(1, 4)),
    dict(name="credit disabled", layers=3, mods=[2, 2, 2], vectors=260, group=96,
         base=20, limit=0, clip=64, want=(5, 40)),
    dict(name="random modulations, extreme scales", layers=6, mods=None, vectors=500,
         group=33, base=30, limit=65535, clip=127, want=(1, 200), extreme_scale=True),
    dict(name="cap saturation", layers=2, mods=[1, 3], vectors=300, group=96,
         base=65500, limit=65535, clip=90, want=(1, 65535)),
    dict(name="full rate, one-beat vectors", layers=2, mods=[1, 1], vectors=1000, group=96,
         base=8, limit=8, clip=127, want=(2, 12), rate=True),
    dict(name="a priori, extrinsic, eight 256-QAM layers", layers=8, mods=[3] * 8, vectors=400,
         group=64, base=40, limit=30, clip=127, want=(8, 90), prior=True, reset_at=700),
    dict(name="a priori, posterior, random modulations", layers=5, mods=None, vectors=300,
         group=40, base=30, limit=20, clip=100, want=(4, 80), prior=True, posterior=True),
    dict(name="a priori, extrinsic, low clip, extreme scales", layers=3, mods=[1, 2, 3],
         vectors=300, group=25, base=20, limit=65535, clip=40, want=(1, 120), prior=True,
         extreme_scale=True),
    dict(name="a priori, extrinsic, full rate", layers=2, mods=[1, 1], vectors=1000, group=96,
         base=8, limit=8, clip=127, want=(2, 12), rate=True, prior=True),
    dict(name="plain after a priori", layers=4, mods=[2, 2, 2, 2], vectors=200, group=50,
         base=24, limit=16, clip=127, want=(4, 60)),
]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    # A second generator for the a priori bytes leaves the plain jobs' draws as they were
    prior_rng = random.Random(args.seed * 1000003 + 17)
    with open(args.out, "w") as out:
        out.write("jobs %d\n" % len(JOBS))
        for number, spec in enumerate(JOBS):
            layers, mods, bits, contexts, vectors = make_job(rng, prior_rng, spec)
            prior = spec.get("prior", False)
            posterior = spec.get("posterior", False)
            out.write("job %d %s %d %d %d %d %d %d %d %d %d\n" % (
                layers, " ".join(str(mod) for mod in mods), spec["base"], spec["limit"],
                spec["clip"], len(vectors), bits, spec.get("reset_at", 0),
                1 if spec.get("rate") else 0, 1 if prior else 0, 1 if posterior else 0))
            for mant, exp, perm in contexts:
                levels = perm + [0] * (MAX_LAYERS - len(perm))
                out.write("ctx %d %d %s\n" % (mant, exp, " ".join(str(layer) for layer in levels)))
            for (ctx, want, cap, used, hyp, has, diff, expected, empty, la,
                 a_max) in vectors:
                out.write("vec %d %d %d %d %s %s %d %d %s %s %s\n" % (
                    ctx, want, cap, used, bits_to_hex(hyp), bits_to_hex(has),
                    1 if empty else 0, a_max,
                    " ".join("%07x" % value for value in diff),
                    " ".join("%02x" % value for value in expected),
                    " ".join("%02x" % value for value in la)))
            mode = ("posterior" if posterior else "extrinsic") if prior else "plain"
            print("model: job %d (%s): %d vectors, %d bytes each, caps %d to %d, %s" % (
                number, spec["name"], len(vectors), bits,
                min(v[2] for v in vectors), max(v[2] for v in vectors), mode))
    return 0


if __name__ == "__main__":
    sys.exit(main())
