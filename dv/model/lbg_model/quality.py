"""Quality monitor: energies, channel filter and base-2 logarithms, bit for bit."""

import math
from dataclasses import dataclass
from functools import lru_cache

import numpy as np

from . import fixed

FILTER_UNIQUE = 32
FILTER_SPAN = 2 * FILTER_UNIQUE - 1
FILTER_CENTRE = FILTER_UNIQUE - 1
COEF_BITS = 18

# The suggested 63-tap lowpass of the quality section, h[0] to h[31], h[31] the centre
SUGGESTED_FILTER = (
    36, -46, -56, 80, 113, -108, -213, 110, 361, -53, -551, -101, 754, 392, -919, -850,
    970, 1486, -804, -2283, 295, 3195, 723, -4144, -2504, 5034, 5627, -5763, -12169, 6242,
    41123, 59127)

LOG_ZERO = -0x8000
RATIO_NO_DENOMINATOR = 0x7FFF
ENERGY_MASK = (1 << 48) - 1


@lru_cache(maxsize=None)
def log_table():
    """T[i] = floor(4096 log2(1 + i/32) + 1/2), i = 0..32."""
    return tuple(math.floor(4096 * math.log2(1 + i / 32) + 0.5) for i in range(33))


def log2_q88(energy):
    """L(E) in signed Q8.8 for a 48-bit energy, 0x8000 (as -32768) for zero."""
    energy = int(energy) & ENERGY_MASK
    if energy == 0:
        return LOG_ZERO
    z = 48 - energy.bit_length()
    m = (energy << z) & ENERGY_MASK
    i = (m >> 42) % 32
    r = (m >> 34) % 256
    table = log_table()
    t = table[i] + (((table[i + 1] - table[i]) * r) >> 8)
    return 256 * (47 - z) + ((t + 8) >> 4)


def ratio(numerator, denominator):
    if denominator == 0:
        return RATIO_NO_DENOMINATOR
    if numerator == 0:
        return LOG_ZERO
    return log2_q88(numerator) - log2_q88(denominator)


def channel_filter(ml_i, ml_q, taps):
    """y(n) and g(n) = ml(n - 31) - y(n) for n = 62..N-1, per component."""
    outputs = []
    for ml in (fixed.as_int(ml_i), fixed.as_int(ml_q)):
        n = np.arange(FILTER_SPAN - 1, len(ml))
        total = np.zeros(len(n), dtype=np.int64)
        for k in range(FILTER_UNIQUE):
            if k < FILTER_CENTRE:
                p = ml[n - k] + ml[n - (FILTER_SPAN - 1) + k]
            else:
                p = ml[n - FILTER_CENTRE]
            total += (p * int(taps[k])) >> 8
        y = fixed.clamp((total + (1 << 8)) >> 9, -65536, 65535)
        outputs.append((y, ml[n - FILTER_CENTRE] - y))
    (y_i, g_i), (y_q, g_q) = outputs
    return (y_i, y_q), (g_i, g_q)


@dataclass
class Quality:
    nmse: int
    acp: int
    ref_energy: int
    e_ref: int
    e_err: int
    e_in: int
    e_out: int

    def words(self):
        """RES_NMSE, RES_ACP and RES_ENERGY as read through APB."""
        return tuple(v & 0xFFFF for v in (self.nmse, self.acp, self.ref_energy))


def energy(i, q):
    i = fixed.as_int(i)
    q = fixed.as_int(q)
    return int(np.sum(i * i + q * q)) & ENERGY_MASK


def measure(x, ml, e, taps=SUGGESTED_FILTER):
    """Figures of one capture from its processed samples (I, Q pairs of arrays)."""
    e_ref = energy(*x)
    e_err = energy(*e)
    y, g = channel_filter(*ml, taps)
    e_in = energy(*y)
    e_out = energy(*g)
    ref = LOG_ZERO if e_ref == 0 else log2_q88(e_ref)
    return Quality(ratio(e_err, e_ref), ratio(e_out, e_in), ref, e_ref, e_err, e_in, e_out)


def filter_response(taps, frequencies):
    """Zero-phase response H(F) of the symmetric filter, F in DPD-rate units."""
    taps = np.asarray(taps, dtype=float) / 2 ** 17
    frequencies = np.asarray(frequencies, dtype=float)
    response = np.full(frequencies.shape, taps[FILTER_CENTRE])
    for k in range(FILTER_CENTRE):
        response = response + 2 * taps[k] * np.cos(2 * np.pi * frequencies
                                                   * (FILTER_CENTRE - k))
    return response
