# Unit-level entry points

import numpy as np

from . import linear, softout
from . import preprocess as _preprocess
from . import search as _search
from .datapath import engine_context


def preprocess(channel, job):
    """Context of one channel (A x N complex integer matrix) for a descriptor.

    Raises preprocess.PivotFailure when a pivot is below the threshold.
    """
    context = _preprocess.preprocess(job, np.asarray(channel))
    context.engine = engine_context(context) if job.uplink else None
    return context


def matched_filter(context, job, y):
    """b of one received vector, tree order, as (re, im) integer pairs."""
    return linear.matched_filter(context, job, y)


def solve(context, b):
    """z = R^-H b, tree order, as (re, im) integer pairs."""
    return linear.forward(context, b)


def search(z, context, tuple_size, cap):
    """Search record of one reduced vector (tree order, leaf first)."""
    return _search.search(list(z)[: context.engine.levels], context.engine, tuple_size, cap)


def soft_output(record, context, job):
    """LLR bytes of one record in original layer order."""
    fields = {"hyp": record.hyp, "has_counter": record.has_counter, "diff": record.diff}
    return softout.soft_output(fields, context.engine.layers, job.layer_mods(), context.scale_mant,
                               context.scale_exp, job.llr_clip)


def precode(context, job, s):
    """Antenna samples, saturated count and the solver values (v, u, w)."""
    return linear.precode(context, job, s)
