# PAM orders and Gray labels

from functools import lru_cache

import numpy as np

from .descriptor import BITS_PER_SYMBOL

UP = 0
DOWN = 1


def pam_size(mod):
    return 1 << (BITS_PER_SYMBOL[mod] // 2)


def level_value(index, size):
    return 2 * index - (size - 1)


def gray(index):
    return index ^ (index >> 1)


def gray_bits(index, size):
    """Gray bits of a PAM index, most significant first."""
    width = size.bit_length() - 1
    code = gray(index)
    return [(code >> (width - 1 - b)) & 1 for b in range(width)]


def symbol_bits(index_i, index_q, size):
    return gray_bits(index_i, size) + gray_bits(index_q, size)


@lru_cache(maxsize=None)
def order(k0, side, size):
    """Indices in rank order from the nearest index and the side."""
    sequence = [k0]
    step = 1
    while len(sequence) < size:
        first, second = (k0 + step, k0 - step) if side == UP else (k0 - step, k0 + step)
        for index in (first, second):
            if 0 <= index < size:
                sequence.append(index)
        step += 1
    return tuple(sequence)


@lru_cache(maxsize=None)
def flipped(k0, side, size):
    """For each bit b (0 = most significant), the first index in the order
    whose Gray bit b differs from that of k0."""
    reference = gray_bits(k0, size)
    result = []
    for b in range(len(reference)):
        for index in order(k0, side, size):
            if gray_bits(index, size)[b] != reference[b]:
                result.append(index)
                break
    return tuple(result)


# Rank orders and flip indices of every size, by nearest index and side
ORDERS = {size: [[order(k0, side, size) for side in (UP, DOWN)] for k0 in range(size)] for size in (2, 4, 8, 16)}
FLIPS = {size: [[flipped(k0, side, size) for side in (UP, DOWN)] for k0 in range(size)] for size in (2, 4, 8, 16)}


def nearest(a, e, size):
    """Nearest index k0 and side for a dimension value A and slicing scale E."""
    k0 = 0
    for j in range(1, size):
        if a > e * (2 * j - size):
            k0 += 1
    side = UP if a > e * level_value(k0, size) else DOWN
    return k0, side


def float_points(mod):
    """Integer-valued complex points and their labels in symbol-bit order."""
    size = pam_size(mod)
    width = size.bit_length() - 1
    points = []
    labels = []
    for index_i in range(size):
        for index_q in range(size):
            points.append(complex(level_value(index_i, size), level_value(index_q, size)))
            labels.append((gray(index_i) << width) | gray(index_q))
    return np.array(points), np.array(labels)


def unit_energy_scale(mod):
    """Scale that gives the integer-valued constellation unit average energy."""
    size = pam_size(mod)
    return 1.0 / np.sqrt(2.0 * (size * size - 1) / 3.0)
