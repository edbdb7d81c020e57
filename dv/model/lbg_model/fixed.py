"""Integer helpers shared by the unit models."""

import numpy as np

INT16_MIN = -32768
INT16_MAX = 32767


def as_int(values):
    return np.asarray(values, dtype=np.int64)


def round_shift(values, shift):
    """floor((v + 2^(shift-1)) / 2^shift)"""
    return (as_int(values) + (1 << (shift - 1))) >> shift


def clamp(values, low, high):
    return np.clip(as_int(values), low, high)


def sat16(values):
    return clamp(values, INT16_MIN, INT16_MAX)


def isqrt(values):
    """Exact floor of the square root of non-negative integers below 2^52."""
    v = as_int(values)
    root = np.floor(np.sqrt(v.astype(np.float64))).astype(np.int64)
    root -= (root * root > v).astype(np.int64)
    root += ((root + 1) * (root + 1) <= v).astype(np.int64)
    return root


def delay(values, samples):
    """x[n - samples] with zero history."""
    v = as_int(values)
    if samples == 0:
        return v.copy()
    out = np.zeros_like(v)
    if samples < len(v):
        out[samples:] = v[: len(v) - samples]
    return out


def pack_iq(i, q):
    """32-bit word with Q in 31:16 and I in 15:0."""
    return ((as_int(q) & 0xFFFF) << 16) | (as_int(i) & 0xFFFF)


def unpack_iq(words):
    w = as_int(words)
    i = w & 0xFFFF
    q = (w >> 16) & 0xFFFF
    i = np.where(i >= 0x8000, i - 0x10000, i)
    q = np.where(q >= 0x8000, q - 0x10000, q)
    return i, q
