"""Equalizer and error stage of the main-lobe observation model, bit for bit."""

import numpy as np

from . import fixed

EQ_TAPS = 5
EQ_CENTRE = 2
ONE_Q14 = 0x4000
IDENTITY_TAPS = tuple((ONE_Q14, 0) if k == EQ_CENTRE else (0, 0) for k in range(EQ_TAPS))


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


def error_stage(x, u, o_d, gain_inv, weight):
    """ml and e per processed sample.

    x, u and o_d are (I, Q) pairs of arrays, gain_inv the lbg_cgain_t of 1/g as
    (re, im, exp) and weight (I, Q) in Q2.14.
    """
    m_i, m_q, exponent = gain_inv
    o_i, o_q = (fixed.as_int(v) for v in o_d)
    u_i, u_q = (fixed.as_int(v) for v in u)
    x_i, x_q = (fixed.as_int(v) for v in x)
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
    ml_i = fixed.sat16(u_i + ((t_i + 8192) >> 14))
    ml_q = fixed.sat16(u_q + ((t_q + 8192) >> 14))
    e_i = fixed.sat16(ml_i - x_i)
    e_q = fixed.sat16(ml_q - x_q)
    return (ml_i, ml_q), (e_i, e_q)


def error_float(x, u, o_d, gain, weight):
    """The same stage in complex floating point: d_p = o_d/g - u, ml = u + w d_p, e = ml - x."""
    d_p = o_d / gain - u
    ml = u + weight * d_p
    return ml, ml - x


def ls_gain(o, u):
    """Least-squares gain sum(o conj(u)) / sum(|u|^2) in floating point."""
    return np.vdot(u, o) / np.vdot(u, u)
