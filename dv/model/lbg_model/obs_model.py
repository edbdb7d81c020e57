"""Equalizer and error stage of the main-lobe observation model, bit for bit."""

from functools import lru_cache

import numpy as np

from . import fixed
from .params import package_constant

EQ_TAPS = 5
EQ_CENTRE = 2
ONE_Q14 = 0x4000
IDENTITY_TAPS = tuple((ONE_Q14, 0) if k == EQ_CENTRE else (0, 0) for k in range(EQ_TAPS))

LOWPASS_PACKAGE = "adapt/lbg_error_lowpass_pkg.sv"
LOWPASS_HALF = 18
LOWPASS_FRAC = 17


@lru_cache(maxsize=None)
def lowpass_coefficients():
    """c_0 (the centre) to c_18 of the error low-pass in Q1.17, as the package lists them."""
    half = package_constant(LOWPASS_PACKAGE, "LowpassHalf")[0]
    coefficients = tuple(reversed(package_constant(LOWPASS_PACKAGE, "LowpassCoeffs")))
    if half != LOWPASS_HALF or len(coefficients) != LOWPASS_HALF + 1:
        raise ValueError(f"{LOWPASS_PACKAGE} holds {len(coefficients)} coefficients, "
                         f"half-length {half}")
    return coefficients


def equalize(o_i, o_q, taps=IDENTITY_TAPS):
    """q(n) for every sample n of the buffer, with o zero outside 0..8191.

    Tap k (I, Q in Q2.14) multiplies o(n + 2 - k), each product is floored by 8,
    and the sum is rounded by 2^11 and saturated.
    """
    o_i = fixed.as_int(o_i)
    o_q = fixed.as_int(o_q)
    size = len(o_i)
    pad_i = np.concatenate((np.zeros(2, np.int64), o_i, np.zeros(2, np.int64)))
    pad_q = np.concatenate((np.zeros(2, np.int64), o_q, np.zeros(2, np.int64)))
    t_i = np.zeros(size, dtype=np.int64)
    t_q = np.zeros(size, dtype=np.int64)
    for k, (h_i, h_q) in enumerate(taps):
        # o(n + 2 - k) sits at pad index n + 4 - k
        s_i = pad_i[4 - k:4 - k + size]
        s_q = pad_q[4 - k:4 - k + size]
        t_i += ((s_i * h_i) >> 3) - ((s_q * h_q) >> 3)
        t_q += ((s_i * h_q) >> 3) + ((s_q * h_i) >> 3)
    return fixed.sat16((t_i + 1024) >> 11), fixed.sat16((t_q + 1024) >> 11)


def scale(p, s):
    """floor((p + 2^(s-1)) / 2^s) for s >= 1, p * 2^-s for s <= 0, clamped to 17 bits."""
    if s >= 1:
        y = (p + (1 << (s - 1))) >> s
    else:
        # any nonzero p shifted by 18 or more saturates, so the shift is capped
        y = p << min(-s, 20)
    return fixed.clamp(y, -65536, 65535)


def main_lobe(u, o_d, gain_inv, weight):
    """ml = u + r of every beat, never rounded or saturated on its own (19 bits).

    u and o_d are (I, Q) pairs of arrays, gain_inv the lbg_cgain_t of 1/g as
    (re, im, exp) and weight (I, Q) in Q2.14.
    """
    m_i, m_q, exponent = gain_inv
    o_i, o_q = (fixed.as_int(v) for v in o_d)
    u_i, u_q = (fixed.as_int(v) for v in u)
    w_i, w_q = weight
    p_i = ((o_i * m_i) >> 2) - ((o_q * m_q) >> 2)
    p_q = ((o_i * m_q) >> 2) + ((o_q * m_i) >> 2)
    s = -(exponent + 2)
    y_i = scale(p_i, s)
    y_q = scale(p_q, s)
    d_i = fixed.clamp(y_i - u_i, -32767, 32767)
    d_q = fixed.clamp(y_q - u_q, -32767, 32767)
    t_i = d_i * w_i - d_q * w_q
    t_q = d_i * w_q + d_q * w_i
    return u_i + ((t_i + 8192) >> 14), u_q + ((t_q + 8192) >> 14)


def raw_error(x, u, o_d, gain_inv, weight):
    """v = clamp(u - x + r), the raw error ml - x of every beat, saturated once to 16 bits."""
    ml = main_lobe(u, o_d, gain_inv, weight)
    return tuple(fixed.sat16(m - fixed.as_int(v)) for m, v in zip(ml, x))


def lowpass(v, coefficients=None):
    """e(i) = clamp(floor((sum_k c_|k| v(i+k) + 2^16) / 2^17)) for the len - 36 samples
    whose span of 18 samples either side lies inside v, an (I, Q) pair."""
    c = lowpass_coefficients() if coefficients is None else coefficients
    out = []
    for part in v:
        part = fixed.as_int(part)
        count = len(part) - 2 * LOWPASS_HALF
        centre = part[LOWPASS_HALF:LOWPASS_HALF + count]
        total = c[0] * centre
        for k in range(1, LOWPASS_HALF + 1):
            total = total + c[k] * (part[LOWPASS_HALF - k:LOWPASS_HALF - k + count]
                                    + part[LOWPASS_HALF + k:LOWPASS_HALF + k + count])
        out.append(fixed.sat16((total + (1 << (LOWPASS_FRAC - 1))) >> LOWPASS_FRAC))
    return tuple(out)


def error_stage(x, u, o_d, gain_inv, weight, coefficients=None):
    """ml_q = x + e and e of the processed samples from the apply pass's beats.

    x, u and o_d are (I, Q) pairs of the N + 36 beats of processed samples -18 to N + 17,
    and ml_q and e have the N samples 0 to N - 1, with x taken at the filter's centre. The
    identity as coefficients (c_0 = 2^17, the others zero) gives e = v of the same sample.
    """
    e = lowpass(raw_error(x, u, o_d, gain_inv, weight), coefficients)
    count = len(e[0])
    x_c = [fixed.as_int(v)[LOWPASS_HALF:LOWPASS_HALF + count] for v in x]
    return tuple(fixed.sat16(v + f) for v, f in zip(x_c, e)), e


def lowpass_response(frequencies, coefficients=None):
    """Zero-phase response of the error low-pass, F in DPD-rate units."""
    c = np.asarray(lowpass_coefficients() if coefficients is None else coefficients,
                   dtype=float) / 2 ** LOWPASS_FRAC
    frequencies = np.asarray(frequencies, dtype=float)
    k = np.arange(1, len(c))
    return c[0] + 2 * np.cos(2 * np.pi * np.outer(frequencies, k)) @ c[1:]


def error_float(x, u, o_d, gain, weight, coefficients=None):
    """The error stage in complex floating point: d_p = o_d/g - u, ml = u + w d_p and the raw
    error ml - x of every sample. With low-pass coefficients (c_0 to c_18 in Q1.17) it gives
    instead x + e and e = lowpass(ml - x) of the len - 36 samples at the filter's centre."""
    d_p = o_d / gain - u
    ml = u + weight * d_p
    if coefficients is None:
        return ml, ml - x
    half = np.asarray(coefficients, dtype=float) / 2 ** LOWPASS_FRAC
    taps = np.concatenate((half[:0:-1], half))
    e = np.convolve(ml - x, taps, mode="valid")
    return x[LOWPASS_HALF:LOWPASS_HALF + len(e)] + e, e


def ls_gain(o, u):
    """Least-squares gain sum(o conj(u)) / sum(|u|^2) in floating point."""
    return np.vdot(u, o) / np.vdot(u, u)
