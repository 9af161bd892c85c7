"""Integer primitives of the datapath.

Values are Python ints or numpy int64 arrays. A complex value is a pair of
such arrays (re, im) of the same shape, re being I and im being Q. Every
function works elementwise, so a batch of values is one call.
"""

import numpy as np

SAMPLE_MIN = -32768
SAMPLE_MAX = 32767
U32_MAX = (1 << 32) - 1


def _int(x):
    if isinstance(x, (int, np.integer)):
        return int(x)
    return np.asarray(x, dtype=np.int64)


def round(x, shift):
    """Convergent rounding of x / 2**shift (round half to even).

    Uses (x + 2^(s-1) - 1 + ((x >> s) & 1)) >> s with arithmetic shifts, and
    returns x unchanged for shift 0.
    """
    x = _int(x)
    if shift == 0:
        return x
    return (x + (1 << (shift - 1)) - 1 + ((x >> shift) & 1)) >> shift


def sat16(x):
    """Clip to [-32768, 32767]. Returns (value, clipped)."""
    x = _int(x)
    if isinstance(x, int):
        y = min(max(x, SAMPLE_MIN), SAMPLE_MAX)
        return y, y != x
    y = np.clip(x, SAMPLE_MIN, SAMPLE_MAX)
    return y, y != x


def cmul(a_re, a_im, b_re, b_im, shift):
    """Complex product rounded by shift bits and saturated.

    Returns (re, im, clipped) with clipped true where either part clipped.
    """
    a_re, a_im, b_re, b_im = _int(a_re), _int(a_im), _int(b_re), _int(b_im)
    re, clip_re = sat16(round(a_re * b_re - a_im * b_im, shift))
    im, clip_im = sat16(round(a_re * b_im + a_im * b_re, shift))
    return re, im, clip_re | clip_im


def bitrev(p, n):
    """Reverse the low n bits of p (int or integer array)."""
    p = _int(p)
    result = p * 0
    for bit in range(n):
        result = result | (((p >> bit) & 1) << (n - 1 - bit))
    return result


def scale_bits(scale, count):
    """Per-stage scaling bits from an int mask (bit i is stage i) or a sequence."""
    if isinstance(scale, (int, np.integer)):
        return [(int(scale) >> i) & 1 for i in range(count)]
    bits = [int(b) & 1 for b in scale]
    return bits + [0] * (count - len(bits))
