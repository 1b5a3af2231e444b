# Top-level case builder

from functools import lru_cache

import numpy as np

from . import descriptor as dsc
from . import floatref, pam, registers as reg, stream
from .casefile import Case
from .datapath import Datapath
from .system import MemoryImage, Subsystem

MOD_NAMES = {"qpsk": dsc.QPSK, "16qam": dsc.QAM16, "64qam": dsc.QAM64, "256qam": dsc.QAM256}

DESC_BASE = 0x0001_0000
CPL_BASE = 0x0004_0000
CHANNEL_BASE = 0x0010_0000

BASE_TIMEOUT = 200_000

# A priori information of the Gaussian draws
PRIOR_INFORMATION = 0.5


def parse_mods(value, layers):
    if isinstance(value, str):
        value = [value]
    mods = [MOD_NAMES[str(name).lower()] if not isinstance(name, int) else name for name in value]
    while len(mods) < layers:
        mods.append(mods[-1])
    return mods[:layers] + [dsc.QPSK] * (8 - min(layers, 8))


@lru_cache(maxsize=None)
def prior_sigma(information):
    """sigma_A of an a priori information, found once per value."""
    return floatref.prior_sigma(information)


class JobPlan:
    """One job of a case before the model runs it."""

    def __init__(self, spec, descriptor, channels, vectors):
        self.spec = spec
        self.descriptor = descriptor
        self.channels = channels
        self.vectors = vectors
        self.abort_at = spec.get("abort_after")
        self.result = None
        self.bits = []
        self.prior_llrs = []


class CaseBuilder:
    def __init__(self, name, seed, notes=""):
        self.name = name
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.case = Case(name, seed)
        self.memory = MemoryImage()
        self.datapath = Datapath(keep_traces=True)
        self.model = Subsystem(self.memory, self.datapath)
        self.channel_pointer = CHANNEL_BASE
        self.ring_base = DESC_BASE
        self.cpl_base = CPL_BASE
        self.ring = []
        self.ingress = []
        self.model_beats = []
        self.cursor = 0
        self.cpl_slot = 0
        self.counts_known = True
        self.last_bits = []

        # A priori stream: its own random numbers, so that plain cases keep theirs
        self.prior_rng = np.random.default_rng([seed, 0x9A])
        self.prior = []
        self.prior_model_beats = []
        self.prior_cursor = 0
        self.prior_running = False
        self.prior_gap_cycles = 0
        if notes:
            self.case.note(notes.strip())

    # Stimulus
    def channel_matrix(self, desc, spec, index):
        layers = desc.layers
        antennas = desc.antennas
        kind = spec.get("channel", "gaussian")
        if kind == "diagonal":
            h = np.zeros((antennas, layers), dtype=complex)
            for layer in range(layers):
                h[layer, layer] = spec.get("gain", 256)
            return h
        if desc.uplink:
            n0 = desc.n0 / 256
            power = n0 * 10 ** (spec.get("snr_db", 12.0) / 10)
            steps = spec.get("amplitude_steps", [1.0])
            amplitude = np.sqrt(power / 2) * steps[index % len(steps)]
            h = (self.rng.standard_normal((antennas, layers)) + 1j * self.rng.standard_normal((antennas, layers))) * amplitude
        else:
            condition = spec.get("condition", 1.0 + 9.0 * self.rng.random())
            h = floatref.channel_with_condition(self.rng, antennas, layers, condition) * spec.get("dl_channel_amplitude", 0.25) * 2**15 / np.sqrt(antennas)
        if kind == "identical" or index in spec.get("pivot_channels", []):
            first, second = spec.get("identical_columns", [0, 1])
            h[:, second] = h[:, first]
        h = np.round(h)
        h = np.clip(h.real, -32768, 32767) + 1j * np.clip(h.imag, -32768, 32767)
        return h

    def write_channel(self, address, desc, h):
        data = bytearray()
        for a in range(desc.antennas):
            for l in range(8):
                if l < desc.layers:
                    value = h[a][l]
                else:
                    value = complex(*self.rng.integers(-32768, 32768, 2))
                data += stream.sample_word(value).to_bytes(4, "little")
        self.memory.write_bytes(address, data)

    def uplink_vector(self, desc, h, indices=None):
        """Received samples of random symbols, or of given PAM indices without noise.

        The transmitted bits, in layer order, are left in last_bits.
        """
        mods = desc.layer_mods()
        symbols = []
        self.last_bits = []
        for layer, mod in enumerate(mods):
            size = pam.pam_size(mod)
            if indices is None:
                index_i, index_q = self.rng.integers(0, size, 2)
            else:
                index_i, index_q = indices[layer]
            self.last_bits += pam.symbol_bits(int(index_i), int(index_q), size)
            symbols.append(complex(pam.level_value(index_i, size), pam.level_value(index_q, size)) * pam.unit_energy_scale(mod))
        n0 = desc.n0 / 256
        if indices is None:
            noise = (self.rng.standard_normal(desc.antennas) + 1j * self.rng.standard_normal(desc.antennas)) * np.sqrt(n0 / 2)
        else:
            noise = np.zeros(desc.antennas)
        y = np.round(h @ np.array(symbols) + noise)
        y = np.clip(y.real, -32768, 32767) + 1j * np.clip(y.imag, -32768, 32767)
        padding = stream.beats_per_vector(desc) * stream.INGRESS_LANES - desc.antennas
        junk = self.rng.integers(-32768, 32768, (padding, 2))
        return list(y) + [complex(re, im) for re, im in junk]

    def downlink_vector(self, desc, spec):
        amplitude = spec.get("dl_symbol_amplitude", 0.5) * 2**15
        values = []
        for k in range(16):
            if k < desc.layers:
                size = 4
                index_i, index_q = self.rng.integers(0, size, 2)
                x = complex(pam.level_value(index_i, size), pam.level_value(index_q, size)) / np.sqrt(10)
                values.append(complex(round(x.real * amplitude), round(x.imag * amplitude)))
            else:
                values.append(complex(*self.rng.integers(-32768, 32768, 2)))
        return values

    def descriptor(self, spec):
        layers = spec.get("layers", 2)
        uplink = spec.get("dir", "ul") == "ul"
        desc = dsc.Descriptor(
            tag=spec.get("tag", int(self.rng.integers(0, 65536))),
            direction=dsc.UPLINK if uplink else dsc.DOWNLINK,
            layers=layers,
            antennas=spec.get("antennas", 8),
            tuple_size=spec.get("tuple", 4) if uplink else spec.get("tuple", 0),
            mods=parse_mods(spec.get("mods", "qpsk"), layers) if uplink else [dsc.QPSK] * 8,
            vectors=spec.get("vectors", 4),
            group=spec.get("group", spec.get("vectors", 4)),
            n0=int(round(spec.get("n0", 400.0) * 256)) if uplink else spec.get("n0_raw", 0),
            llr_scale=int(round(spec.get("llr_scale", 2.0) * 256)) if uplink else 0,
            llr_clip=spec.get("llr_clip", 127) if uplink else 0,
            base_budget=spec.get("base_budget", max(layers, 16)) if uplink else 0,
            credit_limit=spec.get("credit_limit", 0) if uplink else 0,
            beta=0,
            pivot_threshold=spec.get("pivot_threshold", 0),
            prior=bool(spec.get("prior")),
            posterior=bool(spec.get("posterior", False)),
        )
        if "n0_exact" in spec:
            desc.n0 = int(round(spec["n0_exact"] * 256))
        return desc

    def add_job(self, spec):
        """Plan one job: descriptor in the ring, channels in memory, frame on the stream."""
        desc = self.descriptor(spec)
        seq_guess = len(self.ring)
        channels = []
        vectors = []
        legal = not dsc.malformed_reasons(desc)
        source = self.ring[spec["stimulus_from"]] if legal and "stimulus_from" in spec else None
        bits = []
        if source is not None:
            # Same channels and samples as an earlier job of this batch
            if (source.descriptor.layer_mods(), source.descriptor.antennas, source.descriptor.vectors,
                    source.descriptor.group) != (desc.layer_mods(), desc.antennas, desc.vectors, desc.group):
                raise ValueError("stimulus_from needs a job of the same shape")
            desc.chan_base = source.descriptor.chan_base
            desc.chan_stride = source.descriptor.chan_stride
            desc.rho = source.descriptor.rho
            channels = list(source.channels)
            vectors = list(source.vectors)
            bits = list(source.bits)
        elif legal:
            count = desc.channels()
            stride = spec.get("stride", 32 * desc.antennas + 32 * int(self.rng.integers(0, 4)))
            desc.chan_base = self.channel_pointer
            desc.chan_stride = stride
            stored = 1 if stride == 0 else count
            for index in range(count):
                h = self.channel_matrix(desc, spec, index)
                if index < stored:
                    self.write_channel(desc.chan_base + index * stride, desc, h)
                    channels.append(h)
                else:
                    channels.append(channels[0])
            self.channel_pointer += ((max(stride, 32 * desc.antennas) * stored + 4095) // 4096 + 1) * 4096

            # Regularization and precoder scale from the stored channels
            energy = np.mean([np.mean(np.sum(np.abs(h) ** 2, axis=0)) for h in channels[:stored]])
            if "rho_rel" in spec:
                desc.rho = int(round(spec["rho_rel"] * energy * 256))
            else:
                desc.rho = int(round(spec.get("rho", 0.0) * 256))
            if not desc.uplink:
                desc.beta = spec.get("beta_raw", 0) or self.auto_beta(desc, spec, channels[:stored])

            for v in range(desc.vectors):
                h = channels[v // desc.group]
                if desc.uplink:
                    given = spec.get("symbol_indices")
                    vectors.append(self.uplink_vector(desc, h, given[v % len(given)] if given else None))
                    bits.append(self.last_bits)
                else:
                    vectors.append(self.downlink_vector(desc, spec))

        for name, value in spec.get("fields", {}).items():
            if name == "reserved_30":
                value = bytes([value] * 16) if isinstance(value, int) else bytes(value)
            setattr(desc, name, value)
        plan = JobPlan(spec, desc, channels, vectors)
        plan.bits = bits
        if legal and desc.uplink and (desc.prior or spec.get("prior_for_plain")):
            plan.prior_llrs = self.prior_values(desc, spec, bits)
        if legal and "chan_error" in spec:
            index = spec["chan_error"]
            low = desc.chan_base + index * desc.chan_stride + 32 * int(self.rng.integers(0, desc.antennas))
            self.memory.add_error("R", low, low + 31, spec.get("resp", 2))
        if spec.get("desc_error"):
            low = self.ring_base + 64 * len(self.ring) + 32 * int(self.rng.integers(0, 2))
            self.memory.add_error("R", low, low + 31, spec.get("resp", 2))
        self.ring.append(plan)
        self.place_frame(plan, seq_guess)
        self.place_prior_frame(plan, seq_guess)
        return plan

    def auto_beta(self, desc, spec, channels):
        """beta (Q2.14) that puts the float output peak at a set fraction of full scale."""
        peak = 0.0
        amplitude = spec.get("dl_symbol_amplitude", 0.5) * 2**15
        probe = (self.rng.choice([-3, -1, 1, 3], (16, desc.layers)) + 1j * self.rng.choice([-3, -1, 1, 3], (16, desc.layers))) / np.sqrt(10) * amplitude
        for h in channels:
            try:
                x = floatref.rzf_precoder(h, probe, desc.rho / 256, 1.0) * 2**15
            except np.linalg.LinAlgError:
                continue
            peak = max(peak, np.abs(x.real).max(), np.abs(x.imag).max())
        if peak == 0.0:
            return 1 << 12
        target = spec.get("dl_peak", 0.6) * 2**15
        return int(min((1 << 16) - 1, max(1, target / peak * 2**14)))

    def place_frame(self, plan, seq):
        spec = plan.spec
        frame_spec = spec.get("frame", {})
        fault = frame_spec.get("fault")
        desc = plan.descriptor
        if fault == "missing":
            return
        if not plan.vectors:
            # A job that never takes its frame still owns one; the next job drops it
            beat = stream.Beat(lanes=[int(x) for x in self.rng.integers(0, 2**32, 16)], last=True, start=True, tag=seq & 0xFF)
            self.push_beats([beat])
            return
        seq_tag = frame_spec.get("tag_offset", 0) + seq
        beats = stream.build_frame(desc, seq_tag, plan.vectors, fault, frame_spec.get("position", 0))
        gap_after = spec.get("gap_after_vectors")
        if gap_after is not None:
            split = gap_after * stream.beats_per_vector(desc)
            self.push_beats(beats[:split])
            self.ingress.append(("gap", spec.get("gap_cycles", 40000)))
            self.push_beats(beats[split:])
        else:
            self.push_beats(beats)

    def push_beats(self, beats):
        for beat in beats:
            self.ingress.append(("beat", beat))
            self.model_beats.append(beat)

    def prior_values(self, desc, spec, bits):
        """Signed a priori LLRs of every vector, layer order, by the kind the spec names.

        uniform: -128..127; zero; gaussian: the consistent Gaussian model at
        an a priori information of 0.5 from the transmitted bits; strong:
        magnitudes of strong_min to 127 (and some -128) that agree with the
        transmitted bit in agree_pct percent of bits; values: given lists.
        """
        setting = spec["prior"] if isinstance(spec.get("prior"), dict) else spec.get("prior_llr", {})
        if isinstance(setting, str):
            setting = {"llr": setting}
        kind = setting.get("llr", "uniform")
        width = desc.bits_per_vector()
        rng = self.prior_rng
        out = []
        for vector in range(desc.vectors):
            sent = np.array(bits[vector]) if bits else rng.integers(0, 2, width)
            if kind == "uniform":
                row = rng.integers(-128, 128, width)
            elif kind == "zero":
                row = np.zeros(width, dtype=np.int64)
            elif kind == "gaussian":
                sigma = prior_sigma(setting.get("information", PRIOR_INFORMATION))
                row = floatref.prior_draw(rng, sent, sigma, desc.llr_scale / 256)
            elif kind == "strong":
                magnitude = rng.integers(setting.get("strong_min", 96), 128, width)
                agree = rng.random(width) < setting.get("agree_pct", 90) / 100
                sign = np.where((sent == 0) == agree, 1, -1)
                row = sign * magnitude
                row = np.where((row == -127) & (rng.random(width) < 0.5), -128, row)
            elif kind == "values":
                given = setting["values"]
                row = np.array(given[vector % len(given)])
            else:
                raise ValueError(f"unknown a priori kind {kind}")
            out.append([int(value) for value in row])
        return out

    def place_prior_frame(self, plan, seq):
        """A priori frame of a job: every job whose descriptor sets the flag owns one.

        prior_frame in the spec: fault and position as for the ingress frame
        (missing, early_tlast, tlast_inside, marker_inside, lost_tlast, long,
        wrong_tag), gaps as [beat index, cycles] pairs, and filler for the
        bytes at or above B (random by default).
        """
        spec = plan.spec
        desc = plan.descriptor
        frame_spec = spec.get("prior_frame", {})
        fault = frame_spec.get("fault")
        # A job whose descriptor read fails owns no frame
        if not (desc.prior or spec.get("prior_for_plain")) or fault == "missing" or spec.get("desc_error"):
            return
        filler = frame_spec.get("filler", int(self.prior_rng.integers(1, 256)))
        tag = frame_spec.get("tag_offset", 0) + seq
        if plan.prior_llrs:
            beats = stream.build_prior_frame(desc, tag, plan.prior_llrs, fault, frame_spec.get("position", 0), filler)
        else:
            # A job that never reads its frame still owns one; the next job drops it
            data = bytes(int(value) for value in self.prior_rng.integers(0, 256, stream.PRIOR_BYTES))
            beats = [stream.PriorBeat(data=data, last=True, start=True, tag=tag & 0xFF)]
        gaps = {int(index): int(cycles) for index, cycles in frame_spec.get("gaps", [])}
        for index, beat in enumerate(beats):
            if index in gaps:
                self.prior.append(("gap", gaps[index]))
                self.prior_gap_cycles += gaps[index]
            self.push_prior_beats([beat])
        if len(beats) in gaps:
            self.prior.append(("gap", gaps[len(beats)]))
            self.prior_gap_cycles += gaps[len(beats)]

    def push_prior_beats(self, beats):
        for beat in beats:
            self.prior.append(("beat", beat))
            self.prior_model_beats.append(beat)

    def prior_gap(self, cycles):
        self.prior.append(("gap", cycles))
        self.prior_gap_cycles += cycles

    def prior_pending(self):
        """True when beats wait in prior.txt after its last reset mark."""
        for item in reversed(self.prior):
            if item[0] == "reset":
                return False
            if item[0] == "beat":
                return True
        return False

    def start_streams(self):
        """Let both sources send; the prior source only when it has beats."""
        self.case.command("stream_start")
        if self.prior_pending():
            self.case.command("prior_start")
            self.prior_running = True

    def stale_frame(self, seq_tag, desc, vectors):
        """Frame of an earlier job that the next job must drop."""
        beats = stream.build_frame(desc, seq_tag, vectors)
        self.push_beats(beats)

    def ingress_gap(self, cycles):
        self.ingress.append(("gap", cycles))

    def ingress_reset_mark(self):
        """Beats before this mark never reach the model after a reset."""
        self.ingress.append(("reset",))
        self.model_beats = []

    def prior_reset_mark(self):
        """The same for the prior source, which skips to a mark only while it runs."""
        if self.prior_running:
            self.prior.append(("reset",))
            self.prior_model_beats = []
        self.prior_cursor = 0
        self.prior_running = False

    # Model
    def run_jobs(self, plans, ring_indices):
        """Run planned jobs through the model and collect expectations."""
        for plan, index in zip(plans, ring_indices):
            address = self.ring_base + 64 * index
            result = self.run_model(address, plan.abort_at)
            plan.result = result
            completion = result.completion
            if plan.spec.get("abort_wait") is not None:
                self.timed_abort(plan)
                continue
            record = completion.pack()
            mask = completion.mask()
            self.model.record_written(self.cpl_base + 32 * self.cpl_slot)
            self.case.expect_word(
                self.cpl_base + 32 * self.cpl_slot,
                int.from_bytes(record, "little"),
                int.from_bytes(mask, "little"),
            )
            self.cpl_slot += 1
            for data, keep, last, user in result.egress:
                self.case.egress_beat(data, last, user, keep)
            self.describe_job(plan)

    def run_model(self, address, abort_at=None):
        """One job through the model, with both streams; the cursors move on."""
        result, self.cursor = self.model.run_job(address, self.model_beats, self.cursor, abort_at,
                                                 self.prior_model_beats, self.prior_cursor)
        self.prior_cursor = result.prior_cursor
        return result

    def model_jobs_before(self, plan):
        """Completion records written before this job's, since the last reset."""
        return self.ring.index(plan)

    def timed_abort(self, plan):
        """Expectations of a job aborted at a time the case does not control.

        Its vector count, node count and LLRs depend on timing, so its beats
        are free up to the error beat and its record is compared under mask.
        """
        desc = plan.descriptor
        completion = plan.result.completion
        per_vector = len(stream.llr_beats(bytes(desc.bits_per_vector()))) if desc.uplink else -(-desc.antennas // 8)
        if plan.abort_at is not None:
            self.timed_abort_at_count(plan, per_vector)
            return
        if completion.code != dsc.CODE_OK:
            raise ValueError("a timed abort needs a job that would otherwise complete")
        self.case.egress_any(0, per_vector * desc.vectors)
        self.case.egress_beat(bytes(32), 1, 1, 0xFFFFFFFF)
        aborted = dsc.Completion(completion.seq, completion.tag, dsc.CODE_ABORTED, desc.direction,
                                 prior=desc.prior, posterior=desc.prior and desc.posterior)
        mask = bytearray(b"\xff" * dsc.RECORD_BYTES)
        mask[0x0C:0x18] = bytes(12)
        self.case.expect_word(
            self.cpl_base + 32 * self.cpl_slot,
            int.from_bytes(aborted.pack(), "little"),
            int.from_bytes(bytes(mask), "little"),
        )
        self.model.record_written(self.cpl_base + 32 * self.cpl_slot)
        self.cpl_slot += 1
        self.model.jobs_failed += 1
        self.model.irq_status |= 2
        self.counts_known = False
        plan.result.completion = aborted
        self.case.note(
            f"job seq {completion.seq}: aborted {plan.spec['abort_wait']} cycles after the stream starts, "
            f"before its {desc.vectors} vectors can all leave; emitted, nodes and LLRs depend on timing and are "
            "not compared, the code and the error beat are"
        )

    def timed_abort_at_count(self, plan, per_vector):
        """Expectations of a timed abort whose admitted count the stimulus fixes.

        The model ran with that count, so the code, fault and emitted count
        are exact. The searches in flight end early, so the LLRs and the node
        count are not compared.
        """
        completion = plan.result.completion
        self.case.egress_any(per_vector * completion.emitted)
        self.case.egress_beat(bytes(32), 1, 1, 0xFFFFFFFF)
        mask = bytearray(b"\xff" * dsc.RECORD_BYTES)
        mask[0x10:0x14] = bytes(4)
        self.case.expect_word(
            self.cpl_base + 32 * self.cpl_slot,
            int.from_bytes(completion.pack(), "little"),
            int.from_bytes(bytes(mask), "little"),
        )
        self.model.record_written(self.cpl_base + 32 * self.cpl_slot)
        self.cpl_slot += 1
        self.counts_known = False
        self.case.note(
            f"job seq {completion.seq}: aborted {plan.spec['abort_wait']} cycles after the stream starts with "
            f"{plan.abort_at} vectors admitted, while their searches run; {completion.describe()}, its LLRs and "
            "node count depend on timing and are not compared"
        )

    def describe_job(self, plan):
        desc = plan.descriptor
        result = plan.result
        completion = result.completion
        if desc.uplink:
            mods = "/".join({0: "qpsk", 1: "16qam", 2: "64qam", 3: "256qam"}[m] for m in desc.layer_mods()) if 1 <= desc.layers <= 8 else "-"
            shape = f"UL N={desc.layers} A={desc.antennas} {mods} T={desc.tuple_size} budget={desc.base_budget} credit={desc.credit_limit}"
            if desc.prior:
                shape += " a priori, " + ("posterior" if desc.posterior else "extrinsic") + " output"
        else:
            shape = f"DL N={desc.layers} A={desc.antennas} beta={desc.beta / 2**14:.4f}"
        line = (
            f"job seq {completion.seq}: {shape} vectors={desc.vectors} G={desc.group} "
            f"rho={desc.rho / 256:.1f} -> {completion.describe()}"
        )
        if result.vectors_run and desc.uplink:
            line += f", {result.caps_reached} of {result.vectors_run} vectors reached their cap"
        exponents = result.exponents
        if exponents:
            shown = " ".join(str(e) for e in exponents[:12])
            line += f", block exponents {shown}" + (f" and {len(exponents) - 12} more" if len(exponents) > 12 else "")
        self.case.note(line)

    def take_traces(self):
        traces = self.datapath.traces
        self.datapath.traces = []
        return traces

    # Script
    def restart(self, cycles, ring_base=None, cpl_base=None, mark_streams=True):
        """Reset the block and start the model and the rings afresh.

        The reset command is the last script line written here, so the
        caller's next access falls in the first cycle after the release.
        Set mark_streams false if no stream_start came since the last reset.
        The source skips to a mark only at a reset while it runs, so a mark
        ahead of a stream that never started would hold it for good. Bases
        left out keep their values.
        """
        # Mark the streams and reset the block
        if mark_streams:
            self.case.egress_reset_mark()
            self.ingress_reset_mark()
            self.prior_reset_mark()
        self.case.command("reset", cycles)

        # Clear the model and the builder's ring state
        self.model.reset()
        self.ring = []
        self.cursor = 0
        self.cpl_slot = 0
        if ring_base is not None:
            self.ring_base = ring_base
        if cpl_base is not None:
            self.cpl_base = cpl_base

    def program_rings(self, desc_size, cpl_size, irq_enable=reg.IRQ_DONE | reg.IRQ_FAILED | reg.IRQ_CPL_WR_ERR):
        c = self.case
        c.comment("ring setup")
        c.apb_write(reg.DESC_BASE_LO, self.ring_base & 0xFFFFFFFF)
        c.apb_write(reg.DESC_BASE_HI, self.ring_base >> 32)
        c.apb_write(reg.DESC_SIZE, desc_size)
        c.apb_write(reg.CPL_BASE_LO, self.cpl_base & 0xFFFFFFFF)
        c.apb_write(reg.CPL_BASE_HI, self.cpl_base >> 32)
        c.apb_write(reg.CPL_SIZE, cpl_size)
        c.apb_write(reg.IRQ_ENABLE, irq_enable)

    def write_ring(self):
        for index, plan in enumerate(self.ring):
            self.memory.write_bytes(self.ring_base + 64 * index, plan.descriptor.pack())

    def timeout(self):
        nodes = sum(len(plan.vectors) for plan in self.ring) * 64
        return BASE_TIMEOUT + 40 * nodes + self.prior_gap_cycles

    def finish_checks(self, jobs_done=None):
        c = self.case
        m = self.model
        c.comment("counters")
        c.apb_read(reg.JOBS_DONE, m.jobs_done if jobs_done is None else jobs_done)
        c.apb_read(reg.JOBS_FAILED, m.jobs_failed)
        if self.counts_known:
            c.apb_read(reg.VECTORS_OUT, m.vectors_out)
            c.apb_read(reg.NODES, m.nodes)
        c.apb_read(reg.SATURATED, m.saturated)
        c.apb_read(reg.STATUS, 0, 0x7)
        c.apb_poll(reg.IRQ_STATUS, m.irq_status, 0x7, 100)

    def memory_to_case(self):
        for address, word in self.memory.words.items():
            self.case.write_word(address, word)
        for kind, low, high, resp in self.memory.errors:
            self.case.axi_error(kind, low, high, resp)

    def write_streams(self):
        for item in self.ingress:
            if item[0] == "gap":
                self.case.ingress_gap(item[1])
            elif item[0] == "reset":
                self.case.ingress.append(("reset",))
            else:
                beat = item[1]
                self.case.ingress_beat(beat.lanes, beat.last, beat.start, beat.tag)
        for item in self.prior:
            if item[0] == "gap":
                self.case.prior_gap(item[1])
            elif item[0] == "reset":
                self.case.prior.append(("reset",))
            else:
                beat = item[1]
                self.case.prior_beat(beat.data, beat.last, beat.start, beat.tag)
