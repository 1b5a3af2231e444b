#!/usr/bin/env python3
"""Reference of the tuple search for the engine testbench, from the detection chapter."""

import numpy as np

PAM_OF_MOD = (2, 4, 8, 16)
METRIC_INF = (1 << 40) - 1
METRIC_BOUND = (1 << 39) + (1 << 37)
PENALTY_BOUND = 1 << 31
WIDENING_MAX = (1 << 24) - 1
DIFF_LIMIT = 1 << 25
MAX_TUPLE = 16
MAX_BITS = 64

# Output modes of a job
PLAIN = 0
EXTRINSIC = 1
POSTERIOR = 2


def rnd(value, shift):
    """Round half up by 2^shift, or shift left exactly for shift <= 0."""
    if shift <= 0:
        return value << -shift
    return (value + (1 << (shift - 1))) >> shift


def llr_magnitude(llr):
    return 127 if llr == -128 else abs(llr)


def disagrees(llr, bit):
    return (llr > 0 and bit == 1) or (llr < 0 and bit == 0)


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
    """Exact two-dimensional order of the children of one parent, by distance alone."""

    def __init__(self, level, parent_metric, a, penalty_i, penalty_q):
        self.level = level
        self.parent_metric = parent_metric
        size = level.size
        near_i, side_i = level.slice(a.real)
        near_q, side_q = level.slice(a.imag)
        self.order_i = one_dim_order(size, near_i, side_i)
        self.order_q = one_dim_order(size, near_q, side_q)
        self.cost_i = [level.cost(a.real, k) for k in self.order_i]
        self.cost_q = [level.cost(a.imag, k) for k in self.order_q]
        self.penalty_i = penalty_i
        self.penalty_q = penalty_q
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
            index_i = self.order_i[row]
            index_q = self.order_q[col]
            distance = self.parent_metric + cost
            full = distance + self.penalty_i[index_i] + self.penalty_q[index_q]
            self.next = (distance, row, index_i, index_q, full)

    def advance(self):
        row = self.next[1]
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

    def __init__(self, mods, r_rows, e_raw, clip, perm=None, prior_w=0):
        self.layers = len(mods)
        self.mods = list(mods)
        self.r_rows = r_rows  # r_rows[k][l] = (re, im) of r_kl, l > k, diagonal at l = k
        self.levels = [Level(PAM_OF_MOD[mods[l]], r_rows[l][l][0], e_raw[l])
                       for l in range(self.layers)]
        self.clip = clip
        self.perm = list(range(self.layers)) if perm is None else list(perm)
        self.prior_w = prior_w
        self.bit_offset = []
        total = 0
        for l in range(self.layers):
            self.bit_offset.append(total)
            total += 2 * pam_bits(self.levels[l].size)
        self.total_bits = total

        # Byte of the a priori LLRs for each tree-order bit, from the original layer order
        width = [0] * self.layers
        for l in range(self.layers):
            width[self.perm[l]] = 2 * pam_bits(self.levels[l].size)
        start = [sum(width[:k]) for k in range(self.layers)]
        self.la_byte = []
        for l in range(self.layers):
            for t in range(2 * pam_bits(self.levels[l].size)):
                self.la_byte.append(start[self.perm[l]] + t)
        assert sorted(self.la_byte) == list(range(total)), "layer order is not a permutation"


class Prior:
    """Penalties and widening of one vector in one output mode."""

    def __init__(self, ctx, la=None, a_max=0, mode=PLAIN):
        self.mode = mode
        if mode == PLAIN or la is None:
            la = [0] * MAX_BITS
            a_max = 0
        self.la = list(la)
        self.a_max = a_max
        self.tree_la = [la[ctx.la_byte[j]] for j in range(ctx.total_bits)]
        weight = ctx.prior_w if mode != PLAIN else 0
        self.penalty = [rnd(llr_magnitude(v) * weight, 8) for v in self.tree_la]
        assert all(p < PENALTY_BOUND for p in self.penalty)
        self.widening = min(rnd(a_max * weight, 8), WIDENING_MAX) if mode == EXTRINSIC else 0
        assert (all(p <= self.widening for p in self.penalty) or mode != EXTRINSIC
                or self.widening == WIDENING_MAX), "widening below a penalty: a_max is not the largest magnitude"
        self.clip = ctx.clip + self.widening
        assert self.clip < DIFF_LIMIT

        # Penalty of every index of every dimension: tables[l][d][k], d = 0 for I, 1 for Q
        self.tables = []
        for l in range(ctx.layers):
            size = ctx.levels[l].size
            bits = pam_bits(size)
            dims = []
            for d in range(2):
                first = ctx.bit_offset[l] + d * bits
                row = []
                for k in range(size):
                    code = index_bits(size, k)
                    row.append(sum(self.penalty[first + b] for b in range(bits)
                                   if disagrees(self.tree_la[first + b], code[b])))
                dims.append(row)
            self.tables.append(dims)


def leaf_dimension(level, a, penalty):
    """Nearest index, flipped index of every bit and leaf costs of one dimension."""
    size = level.size
    bits = pam_bits(size)
    near, side = level.slice(a)
    order = one_dim_order(size, near, side)
    rank = [0] * size
    for position, k in enumerate(order):
        rank[k] = position
    cost = [level.cost(a, k) + penalty[k] for k in range(size)]

    def best(indices):
        return min(indices, key=lambda k: (cost[k], rank[k]))

    nearest = best(range(size))
    flipped = []
    for b in range(bits):
        shift = bits - 1 - b
        want = ((gray(nearest) >> shift) & 1) ^ 1
        flipped.append(best([k for k in range(size) if (gray(k) >> shift) & 1 == want]))

    # Without penalties this must be the plain leaf of the sequence tables
    if not any(penalty):
        assert nearest == near
        assert flipped == [level.flipped(near, side, b) for b in range(bits)]
    return nearest, flipped, cost


class Search:
    """One path of the engine, step by step."""

    def __init__(self, ctx, tuple_size, cap, z, prior=None):
        self.ctx = ctx
        self.tuple_size = tuple_size
        self.cap = cap
        self.prior = Prior(ctx) if prior is None else prior
        self.clip = self.prior.clip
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
        self.skips = 0
        self.peak = 0
        self.done = False
        self.trace = []
        if layers == 1:
            self.resolve_leaf(0, self.res[1][0])
            self.nodes = 1
            self.done = True
        else:
            self.activate(layers - 1, 0, self.res[layers][layers - 1])

    def activate(self, l, parent_metric, a):
        tables = self.prior.tables[l]
        self.stairs[l] = Staircase(self.ctx.levels[l], parent_metric, a, tables[0], tables[1])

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
        _, _, index_i, index_q, metric = stair.next
        size = stair.level.size
        self.nodes += 1
        self.note(metric)
        stair.advance()

        # Skip a child whose penalties put it outside the radius
        if metric >= self.radius:
            self.skips += 1
            self.trace.append((l, index_i, index_q, metric, "skip"))
            return True

        self.symbols[l] = (index_i, index_q)
        self.trace.append((l, index_i, index_q, metric, "visit"))
        x = Gauss(level_value(size, index_i), level_value(size, index_q))
        self.res[l] = [self.res[l + 1][k] - self.column(k, l) * x for k in range(l)]
        if l >= 2:
            self.activate(l - 1, metric, self.res[l][l - 1])
            for k in range(1, l - 1):
                self.stairs[k] = None
        else:
            self.resolve_leaf(metric, self.res[1][0])
        self.update_radius(start_metric, start_counter)
        return True

    def note(self, metric):
        assert metric < METRIC_BOUND, f"metric {metric} above its bound"
        self.peak = max(self.peak, metric)

    def resolve_leaf(self, metric, a):
        ctx = self.ctx
        level = ctx.levels[0]
        size = level.size
        bits = pam_bits(size)
        tables = self.prior.tables[0]
        near_i, flip_i, cost_i = leaf_dimension(level, a.real, tables[0])
        near_q, flip_q, cost_q = leaf_dimension(level, a.imag, tables[1])
        nearest_metric = metric + cost_i[near_i] + cost_q[near_q]
        leaf_counter = [metric + cost_i[k] + cost_q[near_q] for k in flip_i]
        leaf_counter += [metric + cost_i[near_i] + cost_q[k] for k in flip_q]
        for value in [nearest_metric] + leaf_counter:
            self.note(value)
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
        clip = self.clip
        widening = self.prior.widening
        inf = METRIC_INF
        r_clip = inf if self.hyp_metric is None else self.hyp_metric + clip
        r_tuple = self.tuple[-1] + widening if len(self.tuple) == self.tuple_size else inf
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
        """Bits of the result record: (hyp, has_counter, diff) lists, nodes and the empty flag."""
        total = self.ctx.total_bits
        if self.hyp_metric is None:
            return [0] * total, [1] * total, [0] * total, self.nodes, 1
        hyp = list(self.hyp_bits)
        has = [0 if c is None else 1 for c in self.counter]
        diff = [0 if c is None else min(c - self.hyp_metric, self.clip) for c in self.counter]
        assert all(0 <= d < DIFF_LIMIT for d in diff)
        return hyp, has, diff, self.nodes, 0


def scale_of(numerator, denominator):
    """Mantissa and exponent of the positive scale numerator / denominator, s = m * 2^(e - 15)."""
    exp = numerator.bit_length() - denominator.bit_length()
    if (numerator << max(0, -exp)) < (denominator << max(0, exp)):
        exp -= 1
    # Now 2^exp <= s < 2^(exp + 1); round the mantissa half up
    shift = 15 - exp
    if shift >= 0:
        mant = ((numerator << (shift + 1)) // denominator + 1) >> 1
    else:
        mant = ((numerator << 1) // (denominator << -shift) + 1) >> 1
    if mant == 1 << 16:
        mant = 1 << 15
        exp += 1
    return mant, max(-128, min(127, exp))


def soft_llr(hyp, has, diff, empty, llr, clip, mant, exp, mode):
    """LLR of one record bit by the soft-output rule."""
    if empty:
        return 0
    sign = 1 if hyp == 0 else -1
    if not has:
        return sign * clip
    product = diff * mant
    shift = exp - 31
    if shift >= 0:
        magnitude = product << shift
    else:
        magnitude = (product + (1 << (-shift - 1))) >> -shift
    if mode == EXTRINSIC:
        prior = -127 if llr == -128 else llr
        return max(-clip, min(clip, sign * magnitude - prior))
    return sign * min(clip, magnitude)


def record_llrs(record, tree_la, clip, mant, exp, mode):
    hyp, has, diff, _, empty = record
    return [soft_llr(hyp[j], has[j], diff[j], empty, tree_la[j], clip, mant, exp, mode)
            for j in range(len(hyp))]


def exhaustive(ctx, z, prior=None):
    """Fixed-point exhaustive MAP metric, MAP bits and per-bit counter minima.

    Leaf metrics are full metrics, with the penalties of the prior. Leaves
    are enumerated root level first with Q fastest, and the MAP leaf is the
    first of least metric in that order.
    """
    if prior is None:
        prior = Prior(ctx)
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

        cost_i = costs(res_re[:, l]) + np.array(prior.tables[l][0], dtype=np.int64)[None, :]
        cost_q = costs(res_im[:, l]) + np.array(prior.tables[l][1], dtype=np.int64)[None, :]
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
