# Soft output

from .descriptor import BITS_PER_SYMBOL

# The context scale is mantissa * 2^(exponent - 15) LLR LSBs per metric unit,
# and diff carries 16 fraction bits, so the raw product is shifted by 31 more.
SCALE_SHIFT = 31
PRIOR_MAX = 127


def scaled_diff(diff, mantissa, exponent):
    """D = floor(diff * mantissa * 2^(exponent - 31) + 1/2), exact and unclipped."""
    product = diff * mantissa
    exponent -= SCALE_SHIFT
    if exponent >= 0:
        return product << exponent
    return (product + (1 << (-exponent - 1))) >> (-exponent)


def llr_magnitude(diff, mantissa, exponent, clip):
    """min(clip, floor(diff * mantissa * 2^(exponent - 31) + 1/2)), exact."""
    return min(clip, scaled_diff(diff, mantissa, exponent))


def llr_byte(hyp, has_counter, diff, mantissa, exponent, clip):
    magnitude = llr_magnitude(diff, mantissa, exponent, clip) if has_counter else clip
    return (-magnitude if hyp else magnitude) & 0xFF


def prior_value(value):
    """A priori LLR of a signed port byte, -128 read as -127."""
    assert -128 <= value <= PRIOR_MAX
    return max(value, -PRIOR_MAX)


def prior_llr(hyp, has_counter, diff, mantissa, exponent, clip, prior, posterior, empty=False):
    """Signed LLR of one bit of a job with a priori input.

    prior is the bit's a priori LLR already read (-127..127); posterior
    selects the posterior output, else the output is extrinsic.
    """
    if empty:
        return 0
    sign = -1 if hyp else 1
    if not has_counter:
        return sign * clip
    value = scaled_diff(diff, mantissa, exponent)
    if posterior:
        return sign * min(clip, value)
    return max(-clip, min(clip, sign * value - prior))


def layer_order(values, levels, mods):
    """Reorder per-bit values from tree order (leaf first) to layer order."""
    offsets = [0]
    for mod in mods:
        offsets.append(offsets[-1] + BITS_PER_SYMBOL[mod])
    out = [0] * offsets[-1]
    entry = 0
    for layer in levels:
        for bit in range(BITS_PER_SYMBOL[mods[layer]]):
            out[offsets[layer] + bit] = values[entry]
            entry += 1
    return out


def tree_order(values, levels, mods):
    """Reorder per-bit values from layer order to tree order (leaf first)."""
    offsets = [0]
    for mod in mods:
        offsets.append(offsets[-1] + BITS_PER_SYMBOL[mod])
    out = []
    for layer in levels:
        out.extend(values[offsets[layer] : offsets[layer + 1]])
    return out


def soft_output(record, levels, mods, mantissa, exponent, clip, prior=None, posterior=False):
    """LLR bytes of one vector in original layer order.

    record: dict with hyp, has_counter and diff lists in tree order, leaf
    level first, and optionally empty. levels[l] is the original layer of
    tree level l, mods the job's per-layer modulation. prior is None in a
    plain job, else the vector's a priori LLRs in original layer order as
    signed bytes (-128..127); posterior then selects the output.
    """
    bits = zip(record["hyp"], record["has_counter"], record["diff"])
    if prior is None:
        if record.get("empty", False):
            return bytes(len(record["hyp"]))
        tree = [llr_byte(hyp, has_counter, diff, mantissa, exponent, clip) for hyp, has_counter, diff in bits]
        return bytes(layer_order(tree, levels, mods))

    assert len(prior) == len(record["hyp"])
    empty = record.get("empty", False)
    apriori = tree_order([prior_value(value) for value in prior], levels, mods)
    tree = [
        prior_llr(hyp, has_counter, diff, mantissa, exponent, clip, value, posterior, empty) & 0xFF
        for (hyp, has_counter, diff), value in zip(bits, apriori)
    ]
    return bytes(layer_order(tree, levels, mods))
