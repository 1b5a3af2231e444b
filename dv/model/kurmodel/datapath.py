# Bit-exact datapath

from dataclasses import dataclass

from . import linear, preprocess, search, softout
from .system import PivotError


def engine_context(context):
    """Search inputs of a published context."""
    levels = context.levels
    count = len(levels)
    rc = [[levels[k].r[l] if k < l else (0, 0) for l in range(count)] for k in range(count)]
    return search.EngineContext(
        rc=rc,
        rd=[levels[l].r[l][0] for l in range(count)],
        eraw=[levels[l].e for l in range(count)],
        mods=[levels[l].mod for l in range(count)],
        clip=context.clip_dist,
        layers=[levels[l].layer for l in range(count)],
        prior_w=context.prior_w,
    )


@dataclass
class VectorTrace:
    b: list
    z: list
    record: search.SearchResult
    llr: bytes
    cap: int
    prior: list = None
    posterior: bool = False


class Datapath:
    """preprocess / detect / precode as the job model calls them."""

    def __init__(self, keep_traces=False):
        self.constants = {}
        self.keep_traces = keep_traces
        self.traces = []

    def preprocess(self, desc, h):
        key = (desc.n0, desc.llr_scale, desc.llr_clip)
        if key not in self.constants:
            self.constants[key] = preprocess.job_constants(desc)
        try:
            context = preprocess.preprocess(desc, h, self.constants[key])
        except preprocess.PivotFailure as failure:
            raise PivotError(str(failure)) from failure
        context.engine = engine_context(context) if desc.uplink else None
        return context

    def detect(self, context, desc, y, cap, prior_llrs=None, posterior=False):
        """LLR bytes, nodes and capped flag of one uplink vector.

        prior_llrs is None in a plain job, else the vector's B a priori LLRs
        as signed integers (-128..127) in original layer order, as on the
        prior port. posterior selects posterior output, else extrinsic.
        """
        b = linear.matched_filter(context, desc, y)
        z = linear.forward(context, b)
        prior = None
        if prior_llrs is not None:
            prior = search.Prior.from_layer_order(prior_llrs, context.engine.layers, desc.layer_mods(), posterior)
        record = search.search(z[: desc.layers], context.engine, desc.tuple_size, cap, prior)
        llr = softout.soft_output(
            record_fields(record),
            context.engine.layers,
            desc.layer_mods(),
            context.scale_mant,
            context.scale_exp,
            desc.llr_clip,
            prior_llrs,
            posterior,
        )
        if self.keep_traces:
            self.traces.append(VectorTrace(b, z, record, llr, cap, None if prior_llrs is None else list(prior_llrs),
                                           posterior))
        return llr, record.nodes, record.capped

    def precode(self, context, desc, s):
        out, saturated, _ = linear.precode(context, desc, s)
        return out, saturated


def record_fields(record):
    return {"hyp": record.hyp, "has_counter": record.has_counter, "diff": record.diff, "empty": record.empty}
