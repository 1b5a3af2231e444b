#!/usr/bin/env python3
"""Write the descriptor flag cases of the control bench from the job model.

Each line holds a 64-byte descriptor image in hex (byte 0 lowest) and the
completion code and record flags that the job model gives it. The model runs
each job whole, on a channel and frames that hold no fault, so the code is
OK or malformed and the flags are those of the record.
"""

import argparse
import pathlib
import sys

import numpy as np

MODEL_PATH = pathlib.Path(__file__).resolve().parents[2] / "model"
sys.path.insert(0, str(MODEL_PATH))

from kurmodel import datapath, descriptor, stream, system  # noqa: E402

DESC_ADDRESS = 0x2_0000_1000
CHAN_BASE = 0x1_0000_0000
VECTORS = 2


def base_descriptor(tag):
    """The control bench's default descriptor, with two vectors."""
    return descriptor.Descriptor(
        tag=tag, layers=4, antennas=16, tuple_size=8, mods=[2, 2, 2, 2, 0, 0, 0, 0],
        vectors=VECTORS, group=8, chan_base=CHAN_BASE, chan_stride=0x400, n0=256, rho=0,
        llr_scale=256, llr_clip=100, base_budget=32, credit_limit=8, beta=1 << 14,
        pivot_threshold=10)


def descriptors():
    """Every flags byte, then the flag combinations beside other broken fields."""
    cases = []
    for flags in range(256):
        desc = base_descriptor(0x5000 + flags)
        desc.direction = flags & descriptor.FLAG_DOWNLINK
        desc.prior = bool(flags & descriptor.FLAG_PRIOR)
        desc.posterior = bool(flags & descriptor.FLAG_POSTERIOR)
        desc.flags_reserved = flags >> descriptor.FLAG_RESERVED_SHIFT
        cases.append(desc)
    for flags in (1, 2, 3, 4, 6, 7):
        for broken in ("layers", "llr_scale", "n0"):
            desc = base_descriptor(0x5100 + 8 * flags + len(cases) % 8)
            desc.direction = flags & descriptor.FLAG_DOWNLINK
            desc.prior = bool(flags & descriptor.FLAG_PRIOR)
            desc.posterior = bool(flags & descriptor.FLAG_POSTERIOR)
            setattr(desc, broken, 0)
            cases.append(desc)
    return cases


def channel_image(rng):
    """A well-conditioned channel of 16 rows, 8 layers of 16-bit I and Q."""
    words = rng.integers(-6000, 6000, size=(16, 8, 2)).astype("<i2")
    return words.tobytes()


def run(desc, rng, seq):
    """Completion record of one job run alone from reset."""
    memory = system.MemoryImage()
    memory.write_bytes(DESC_ADDRESS, desc.pack())
    memory.write_bytes(CHAN_BASE, channel_image(rng))
    model = system.Subsystem(memory, datapath.Datapath())
    model.seq = seq
    ingress = []
    prior = []
    # A malformed job takes nothing from either stream
    if not descriptor.malformed_reasons(desc):
        samples = [rng.integers(-3000, 3000, 16) + 1j * rng.integers(-3000, 3000, 16)
                   for _ in range(VECTORS)]
        ingress = stream.build_frame(desc, seq, samples)
    if desc.prior and not descriptor.malformed_reasons(desc):
        llrs = [list(rng.integers(-128, 128, desc.bits_per_vector())) for _ in range(VECTORS)]
        prior = stream.build_prior_frame(desc, seq, llrs)
    result, _ = model.run_job(DESC_ADDRESS, ingress, 0, prior_beats=prior)
    return result.completion


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    lines = []
    codes = {}
    for index, desc in enumerate(descriptors()):
        completion = run(desc, rng, index)
        image = int.from_bytes(desc.pack(), "little")
        lines.append(f"{image:0128x} {completion.code} {completion.flags_field()}")
        codes[completion.code] = codes.get(completion.code, 0) + 1
    pathlib.Path(args.out).parent.mkdir(parents=True, exist_ok=True)
    pathlib.Path(args.out).write_text("\n".join(lines) + "\n")
    summary = ", ".join(f"{count} with code {code}" for code, count in sorted(codes.items()))
    print(f"flag cases: {len(lines)} descriptors, {summary}, written to {args.out}")


if __name__ == "__main__":
    main()
