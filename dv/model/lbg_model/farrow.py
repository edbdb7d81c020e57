"""Cubic Farrow fractional delay of the alignment section."""

from functools import lru_cache

import numpy as np

from . import fixed
from .params import package_constant

PACKAGE = "adapt/lbg_farrow_coeffs_pkg.sv"
PHASES = 64
ORDERS = 4


def _reversed_rows(values, rows, columns):
    """A packed array of the package, listed from its highest index, as rows[index][index]."""
    table = np.asarray(values, dtype=np.int64).reshape(rows, columns)
    return tuple(tuple(int(v) for v in row[::-1]) for row in table[::-1])


# Polynomial coefficients C[p][t] (Q2.16) and gain corrections K[f] (Q1.17) of the package
TAPS = package_constant(PACKAGE, "FarrowTaps")[0]
COEFFICIENTS = _reversed_rows(package_constant(PACKAGE, "FarrowPoly"), ORDERS, TAPS)
PHASE_GAIN = tuple(reversed(package_constant(PACKAGE, "FarrowPhaseGain")))

# Tap t weighs o(m - CENTRE + t), so tap CENTRE is the identity at f = 0
CENTRE = TAPS // 2 - 1
OFFSETS = np.arange(TAPS) - CENTRE

# The occupied band and the adjacent band of the design, in DPD-rate units
BAND_EDGE = 0.1934
ADJACENT_EDGE = 0.30
BAND_POINTS = 2001


def polynomial_taps(f):
    """H[f][t] = sum_p C[p][t] f^p 64^(3-p), the phase filter before the gain correction."""
    return tuple(sum(COEFFICIENTS[p][t] * f ** p * PHASES ** (3 - p) for p in range(ORDERS))
                 for t in range(TAPS))


@lru_cache(maxsize=None)
def phase_taps():
    """h[f][t] = floor((H[f][t] K[f] + 2^34) / 2^35), 64 phases of TAPS taps."""
    return tuple(tuple((h * PHASE_GAIN[f] + (1 << 34)) >> 35 for h in polynomial_taps(f))
                 for f in range(PHASES))


def package_phase_taps():
    """The phase taps as the package lists them, for the check against the formula."""
    return _reversed_rows(package_constant(PACKAGE, "FarrowPhaseTaps"), PHASES, TAPS)


def phase_gain_design(f):
    """round(2^17 / G(f)), G the band average of Re(H_f(F) exp(-j 2 pi F f/64))."""
    grid = np.linspace(-BAND_EDGE, BAND_EDGE, BAND_POINTS)
    h = np.asarray(polynomial_taps(f), dtype=float) / 2 ** 34
    response = np.exp(2j * np.pi * np.outer(grid, OFFSETS)) @ h
    gain = np.mean((response * np.exp(-2j * np.pi * grid * f / PHASES)).real)
    return int(round(2 ** 17 / gain))


def filter_sum(o, m, f):
    o = fixed.as_int(o)
    m = fixed.as_int(m)
    acc = np.zeros(m.shape, dtype=np.int64)
    for t, tap in enumerate(phase_taps()[f]):
        acc += tap * o[m - CENTRE + t]
    return acc


def delay_component(o, m, f):
    """y(m, f) = sat16(floor((sum_t h[f][t] o(m-7+t) + 2^15) / 2^16)) for an index array m.

    o is one component of the equalized observation as a full buffer, and every
    index the taps reach must lie inside it.
    """
    return fixed.sat16((filter_sum(o, m, f) + (1 << 15)) >> 16)


def delay(o_i, o_q, m, f):
    return delay_component(o_i, m, f), delay_component(o_q, m, f)


def delay4(o_i, o_q, m, f):
    """y4(m, f), the refinement's filter output with two more fraction bits, 18 bits."""
    return tuple(fixed.clamp((filter_sum(o, m, f) + (1 << 13)) >> 14, -(1 << 17), (1 << 17) - 1)
                 for o in (o_i, o_q))


def response_error(f, frequencies, taps=None):
    """E(F) = sum_t h[f][t] exp(j 2 pi F (t - c)) - exp(j 2 pi F f/64), c the centre tap of the
    given taps (TAPS/2 - 1 for a filter of TAPS taps)."""
    h = np.asarray(phase_taps()[f] if taps is None else taps, dtype=float) / 65536.0
    frequencies = np.asarray(frequencies, dtype=float)
    t = np.arange(len(h)) - (len(h) // 2 - 1)
    response = np.exp(2j * np.pi * np.outer(frequencies, t)) @ h
    return response - np.exp(2j * np.pi * frequencies * f / PHASES)


def band_error_db(f, taps=None, points=BAND_POINTS):
    """Mean of |E|^2 over |F| <= BAND_EDGE and peak of |E|^2 over |F| <= ADJACENT_EDGE, in dB."""
    grid = np.linspace(-BAND_EDGE, BAND_EDGE, points)
    wide = np.linspace(-ADJACENT_EDGE, ADJACENT_EDGE, points)
    mean = np.mean(np.abs(response_error(f, grid, taps)) ** 2)
    peak = np.max(np.abs(response_error(f, wide, taps)) ** 2)
    return 10 * np.log10(mean), 10 * np.log10(peak)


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
