"""GMP actuator: the bit-exact fixed-point model and the float64 reference.

A LUT set is an int64 array of shape (8, 64, 2): branch, entry, (I, Q) of the
Q2.14 base values.
"""

import numpy as np

from . import fixed
from .params import GMP_RESET_MAG_DELAY, GMP_RESET_X_DELAY, LUT_ENTRIES, NUM_BRANCHES
from .primitives import MAG_MAX, magnitude

INDEX_SHIFT = 9
FRAC_MASK = (1 << INDEX_SHIFT) - 1
GAIN_ONE = 1 << 14


def identity_lut():
    lut = np.zeros((NUM_BRANCHES, LUT_ENTRIES, 2), dtype=np.int64)
    lut[0, :, 0] = GAIN_ONE
    return lut


def halved_slopes(lut):
    """S[k] = clamp(floor((B[k+1] - B[k] + 1) / 2)), S[63] = S[62]"""
    base = fixed.as_int(lut)
    slope = np.empty_like(base)
    slope[:, :-1] = fixed.clamp((base[:, 1:] - base[:, :-1] + 1) // 2, -32768, 32767)
    slope[:, -1] = slope[:, -2]
    return slope


def working_lut_words(lut):
    """Working-LUT words (base low, halved slope high) as the preload writes them."""
    slope = halved_slopes(lut)
    base = fixed.as_int(lut)
    base_word = fixed.pack_iq(base[..., 0], base[..., 1])
    slope_word = fixed.pack_iq(slope[..., 0], slope[..., 1])
    return (slope_word << 32) | base_word


def _branch_gain(lut, branch, index, frac):
    slope = halved_slopes(lut)
    base = fixed.as_int(lut)
    gain_i = base[branch, index, 0] + ((frac * slope[branch, index, 0] + 128) >> 8)
    gain_q = base[branch, index, 1] + ((frac * slope[branch, index, 1] + 128) >> 8)
    return gain_i, gain_q


def actuate(x_i, x_q, luts, select, x_delay=GMP_RESET_X_DELAY, mag_delay=GMP_RESET_MAG_DELAY,
            bypass=False):
    """Fixed-point actuator.

    luts is a list of LUT sets and select[n] the index of the set sample n uses
    (any negative value uses set 0, for samples that are blanked later anyway).
    Returns a_i, a_q and the per-sample saturation flags.
    """
    x_i = fixed.as_int(x_i)
    x_q = fixed.as_int(x_q)
    count = len(x_i)
    if bypass:
        return fixed.delay(x_i, x_delay[0]), fixed.delay(x_q, x_delay[0]), np.zeros(count, bool)

    mag = magnitude(x_i, x_q)
    select = np.maximum(fixed.as_int(select), 0)
    acc_i = np.zeros(count, dtype=np.int64)
    acc_q = np.zeros(count, dtype=np.int64)
    for branch in range(NUM_BRANCHES):
        data_i = fixed.delay(x_i, x_delay[branch])
        data_q = fixed.delay(x_q, x_delay[branch])
        branch_mag = fixed.delay(mag, mag_delay[branch])
        index = branch_mag >> INDEX_SHIFT
        frac = branch_mag & FRAC_MASK
        gain_i = np.zeros(count, dtype=np.int64)
        gain_q = np.zeros(count, dtype=np.int64)
        for set_index in np.unique(select):
            mask = select == set_index
            gi, gq = _branch_gain(luts[set_index], branch, index[mask], frac[mask])
            gain_i[mask] = gi
            gain_q[mask] = gq
        acc_i += data_i * gain_i - data_q * gain_q
        acc_q += data_i * gain_q + data_q * gain_i

    out_i = fixed.round_shift(acc_i, 14)
    out_q = fixed.round_shift(acc_q, 14)
    sat_i = fixed.sat16(out_i)
    sat_q = fixed.sat16(out_q)
    saturated = (sat_i != out_i) | (sat_q != out_q)
    return sat_i, sat_q, saturated


def actuate_float(x, lut, x_delay=GMP_RESET_X_DELAY, mag_delay=GMP_RESET_MAG_DELAY):
    """float64 GMP with the exact slope, real magnitude clamped at 32767 and no rounding.

    x is complex in LSB units; returns complex output in LSB units.
    """
    x = np.asarray(x, dtype=np.complex128)
    base = fixed.as_int(lut).astype(np.float64)
    gains = (base[..., 0] + 1j * base[..., 1]) / GAIN_ONE
    slope = np.empty_like(gains)
    slope[:, :-1] = gains[:, 1:] - gains[:, :-1]
    slope[:, -1] = slope[:, -2]
    mag = np.minimum(np.abs(x), MAG_MAX) / (1 << INDEX_SHIFT)
    out = np.zeros_like(x)
    for branch in range(NUM_BRANCHES):
        branch_x = _delay_complex(x, x_delay[branch])
        branch_mag = _delay_real(mag, mag_delay[branch])
        index = np.minimum(np.floor(branch_mag).astype(np.int64), LUT_ENTRIES - 1)
        frac = branch_mag - index
        out += branch_x * (gains[branch, index] + frac * slope[branch, index])
    return out


def _delay_complex(x, samples):
    out = np.zeros_like(x)
    out[samples:] = x[: len(x) - samples]
    return out


def _delay_real(x, samples):
    out = np.zeros_like(x)
    out[samples:] = x[: len(x) - samples]
    return out
