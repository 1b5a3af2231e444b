# Tuple search

from bisect import insort
from dataclasses import dataclass, field

import numpy as np

from . import pam
from .descriptor import BITS_PER_SYMBOL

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


def search(z, ctx, tuple_size, cap):
    """Run one path's search; returns a SearchResult."""
    levels = ctx.levels
    sizes = [pam.pam_size(mod) for mod in ctx.mods]
    slicing = [min(max(e, 0), rd) for e, rd in zip(ctx.eraw, ctx.rd)]
    weights = [rd * (rd - e) for rd, e in zip(ctx.rd, slicing)]
    offsets = [0]
    for mod in ctx.mods:
        offsets.append(offsets[-1] + BITS_PER_SYMBOL[mod])
    total_bits = offsets[-1]
    leaf_bits = offsets[1]
    clip = ctx.clip

    def dimension_costs(a, level, indices):
        size = sizes[level]
        rd = ctx.rd[level]
        weight = weights[level]
        top = (size - 1) * (size - 1)
        out = []
        for index in indices:
            x = 2 * index - (size - 1)
            d = a - rd * x
            out.append((d * d + weight * (top - x * x)) >> 16)
        return out

    hyp = None
    best = INF
    counters = [INF] * total_bits
    tuple_list = []
    symbols = [None] * levels
    nodes = 0

    def resolve_leaf(parent, a):
        nonlocal hyp, best
        size = sizes[0]
        k0_i, side_i = pam.nearest(a[0], slicing[0], size)
        k0_q, side_q = pam.nearest(a[1], slicing[0], size)
        flip_i = pam.flipped(k0_i, side_i, size)
        flip_q = pam.flipped(k0_q, side_q, size)
        near_i, *far_i = dimension_costs(a[0], 0, (k0_i,) + flip_i)
        near_q, *far_q = dimension_costs(a[1], 0, (k0_q,) + flip_q)
        leaf_metric = parent + near_i + near_q
        counter_leaf = [parent + c + near_q for c in far_i] + [parent + near_i + c for c in far_q]
        bits = pam.symbol_bits(k0_i, k0_q, size)
        for level in range(1, levels):
            size_l = sizes[level]
            bits += pam.symbol_bits(symbols[level][0], symbols[level][1], size_l)

        if hyp is None or leaf_metric < best:
            for j in range(total_bits):
                if hyp is not None and bits[j] != hyp[j]:
                    counters[j] = best
                if j < leaf_bits:
                    counters[j] = min(counters[j], counter_leaf[j])
            best = leaf_metric
            hyp = bits
        else:
            for j in range(total_bits):
                if bits[j] != hyp[j]:
                    counters[j] = min(counters[j], leaf_metric)
                elif j < leaf_bits:
                    counters[j] = min(counters[j], counter_leaf[j])

        if len(tuple_list) < tuple_size:
            insort(tuple_list, leaf_metric)
        elif leaf_metric < tuple_list[-1]:
            tuple_list.pop()
            insort(tuple_list, leaf_metric)

    def next_child(state, size):
        stair = state.stair
        chosen = None
        chosen_cost = 0
        for i in range(size):
            if stair[i] < size and (i == 0 or stair[i - 1] > stair[i]):
                value = state.cost_i[i] + state.cost_q[stair[i]]
                if chosen is None or value < chosen_cost:
                    chosen = i
                    chosen_cost = value
            elif stair[i] == 0 and i > 0:
                break
        state.next = None if chosen is None else (chosen, state.parent + chosen_cost)

    def activate(level, parent, a):
        size = sizes[level]
        state = _Level()
        state.parent = parent
        k0_i, side_i = pam.nearest(a[0], slicing[level], size)
        k0_q, side_q = pam.nearest(a[1], slicing[level], size)
        state.order_i = pam.order(k0_i, side_i, size)
        state.order_q = pam.order(k0_q, side_q, size)
        state.cost_i = dimension_costs(a[0], level, state.order_i)
        state.cost_q = dimension_costs(a[1], level, state.order_q)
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
            if tuple_size == FULL_TUPLE and hyp is not None:
                start_count = max(min(c, best + clip) for c in counters)

            # Visit the child
            state = active[level]
            row, metric = state.next
            column = state.stair[row]
            index_i = state.order_i[row]
            index_q = state.order_q[column]
            symbols[level] = (index_i, index_q)
            nodes += 1
            state.stair[row] += 1
            next_child(state, sizes[level])

            # Cancel the symbol from the rows below
            size = sizes[level]
            x_re = 2 * index_i - (size - 1)
            x_im = 2 * index_q - (size - 1)
            above = residual[level + 1]
            rows = []
            for k in range(level):
                r_re, r_im = ctx.rc[k][level]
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
            if tuple_size == FULL_TUPLE:
                radius = max(radius, min(start_count, clip_radius))

    has_counter = [int(c != INF) for c in counters]
    diff = [min(c - best, clip) & DIFF_MASK if c != INF else 0 for c in counters]
    return SearchResult(
        hyp=hyp,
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
