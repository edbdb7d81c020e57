"""Magnitude and reciprocal (square root) primitives."""

import math
from functools import lru_cache

import numpy as np

from . import fixed

MAG_MAX = 32767
RECIP_MANT_MAX = (1 << 18) - 1
RECIP_MANT_MIN = 1 << 17


def magnitude(i, q):
    """min(isqrt(I^2 + Q^2), 32767)"""
    power = fixed.as_int(i) ** 2 + fixed.as_int(q) ** 2
    return np.minimum(fixed.isqrt(power), MAG_MAX)


@lru_cache(maxsize=None)
def seed_recip():
    return tuple(((2**26 // (2 * (256 + i) + 1)) + 1) >> 1 for i in range(256))


@lru_cache(maxsize=None)
def seed_rsqrt():
    table = []
    for b in range(2):
        for i in range(256):
            j = 256 + i
            table.append((math.isqrt(2 ** (43 - b) // (2 * j + 1)) + 1) >> 1)
    return tuple(table)


def _clz32(x):
    return 32 - x.bit_length()


def recip(x, rsqrt=True):
    """(y, e) of lbg_recip with result y * 2^-(17 + e)."""
    x = int(x)
    if x == 0:
        return RECIP_MANT_MAX, 0
    lz = _clz32(x)
    if rsqrt:
        k = lz - (lz % 2)
        xn = x << k
        e = 16 - k // 2
        b = xn >> 31
        idx = 256 * b + ((xn >> (22 + b)) % 256)
        xt = xn >> 9
        s0 = seed_rsqrt()[idx]
        st = (s0 * s0) >> 9
    else:
        k = lz
        xn = x << k
        e = 32 - k
        idx = (xn >> 23) % 256
        xt = xn >> 10
        s0 = seed_recip()[idx]
        st = s0 << 7

    xh = xt >> 5
    xl = xt % 32
    sh = st >> 5
    sl = st % 32
    p = ((xh * sh) >> 12) + ((xh * sl + xl * sh) >> 17)

    d = p - 2**22
    t = s0 * d
    if rsqrt:
        u = (s0 << 6) - (t >> 17)
    else:
        u = (s0 << 6) - (t >> 16)

    y = min(max((u + 8) >> 4, RECIP_MANT_MIN), RECIP_MANT_MAX)
    return y, e


def recip_sqrt(x):
    return recip(x, rsqrt=True)
