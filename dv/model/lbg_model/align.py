"""Time and gain alignment of the alignment section, bit for bit."""

from dataclasses import dataclass

import numpy as np

from . import farrow, fixed, primitives

SEARCH_SAMPLES = 1024
LAGS = 64
PASS_LAGS = 16
REFINE_STEPS = (32, 16, 8, 4, 2, 1)
EDGE_LAGS = (0, LAGS - 1)

# Processing windows: processed sample i pairs x and u of reference sample 32 + i with the
# observation at 32 + i + lag, and the apply pass covers the error low-pass's span either side
PROC_REF_START = 32
APPLY_MARGIN = 18

GAIN_INV_LOW_SIGNAL = (131071, 0, 127)


def width(v):
    """w(v): bits of v beside its sign."""
    v = int(v)
    return v.bit_length() if v >= 0 else (-1 - v).bit_length()


def select(values):
    """SELECT: first index of the largest power after one common shift to 18 bits."""
    shift = max(0, max(max(width(re), width(im)) for re, im in values) - 17)
    powers = [(int(re) >> shift) ** 2 + (int(im) >> shift) ** 2 for re, im in values]
    return powers.index(max(powers))


def correlate(o_i, o_q, u_i, u_q, obs_start, count=SEARCH_SAMPLES):
    """sum over n < count of o(obs_start + n) * conj(u(32 + n)), exactly."""
    oi = fixed.as_int(o_i[obs_start:obs_start + count])
    oq = fixed.as_int(o_q[obs_start:obs_start + count])
    ui = fixed.as_int(u_i[PROC_REF_START:PROC_REF_START + count])
    uq = fixed.as_int(u_q[PROC_REF_START:PROC_REF_START + count])
    return int(np.sum(oi * ui + oq * uq)), int(np.sum(oq * ui - oi * uq))


def delayed(o_i, o_q, position, count, wide=False, first=0):
    """y(32 + n + floor(q/64), q mod 64) for n = first .. first + count - 1 at Farrow position
    q, or y4 when wide."""
    m = PROC_REF_START + first + np.arange(count) + position // farrow.PHASES
    filter_output = farrow.delay4 if wide else farrow.delay
    return filter_output(o_i, o_q, m, position % farrow.PHASES)


def correlate_at(o_i, o_q, u_i, u_q, position):
    """r(q) of the refinement, on y4."""
    d_i, d_q = delayed(o_i, o_q, position, SEARCH_SAMPLES, wide=True)
    ui = fixed.as_int(u_i[PROC_REF_START:PROC_REF_START + SEARCH_SAMPLES])
    uq = fixed.as_int(u_q[PROC_REF_START:PROC_REF_START + SEARCH_SAMPLES])
    return int(np.sum(d_i * ui + d_q * uq)), int(np.sum(d_q * ui - d_i * uq))


@dataclass
class Search:
    lag: int
    frac: int
    integer_lag: int
    correlations: list
    no_peak: bool

    @property
    def edge(self):
        """The correlation peak lies at the first or the last lag of the search."""
        return self.integer_lag in EDGE_LAGS


def search(o_i, o_q, u_i, u_q):
    """Integer lag over 64 lags in four passes, then six refinement steps."""
    c = [correlate(o_i, o_q, u_i, u_q, PROC_REF_START + k) for k in range(LAGS)]
    best = None
    for p in range(LAGS // PASS_LAGS):
        lags = list(range(PASS_LAGS * p, PASS_LAGS * (p + 1)))
        candidates = ([] if best is None else [best]) + lags
        best = candidates[select([c[k] for k in candidates])]
    integer_lag = best

    # y4(m, 0) = 4 o(m), so the refinement starts from 4 c(L)
    position = farrow.PHASES * integer_lag
    value = (4 * c[integer_lag][0], 4 * c[integer_lag][1])
    for step in REFINE_STEPS:
        positions = [position]
        values = [value]
        if position - step >= 0:
            positions.append(position - step)
            values.append(correlate_at(o_i, o_q, u_i, u_q, position - step))
        positions.append(position + step)
        values.append(correlate_at(o_i, o_q, u_i, u_q, position + step))
        pick = select(values)
        position, value = positions[pick], values[pick]
    no_peak = all(re == 0 and im == 0 for re, im in c)
    return Search(position // farrow.PHASES, position % farrow.PHASES, integer_lag, c, no_peak)


def norm(a, b):
    """NORM: truncate toward zero so the larger magnitude lands in [2^16, 2^17)."""
    r = max(abs(a), abs(b)).bit_length() - 17
    assert 0 <= r <= 17, r

    def cut(v):
        return (1 if v >= 0 else -1) * (abs(v) >> r)
    return cut(a), cut(b), r


def recip(x):
    return primitives.recip(x, rsqrt=False)


@dataclass
class Gain:
    re: int
    im: int
    exp: int

    @property
    def value(self):
        return complex(self.re, self.im) * 2.0 ** self.exp


def gain_fit(g_sum, energy):
    """g = G/E and g_inv = E/G as lbg_cgain_t, with the low-signal values."""
    g_re, g_im = int(g_sum[0]), int(g_sum[1])
    energy = int(energy)
    if energy == 0 or (g_re == 0 and g_im == 0):
        return Gain(0, 0, 0), Gain(*GAIN_INV_LOW_SIGNAL), True
    s_g = max(0, max(width(g_re), width(g_im)) - 17)
    gr = g_re >> s_g
    gi = g_im >> s_g
    q = gr * gr + gi * gi

    s_e = max(0, energy.bit_length() - 32)
    y_e, e_e = recip(energy >> s_e)
    s_q = max(0, q.bit_length() - 32)
    y_q, e_q = recip(q >> s_q)

    re, im, r = norm(gr * (y_e >> 1), gi * (y_e >> 1))
    gain = Gain(re, im, s_g - s_e - e_e - 16 + r)

    s_f = max(0, energy.bit_length() - 17)
    f = energy >> s_f
    pb = f * (y_q >> 1)
    s_b = max(0, pb.bit_length() - 17)
    fb = pb >> s_b
    re, im, r = norm(gr * fb, -(gi * fb))
    gain_inv = Gain(re, im, s_f + s_b - s_q - e_q - 16 - s_g + r)
    return gain, gain_inv, False


@dataclass
class Alignment:
    lag: int
    frac: int
    gain: Gain
    gain_inv: Gain
    no_peak: bool
    no_gain: bool
    search: Search
    g_sum: tuple
    energy: int

    @property
    def edge(self):
        return self.search.edge


def apply(o_i, o_q, lag, frac, count):
    """o_d(i) = y(32 + i + lag, frac) for the processed samples i < count."""
    return delayed(o_i, o_q, farrow.PHASES * lag + frac, count)


def apply_pass(o_i, o_q, lag, frac, count):
    """o_d(i) of the apply pass's count + 36 beats, i = -18 .. count + 17."""
    return delayed(o_i, o_q, farrow.PHASES * lag + frac, count + 2 * APPLY_MARGIN,
                   first=-APPLY_MARGIN)


def apply_window(count):
    """Reference samples of the apply pass's beats, 14 .. count + 49."""
    return slice(PROC_REF_START - APPLY_MARGIN, PROC_REF_START + count + APPLY_MARGIN)


def align(u_i, u_q, o_i, o_q, count):
    """Search, then the least-squares gain over count processed samples.

    o is the equalized observation of the capture and u the actuator output,
    both full 8192-sample buffers.
    """
    found = search(o_i, o_q, u_i, u_q)
    d_i, d_q = apply(o_i, o_q, found.lag, found.frac, count)
    ui = fixed.as_int(u_i[PROC_REF_START:PROC_REF_START + count])
    uq = fixed.as_int(u_q[PROC_REF_START:PROC_REF_START + count])
    g_sum = (int(np.sum(d_i * ui + d_q * uq)), int(np.sum(d_q * ui - d_i * uq)))
    energy = int(np.sum(ui * ui + uq * uq))
    gain, gain_inv, no_gain = gain_fit(g_sum, energy)
    return Alignment(found.lag, found.frac, gain, gain_inv, found.no_peak, no_gain, found,
                     g_sum, energy)
