# Tuple search

from bisect import bisect_left, insort
from dataclasses import dataclass, field

import numpy as np

from . import pam
from .descriptor import BITS_PER_SYMBOL
from .pam import DOWN, UP

INF = (1 << 40) - 1
FULL_TUPLE = 16
DIFF_MASK = (1 << 24) - 1


@dataclass
class EngineContext:
    """Search inputs of one channel, tree order, as exact integers.

    rc[k][l] (k < l) and z entries are (re, im) pairs; rd, eraw per level;
    mods per level; clip is the sphere-clip distance C.
    """

    rc: list
    rd: list
    eraw: list
    mods: list
    clip: int
    layers: list = field(default_factory=list)
    tables: object = field(default=None, repr=False, compare=False)

    @property
    def levels(self):
        return len(self.rd)


@dataclass
class SearchResult:
    hyp: list
    has_counter: list
    diff: list
    nodes: int
    metric: int
    capped: bool
    complete: bool
    tuple_metrics: list


class _Level:
    __slots__ = ("parent", "order_i", "order_q", "cost_i", "cost_q", "stair", "next")


# Gray bits of every symbol, by PAM size, I index and Q index
SYMBOL_BITS = {
    size: [[tuple(pam.symbol_bits(i, q, size)) for q in range(size)] for i in range(size)] for size in (2, 4, 8, 16)
}


class _Tables:
    """Per-level constants of one context, shared by its vectors' searches."""

    def __init__(self, ctx):
        self.sizes = [pam.pam_size(mod) for mod in ctx.mods]
        self.slicing = [min(max(e, 0), rd) for e, rd in zip(ctx.eraw, ctx.rd)]
        self.offsets = [0]
        for mod in ctx.mods:
            self.offsets.append(self.offsets[-1] + BITS_PER_SYMBOL[mod])

        # Slicer thresholds, and the two cost terms of each index
        self.bounds = []
        self.centres = []
        self.shifts = []
        self.terms = []
        for level, size in enumerate(self.sizes):
            e = self.slicing[level]
            rd = ctx.rd[level]
            weight = rd * (rd - e)
            top = (size - 1) * (size - 1)
            values = [pam.level_value(index, size) for index in range(size)]
            # A negative scale would reverse the thresholds, so such a level slices as before
            self.bounds.append([e * (2 * j - size) for j in range(1, size)] if e >= 0 else None)
            self.centres.append([e * x for x in values])
            self.shifts.append([rd * x for x in values])
            self.terms.append([weight * (top - x * x) for x in values])

        self.symbol_bits = [SYMBOL_BITS[size] for size in self.sizes]


def _tables(ctx):
    tables = ctx.tables
    if tables is None:
        tables = ctx.tables = _Tables(ctx)
    return tables


def search(z, ctx, tuple_size, cap):
    """Run one path's search; returns a SearchResult."""
    levels = ctx.levels
    tables = _tables(ctx)
    sizes = tables.sizes
    bounds = tables.bounds
    centres = tables.centres
    shifts = tables.shifts
    terms = tables.terms
    symbol_bits = tables.symbol_bits
    total_bits = tables.offsets[-1]
    leaf_bits = tables.offsets[1]
    clip = ctx.clip
    rc = ctx.rc
    orders = pam.ORDERS
    flips = pam.FLIPS

    hyp = None
    best = INF
    counters = [INF] * total_bits
    tuple_list = []
    nodes = 0

    # Bits of levels l and above along the current path
    path_bits = [()] * (levels + 1)

    # Cost of each listed index of one dimension
    def dimension_costs(a, shift, term, indices):
        return [((a - shift[k]) ** 2 + term[k]) >> 16 for k in indices]

    # Nearest index and side of a dimension value
    def nearest(a, level):
        if bounds[level] is None:
            return pam.nearest(a, tables.slicing[level], sizes[level])
        k0 = bisect_left(bounds[level], a)
        return k0, UP if a > centres[level][k0] else DOWN

    leaf_flips = flips[sizes[0]]
    leaf_shift = shifts[0]
    leaf_term = terms[0]
    leaf_symbols = symbol_bits[0]

    def resolve_leaf(parent, a):
        nonlocal hyp, best, counters
        a_i, a_q = a
        k0_i, side_i = nearest(a_i, 0)
        k0_q, side_q = nearest(a_q, 0)
        near_i, *far_i = dimension_costs(a_i, leaf_shift, leaf_term, (k0_i,) + leaf_flips[k0_i][side_i])
        near_q, *far_q = dimension_costs(a_q, leaf_shift, leaf_term, (k0_q,) + leaf_flips[k0_q][side_q])
        leaf_metric = parent + near_i + near_q
        counter_leaf = [parent + c + near_q for c in far_i] + [parent + near_i + c for c in far_q]
        bits = leaf_symbols[k0_i][k0_q] + path_bits[1]

        if hyp is None or leaf_metric < best:
            if hyp is not None:
                counters = [best if bit != held else count for bit, held, count in zip(bits, hyp, counters)]
            for j in range(leaf_bits):
                if counter_leaf[j] < counters[j]:
                    counters[j] = counter_leaf[j]
            best = leaf_metric
            hyp = bits
        else:
            for j in range(leaf_bits):
                if bits[j] != hyp[j]:
                    if leaf_metric < counters[j]:
                        counters[j] = leaf_metric
                elif counter_leaf[j] < counters[j]:
                    counters[j] = counter_leaf[j]
            for j in range(leaf_bits, total_bits):
                if bits[j] != hyp[j] and leaf_metric < counters[j]:
                    counters[j] = leaf_metric

        if len(tuple_list) < tuple_size:
            insort(tuple_list, leaf_metric)
        elif leaf_metric < tuple_list[-1]:
            tuple_list.pop()
            insort(tuple_list, leaf_metric)

    def next_child(state, size):
        stair = state.stair
        cost_i = state.cost_i
        cost_q = state.cost_q
        chosen = None
        chosen_cost = 0
        for i in range(size):
            step = stair[i]
            if step < size and (i == 0 or stair[i - 1] > step):
                value = cost_i[i] + cost_q[step]
                if chosen is None or value < chosen_cost:
                    chosen = i
                    chosen_cost = value
            elif step == 0 and i > 0:
                break
        state.next = None if chosen is None else (chosen, state.parent + chosen_cost)

    def activate(level, parent, a):
        size = sizes[level]
        state = _Level()
        state.parent = parent
        a_i, a_q = a
        k0_i, side_i = nearest(a_i, level)
        k0_q, side_q = nearest(a_q, level)
        order = orders[size]
        state.order_i = order[k0_i][side_i]
        state.order_q = order[k0_q][side_q]
        state.cost_i = dimension_costs(a_i, shifts[level], terms[level], state.order_i)
        state.cost_q = dimension_costs(a_q, shifts[level], terms[level], state.order_q)
        state.stair = [0] * size
        next_child(state, size)
        return state

    complete = False
    capped = False
    if levels == 1:
        resolve_leaf(0, z[0])
        nodes = 1
        complete = True
    else:
        active = [None] * levels
        residual = [None] * (levels + 1)
        residual[levels] = [tuple(value) for value in z]
        active[levels - 1] = activate(levels - 1, 0, z[levels - 1])
        radius = INF
        full = tuple_size == FULL_TUPLE
        while True:
            if nodes == cap:
                capped = True
                break
            level = None
            for candidate in range(1, levels):
                state = active[candidate]
                if state is not None and state.next is not None and state.next[1] < radius:
                    level = candidate
                    break
            if level is None:
                complete = True
                break

            # Radius terms from the start of the step
            start_count = INF
            if full and hyp is not None:
                start_count = min(max(counters), best + clip)

            # Visit the child
            state = active[level]
            row, metric = state.next
            column = state.stair[row]
            index_i = state.order_i[row]
            index_q = state.order_q[column]
            path_bits[level] = symbol_bits[level][index_i][index_q] + path_bits[level + 1]
            nodes += 1
            state.stair[row] += 1
            size = sizes[level]
            next_child(state, size)

            # Cancel the symbol from the rows below
            x_re = 2 * index_i - (size - 1)
            x_im = 2 * index_q - (size - 1)
            above = residual[level + 1]
            rows = []
            for k in range(level):
                r_re, r_im = rc[k][level]
                rows.append((above[k][0] - (r_re * x_re - r_im * x_im), above[k][1] - (r_re * x_im + r_im * x_re)))
            residual[level] = rows

            if level >= 2:
                active[level - 1] = activate(level - 1, metric, rows[level - 1])
                for lower in range(1, level - 1):
                    active[lower] = None
            else:
                resolve_leaf(metric, rows[0])

            # Update the radius
            clip_radius = best + clip if hyp is not None else INF
            tuple_radius = tuple_list[-1] if len(tuple_list) == tuple_size else INF
            radius = min(tuple_radius, clip_radius)
            if full:
                radius = max(radius, min(start_count, clip_radius))

    has_counter = [int(c != INF) for c in counters]
    diff = [min(c - best, clip) & DIFF_MASK if c != INF else 0 for c in counters]
    return SearchResult(
        hyp=None if hyp is None else list(hyp),
        has_counter=has_counter,
        diff=diff,
        nodes=nodes,
        metric=best,
        capped=capped,
        complete=complete,
        tuple_metrics=list(tuple_list),
    )


def exhaustive(z, ctx):
    """Every leaf metric under the engine's integer costs.

    Returns (metrics, bits): metrics per leaf and a leaves x B bit array in
    the record's bit order.
    """
    levels = ctx.levels
    sizes = [pam.pam_size(mod) for mod in ctx.mods]
    slicing = [min(max(e, 0), rd) for e, rd in zip(ctx.eraw, ctx.rd)]
    weights = [rd * (rd - e) for rd, e in zip(ctx.rd, slicing)]

    metric = np.zeros(1, dtype=np.int64)
    res_re = np.array([[z[k][0] for k in range(levels)]], dtype=np.int64)
    res_im = np.array([[z[k][1] for k in range(levels)]], dtype=np.int64)
    bit_blocks = []
    for level in range(levels - 1, -1, -1):
        size = sizes[level]
        values = np.arange(size, dtype=np.int64) * 2 - (size - 1)
        top = (size - 1) * (size - 1)
        rd = ctx.rd[level]
        weight = weights[level]

        def costs(a):
            d = a[:, None] - rd * values[None, :]
            return (d * d + weight * (top - values * values)[None, :]) >> 16

        cost_i = costs(res_re[:, level])
        cost_q = costs(res_im[:, level])
        count = metric.shape[0]
        metric = (metric[:, None, None] + cost_i[:, :, None] + cost_q[:, None, :]).reshape(-1)
        x_re = np.repeat(values, size)
        x_im = np.tile(values, size)
        res_re = np.repeat(res_re, size * size, axis=0)
        res_im = np.repeat(res_im, size * size, axis=0)
        x_re_all = np.tile(x_re, count)
        x_im_all = np.tile(x_im, count)
        for k in range(level):
            r_re, r_im = ctx.rc[k][level]
            res_re[:, k] -= r_re * x_re_all - r_im * x_im_all
            res_im[:, k] -= r_re * x_im_all + r_im * x_re_all
        labels = np.array([pam.symbol_bits(i, q, size) for i in range(size) for q in range(size)], dtype=np.int8)
        bit_blocks = [np.repeat(block, size * size, axis=0) for block in bit_blocks]
        bit_blocks.append(np.tile(labels, (count, 1)))
    bits = np.concatenate(bit_blocks[::-1], axis=1)
    return metric, bits


def exhaustive_record(z, ctx):
    """Exhaustive ML metric, its bits, and clipped counter differences."""
    metrics, bits = exhaustive(z, ctx)
    best = int(metrics.min())
    winners = np.flatnonzero(metrics == best)
    hyp = bits[winners[0]]
    clipped = []
    for j in range(bits.shape[1]):
        other = metrics[bits[:, j] != hyp[j]]
        clipped.append(min(ctx.clip, int(other.min()) - best))
    return best, hyp.tolist(), clipped, len(winners) == 1
