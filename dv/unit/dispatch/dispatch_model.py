#!/usr/bin/env python3
"""Stimulus and expected results for the dispatch and soft-output bench.

The node-budget ledger, the LLR arithmetic and the egress byte order follow
the dispatch chapter of the specification. Each job is written as one block
of text lines that the bench reads with $fscanf.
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


def llr_byte(diff, has_counter, hyp, mant, exp, clip):
    if has_counter:
        shift = exp - 31
        product = diff * mant
        if shift >= 0:
            value = product << shift
        else:
            value = (product + (1 << (-shift - 1))) >> -shift
        magnitude = min(clip, value)
    else:
        magnitude = clip
    llr = -magnitude if hyp else magnitude
    return llr & 0xFF


def vector_bytes(layers, mods, perm, hyp, has, diff, mant, exp, clip):
    tree = [llr_byte(diff[e], has[e], hyp[e], mant, exp, clip) for e in range(MAX_BITS)]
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
            out[row + bit] = tree[tree_start[level] + bit]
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


def make_job(rng, spec):
    layers = spec["layers"]
    mods = spec.get("mods") or [rng.randrange(4) for _ in range(layers)]
    mods = mods + [0] * (MAX_LAYERS - len(mods))
    count = spec["vectors"]
    group = spec["group"]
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
        if rng.random() < 0.02:
            # Aborted with no leaf: every bit has a counter and a zero difference
            has = [1 if e < bits else 0 for e in range(MAX_BITS)]
            diff = [0] * MAX_BITS
        out = vector_bytes(layers, mods, perm, hyp, has, diff, mant, exp, spec["clip"])
        vectors.append((ctx, want[vector], caps[vector], nodes[vector], hyp, has, diff, out))
    return layers, mods, bits, contexts, vectors


def bits_to_hex(bits):
    return "%016x" % sum(bit << index for index, bit in enumerate(bits))


JOBS = [
    dict(name="eight layers, credit", layers=8, mods=[2] * 8, vectors=700, group=96,
         base=48, limit=40, clip=127, want=(8, 90)),
    dict(name="mixed QPSK and 256-QAM", layers=4, mods=[0, 3, 3, 0], vectors=400, group=50,
         base=24, limit=16, clip=100, want=(4, 60)),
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
]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    with open(args.out, "w") as out:
        out.write("jobs %d\n" % len(JOBS))
        for number, spec in enumerate(JOBS):
            layers, mods, bits, contexts, vectors = make_job(rng, spec)
            reset_at = 600 if number == 1 else 0
            out.write("job %d %s %d %d %d %d %d %d %d\n" % (
                layers, " ".join(str(mod) for mod in mods), spec["base"], spec["limit"],
                spec["clip"], len(vectors), bits, reset_at, 1 if spec.get("rate") else 0))
            for mant, exp, perm in contexts:
                levels = perm + [0] * (MAX_LAYERS - len(perm))
                out.write("ctx %d %d %s\n" % (mant, exp, " ".join(str(layer) for layer in levels)))
            for ctx, want, cap, used, hyp, has, diff, expected in vectors:
                out.write("vec %d %d %d %d %s %s %s %s\n" % (
                    ctx, want, cap, used, bits_to_hex(hyp), bits_to_hex(has),
                    " ".join("%06x" % value for value in diff),
                    " ".join("%02x" % value for value in expected)))
            print("model: job %d (%s): %d vectors, %d bytes each, caps %d to %d" % (
                number, spec["name"], len(vectors), bits,
                min(v[2] for v in vectors), max(v[2] for v in vectors)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
