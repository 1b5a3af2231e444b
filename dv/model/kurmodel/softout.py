# Soft output

from .descriptor import BITS_PER_SYMBOL

# The context scale is mantissa * 2^(exponent - 15) LLR LSBs per metric unit,
# and diff carries 16 fraction bits, so the raw product is shifted by 31 more.
SCALE_SHIFT = 31


def llr_magnitude(diff, mantissa, exponent, clip):
    """min(clip, floor(diff * mantissa * 2^(exponent - 31) + 1/2)), exact."""
    product = diff * mantissa
    exponent -= SCALE_SHIFT
    if exponent >= 0:
        value = product << exponent
    else:
        value = (product + (1 << (-exponent - 1))) >> (-exponent)
    return min(clip, value)


def llr_byte(hyp, has_counter, diff, mantissa, exponent, clip):
    magnitude = llr_magnitude(diff, mantissa, exponent, clip) if has_counter else clip
    return (-magnitude if hyp else magnitude) & 0xFF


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


def soft_output(record, levels, mods, mantissa, exponent, clip):
    """LLR bytes of one vector in original layer order.

    record: dict with hyp, has_counter and diff lists in tree order, leaf
    level first. levels[l] is the original layer of tree level l, mods the
    job's per-layer modulation.
    """
    tree = [
        llr_byte(hyp, has_counter, diff, mantissa, exponent, clip)
        for hyp, has_counter, diff in zip(record["hyp"], record["has_counter"], record["diff"])
    ]
    return bytes(layer_order(tree, levels, mods))
