"""Cubic Farrow fractional delay of the alignment section."""

from functools import lru_cache

import numpy as np

from . import fixed

PHASES = 64
TAPS = 4

# Polynomial coefficients C[p][t], Q2.16, from the alignment section
COEFFICIENTS = (
    (0, 65536, 0, 0),
    (-27227, -26165, 66374, -14165),
    (40289, -77903, 37695, 1103),
    (-13062, 38533, -38533, 13062),
)

# In-phase gain correction K[f] of every phase, Q1.17
PHASE_GAIN = (
    131072, 131065, 131060, 131056, 131052, 131050, 131048, 131047,
    131047, 131047, 131048, 131050, 131051, 131054, 131056, 131059,
    131062, 131065, 131068, 131071, 131074, 131077, 131080, 131082,
    131085, 131087, 131089, 131091, 131092, 131093, 131094, 131095,
    131095, 131095, 131094, 131093, 131092, 131091, 131089, 131087,
    131084, 131082, 131079, 131076, 131073, 131070, 131067, 131064,
    131061, 131058, 131055, 131053, 131050, 131049, 131047, 131046,
    131046, 131046, 131047, 131048, 131051, 131054, 131059, 131064)

# The occupied band the coefficients are designed for, in DPD-rate units
BAND_EDGE = 0.1934
BAND_POINTS = 2001


def polynomial_taps(f):
    """H[f][t] = sum_p C[p][t] f^p 64^(3-p), the phase filter before the gain correction."""
    return tuple(sum(COEFFICIENTS[p][t] * f ** p * PHASES ** (3 - p) for p in range(4))
                 for t in range(TAPS))


@lru_cache(maxsize=None)
def phase_taps():
    """h[f][t] = floor((H[f][t] K[f] + 2^34) / 2^35), 64 phases of 4 taps."""
    return tuple(tuple((h * PHASE_GAIN[f] + (1 << 34)) >> 35 for h in polynomial_taps(f))
                 for f in range(PHASES))


def phase_gain_design(f):
    """round(2^17 / G(f)), G the band average of Re(H_f(F) exp(-j 2 pi F f/64))."""
    grid = np.linspace(-BAND_EDGE, BAND_EDGE, BAND_POINTS)
    h = np.asarray(polynomial_taps(f), dtype=float) / 2 ** 34
    response = np.exp(2j * np.pi * np.outer(grid, np.arange(TAPS) - 1)) @ h
    gain = np.mean((response * np.exp(-2j * np.pi * grid * f / PHASES)).real)
    return int(round(2 ** 17 / gain))


def filter_sum(o, m, f):
    o = fixed.as_int(o)
    m = fixed.as_int(m)
    acc = np.zeros(m.shape, dtype=np.int64)
    for t, tap in enumerate(phase_taps()[f]):
        acc += tap * o[m - 1 + t]
    return acc


def delay_component(o, m, f):
    """y(m, f) = sat16(floor((sum_t h[f][t] o(m-1+t) + 2^15) / 2^16)) for an index array m.

    o is one component of the equalized observation as a full buffer, and every
    index m-1 .. m+2 must lie inside it.
    """
    return fixed.sat16((filter_sum(o, m, f) + (1 << 15)) >> 16)


def delay(o_i, o_q, m, f):
    return delay_component(o_i, m, f), delay_component(o_q, m, f)


def delay4(o_i, o_q, m, f):
    """y4(m, f), the refinement's filter output with two more fraction bits, 18 bits."""
    return tuple(fixed.clamp((filter_sum(o, m, f) + (1 << 13)) >> 14, -(1 << 17), (1 << 17) - 1)
                 for o in (o_i, o_q))


def response_error(f, frequencies, taps=None):
    """E(F) = sum_t h[f][t] exp(j 2 pi F (t-1)) - exp(j 2 pi F f/64) at the given F."""
    h = np.asarray(phase_taps()[f] if taps is None else taps, dtype=float) / 65536.0
    frequencies = np.asarray(frequencies, dtype=float)
    t = np.arange(TAPS) - 1
    response = np.exp(2j * np.pi * np.outer(frequencies, t)) @ h
    return response - np.exp(2j * np.pi * frequencies * f / PHASES)


def band_error_db(f, taps=None, points=BAND_POINTS):
    """Mean and peak of |E|^2 over |F| <= BAND_EDGE, in dB."""
    grid = np.linspace(-BAND_EDGE, BAND_EDGE, points)
    power = np.abs(response_error(f, grid, taps)) ** 2
    return 10 * np.log10(np.mean(power)), 10 * np.log10(np.max(power))


def lagrange_taps(f):
    """Cubic Lagrange taps on positions -1..2 for a delay of f/64, in units of 2^-16."""
    d = f / PHASES
    nodes = (-1, 0, 1, 2)
    taps = []
    for k in nodes:
        value = 1.0
        for j in nodes:
            if j != k:
                value *= (d - j) / (k - j)
        taps.append(value * 65536)
    return taps
