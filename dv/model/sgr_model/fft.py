"""Bit-true radix-2^2 decimation-in-frequency FFT shared by range, Doppler and angle.

A signal is a pair of int64 arrays (re, im). The transform runs over the last
axis, so any leading axes are a batch of independent transforms.
"""

import math

import numpy as np

from .fixed import bitrev, cmul, round, sat16, scale_bits

TWIDDLE_SIZE = 1024
TWIDDLE_ONE = 16384


def twiddle_table():
    """The 1024-entry twiddle table as (re, im) int64 arrays, 16384 is one."""
    re = np.empty(TWIDDLE_SIZE, dtype=np.int64)
    im = np.empty(TWIDDLE_SIZE, dtype=np.int64)
    for t in range(TWIDDLE_SIZE):
        angle = 2.0 * math.pi * t / TWIDDLE_SIZE
        re[t] = math.floor(TWIDDLE_ONE * math.cos(angle) + 0.5)
        im[t] = math.floor(-TWIDDLE_ONE * math.sin(angle) + 0.5)
    return re, im


TWIDDLE_RE, TWIDDLE_IM = twiddle_table()


def _bfly(a_re, a_im, b_re, b_im, scale):
    if np.ndim(scale):
        # one bit per transform, spread over the point axes
        scaled = np.reshape(scale, np.shape(scale) + (1,) * (np.ndim(a_re) - np.ndim(scale)))

        def scale_round(x):
            return np.where(scaled, round(x, 1), x)
    else:
        shift = 1 if scale else 0

        def scale_round(x):
            return round(x, shift)

    s_re, c0 = sat16(scale_round(a_re + b_re))
    s_im, c1 = sat16(scale_round(a_im + b_im))
    d_re, c2 = sat16(scale_round(a_re - b_re))
    d_im, c3 = sat16(scale_round(a_im - b_im))
    return s_re, s_im, d_re, d_im, c0 | c1 | c2 | c3


def fft(re, im, nlog2, scale):
    """Transform 2**nlog2 points per row with per-stage scaling.

    scale is an int mask (bit i scales butterfly stage i by one bit) or a
    sequence of bits. Returns (re, im, overflow): the outputs in bit-reversed
    order (element p holds bin bitrev(p, nlog2)) and a bool per transform
    (a Python bool for a 1-D input) that is true when any butterfly or
    twiddle product clipped. The inputs are not modified.
    """
    re = np.array(re, dtype=np.int64)
    im = np.array(im, dtype=np.int64)
    return _transform(re, im, nlog2, scale_bits(scale, nlog2))


def fft_masks(re, im, nlog2, masks):
    """fft() with its own scaling mask per transform.

    masks is an int array of the batch shape (the leading axes of re), bit i
    scaling stage i of that transform. Returns (re, im, overflow) as fft().
    """
    re = np.array(re, dtype=np.int64)
    im = np.array(im, dtype=np.int64)
    masks = np.asarray(masks, dtype=np.int64)
    if masks.shape != re.shape[:-1] or not masks.shape:
        raise ValueError(f"expected masks of shape {re.shape[:-1]}, got {masks.shape}")
    return _transform(re, im, nlog2, [(masks >> i) & 1 for i in range(nlog2)])


def _transform(re, im, nlog2, bits):
    n = 1 << nlog2
    if re.shape[-1] != n or im.shape != re.shape:
        raise ValueError(f"expected {n} points on the last axis, got {re.shape}")
    batch = re.shape[:-1]
    flag = np.zeros(batch, dtype=bool)

    stage, m = 0, n
    while m >= 4:
        q = m // 4
        block = batch + (n // m, 4, q)
        xr = re.reshape(block)
        xi = im.reshape(block)

        # BF2I, quarters 0 and 1 against 2 and 3
        s_re, s_im, d_re, d_im, c_first = _bfly(xr[..., 0:2, :], xi[..., 0:2, :], xr[..., 2:4, :],
                                                xi[..., 2:4, :], bits[stage])
        xr = np.concatenate([s_re, d_re], axis=-2)
        xi = np.concatenate([s_im, d_im], axis=-2)

        # BF2II, quarter 3 times -j
        a_re = xr[..., 0::2, :]
        a_im = xi[..., 0::2, :]
        b_re = np.stack([xr[..., 1, :], xi[..., 3, :]], axis=-2)
        b_im = np.stack([xi[..., 1, :], -xr[..., 3, :]], axis=-2)
        s_re, s_im, d_re, d_im, c_second = _bfly(a_re, a_im, b_re, b_im, bits[stage + 1])
        xr = np.stack([s_re[..., 0, :], d_re[..., 0, :], s_re[..., 1, :], d_re[..., 1, :]], axis=-2)
        xi = np.stack([s_im[..., 0, :], d_im[..., 0, :], s_im[..., 1, :], d_im[..., 1, :]], axis=-2)
        clipped = np.any(c_first, axis=(-3, -2, -1)) | np.any(c_second, axis=(-3, -2, -1))

        # twiddles
        if m > 4:
            i = np.arange(q)
            exponent = np.stack([i * e * (TWIDDLE_SIZE // m) for e in (0, 2, 1, 3)])
            xr, xi, c_twiddle = cmul(xr, xi, TWIDDLE_RE[exponent], TWIDDLE_IM[exponent], 14)
            clipped |= np.any(c_twiddle, axis=(-3, -2, -1))

        flag |= clipped
        re = xr.reshape(batch + (n,))
        im = xi.reshape(batch + (n,))
        stage, m = stage + 2, m // 4

    # trailing radix-2
    if m == 2:
        xr = re.reshape(batch + (n // 2, 2))
        xi = im.reshape(batch + (n // 2, 2))
        s_re, s_im, d_re, d_im, clipped = _bfly(xr[..., 0], xi[..., 0], xr[..., 1], xi[..., 1], bits[stage])
        flag |= np.any(clipped, axis=-1)
        re = np.stack([s_re, d_re], axis=-1).reshape(batch + (n,))
        im = np.stack([s_im, d_im], axis=-1).reshape(batch + (n,))

    if not batch:
        flag = bool(flag)
    return re, im, flag


def bitrev_order(nlog2):
    """Index array p -> bitrev(p, nlog2)."""
    return bitrev(np.arange(1 << nlog2), nlog2)


def to_natural(re, im, nlog2):
    """Reorder bit-reversed FFT output (last axis) to natural bin order."""
    order = bitrev_order(nlog2)
    return np.asarray(re)[..., order], np.asarray(im)[..., order]


def fft_natural(re, im, nlog2, scale):
    """fft() followed by to_natural(). Returns (re, im, overflow)."""
    re, im, flag = fft(re, im, nlog2, scale)
    re, im = to_natural(re, im, nlog2)
    return re, im, flag


def reference_fft(re, im, nlog2, scale):
    """Slow scalar transcription of the pseudo-code, kept to cross-check fft()."""
    n = 1 << nlog2
    bits = scale_bits(scale, nlog2)
    x = [(int(a), int(b)) for a, b in zip(re, im)]
    flag = False

    def bfly(a, b, s):
        nonlocal flag
        out = []
        for v in (a[0] + b[0], a[1] + b[1], a[0] - b[0], a[1] - b[1]):
            y, c = sat16(round(v, s))
            flag |= c
            out.append(y)
        return (out[0], out[1]), (out[2], out[3])

    stage, m = 0, n
    while m >= 4:
        q = m // 4
        for base in range(0, n, m):
            for i in range(m // 2):
                j = base + i
                x[j], x[j + m // 2] = bfly(x[j], x[j + m // 2], bits[stage])
            for h in (0, 1):
                for i in range(q):
                    j = base + h * (m // 2) + i
                    b = x[j + q] if h == 0 else (x[j + q][1], -x[j + q][0])
                    x[j], x[j + q] = bfly(x[j], b, bits[stage + 1])
            if m > 4:
                for k in range(4):
                    e = (0, 2, 1, 3)[k]
                    for i in range(q):
                        t = i * e * (TWIDDLE_SIZE // m)
                        a = x[base + k * q + i]
                        y_re, y_im, c = cmul(a[0], a[1], int(TWIDDLE_RE[t]), int(TWIDDLE_IM[t]), 14)
                        flag |= c
                        x[base + k * q + i] = (y_re, y_im)
        stage, m = stage + 2, m // 4
    if m == 2:
        for base in range(0, n, 2):
            x[base], x[base + 1] = bfly(x[base], x[base + 1], bits[stage])
    return (np.array([v[0] for v in x], dtype=np.int64), np.array([v[1] for v in x], dtype=np.int64), flag)
