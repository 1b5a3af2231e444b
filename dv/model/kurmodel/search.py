# Tuple search

from bisect import bisect_left, insort
from dataclasses import dataclass, field

import numpy as np

from . import pam
from .descriptor import BITS_PER_SYMBOL
from .pam import DOWN, UP

INF = (1 << 40) - 1
FULL_TUPLE = 16
DIFF_LIMIT = 1 << 25

# Widths of the metric arithmetic
COST_LIMIT = 1 << 35
PENALTY_LIMIT = 1 << 31
WIDENING_LIMIT = 1 << 24
SYMBOL_PENALTY_LIMIT = 1 << 34
VECTOR_PENALTY_LIMIT = 1 << 37
METRIC_LIMIT = (1 << 39) + (1 << 37)
PRIOR_MAX = 127


@dataclass
class EngineContext:
    """Search inputs of one channel, tree order, as exact integers.

    rc[k][l] (k < l) and z entries are (re, im) pairs; rd, eraw per level;
    mods per level; clip is the sphere-clip distance C; prior_w the weight of
    one a priori LLR LSB in Q8.24 metric units.
    """

    rc: list
    rd: list
    eraw: list
    mods: list
    clip: int
    layers: list = field(default_factory=list)
    prior_w: int = 0
    tables: object = field(default=None, repr=False, compare=False)

    @property
    def levels(self):
        return len(self.rd)


@dataclass
class Prior:
    """A priori input of one vector.

    llrs holds one signed a priori LLR per bit in tree order, the record's
    bit order (leaf level first, the bits of a symbol most significant first),
    each in -127..127 with the port's -128 already read as -127. posterior is
    the output select: False for extrinsic output, which widens the clip by
    Wa, True for posterior output, which does not.
    """

    llrs: list
    posterior: bool = False

    @classmethod
    def from_layer_order(cls, llrs, layers, mods, posterior=False):
        """Prior from port bytes in original layer order (signed, -128..127).

        layers[l] is the original layer of tree level l and mods the job's
        modulation of each original layer.
        """
        offsets = [0]
        for mod in mods:
            offsets.append(offsets[-1] + BITS_PER_SYMBOL[mod])
        tree = []
        for layer in layers:
            start = offsets[layer]
            tree.extend(max(value, -PRIOR_MAX) for value in llrs[start : start + BITS_PER_SYMBOL[mods[layer]]])
        return cls(tree, posterior)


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
    empty: bool = False
    skips: int = 0


class _Level:
    __slots__ = ("parent", "order_i", "order_q", "cost_i", "cost_q", "penalty_i", "penalty_q", "stair", "next")


# Gray bits of every symbol, by PAM size, I index and Q index
SYMBOL_BITS = {
    size: [[tuple(pam.symbol_bits(i, q, size)) for q in range(size)] for i in range(size)] for size in (2, 4, 8, 16)
}

# Gray bits of every PAM index, by size
INDEX_BITS = {size: [tuple(pam.gray_bits(k, size)) for k in range(size)] for size in (2, 4, 8, 16)}

ZERO_PENALTIES = {size: [0] * size for size in (2, 4, 8, 16)}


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


def bit_penalties(prior, prior_w):
    """Per-bit penalties pi_j and the widening Wa of one vector, Q.16."""
    penalties = [(abs(value) * prior_w + 128) >> 8 for value in prior.llrs]
    assert max(penalties, default=0) < PENALTY_LIMIT
    if prior.posterior or not prior.llrs:
        return penalties, 0
    largest = max(abs(value) for value in prior.llrs)
    return penalties, min((largest * prior_w + 128) >> 8, WIDENING_LIMIT - 1)


def disagrees(bit, value):
    return (value > 0 and bit == 1) or (value < 0 and bit == 0)


def dimension_penalties(prior, penalties, offset, size):
    """P(k) of one PAM dimension whose first bit is record bit `offset`."""
    table = []
    for bits in INDEX_BITS[size]:
        total = 0
        for b, bit in enumerate(bits):
            if disagrees(bit, prior.llrs[offset + b]):
                total += penalties[offset + b]
        table.append(total)
    return table


def level_penalties(prior, penalties, tables):
    """I and Q penalty tables of every level, by PAM index."""
    out = []
    for level, size in enumerate(tables.sizes):
        width = size.bit_length() - 1
        offset = tables.offsets[level]
        penalty_i = dimension_penalties(prior, penalties, offset, size)
        penalty_q = dimension_penalties(prior, penalties, offset + width, size)
        assert max(penalty_i) + max(penalty_q) < SYMBOL_PENALTY_LIMIT
        out.append((penalty_i, penalty_q))
    return out


def search(z, ctx, tuple_size, cap, prior=None):
    """Run one path's search; returns a SearchResult.

    prior is None in a plain job, else a Prior in the record's bit order.
    With prior None or every a priori LLR zero the search is that of a plain
    job, node for node.
    """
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
    rc = ctx.rc
    orders = pam.ORDERS
    flips = pam.FLIPS

    # Penalties and the widened clip
    if prior is None:
        widen = 0
        penalty_tables = None
    else:
        assert len(prior.llrs) == total_bits
        assert all(-PRIOR_MAX <= value <= PRIOR_MAX for value in prior.llrs)
        penalties, widen = bit_penalties(prior, ctx.prior_w)
        assert sum(penalties) < VECTOR_PENALTY_LIMIT
        penalty_tables = level_penalties(prior, penalties, tables)
    clip = ctx.clip + widen
    assert clip < DIFF_LIMIT

    hyp = None
    best = INF
    counters = [INF] * total_bits
    tuple_list = []
    nodes = 0
    skips = 0

    # Bits of levels l and above along the current path
    path_bits = [()] * (levels + 1)

    # Cost of each listed index of one dimension
    def dimension_costs(a, shift, term, indices):
        costs = [((a - shift[k]) ** 2 + term[k]) >> 16 for k in indices]
        assert max(costs) < COST_LIMIT
        return costs

    # Nearest index and side of a dimension value
    def nearest(a, level):
        if bounds[level] is None:
            return pam.nearest(a, tables.slicing[level], sizes[level])
        k0 = bisect_left(bounds[level], a)
        return k0, UP if a > centres[level][k0] else DOWN

    leaf_size = sizes[0]
    leaf_flips = flips[leaf_size]
    leaf_shift = shifts[0]
    leaf_term = terms[0]
    leaf_symbols = symbol_bits[0]
    leaf_index_bits = INDEX_BITS[leaf_size]
    leaf_width = leaf_size.bit_length() - 1

    # Nearest and flipped indices of one leaf dimension under penalties
    def leaf_dimension(a, penalty):
        k0, side = nearest(a, 0)
        order = orders[leaf_size][k0][side]
        nearest_index = None
        nearest_value = 0
        flipped = [[None, None] for _ in range(leaf_width)]
        costs = dimension_costs(a, leaf_shift, leaf_term, order)
        for k, cost in zip(order, costs):
            value = cost + penalty[k]
            if nearest_index is None or value < nearest_value:
                nearest_index = k
                nearest_value = value
            for b, bit in enumerate(leaf_index_bits[k]):
                held = flipped[b][bit]
                if held is None or value < held:
                    flipped[b][bit] = value
        reference = leaf_index_bits[nearest_index]
        far = [flipped[b][1 - reference[b]] for b in range(leaf_width)]
        return nearest_index, nearest_value, far

    def resolve_leaf(parent, a):
        nonlocal hyp, best, counters
        a_i, a_q = a
        if penalty_tables is None:
            k_i, side_i = nearest(a_i, 0)
            k_q, side_q = nearest(a_q, 0)
            near_i, *far_i = dimension_costs(a_i, leaf_shift, leaf_term, (k_i,) + leaf_flips[k_i][side_i])
            near_q, *far_q = dimension_costs(a_q, leaf_shift, leaf_term, (k_q,) + leaf_flips[k_q][side_q])
        else:
            penalty_i, penalty_q = penalty_tables[0]
            k_i, near_i, far_i = leaf_dimension(a_i, penalty_i)
            k_q, near_q, far_q = leaf_dimension(a_q, penalty_q)
        leaf_metric = parent + near_i + near_q
        assert leaf_metric < METRIC_LIMIT
        counter_leaf = [parent + c + near_q for c in far_i] + [parent + near_i + c for c in far_q]
        bits = leaf_symbols[k_i][k_q] + path_bits[1]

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

    # Next corner of a staircase by distance, with its distance-only and full metric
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
        if chosen is None:
            state.next = None
        else:
            distance = state.parent + chosen_cost
            metric = distance + state.penalty_i[chosen] + state.penalty_q[stair[chosen]]
            assert metric < METRIC_LIMIT
            state.next = (chosen, distance, metric)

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
        if penalty_tables is None:
            state.penalty_i = state.penalty_q = ZERO_PENALTIES[size]
        else:
            penalty_i, penalty_q = penalty_tables[level]
            state.penalty_i = [penalty_i[k] for k in state.order_i]
            state.penalty_q = [penalty_q[k] for k in state.order_q]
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

            # Take the child and advance the staircase
            state = active[level]
            row, _, metric = state.next
            column = state.stair[row]
            nodes += 1
            state.stair[row] += 1
            size = sizes[level]
            next_child(state, size)

            # Skip a child whose penalty puts it outside the radius
            if metric >= radius:
                skips += 1
                continue

            index_i = state.order_i[row]
            index_q = state.order_q[column]
            path_bits[level] = symbol_bits[level][index_i][index_q] + path_bits[level + 1]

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
            clip_radius = INF
            if hyp is not None:
                clip_radius = best + clip
                assert clip_radius < INF
            tuple_radius = INF
            if len(tuple_list) == tuple_size:
                tuple_radius = tuple_list[-1] + widen
                assert tuple_radius < INF
            radius = min(tuple_radius, clip_radius)
            if full:
                radius = max(radius, min(start_count, clip_radius))

    if hyp is None:
        return SearchResult(
            hyp=[0] * total_bits,
            has_counter=[1] * total_bits,
            diff=[0] * total_bits,
            nodes=nodes,
            metric=INF,
            capped=capped,
            complete=complete,
            tuple_metrics=[],
            empty=True,
            skips=skips,
        )
    has_counter = [int(c != INF) for c in counters]
    diff = [min(c - best, clip) if c != INF else 0 for c in counters]
    assert max(diff) < DIFF_LIMIT
    return SearchResult(
        hyp=list(hyp),
        has_counter=has_counter,
        diff=diff,
        nodes=nodes,
        metric=best,
        capped=capped,
        complete=complete,
        tuple_metrics=list(tuple_list),
        skips=skips,
    )


def leaf_penalties(bits, prior, prior_w):
    """Penalty of every leaf of a leaves x B bit array, and the widening."""
    penalties, widen = bit_penalties(prior, prior_w)
    values = np.array(prior.llrs, dtype=np.int64)
    against = np.where(values > 0, bits == 1, np.where(values < 0, bits == 0, False))
    return against.astype(np.int64) @ np.array(penalties, dtype=np.int64), widen


def exhaustive(z, ctx, prior=None):
    """Every leaf metric under the engine's integer costs and penalties.

    Returns (metrics, bits): full metrics per leaf and a leaves x B bit array
    in the record's bit order.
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
    if prior is not None:
        metric = metric + leaf_penalties(bits, prior, ctx.prior_w)[0]
    return metric, bits


def exhaustive_record(z, ctx, prior=None):
    """Exhaustive MAP metric, its bits, and counter differences clipped at C'."""
    metrics, bits = exhaustive(z, ctx, prior)
    clip = ctx.clip
    if prior is not None:
        clip += bit_penalties(prior, ctx.prior_w)[1]
    best = int(metrics.min())
    winners = np.flatnonzero(metrics == best)
    hyp = bits[winners[0]]
    clipped = []
    for j in range(bits.shape[1]):
        other = metrics[bits[:, j] != hyp[j]]
        clipped.append(min(clip, int(other.min()) - best))
    return best, hyp.tolist(), clipped, len(winners) == 1
