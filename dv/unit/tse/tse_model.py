#!/usr/bin/env python3
"""Reference of the tuple search for the engine testbench, from doc/detection.rst."""

import numpy as np

PAM_OF_MOD = (2, 4, 8, 16)
METRIC_INF = (1 << 40) - 1
MAX_TUPLE = 16


def gray(index):
    return index ^ (index >> 1)


def pam_bits(size):
    return size.bit_length() - 1


def level_value(size, index):
    return 2 * index - (size - 1)


def index_bits(size, index):
    bits = pam_bits(size)
    code = gray(index)
    return [(code >> (bits - 1 - b)) & 1 for b in range(bits)]


def symbol_bits(size, index_i, index_q):
    return index_bits(size, index_i) + index_bits(size, index_q)


def one_dim_order(size, nearest, side_up):
    order = [nearest]
    step = 1
    while len(order) < size:
        for offset in ((step, -step) if side_up else (-step, step)):
            index = nearest + offset
            if 0 <= index < size:
                order.append(index)
        step += 1
    return order


class Level:
    """Scaling constants of one tree level."""

    def __init__(self, size, diag, e_raw):
        self.size = size
        self.diag = diag
        self.e = min(max(e_raw, 0), diag)
        self.v = diag * (diag - self.e)
        self.xmax = size - 1

    def cost(self, a, index):
        x = level_value(self.size, index)
        exact = (a - self.diag * x) ** 2 + self.v * (self.xmax ** 2 - x ** 2)
        return exact >> 16

    def slice(self, a):
        nearest = 0
        for j in range(1, self.size):
            if a > self.e * (2 * j - self.size):
                nearest += 1
        side_up = a > self.e * level_value(self.size, nearest)
        return nearest, side_up

    def flipped(self, nearest, side_up, bit):
        bits = pam_bits(self.size)
        shift = bits - 1 - bit
        want = ((gray(nearest) >> shift) & 1) ^ 1
        for index in one_dim_order(self.size, nearest, side_up):
            if (gray(index) >> shift) & 1 == want:
                return index
        raise ValueError("no flipped index")


class Staircase:
    """Exact two-dimensional order of the children of one parent."""

    def __init__(self, level, parent_metric, a):
        self.level = level
        self.parent_metric = parent_metric
        size = level.size
        near_i, side_i = level.slice(a.real)
        near_q, side_q = level.slice(a.imag)
        self.order_i = one_dim_order(size, near_i, side_i)
        self.order_q = one_dim_order(size, near_q, side_q)
        self.cost_i = [level.cost(a.real, k) for k in self.order_i]
        self.cost_q = [level.cost(a.imag, k) for k in self.order_q]
        self.pointers = [0] * size
        self.next = None
        self.choose()

    def choose(self):
        size = self.level.size
        best = None
        for row in range(size):
            col = self.pointers[row]
            if col >= size:
                continue
            if row > 0 and self.pointers[row - 1] <= col:
                continue
            cost = self.cost_i[row] + self.cost_q[col]
            if best is None or cost < best[0]:
                best = (cost, row, col)
        if best is None:
            self.next = None
        else:
            cost, row, col = best
            self.next = (self.parent_metric + cost, row, self.order_i[row], self.order_q[col])

    def advance(self):
        _, row, _, _ = self.next
        self.pointers[row] += 1
        self.choose()


class Gauss:
    """Exact integer complex number."""

    __slots__ = ("real", "imag")

    def __init__(self, real, imag):
        self.real = real
        self.imag = imag

    def __sub__(self, other):
        return Gauss(self.real - other.real, self.imag - other.imag)

    def __mul__(self, other):
        return Gauss(self.real * other.real - self.imag * other.imag,
                     self.real * other.imag + self.imag * other.real)


class Context:
    """Tree-order channel as the engine stores it, all integers."""

    def __init__(self, mods, r_rows, e_raw, clip):
        self.layers = len(mods)
        self.mods = list(mods)
        self.r_rows = r_rows  # r_rows[k][l] = (re, im) of r_kl, l > k, diagonal at l = k
        self.levels = [Level(PAM_OF_MOD[mods[l]], r_rows[l][l][0], e_raw[l])
                       for l in range(self.layers)]
        self.clip = clip
        self.bit_offset = []
        total = 0
        for l in range(self.layers):
            self.bit_offset.append(total)
            total += 2 * pam_bits(self.levels[l].size)
        self.total_bits = total


class Search:
    """One path of the engine, step by step."""

    def __init__(self, ctx, tuple_size, cap, z):
        self.ctx = ctx
        self.tuple_size = tuple_size
        self.cap = cap
        layers = ctx.layers
        self.res = {layers: [Gauss(*z[k]) for k in range(layers)]}
        self.symbols = [None] * layers
        self.stairs = [None] * layers
        self.tuple = []
        self.hyp_metric = None
        self.hyp_bits = None
        self.counter = [None] * ctx.total_bits
        self.radius = METRIC_INF
        self.nodes = 0
        self.done = False
        self.trace = []
        if layers == 1:
            self.resolve_leaf(0, self.res[1][0])
            self.nodes = 1
            self.done = True
        else:
            self.stairs[layers - 1] = Staircase(ctx.levels[layers - 1], 0,
                                                self.res[layers][layers - 1])

    def column(self, k, l):
        re, im = self.ctx.r_rows[k][l]
        return Gauss(re, im)

    def step(self):
        """Take one step; returns False once the path has ended."""
        if self.done:
            return False
        if self.nodes >= self.cap:
            self.done = True
            return False
        chosen = None
        for l in range(1, self.ctx.layers):
            stair = self.stairs[l]
            if stair is not None and stair.next is not None and stair.next[0] < self.radius:
                chosen = l
                break
        if chosen is None:
            self.done = True
            return False
        start_metric = self.hyp_metric
        start_counter = list(self.counter)
        l = chosen
        stair = self.stairs[l]
        metric, _, index_i, index_q = stair.next
        size = stair.level.size
        self.symbols[l] = (index_i, index_q)
        self.nodes += 1
        self.trace.append((l, index_i, index_q, metric))
        stair.advance()
        x = Gauss(level_value(size, index_i), level_value(size, index_q))
        self.res[l] = [self.res[l + 1][k] - self.column(k, l) * x for k in range(l)]
        if l >= 2:
            self.stairs[l - 1] = Staircase(self.ctx.levels[l - 1], metric, self.res[l][l - 1])
            for k in range(1, l - 1):
                self.stairs[k] = None
        else:
            self.resolve_leaf(metric, self.res[1][0])
        self.update_radius(start_metric, start_counter)
        return True

    def resolve_leaf(self, metric, a):
        ctx = self.ctx
        level = ctx.levels[0]
        size = level.size
        bits = pam_bits(size)
        near_i, side_i = level.slice(a.real)
        near_q, side_q = level.slice(a.imag)
        cost_i = level.cost(a.real, near_i)
        cost_q = level.cost(a.imag, near_q)
        nearest_metric = metric + cost_i + cost_q
        leaf_counter = []
        for b in range(bits):
            flip = level.flipped(near_i, side_i, b)
            leaf_counter.append(metric + level.cost(a.real, flip) + cost_q)
        for b in range(bits):
            flip = level.flipped(near_q, side_q, b)
            leaf_counter.append(metric + cost_i + level.cost(a.imag, flip))
        nearest_bits = symbol_bits(size, near_i, near_q)
        for l in range(1, ctx.layers):
            nearest_bits += symbol_bits(ctx.levels[l].size, *self.symbols[l])
        leaf_count = 2 * bits
        inf = METRIC_INF
        counter = [inf if c is None else c for c in self.counter]
        if self.hyp_metric is None or nearest_metric < self.hyp_metric:
            for j in range(ctx.total_bits):
                if self.hyp_metric is not None and nearest_bits[j] != self.hyp_bits[j]:
                    counter[j] = self.hyp_metric
                if j < leaf_count:
                    counter[j] = min(counter[j], leaf_counter[j])
            self.hyp_metric = nearest_metric
            self.hyp_bits = nearest_bits
        else:
            for j in range(ctx.total_bits):
                if nearest_bits[j] != self.hyp_bits[j]:
                    counter[j] = min(counter[j], nearest_metric)
                elif j < leaf_count:
                    counter[j] = min(counter[j], leaf_counter[j])
        self.counter = [None if c == inf else c for c in counter]
        if len(self.tuple) < self.tuple_size:
            self.tuple.append(nearest_metric)
            self.tuple.sort()
        elif nearest_metric < self.tuple[-1]:
            self.tuple[-1] = nearest_metric
            self.tuple.sort()

    def update_radius(self, start_metric, start_counter):
        clip = self.ctx.clip
        inf = METRIC_INF
        r_clip = inf if self.hyp_metric is None else self.hyp_metric + clip
        r_tuple = self.tuple[-1] if len(self.tuple) == self.tuple_size else inf
        radius = min(r_tuple, r_clip)
        if self.tuple_size == MAX_TUPLE:
            if start_metric is None:
                r_count = inf
            else:
                r_count = max(min(inf if c is None else c, start_metric + clip)
                              for c in start_counter)
            radius = max(radius, min(r_count, r_clip))
        assert radius <= self.radius, "radius grew"
        self.radius = radius

    def run(self):
        while self.step():
            pass
        return self.record()

    def record(self):
        """Bits of the result record: (hyp, has_counter, diff) lists and nodes."""
        total = self.ctx.total_bits
        if self.hyp_metric is None:
            return [0] * total, [1] * total, [0] * total, self.nodes
        hyp = list(self.hyp_bits)
        has = [0 if c is None else 1 for c in self.counter]
        diff = [0 if c is None else min(c - self.hyp_metric, self.ctx.clip) for c in self.counter]
        return hyp, has, diff, self.nodes


def exhaustive(ctx, z):
    """Fixed-point exhaustive ML metric, ML bits and per-bit counter minima.

    Leaves are enumerated root level first with Q fastest, and the ML leaf is
    the first of least metric in that order.
    """
    layers = ctx.layers
    metric = np.zeros(1, dtype=np.int64)
    res_re = np.array([[z[k][0] for k in range(layers)]], dtype=np.int64)
    res_im = np.array([[z[k][1] for k in range(layers)]], dtype=np.int64)
    bit_blocks = []
    for l in range(layers - 1, -1, -1):
        level = ctx.levels[l]
        size = level.size
        values = 2 * np.arange(size, dtype=np.int64) - (size - 1)
        offset = level.v * (level.xmax ** 2 - values * values)

        # Exact in 64 bits: residuals stay below 2^27 and weights below 2^35
        def costs(a):
            d = a[:, None] - level.diag * values[None, :]
            return (d * d + offset[None, :]) >> 16

        cost_i = costs(res_re[:, l])
        cost_q = costs(res_im[:, l])
        count = metric.shape[0]
        metric = (metric[:, None, None] + (cost_i[:, :, None] + cost_q[:, None, :])).reshape(-1)
        x_re = np.tile(np.repeat(values, size), count)
        x_im = np.tile(np.tile(values, size), count)
        res_re = np.repeat(res_re, size * size, axis=0)
        res_im = np.repeat(res_im, size * size, axis=0)
        for k in range(l):
            re, im = ctx.r_rows[k][l]
            res_re[:, k] -= re * x_re - im * x_im
            res_im[:, k] -= re * x_im + im * x_re
        labels = np.array([symbol_bits(size, i, q) for i in range(size) for q in range(size)], dtype=np.int8)
        bit_blocks = [np.repeat(block, size * size, axis=0) for block in bit_blocks]
        bit_blocks.append(np.tile(labels, (count, 1)))
    bits = np.concatenate(bit_blocks[::-1], axis=1)

    winner = int(np.argmin(metric))
    ml_metric = int(metric[winner])
    ml_bits = bits[winner].tolist()
    counter = []
    for j in range(ctx.total_bits):
        other = metric[bits[:, j] != ml_bits[j]]
        counter.append(min(METRIC_INF, int(other.min())) if other.size else METRIC_INF)
    unique = int(np.count_nonzero(metric == ml_metric)) == 1
    return ml_metric, ml_bits, counter, unique
