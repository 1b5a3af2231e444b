#!/usr/bin/env python3
# Case folder generator

import argparse
import math
import multiprocessing
import os
import sys
import time
from dataclasses import replace

# Keep BLAS on one thread: the matrices are small and cases are written side by side
for variable in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(variable, "1")

import numpy as np  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from kurmodel import descriptor as dsc  # noqa: E402
from kurmodel import pam  # noqa: E402
from kurmodel import registers as reg  # noqa: E402
from kurmodel import stream  # noqa: E402
from kurmodel.datapath import Datapath  # noqa: E402
from kurmodel.casegen import BASE_TIMEOUT, CPL_BASE, DESC_BASE, CaseBuilder  # noqa: E402

try:
    import yaml
except ImportError:
    yaml = None

ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
DEFAULT_CASES = os.path.join(ROOT, "dv", "tests", "cases")
DEFAULT_OUT = os.path.join(ROOT, "build", "cases")

SLOT_HOLD_PERIODS = 0.8 * 128

SECOND_DESC_BASE = DESC_BASE + 0x8000
SECOND_CPL_BASE = CPL_BASE + 0x8000


class CaseError(Exception):
    pass


def load_definition(path):
    if yaml is None:
        raise CaseError("PyYAML is needed to read case definitions (Debian package python3-yaml)")
    with open(path) as handle:
        definition = yaml.safe_load(handle)
    definition.setdefault("name", os.path.splitext(os.path.basename(path))[0])
    return definition


def apply_config(builder, definition):
    config = builder.case.config
    for key in ("rd_latency", "wr_latency"):
        if key in definition:
            config[key] = list(definition[key])
    for key in ("ingress_gap_pct", "egress_stall_pct", "axi_stall_pct", "prior_gap_pct"):
        if key in definition:
            config[key] = [definition[key]]


def expand_jobs(builder, definition):
    """Job specs of a definition, with repeats and defaults merged in."""
    defaults = definition.get("defaults", {})
    jobs = []
    for entry in definition.get("jobs", []):
        spec = dict(defaults)
        spec.update(entry)
        for _ in range(spec.pop("repeat", 1)):
            jobs.append(dict(spec))
    if definition.get("job_limit") is not None:
        jobs = jobs[: definition["job_limit"]]
    return jobs


def check_expectations(builder, plans):
    for plan in plans:
        # A job whose egress must equal that of an earlier job of the batch
        other = plan.spec.get("expect_same_egress_as")
        if other is not None:
            mine = [beat[:3] for beat in plan.result.egress]
            theirs = [beat[:3] for beat in plans[other].result.egress]
            if mine != theirs:
                raise CaseError(f"{builder.name}: job seq {plan.result.completion.seq} was meant to give the egress of "
                                f"job seq {plans[other].result.completion.seq}, but the model's differs")
        expected = plan.spec.get("expect_code")
        if expected is None:
            continue
        code = plan.result.completion.code
        if code != expected:
            raise CaseError(
                f"{builder.name}: job seq {plan.result.completion.seq} was meant to end with code {expected} "
                f"({dsc.CODE_NAMES[expected]}) but the model gives {code} ({dsc.CODE_NAMES[code]})"
            )


def run_batch(builder, definition, start_order="with_enable"):
    """Submit every planned job at once and check the whole outcome."""
    c = builder.case
    plans = list(builder.ring)
    count = len(plans)
    size = max(count + 1, 2)
    builder.write_ring()
    builder.run_jobs(plans, range(count))
    check_expectations(builder, plans)
    timeout = builder.timeout()

    builder.program_rings(size, size)
    if start_order == "stream_first":
        c.comment("stream before the jobs start, so stream errors are seen first")
        builder.start_streams()
        c.command("wait", definition.get("stream_lead_cycles", 3000))
        c.apb_write(reg.DESC_TAIL, count)
        c.apb_write(reg.CTRL, 1)
    elif start_order == "stream_late":
        c.comment("jobs start first, so channel errors are seen before the stream")
        c.apb_write(reg.DESC_TAIL, count)
        c.apb_write(reg.CTRL, 1)
        c.command("wait", definition.get("stream_lead_cycles", 6000))
        builder.start_streams()
    elif start_order == "prior_first":
        prior_ahead(builder, definition, plans, timeout)
    elif start_order == "prior_late":
        c.comment("a priori stream held back while the samples arrive")
        c.apb_write(reg.DESC_TAIL, count)
        c.apb_write(reg.CTRL, 1)
        c.command("stream_start")
        c.command("wait", definition.get("prior_lead_cycles", 6000))
        c.command("prior_start")
        builder.prior_running = True
    else:
        c.apb_write(reg.DESC_TAIL, count)
        c.apb_write(reg.CTRL, 1)
        builder.start_streams()
    result_stall(builder, definition)
    abort_points(builder, plans)
    c.command("drain", timeout)
    c.apb_poll(reg.CPL_TAIL, count % size, 0xFFFF, timeout)
    c.apb_poll(reg.JOBS_DONE, builder.model.jobs_done, 0xFFFFFFFF, 1000)
    c.command("check_memory")
    c.apb_read(reg.DESC_HEAD, count % size, 0xFFFF)
    c.apb_read(reg.ACTIVE_SEQ, count - 1)
    builder.finish_checks()
    return timeout


def prior_ahead(builder, definition, plans, timeout):
    """Start the jobs and the a priori stream, and the samples only later.

    With no vector admitted nothing is handed off, so the first job must
    take exactly the a priori of its first 128 vectors (and drop what lies
    before its marker) and then hold TREADY low.
    """
    c = builder.case
    first = plans[0]
    if not first.descriptor.prior or first.spec.get("prior_frame"):
        raise CaseError(f"{builder.name}: prior_first needs a first job with the flag and a whole frame")
    ahead = min(first.descriptor.vectors, 128) * stream.prior_beats_per_vector(first.descriptor)
    c.comment(f"a priori stream first: job seq 0 takes {ahead} beats, the a priori of 128 vectors, and no more "
              "before its samples arrive")
    c.apb_write(reg.DESC_TAIL, len(plans))
    c.apb_write(reg.CTRL, 1)
    c.command("prior_start")
    builder.prior_running = True
    c.apb_poll(reg.ACTIVE_SEQ, 0, 0xFFFFFFFF, timeout)
    c.apb_poll(reg.STATUS, 1, 1, timeout)
    c.command("wait_prior", ahead, timeout)
    c.command("wait", definition.get("prior_lead_cycles", 3000))
    c.command("check_prior", ahead)
    c.apb_read(reg.VECTORS_OUT, 0)
    c.command("stream_start")


def result_stall(builder, definition):
    """Close the path from the dispatcher to the soft-output unit for a stretch."""
    stall = definition.get("result_stall")
    if stall is None:
        return
    cycles = int(stall["cycles"])
    if "percent" in stall:
        percent = int(stall["percent"])
        if not 0 < percent <= 100 or cycles <= 0:
            raise CaseError(f"{builder.name}: result_stall needs a percent of 1 to 100 and a positive cycle count")
        builder.case.comment(f"result path closed in {percent} percent of the next {cycles} cycles")
        builder.case.command("result_stall", percent, cycles)
        return
    hold = int(stall["hold"])
    period = int(stall["period"])
    if not 0 < hold <= period or cycles <= 0:
        raise CaseError(f"{builder.name}: result_stall needs 0 < hold <= period and a positive cycle count")
    if math.gcd(period, 6) != 1:
        raise CaseError(f"{builder.name}: a result_stall period must be coprime to the six-cycle path turns")
    builder.case.comment(f"result path closed {hold} of every {period} cycles for {cycles} cycles")
    builder.case.command("result_stall", hold, period, cycles)


def abort_points(builder, plans):
    """Abort each job that asks for it once its first vectors are out."""
    c = builder.case
    beats = 0
    for plan in plans:
        completion = plan.result.completion
        if plan.abort_at is not None and plan.spec.get("abort_wait") is None:
            c.comment(f"abort job seq {completion.seq} while it waits for the rest of its frame")
            c.command("wait_egress", beats + plan.abort_at * beats_per_vector(plan.descriptor), builder.timeout())
            c.apb_poll(reg.ACTIVE_SEQ, completion.seq, 0xFFFFFFFF, builder.timeout())
            c.apb_poll(reg.STATUS, 1, 1, builder.timeout())
            if plan.spec.get("abort_delay"):
                c.command("wait", plan.spec["abort_delay"])
            c.apb_write(reg.ABORT, reg.ABORT_REQUEST | ((completion.seq + 1) & 0xFFFF))
            c.apb_write(reg.ABORT, reg.ABORT_REQUEST | (completion.seq & 0xFFFF))
        if plan.spec.get("vectors_out_after") is not None:
            count = plan.spec["vectors_out_after"]
            c.comment(f"VECTORS_OUT while job seq {completion.seq} waits after its first {count} vectors")
            c.command("wait_egress", beats + count * beats_per_vector(plan.descriptor), builder.timeout())
            c.command("wait", 100)
            previous = sum(p.result.completion.emitted for p in plans[: plans.index(plan)])
            c.apb_read(reg.VECTORS_OUT, previous + count)
            c.apb_read(reg.STATUS, 1, 1)
        if plan.spec.get("abort_closed_while_next_runs"):
            c.comment(f"abort naming job seq {completion.seq} after it closed, while the next job runs: no effect")
            c.apb_poll(reg.JOBS_DONE, builder.model_jobs_before(plan) + 1, 0xFFFFFFFF, builder.timeout())
            c.apb_poll(reg.ACTIVE_SEQ, completion.seq + 1, 0xFFFFFFFF, builder.timeout())
            c.apb_poll(reg.STATUS, 1, 1, builder.timeout())
            c.apb_write(reg.ABORT, reg.ABORT_REQUEST | (completion.seq & 0xFFFF))
        if plan.spec.get("abort_after_end"):
            c.comment(f"abort job seq {completion.seq} after its completion: no effect")
            c.apb_poll(reg.JOBS_DONE, builder.model_jobs_before(plan) + 1, 0xFFFFFFFF, builder.timeout())
            c.apb_write(reg.ABORT, reg.ABORT_REQUEST | (completion.seq & 0xFFFF))
        if plan.spec.get("abort_wait") is not None:
            c.comment(f"abort job seq {completion.seq} while its vectors are in flight")
            c.command("wait", plan.spec["abort_wait"])
            c.apb_write(reg.ABORT, reg.ABORT_REQUEST | (completion.seq & 0xFFFF))
            break
        beats += len(plan.result.egress)


def beats_per_vector(desc):
    """Egress beats of one vector."""
    if desc.uplink:
        return -(-desc.bits_per_vector() // 32)
    return -(-desc.antennas // 8)


def finish(builder, timeout):
    c = builder.case
    c.config["timeout_cycles"] = [int(timeout * 2 + 100000)]
    # Every a priori case throttles the prior source unless it says otherwise
    if builder.prior and "prior_gap_pct" not in c.config:
        c.config["prior_gap_pct"] = [30]
    builder.memory_to_case()
    builder.write_streams()
    c.command("end")


# Recipes
def recipe_jobs(builder, definition):
    for spec in expand_jobs(builder, definition):
        if "abort_after" in spec:
            spec.setdefault("gap_after_vectors", spec["abort_after"])
        for index in range(spec.pop("stale_frames_before", 0)):
            stale = builder.descriptor(spec)
            vectors = [builder.uplink_vector(stale, np.zeros((stale.antennas, stale.layers)))]
            stale.vectors = 1
            builder.stale_frame(len(builder.ring) - 1 - index, stale, vectors)
        builder.add_job(spec)
    timeout = run_batch(builder, definition, definition.get("start_order", "with_enable"))
    if definition.get("wait_irq"):
        builder.case.command("wait_irq", 1000)
        builder.case.apb_write(reg.IRQ_STATUS, 0x7)
        builder.case.apb_read(reg.IRQ_STATUS, 0, 0x7)
    finish(builder, timeout)


def random_spec(rng, ranges):
    layers = int(rng.integers(ranges.get("layers", [1, 8])[0], ranges.get("layers", [1, 8])[1] + 1))
    antennas = int(rng.choice(ranges.get("antennas", [8, 12, 16, 20, 24, 32])))
    mods = [str(m) for m in rng.choice(ranges.get("mods", ["qpsk", "16qam", "64qam", "256qam"]), layers)]
    vectors = int(rng.integers(ranges.get("vectors", [1, 40])[0], ranges.get("vectors", [1, 40])[1] + 1))
    group = int(rng.integers(1, vectors + 1)) if rng.random() < 0.7 else int(rng.integers(1, 8))
    budget = layers + int(rng.integers(0, ranges.get("budget_extra", 40)))
    spec = {
        "dir": "ul",
        "layers": layers,
        "antennas": antennas,
        "mods": mods,
        "tuple": int(rng.integers(1, 17)),
        "vectors": vectors,
        "group": group,
        "snr_db": float(rng.uniform(*ranges.get("snr_db", [4.0, 24.0]))),
        "n0": float(rng.choice([25.0, 100.0, 400.0, 1600.0])),
        "llr_scale": float(rng.choice([0.5, 1.0, 2.0, 4.0, 8.0])),
        "llr_clip": int(rng.integers(1, 128)),
        "base_budget": budget,
        "credit_limit": int(rng.choice([0, 0, 4, 16, 200])),
        "rho_rel": float(rng.choice([0.0, 0.0, 0.01, 0.1])),
    }
    if rng.random() < 0.15:
        spec["stride"] = 0
    return spec


def recipe_random_uplink(builder, definition):
    rng = np.random.default_rng(builder.seed + 1)
    ranges = definition.get("ranges", {})
    for _ in range(definition.get("count", 8)):
        builder.add_job(random_spec(rng, ranges))
    for spec in definition.get("jobs", []):
        builder.add_job(spec)
    timeout = run_batch(builder, definition)
    finish(builder, timeout)


def recipe_registers(builder, definition):
    c = builder.case
    c.comment("identifier in the first access after reset")
    c.apb_read(reg.ID, 0x4B55524D)
    c.comment("reset values")
    for register in reg.REGISTERS:
        if register.access != "WO":
            c.apb_read(register.offset, register.reset)

    c.comment("unmapped addresses")
    for address in (0x018, 0x01C, 0x028, 0x054, 0x074, 0x094, 0x0FC, 0x100, 0x400, 0xFFC):
        c.apb_read_refused(address)
        c.apb_write_refused(address, 0xFFFFFFFF)

    c.comment("read-only registers ignore writes")
    for register in reg.REGISTERS:
        if register.access == "RO":
            c.apb_write_refused(register.offset, 0xA5A5A5A5)
            c.apb_read(register.offset, register.reset)

    c.comment("writable fields")
    for offset, value in (
        (reg.IRQ_ENABLE, 0xFFFFFFFF),
        (reg.DESC_BASE_LO, 0xFFFFFFFF),
        (reg.DESC_BASE_HI, 0xFFFFFFFF),
        (reg.CPL_BASE_LO, 0xFFFFFFFF),
        (reg.CPL_BASE_HI, 0xFFFFFFFF),
        (reg.DESC_SIZE, 0xFFFF0005),
        (reg.CPL_SIZE, 0xFFFF0006),
    ):
        c.apb_write(offset, value)
        c.apb_read(offset, value & reg.BY_OFFSET[offset].writable)
    for offset in (reg.IRQ_ENABLE, reg.DESC_BASE_LO, reg.DESC_BASE_HI, reg.CPL_BASE_LO, reg.CPL_BASE_HI):
        c.apb_write(offset, 0)
        c.apb_read(offset, 0)

    c.comment("ring indices must lie inside the ring")
    c.apb_write_refused(reg.DESC_TAIL, 5)
    c.apb_read(reg.DESC_TAIL, 0)
    c.apb_write(reg.DESC_TAIL, 4)
    c.apb_read(reg.DESC_TAIL, 4)
    c.apb_write_refused(reg.CPL_HEAD, 6)
    c.apb_write(reg.CPL_HEAD, 5)
    c.apb_read(reg.CPL_HEAD, 5)

    c.comment("a ring size write clears the ring indices")
    c.apb_write(reg.DESC_SIZE, 3)
    c.apb_read(reg.DESC_TAIL, 0)
    c.apb_read(reg.DESC_HEAD, 0)
    c.apb_write(reg.CPL_SIZE, 3)
    c.apb_read(reg.CPL_HEAD, 0)
    c.apb_read(reg.CPL_TAIL, 0)

    c.comment("ring configuration is refused while enabled")
    c.apb_write(reg.DESC_SIZE, 1)
    c.apb_write(reg.CTRL, 0xFFFFFFFF)
    c.apb_read(reg.CTRL, 1)
    for offset in sorted(reg.RING_CONFIG):
        c.apb_write_refused(offset, 0x40)
    c.apb_read(reg.DESC_SIZE, 1)
    c.apb_read(reg.DESC_BASE_LO, 0)
    c.command("wait", 200)
    c.apb_read(reg.STATUS, 0)
    c.apb_read(reg.DESC_HEAD, 0)
    c.apb_write(reg.CTRL, 0)
    c.apb_read(reg.CTRL, 0)

    c.comment("abort with no job active has no effect")
    c.apb_write(reg.ABORT, reg.ABORT_REQUEST)
    c.apb_read(reg.STATUS, 0)

    # Two malformed jobs set DONE and FAILED, then a ring size write restarts
    # the sequence numbers.
    for tag in (0x1111, 0x2222):
        builder.add_job({"dir": "ul", "layers": 0, "tag": tag, "antennas": 8, "vectors": 1})
    builder.write_ring()
    first, second_plan = builder.ring
    builder.run_jobs([first], [0])
    builder.model.seq = 0
    builder.run_jobs([second_plan], [1])
    builder.program_rings(4, 4, irq_enable=0)
    c.apb_write(reg.DESC_TAIL, 1)
    c.apb_write(reg.CTRL, 1)
    c.apb_poll(reg.CPL_TAIL, 1, 0xFFFF, 20000)
    c.apb_poll(reg.IRQ_STATUS, reg.IRQ_DONE | reg.IRQ_FAILED, 0x7, 100)
    c.comment("interrupt follows IRQ_STATUS and IRQ_ENABLE")
    c.apb_write(reg.IRQ_ENABLE, reg.IRQ_FAILED)
    c.command("wait_irq", 100)
    c.apb_write(reg.IRQ_STATUS, reg.IRQ_FAILED)
    c.apb_read(reg.IRQ_STATUS, reg.IRQ_DONE, 0x7)
    c.apb_write(reg.IRQ_STATUS, reg.IRQ_DONE)
    c.apb_read(reg.IRQ_STATUS, 0, 0x7)
    c.apb_read(reg.JOBS_DONE, 1)
    c.apb_read(reg.JOBS_FAILED, 1)
    c.apb_read(reg.ACTIVE_SEQ, 0)
    c.apb_write(reg.CTRL, 0)

    c.comment("second job after a ring size write gets sequence number 0 again")
    c.apb_write(reg.DESC_BASE_LO, (DESC_BASE + 64) & 0xFFFFFFFF)
    c.apb_write(reg.DESC_SIZE, 4)
    c.apb_write(reg.DESC_TAIL, 1)
    c.apb_write(reg.CTRL, 1)
    c.apb_poll(reg.CPL_TAIL, 2, 0xFFFF, 20000)
    c.command("drain", 20000)
    c.command("check_memory")
    c.apb_read(reg.JOBS_DONE, 2)
    c.apb_read(reg.ACTIVE_SEQ, 0)
    c.note("Register reset values, read-only and unmapped refusals, writable field masks, ring index range "
           "checks, ring configuration locked while enabled, W1C interrupt status with the interrupt line, and "
           "the sequence restart after a DESC_SIZE write (two malformed one-beat jobs).")
    finish(builder, 20000)


def recipe_reset(builder, definition):
    """A reset in mid-traffic, then jobs checked bit-exact."""
    c = builder.case
    if definition.get("idle"):
        reset_idle(builder, definition)
        return
    if definition.get("complete_before_reset"):
        reset_after_job(builder, definition)
        return
    mid_job = definition.get("mid_job", False)
    pre = definition.get("before_reset", {"dir": "ul", "layers": 2, "antennas": 32, "vectors": 8})
    plan = builder.add_job(dict(pre))
    if not mid_job:
        # Keep only the first beat of the frame before the reset; the rest is the stale tail
        head = [item for item in builder.ingress if item[0] == "beat"]
        builder.ingress = [head[0], ("gap", 100000)]
        stale_tail = [item[1] for item in head[1:]]
    builder.write_ring()
    builder.program_rings(2, 2)
    c.apb_write(reg.DESC_TAIL, 1)
    c.apb_write(reg.CTRL, 1)
    builder.start_streams()
    if mid_job:
        c.egress_any(0, plan.descriptor.vectors * 4)
    if definition.get("reset_after_prior_beats"):
        c.command("wait_prior", definition["reset_after_prior_beats"], builder.timeout())
    c.command("wait", definition.get("reset_after", 300))
    first_ring_cpl = builder.cpl_base
    prior_before = [item[1] for item in builder.prior if item[0] == "beat"]
    builder.restart(definition.get("reset_cycles", 4), SECOND_DESC_BASE, SECOND_CPL_BASE)
    if definition.get("prior_start_after_reset"):
        # The prior source offers its next beat from the first cycle after reset
        c.command("prior_start", "at_once")
        builder.prior_running = True
        tail = definition.get("prior_stale_tail", 0)
        if tail:
            stale = [replace(beat, start=False, tag=0) for beat in prior_before[-tail:]]
            builder.push_prior_beats(stale)
    c.comment("access in the first cycle after reset")
    c.apb_read(reg.ID, 0x4B55524D)
    for register in reg.REGISTERS:
        if register.access in ("RO", "RW", "RW1C") and register.offset not in (reg.ID, reg.VERSION):
            c.apb_read(register.offset, register.reset)

    if not mid_job:
        builder.push_beats(stale_tail)
    for spec in expand_jobs(builder, definition):
        builder.add_job(spec)
    c.expect_word(first_ring_cpl, 0, (1 << 256) - 1)
    timeout = run_batch(builder, definition)
    c.note(
        "A reset while the block holds traffic: "
        + ("a long job is emitting LLRs and reading channels." if mid_job else
           "a job has taken the first beat of its frame and is fetching channels; the rest of that frame "
           "arrives after the reset as a stale tail that the next job must drop.")
        + " Every register must read its reset value from the first cycle after reset, no completion of the "
        "interrupted job may appear, and the jobs after the reset are checked bit-exact."
    )
    finish(builder, timeout)


def reset_after_job(builder, definition):
    """Jobs that complete, a reset, and the same kind of jobs again, all bit-exact."""
    c = builder.case
    first = [builder.add_job(dict(spec)) for spec in definition["before_reset"]]
    plans = list(builder.ring)
    builder.write_ring()
    builder.run_jobs(plans, range(len(plans)))
    check_expectations(builder, plans)
    timeout = builder.timeout()
    size = len(plans) + 1
    builder.program_rings(size, size)
    c.apb_write(reg.DESC_TAIL, len(plans))
    c.apb_write(reg.CTRL, 1)
    builder.start_streams()
    abort_points(builder, plans)
    c.apb_poll(reg.CPL_TAIL, len(plans), 0xFFFF, timeout)
    c.command("wait", definition.get("reset_after", 50))
    builder.restart(definition.get("reset_cycles", 4), SECOND_DESC_BASE, SECOND_CPL_BASE)
    c.comment("access in the first cycle after reset")
    c.apb_read(reg.JOBS_DONE, 0)
    for spec in expand_jobs(builder, definition):
        builder.add_job(spec)
    timeout += run_batch(builder, definition)
    c.note(f"{len(first)} jobs complete, the block is reset while idle, and the jobs after the reset must "
           "be bit-exact: nothing of the earlier jobs (channel banks, contexts, constants) may survive it.")
    finish(builder, timeout)


def reset_idle(builder, definition):
    """Resets of an idle block, each followed by a write in its first cycle."""
    c = builder.case
    c.comment("registers that the resets must clear")
    c.apb_write(reg.IRQ_ENABLE, 0x5)
    c.apb_write(reg.DESC_SIZE, 7)
    c.apb_write(reg.DESC_TAIL, 3)
    for cycles in definition.get("reset_cycles_list", [1, 4]):
        c.command("wait", 20)
        builder.restart(cycles, mark_streams=False)
        c.comment("write in the first cycle after reset")
        c.apb_write(reg.IRQ_ENABLE, 0x2)
        c.apb_read(reg.IRQ_ENABLE, 0x2)
        c.apb_read(reg.DESC_SIZE, 0)
        c.apb_read(reg.DESC_TAIL, 0)
        c.apb_read(reg.ID, 0x4B55524D)
        c.apb_write(reg.DESC_SIZE, 7)
        c.apb_write(reg.DESC_TAIL, 3)
    c.command("wait", 20)
    builder.restart(2, mark_streams=False)
    for spec in expand_jobs(builder, definition):
        builder.add_job(spec)
    timeout = run_batch(builder, definition)
    c.note("Resets of an idle block, each followed by an APB write in the first cycle after the release, "
           "which must be held with wait states and then take effect; register values written before the "
           "reset must be gone. The jobs after the last reset are checked bit-exact.")
    finish(builder, timeout)


def recipe_abort_sweep(builder, definition):
    """One job per abort time around the job's natural end, each after a reset.

    Every point runs the same kind of job from a fresh reset. The script
    waits for the job's next to last vector to leave the egress, then for the
    point's offset, and writes ABORT. The job's earlier vectors are exact. Its last vector and the
    frame's closing beat are taken by an any_frame group, because the abort
    either takes effect (code 8 and the error beat) or comes after the last
    beat was presented (code 0). check_frame ties the record's code and
    emitted count to the way the frame closed.

    A sweep may name its own job, and a queued job that stands in the ring
    right behind the swept one and must complete bit-exact after it. With
    straddle set, the sweep must see frames that closed both before and
    after the last vector, so its window is known to cross that vector's
    admission. With repeat_stimulus set, every point of a sweep gets the
    same channels and samples, so that only the abort time moves.
    """
    c = builder.case
    points = []
    for index, sweep in enumerate(definition["sweeps"]):
        job = sweep.get("job", definition["job"])
        queued = sweep.get("queued", definition.get("queued"))
        offsets = range(sweep["first"], sweep["last"] + 1, sweep["step"])
        for offset in offsets:
            points.append((offset, sweep.get("gap_before_last", 0), job, queued,
                           sweep.get("straddle", False) and offset == offsets[-1], index))

    # Space the rings of each point apart, wider when two jobs share them
    record_step = 0x80 if any(point[3] for point in points) else 0x40
    total_timeout = 0
    for number, (offset, gap, spec, queued, straddle_check, sweep_index) in enumerate(points):
        if number:
            builder.restart(4, DESC_BASE + 0x100 * number, CPL_BASE + record_step * number)
        if definition.get("repeat_stimulus"):
            builder.rng = np.random.default_rng([builder.seed, sweep_index])
        job = dict(spec)
        vectors = job["vectors"]
        if gap:
            job["gap_after_vectors"] = vectors - 1
            job["gap_cycles"] = gap
        plan = builder.add_job(job)
        queued_plan = builder.add_job(dict(queued)) if queued else None
        builder.write_ring()
        result, builder.cursor = builder.model.run_job(builder.ring_base, builder.model_beats, 0)
        plan.result = result
        if result.completion.code != dsc.CODE_OK:
            raise CaseError(f"{builder.name}: sweep job would end with code {result.completion.code}")
        per_vector = len(result.egress) // vectors
        for data, keep, last, user in result.egress[: per_vector * (vectors - 1)]:
            c.egress_beat(data, last, user, keep)
        c.egress_any_frame(1, per_vector + 1)

        # Mask the fields that depend on when the abort took effect
        mask = bytearray(b"\xff" * dsc.RECORD_BYTES)
        mask[6] = 0
        mask[0x0C:0x14] = bytes(8)
        if result.completion.saturated:
            mask[0x14:0x18] = bytes(4)
        c.expect_word(builder.cpl_base, int.from_bytes(result.completion.pack(), "little"),
                      int.from_bytes(bytes(mask), "little"))

        # Queued job, whose results must not depend on the abort
        jobs = 1
        if queued_plan is not None:
            queued_result, builder.cursor = builder.model.run_job(builder.ring_base + 64, builder.model_beats,
                                                                  builder.cursor)
            queued_plan.result = queued_result
            if queued_result.completion.code != dsc.CODE_OK:
                raise CaseError(f"{builder.name}: queued job would end with code {queued_result.completion.code}")
            for data, keep, last, user in queued_result.egress:
                c.egress_beat(data, last, user, keep)
            completion = queued_result.completion
            c.expect_word(builder.cpl_base + 32, int.from_bytes(completion.pack(), "little"),
                          int.from_bytes(completion.mask(), "little"))
            jobs = 2

        timeout = builder.timeout() + gap
        total_timeout += timeout
        c.comment(f"sweep point {number}: abort {offset} cycles after vector {vectors - 2} has left the egress"
                  + (f", last vector {gap} cycles late" if gap else "")
                  + (", next job queued" if queued_plan is not None else ""))
        builder.program_rings(jobs + 1, jobs + 1)
        c.apb_write(reg.DESC_TAIL, jobs)
        c.apb_write(reg.CTRL, 1)
        c.command("stream_start")
        c.command("wait_egress", per_vector * (vectors - 1), timeout)
        if offset:
            c.command("wait", offset)
        c.apb_write(reg.ABORT, reg.ABORT_REQUEST)
        c.apb_poll(reg.CPL_TAIL, jobs, 0xFFFF, timeout)
        c.command("check_frame", f"{builder.cpl_base:x}", vectors - 1, per_vector, dsc.CODE_ABORTED)
        if queued_plan is not None:
            c.command("drain", timeout)
        c.apb_read(reg.JOBS_DONE, jobs)
        c.apb_read(reg.STATUS, 0, 0x7)
        if straddle_check:
            c.command("check_frame_spread")

    # An ordinary job after the last point, checked bit-exact
    builder.restart(4, DESC_BASE + 0x100 * len(points), CPL_BASE + record_step * len(points))
    for job in definition.get("jobs_after", []):
        builder.add_job(job)
    timeout = run_batch(builder, definition)
    c.note(f"{len(points)} sweep points, abort offsets "
           + ", ".join(f"{s['first']} to {s['last']} step {s['step']}"
                       + (f" with the last vector {s['gap_before_last']} cycles late" if s.get("gap_before_last") else "")
                       + (" with a job queued behind" if s.get("queued", definition.get("queued")) else "")
                       for s in definition["sweeps"]))
    finish(builder, total_timeout + timeout)


def recipe_cpl_write_error(builder, definition):
    c = builder.case
    jobs = expand_jobs(builder, definition)
    for spec in jobs:
        builder.add_job(spec)
    index = definition.get("failing_record", 1)
    low = CPL_BASE + 32 * index
    builder.memory.add_error("W", low, low + 31, 2)
    plans = list(builder.ring)
    builder.write_ring()
    builder.run_jobs(plans, range(len(plans)))
    # The refused record leaves memory unchanged, so it is not compared.
    c.expect_memory = [entry for entry in c.expect_memory if entry[0] != low]
    size = len(plans) + 1
    builder.program_rings(size, size)
    c.apb_write(reg.DESC_TAIL, len(plans))
    c.apb_write(reg.CTRL, 1)
    c.command("stream_start")
    timeout = builder.timeout()
    c.command("drain", timeout)
    c.apb_poll(reg.CPL_TAIL, len(plans) % size, 0xFFFF, timeout)
    c.command("check_memory")
    c.apb_read(reg.IRQ_STATUS, builder.model.irq_status, 0x7)
    c.apb_read(reg.JOBS_DONE, builder.model.jobs_done)
    c.apb_read(reg.JOBS_FAILED, builder.model.jobs_failed)
    c.apb_read(reg.VECTORS_OUT, builder.model.vectors_out)
    c.apb_read(reg.NODES, builder.model.nodes)
    c.note(f"The completion write of job seq {index} gets SLVERR: CPL_WR_ERR must be set, CPL_TAIL must still "
           "advance, the job still counts in JOBS_DONE, and the other jobs must complete bit-exact.")
    finish(builder, timeout)


def recipe_rate(builder, definition):
    c = builder.case
    c.config["ingress_gap_pct"] = [0]
    c.config["egress_stall_pct"] = [0]
    for spec in expand_jobs(builder, definition):
        builder.add_job(spec)
    if builder.prior:
        # The a priori stream is always valid in a rate run
        c.config["prior_gap_pct"] = [0]
    timeout = run_batch(builder, definition)
    vectors = sum(plan.descriptor.vectors for plan in builder.ring)
    limit = definition.get("max_cycles_per_vector")
    c.rate_checks.append((definition["rate_name"], limit, vectors))
    if limit is not None and all(plan.descriptor.uplink for plan in builder.ring):
        # Slot hold bound: 0.8 x 128 vector periods at the rate limit
        bound = SLOT_HOLD_PERIODS * limit
        c.config["slot_hold_bound"] = [f"{bound:.2f}"]
    reached = sum(plan.result.caps_reached for plan in builder.ring)
    traces = builder.take_traces()
    if limit is None:
        text = f"Rate run: {vectors} vectors, rate from the first ingress beat to the last egress beat, no limit."
    else:
        text = (f"Rate run: {vectors} vectors, at most {limit} cycles a vector from the first ingress beat to "
                f"the last egress beat.")
    if traces:
        caps = [trace.cap for trace in traces]
        nodes = [trace.record.nodes for trace in traces]
        text += (f" {reached} of {vectors} vectors ({100.0 * reached / vectors:.1f}%) reach their cap; caps range "
                 f"{min(caps)} to {max(caps)}, mean {np.mean(caps):.2f}; {np.mean(nodes):.2f} nodes a vector.")
    c.note(text)
    finish(builder, timeout)


def recipe_prior_directed(builder, definition):
    """Root I sign bit with an agreeing a priori on an orthogonal channel.

    Three 64-QAM layers on their own antennas, with N0 set so that one
    lattice step is worth step_llr LSB, no noise, T = 16 and no cap. Each
    vector sends I index 3 (x = -1, sign bit 0) at the root, so the sign
    flip is one step away, and the a priori LLR of that bit alone is set.
    The extrinsic LLR of the bit must be the step itself, which the search
    reaches only if the tuple radius is widened by Wa, and the posterior
    LLR is the step plus the a priori LLR, clipped.
    """
    step = definition.get("step_llr", 20)
    scale = definition.get("llr_scale", 8)
    gain = definition.get("gain", 256)
    clip = 127
    d = pam.unit_energy_scale(dsc.QAM64)
    n0 = gain * gain * (2 * d) ** 2 * scale / step
    indices = [[3, 3], [3, 5], [4, 1]]
    spec = {"dir": "ul", "layers": 3, "antennas": 8, "mods": "64qam", "tuple": 16, "base_budget": 65535,
            "credit_limit": 0, "llr_scale": scale, "llr_clip": clip, "n0_exact": n0, "channel": "diagonal",
            "gain": gain, "rho": 0.0, "tag": 0x5200}
    values = definition.get("prior_values", [100, 120, 0, 127, -128])

    # Find the root layer the preprocessing picks, and put the root at I index 3
    probe = builder.descriptor(dict(spec))
    h = np.zeros((8, 3), dtype=complex)
    for layer in range(3):
        h[layer, layer] = gain
    root = Datapath().preprocess(probe, h).perm[-1]
    indices[root] = [3, indices[root][1]]
    bit = 6 * root
    rows = []
    for value in values:
        row = [0] * 18
        row[bit] = value
        rows.append(row)
    vectors = len(rows)
    spec.update({"vectors": vectors, "group": vectors, "symbol_indices": [indices],
                 "prior": {"llr": "values", "values": rows}})
    builder.add_job(dict(spec))
    builder.add_job(dict(spec, posterior=True, tag=0x5201, stimulus_from=0))
    timeout = run_batch(builder, definition)

    # The model must give the figures worked out by hand
    extrinsic, posterior = builder.ring
    seen = []
    for vector, value in enumerate(values):
        a_value = max(value, -127)
        out = []
        for plan in (extrinsic, posterior):
            byte = plan.result.egress[vector][0][bit]
            out.append(byte - 256 if byte > 127 else byte)
        want = [step, max(-clip, min(clip, step + a_value))]
        seen.append(f"L_A {value}: extrinsic {out[0]}, posterior {out[1]}")
        if out != want:
            raise CaseError(f"{builder.name}: L_A {value} on the root I sign bit gives extrinsic {out[0]} and posterior "
                            f"{out[1]} in the model, not {want[0]} and {want[1]}")
    builder.case.note(f"Root layer {root}, bit {bit} of the vector. Model: " + "; ".join(seen) + ".")
    finish(builder, timeout)


# Stress recipes
FAULTS = ("abort", "chan_error", "pivot", "early_tlast", "tlast_inside", "marker_inside", "lost_tlast",
          "missing", "malformed", "desc_error")


def random_downlink_spec(rng, ranges):
    layers = int(rng.integers(1, 9))
    vectors = int(rng.integers(ranges.get("vectors", [1, 40])[0], ranges.get("vectors", [1, 40])[1] + 1))
    return {
        "dir": "dl",
        "layers": layers,
        "antennas": int(rng.integers(max(8, layers), 33)),
        "vectors": vectors,
        "group": int(rng.integers(1, vectors + 1)),
        "condition": float(rng.uniform(1.0, 20.0)),
        "rho_rel": float(rng.choice([0.0, 0.001, 0.05])),
        "dl_peak": float(rng.choice([0.5, 0.9, 1.5])),
    }


def add_fault(rng, spec, fault, gap_cycles):
    """Put one fault into a random job spec."""
    vectors = spec["vectors"]
    channels = -(-vectors // spec["group"])
    if fault in ("chan_error", "pivot"):
        spec.pop("stride", None)
    if fault == "abort":
        spec["abort_after"] = int(rng.integers(0, vectors))
        spec["gap_after_vectors"] = spec["abort_after"]
        spec["gap_cycles"] = gap_cycles
    elif fault == "chan_error":
        spec["chan_error"] = int(rng.integers(0, channels))
    elif fault == "pivot":
        spec["layers"] = max(spec["layers"], 2)
        spec["mods"] = spec.get("mods", ["qpsk"])
        spec["pivot_channels"] = [int(rng.integers(0, channels))]
        spec["pivot_threshold"] = 64
        spec["rho_rel"] = 0.0
    elif fault == "malformed":
        choices = [{"layers": 0}, {"layers": 9}, {"group": 0}, {"reserved_27": 1}, {"posterior": True}]
        spec["fields"] = dict(choices[int(rng.integers(0, len(choices)))])
    elif fault == "desc_error":
        spec["desc_error"] = True
    elif fault == "missing":
        spec["frame"] = {"fault": "missing"}
    else:
        beats = vectors * (-(-spec["antennas"] // 16) if spec["dir"] == "ul" else 1)
        if fault in ("early_tlast", "tlast_inside") and beats < 2 or fault == "marker_inside" and beats < 3:
            return
        position = int(rng.integers(1 if fault == "marker_inside" else 0, beats - 1)) if beats > 1 else 0
        spec["frame"] = {"fault": fault, "position": position}
    spec["fault"] = fault


def stress_specs(rng, segment):
    """Random uplink and downlink job specs of one segment, some with a fault."""
    ranges = segment.get("ranges", {})
    weights = segment.get("faults", {})
    names = [name for name in FAULTS if weights.get(name, 0) > 0]
    total = sum(weights.get(name, 0) for name in names)
    specs = []
    count = segment.get("count", 0)
    bag = []
    for index in range(count):
        if rng.random() < segment.get("dl_fraction", 0.3):
            spec = random_downlink_spec(rng, ranges)
        else:
            spec = random_spec(rng, ranges)
        # Draw kinds from a shuffled bag so that every kind comes up; the
        # last job keeps its frame, because a missing frame needs a later marker
        if names and rng.random() < total and index < count - 1:
            if not bag:
                bag = [str(name) for name in rng.permutation(names)]
            add_fault(rng, spec, bag.pop(), segment.get("abort_gap_cycles", 30000))
        specs.append(spec)
    specs += [dict(spec) for spec in segment.get("jobs", [])]
    return specs


def random_holds(rng, segment, beats):
    """Egress holds at random beat counts of a segment, as [beat, cycles] pairs."""
    holds = [list(hold) for hold in segment.get("holds", [])]
    if "random_holds" in segment and beats > 1:
        count, shortest, longest = segment["random_holds"]
        for _ in range(count):
            holds.append([int(rng.integers(0, beats)), int(rng.integers(shortest, longest + 1))])
    return holds


def random_pauses(rng, segment, beats):
    """Fetch pauses (CTRL.ENABLE cleared, then set again) at random beat counts."""
    pauses = []
    if "random_pauses" in segment and beats > 1:
        count, shortest, longest = segment["random_pauses"]
        for _ in range(count):
            pauses.append([int(rng.integers(0, beats)), int(rng.integers(shortest, longest + 1))])
    return pauses


def emit_events(builder, plans, holds, reset_point=None, pauses=()):
    """Script the aborts, egress holds, fetch pauses and an optional reset in egress order."""
    c = builder.case
    events = []
    beats = 0
    held = set()
    for order, plan in enumerate(plans):
        if plan.spec.get("abort_held"):
            events.append((beats, 0, order, "abort_held", plan))
            held.add(beats)
        elif plan.abort_at is not None:
            threshold = beats + plan.abort_at * beats_per_vector(plan.descriptor)
            events.append((threshold, 0, order, "abort", plan))
        beats += len(plan.result.egress) if plan.result else 0
    # A later hold command replaces a running one, so none may start with a held abort
    for threshold, cycles in holds:
        if threshold not in held:
            events.append((threshold, 1, 0, "hold", cycles))
    for threshold, cycles in pauses:
        events.append((threshold, 1, 1, "pause", cycles))
    if reset_point is not None:
        events.append((reset_point, 2, 0, "reset", None))
    for threshold, _, _, kind, payload in sorted(events, key=lambda event: event[:3]):
        c.command("wait_egress", threshold, builder.timeout())
        if kind == "abort_held":
            seq = payload.result.completion.seq
            wait = payload.spec.get("abort_held_wait", 10000)
            c.comment(f"egress held while job seq {seq} takes its whole frame, then abort it")
            c.command("egress_hold", wait + 3000)
            c.command("wait", wait)
            c.apb_poll(reg.ACTIVE_SEQ, seq, 0xFFFFFFFF, 2000)
            c.apb_poll(reg.STATUS, 1, 1, 2000)
            c.apb_write(reg.ABORT, reg.ABORT_REQUEST | (seq & 0xFFFF))
        elif kind == "abort":
            seq = payload.result.completion.seq
            c.comment(f"abort job seq {seq} after its first {payload.abort_at} vectors")
            c.apb_poll(reg.ACTIVE_SEQ, seq, 0xFFFFFFFF, builder.timeout())
            c.apb_poll(reg.STATUS, 1, 1, builder.timeout())
            c.apb_write(reg.ABORT, reg.ABORT_REQUEST | (seq & 0xFFFF))
        elif kind == "hold":
            c.comment(f"egress held for {payload} cycles")
            c.command("egress_hold", payload)
        elif kind == "pause":
            c.comment(f"fetching stopped until the block is idle, then {payload} cycles more")
            c.apb_write(reg.CTRL, 0)
            c.apb_poll(reg.STATUS, 0, 0x7, builder.timeout())
            c.command("wait", payload)
            c.apb_read(reg.STATUS, 0, 0x7)
            c.apb_write(reg.CTRL, 1)
    return beats


def held_abort_expectations(builder, plan):
    """A job aborted while the egress holds its first beat.

    How many vectors the block admits while its egress is held is not
    specified, so the frame is taken by an any_frame group and check_frame
    ties the record's emitted count to the data beats. The code must be 8,
    because the frame's last beat cannot be presented before the abort.
    """
    c = builder.case
    address = builder.ring_base + 64 * builder.ring.index(plan)
    result, builder.cursor = builder.model.run_job(address, builder.model_beats, builder.cursor)
    if result.completion.code != dsc.CODE_OK:
        raise CaseError(f"{builder.name}: a held abort needs a job that would otherwise complete")
    plan.result = result
    desc = plan.descriptor
    c.egress_any_frame(1, beats_per_vector(desc) * desc.vectors + 1)
    completion = result.completion
    aborted = dsc.Completion(completion.seq, completion.tag, dsc.CODE_ABORTED, desc.direction,
                             prior=desc.prior, posterior=desc.prior and desc.posterior)
    mask = bytearray(b"\xff" * dsc.RECORD_BYTES)
    mask[0x0C:0x18] = bytes(12)
    c.expect_word(builder.cpl_base + 32 * builder.cpl_slot, int.from_bytes(aborted.pack(), "little"),
                  int.from_bytes(bytes(mask), "little"))
    builder.model.record_written(builder.cpl_base + 32 * builder.cpl_slot)
    builder.cpl_slot += 1
    builder.model.jobs_failed += 1
    builder.model.irq_status |= reg.IRQ_FAILED
    builder.counts_known = False
    c.note(f"job seq {completion.seq}: aborted while the egress holds its first beat; its code must be 8 and "
           "its emitted count must match its data beats, whose content is free")


def recipe_stress(builder, definition):
    """Segments of random jobs with faults, holds and resets in mid-traffic.

    A segment that ends in a reset carries a long clean job at its end and a
    descriptor after it. The reset comes once that job's first vectors have
    left, so the job and the prefetched descriptor never complete.
    """
    c = builder.case
    rng = np.random.default_rng(builder.seed + 7)
    total_timeout = 0
    segments = definition["segments"]
    for number, segment in enumerate(segments):
        builder.ring_base = segment.get("ring_base", DESC_BASE + 0x4000 * number)
        builder.cpl_base = segment.get("cpl_base", CPL_BASE + 0x4000 * number)
        specs = stress_specs(rng, segment)
        interrupted = segment.get("reset_in")
        for spec in specs:
            if "chan_base" in spec:
                builder.channel_pointer = spec.pop("chan_base")
            builder.add_job(spec)
        plans = list(builder.ring)
        faults = [f"{order} {plan.spec['fault']}" for order, plan in enumerate(plans) if plan.spec.get("fault")]
        if faults:
            c.note(f"segment {number} faults by job position: " + ", ".join(faults))
        if interrupted:
            last = builder.add_job(dict(interrupted))
            builder.add_job(dict(segment.get("spare", {"dir": "dl", "layers": 2, "vectors": 2})))
        builder.write_ring()
        held = plans[-1] if plans and plans[-1].spec.get("abort_held") else None
        exact = plans[:-1] if held else plans
        builder.run_jobs(exact, range(len(exact)))
        if held:
            held_abort_expectations(builder, held)
        holds = random_holds(rng, segment, sum(len(plan.result.egress) for plan in plans))
        pauses = random_pauses(rng, segment, sum(len(plan.result.egress) for plan in plans))
        timeout = builder.timeout() + sum(spec.get("gap_cycles", 0) for spec in specs)
        timeout += sum(cycles for _, cycles in holds + pauses)
        total_timeout += timeout

        count = len(builder.ring)
        size = count + 1
        builder.program_rings(size, size)
        c.apb_write(reg.DESC_TAIL, count)
        c.apb_write(reg.CTRL, 1)
        c.command("stream_start")
        if not interrupted:
            beats = emit_events(builder, plans, holds, pauses=pauses)
            if held:
                beats -= len(held.result.egress)
            c.command("wait_egress", beats, timeout)
            c.apb_poll(reg.CPL_TAIL, count % size, 0xFFFF, timeout)
            if held:
                c.command("check_frame", f"{builder.cpl_base + 32 * (count - 1):x}", 0,
                          beats_per_vector(held.descriptor), dsc.CODE_ABORTED)
            c.apb_poll(reg.JOBS_DONE, builder.model.jobs_done, 0xFFFFFFFF, 1000)
            c.apb_read(reg.DESC_HEAD, count % size, 0xFFFF)
            c.apb_read(reg.ACTIVE_SEQ, count - 1)
            builder.finish_checks()
            if number + 1 < len(segments):
                builder.restart(3)
            continue

        # The interrupted job: its first vectors exact, the rest free, no record
        done, failed, status = builder.model.jobs_done, builder.model.jobs_failed, builder.model.irq_status
        address = builder.ring_base + 64 * len(plans)
        result, builder.cursor = builder.model.run_job(address, builder.model_beats, builder.cursor)
        last.result = result
        if result.completion.code != dsc.CODE_OK:
            raise CaseError(f"{builder.name}: the job to be reset would end with code {result.completion.code}")
        per_vector = beats_per_vector(last.descriptor)
        shown = segment.get("reset_after_vectors", 4)
        for data, keep, flag, user in result.egress[: shown * per_vector]:
            c.egress_beat(data, flag, user, keep)
        c.egress_any(0, len(result.egress) - shown * per_vector - 1)
        before = sum(len(plan.result.egress) for plan in plans)
        emit_events(builder, plans, holds, before + shown * per_vector)
        c.comment("counters of the jobs before the interrupted one")
        c.apb_poll(reg.JOBS_DONE, done, 0xFFFFFFFF, 5000)
        c.apb_read(reg.JOBS_FAILED, failed)
        c.apb_read(reg.IRQ_STATUS, status, 0x7)
        c.apb_read(reg.ACTIVE_SEQ, len(plans))
        builder.restart(3)
        c.comment("access in the first cycle after reset")
        c.apb_read(reg.STATUS, 0)
        c.apb_read(reg.JOBS_DONE, 0)
        c.apb_read(reg.IRQ_STATUS, 0)
        for slot in (len(plans), len(plans) + 1):
            c.expect_word(builder.cpl_base + 32 * slot, 0, (1 << 256) - 1)
    c.command("drain", 1000)
    c.command("check_memory")
    c.note(f"{len(segments)} segments of random uplink and downlink jobs; "
           + "; ".join(f"segment {n}: {s.get('count', 0)} random jobs"
                       + (f", faults {', '.join(sorted(s.get('faults', {})))}" if s.get("faults") else "")
                       + (f", {len(s['holds'])} egress holds" if s.get("holds") else "")
                       + (f", {s['random_holds'][0]} random egress holds" if s.get("random_holds") else "")
                       + (f", {s['random_pauses'][0]} fetch pauses" if s.get("random_pauses") else "")
                       + (", reset while its last job runs" if s.get("reset_in") else "")
                       for n, s in enumerate(segments)))
    finish(builder, total_timeout)


def recipe_ring_wrap(builder, definition):
    """Descriptor ring wrap past sequence 256, then a completion ring that fills."""
    c = builder.case
    slots = definition.get("desc_slots", 4)
    templates = definition["templates"]
    count = definition["count"]

    # Phase 1: one descriptor per slot, posted again on every pass
    plans = [builder.add_job(dict(templates[s % len(templates)])) for s in range(slots)]
    builder.write_ring()
    builder.ingress = []
    builder.model_beats = []
    descriptors = [plan.descriptor for plan in plans]
    for job in range(count):
        desc = descriptors[job % slots]
        plan = plans[job % slots]
        vectors = []
        for v in range(desc.vectors):
            h = plan.channels[v // desc.group]
            vectors.append(builder.uplink_vector(desc, h) if desc.uplink else builder.downlink_vector(desc, plan.spec))
        builder.push_beats(stream.build_frame(desc, job, vectors))
    records = []
    for job in range(count):
        address = builder.ring_base + 64 * (job % slots)
        result, builder.cursor = builder.model.run_job(address, builder.model_beats, builder.cursor)
        builder.model.record_written(builder.cpl_base + 32 * job)
        c.expect_word(builder.cpl_base + 32 * job, int.from_bytes(result.completion.pack(), "little"),
                      int.from_bytes(result.completion.mask(), "little"))
        for data, keep, flag, user in result.egress:
            c.egress_beat(data, flag, user, keep)
        records.append(result)
    per_job = max(len(plan.vectors) for plan in plans) * 64
    timeout = BASE_TIMEOUT + 40 * per_job * count
    builder.program_rings(slots, count + 1)
    c.apb_write(reg.CTRL, 1)
    c.command("stream_start")
    posted = 0
    while posted < count:
        chunk = min(slots - 1, count - posted)
        posted += chunk
        c.apb_write(reg.DESC_TAIL, posted % slots)
        c.apb_poll(reg.DESC_HEAD, posted % slots, 0xFFFF, timeout)
        if posted > 256 and posted - chunk <= 256 + slots:
            c.comment("an abort naming the low byte of the active sequence number has no effect")
            c.apb_write(reg.ABORT, reg.ABORT_REQUEST | ((posted - 2) & 0xFF))
    c.command("wait_egress", sum(len(result.egress) for result in records), timeout)
    c.apb_poll(reg.CPL_TAIL, count, 0xFFFF, timeout)
    c.apb_read(reg.ACTIVE_SEQ, count - 1)
    builder.finish_checks()
    c.apb_write(reg.CTRL, 0)
    c.apb_poll(reg.STATUS, 0, 0x7, 1000)

    # Phase 2: a two-entry completion ring, emptied one record at a time
    builder.restart(3, SECOND_DESC_BASE, SECOND_CPL_BASE)
    for spec in expand_jobs(builder, definition):
        builder.add_job(spec)
    plans = list(builder.ring)
    builder.write_ring()
    total = len(plans)
    last_record = {}
    for index, plan in enumerate(plans):
        result, builder.cursor = builder.model.run_job(builder.ring_base + 64 * index, builder.model_beats,
                                                       builder.cursor)
        plan.result = result
        builder.model.record_written(builder.cpl_base + 32 * (index % 2))
        last_record[index % 2] = result.completion
        for data, keep, flag, user in result.egress:
            c.egress_beat(data, flag, user, keep)
    for slot, completion in last_record.items():
        c.expect_word(builder.cpl_base + 32 * slot, int.from_bytes(completion.pack(), "little"),
                      int.from_bytes(completion.mask(), "little"))
    phase_timeout = builder.timeout()
    timeout += phase_timeout
    builder.program_rings(total + 1, 2, irq_enable=reg.IRQ_DONE)
    c.apb_write(reg.DESC_TAIL, total)
    c.apb_write(reg.CTRL, 1)
    c.command("stream_start")
    for index in range(total):
        c.comment(f"record of job seq {index}, then the ring is full")
        c.command("wait_irq", phase_timeout)
        c.apb_poll(reg.CPL_TAIL, (index + 1) % 2, 0xFFFF, phase_timeout)
        c.apb_read(reg.JOBS_DONE, index + 1)
        if index + 1 < total:
            c.apb_poll(reg.STATUS, 0x5, 0x5, phase_timeout)
            c.command("wait", definition.get("hold_cycles", 2000))
            c.apb_read(reg.JOBS_DONE, index + 1)
            c.apb_read(reg.ACTIVE_SEQ, index + 1)
        c.apb_write(reg.IRQ_STATUS, reg.IRQ_DONE)
        c.apb_write(reg.CPL_HEAD, (index + 1) % 2)
    builder.model.irq_status &= ~reg.IRQ_DONE
    c.command("drain", phase_timeout)
    builder.finish_checks()
    c.command("check_memory")
    c.note(f"{count} jobs from a {slots}-entry descriptor ring posted {slots - 1} at a time, so the ring wraps "
           f"{count // slots} times and the start marker tags and ABORT's sequence field pass 256. Then {total} jobs "
           "with a two-entry completion ring that software empties one record at a time after a wait, so every "
           "job but the first waits with STATUS.CPL_FULL set, and the DONE interrupt is cleared for each record.")
    finish(builder, timeout)


RECIPES = {
    "jobs": recipe_jobs,
    "random_uplink": recipe_random_uplink,
    "registers": recipe_registers,
    "reset": recipe_reset,
    "cpl_write_error": recipe_cpl_write_error,
    "abort_sweep": recipe_abort_sweep,
    "rate": recipe_rate,
    "stress": recipe_stress,
    "ring_wrap": recipe_ring_wrap,
    "prior_directed": recipe_prior_directed,
}


def count_capped_widenings(builder):
    """Vectors of extrinsic a priori jobs whose widening Wa is held at 2^24 - 1."""
    capped = 0
    datapath = Datapath()
    for plan in builder.ring:
        desc = plan.descriptor
        if not (desc.uplink and desc.prior and not desc.posterior and plan.prior_llrs and plan.result):
            continue
        for vector in range(plan.result.vectors_run):
            context = datapath.preprocess(desc, plan.channels[vector // desc.group])
            largest = max(min(abs(value), 127) for value in plan.prior_llrs[vector])
            capped += int((largest * context.prior_w + 128) >> 8 >= (1 << 24) - 1)
    return capped


def summarize_traces(builder, definition=None):
    traces = builder.take_traces()
    if not traces:
        return
    missing = sum(sum(1 for flag in t.record.has_counter if not flag) for t in traces)
    if definition and definition.get("expect_missing_counters") and not missing:
        raise CaseError(f"{builder.name}: no bit lacks a counter-hypothesis, which the case is meant to show")
    bits = sum(len(t.record.has_counter) for t in traces)
    capped = sum(int(t.record.capped) for t in traces)
    builder.case.note(
        f"{len(traces)} detected vectors: {capped} ended at their cap, {missing} of {bits} bits had no "
        f"counter-hypothesis and go out at the clip value."
    )


def generate(path, out_root, full=False):
    definition = load_definition(path)
    name = definition["name"]

    # Keep the first regression_jobs jobs unless the full case is asked for
    if "regression_jobs" in definition and not full:
        definition["job_limit"] = int(definition["regression_jobs"])
    builder = CaseBuilder(name, definition.get("seed", 1), definition.get("notes", ""))
    apply_config(builder, definition)
    recipe = RECIPES[definition.get("recipe", "jobs")]
    started = time.time()
    recipe(builder, definition)
    if definition.get("expect_widening_capped"):
        capped = count_capped_widenings(builder)
        if not capped:
            raise CaseError(f"{name}: no vector has its widening held at 2^24 - 1, which the case is meant to show")
        builder.case.note(f"{capped} vectors of the extrinsic jobs have their widening Wa held at 2^24 - 1.")
    summarize_traces(builder, definition)
    folder = builder.case.write(out_root)
    print(f"{name}: {len(builder.case.egress)} egress lines, {len(builder.case.ingress)} ingress lines, "
          f"{time.time() - started:.1f} s -> {folder}", flush=True)
    return folder


def generate_or_error(task):
    path, out, full = task
    try:
        generate(path, out, full)
    except (CaseError, ValueError, KeyError) as error:
        return f"{path}: {error}"
    return None


def main():
    parser = argparse.ArgumentParser(description="Write case folders from case definitions")
    parser.add_argument("definitions", nargs="*", help="case definition files (default: every file in dv/tests/cases)")
    parser.add_argument("--out", default=DEFAULT_OUT)
    parser.add_argument("--skip-long", action="store_true", help="leave out definitions marked long")
    parser.add_argument("--jobs", type=int, default=1, help="definitions written side by side")
    parser.add_argument("--full", action="store_true",
                        help="write every job of a definition that gives regression_jobs, not only the first ones")
    args = parser.parse_args()
    paths = args.definitions or sorted(
        os.path.join(DEFAULT_CASES, f) for f in os.listdir(DEFAULT_CASES) if f.endswith((".yaml", ".yml"))
    )
    failed = 0
    skipped = 0
    chosen = []
    for path in paths:
        if args.skip_long and load_definition(path).get("long"):
            print(f"{os.path.basename(path)}: long, left out")
            skipped += 1
            continue
        chosen.append(path)
    tasks = [(path, args.out, args.full) for path in chosen]
    if args.jobs > 1:
        with multiprocessing.Pool(args.jobs) as pool:
            errors = list(pool.imap_unordered(generate_or_error, tasks, chunksize=1))
    else:
        errors = [generate_or_error(task) for task in tasks]
    for error in errors:
        if error:
            failed += 1
            print(f"ERROR {error}", flush=True)
    print(f"{len(paths) - failed - skipped} cases written, {failed} failed, {skipped} long ones left out")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
