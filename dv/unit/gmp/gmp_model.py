"""Sample-level model of the GMP actuator, fixed point and float64."""

import numpy as np

NUM_BRANCHES = 8
LUT_ENTRIES = 64
FRAC_BITS = 9
MAG_MAX = 32767
SAMPLE_MIN = -32768
SAMPLE_MAX = 32767


def magnitude(x_i, x_q):
    """Exact integer magnitude, clamped at full scale."""
    power = x_i.astype(np.int64) ** 2 + x_q.astype(np.int64) ** 2
    root = np.floor(np.sqrt(power.astype(np.float64))).astype(np.int64)
    # float sqrt can be off by one near perfect squares
    root = np.where(root * root > power, root - 1, root)
    root = np.where((root + 1) * (root + 1) <= power, root + 1, root)
    return np.minimum(root, MAG_MAX)


def halved_slope(base):
    """Working-LUT slope of one component: base[..., 64] -> slope[..., 64]."""
    base = base.astype(np.int64)
    slope = np.empty_like(base)
    slope[..., :-1] = np.clip((base[..., 1:] - base[..., :-1] + 1) // 2, -32768, 32767)
    slope[..., -1] = slope[..., -2]
    return slope


class Lut:
    """Working-LUT contents of one half: base[branch][entry] as complex integer pairs."""

    def __init__(self, base_i, base_q):
        self.base_i = np.asarray(base_i, dtype=np.int64)
        self.base_q = np.asarray(base_q, dtype=np.int64)
        self.slope_i = halved_slope(self.base_i)
        self.slope_q = halved_slope(self.base_q)


def delayed(values, delay):
    """values[n - delay[n]], zero before the first sample."""
    n = np.arange(len(values))
    index = n - delay
    out = np.where(index >= 0, values[np.maximum(index, 0)], 0)
    return out


def actuate(x_i, x_q, x_delay, mag_delay, bypass, lut_id, luts):
    """Fixed-point actuator over one run of samples that starts from zero history.

    x_delay and mag_delay are [samples, branches], bypass and lut_id are per sample and
    luts maps a lut id to its Lut. Returns (a_i, a_q, saturated)."""
    x_i = np.asarray(x_i, dtype=np.int64)
    x_q = np.asarray(x_q, dtype=np.int64)
    mag = magnitude(x_i, x_q)
    count = len(x_i)
    sum_i = np.zeros(count, dtype=np.int64)
    sum_q = np.zeros(count, dtype=np.int64)
    ids = np.asarray(lut_id)
    for b in range(NUM_BRANCHES):
        xd_i = delayed(x_i, x_delay[:, b])
        xd_q = delayed(x_q, x_delay[:, b])
        md = delayed(mag, mag_delay[:, b])
        k = md >> FRAC_BITS
        f = md & ((1 << FRAC_BITS) - 1)
        g_i = np.zeros(count, dtype=np.int64)
        g_q = np.zeros(count, dtype=np.int64)
        for lid, lut in luts.items():
            sel = ids == lid
            if not np.any(sel):
                continue
            kk = k[sel]
            ff = f[sel]
            g_i[sel] = lut.base_i[b, kk] + (ff * lut.slope_i[b, kk] + 128) // 256
            g_q[sel] = lut.base_q[b, kk] + (ff * lut.slope_q[b, kk] + 128) // 256
        sum_i += xd_i * g_i - xd_q * g_q
        sum_q += xd_i * g_q + xd_q * g_i
    r_i = (sum_i + 8192) >> 14
    r_q = (sum_q + 8192) >> 14
    saturated = (r_i < SAMPLE_MIN) | (r_i > SAMPLE_MAX) | (r_q < SAMPLE_MIN) | (r_q > SAMPLE_MAX)
    a_i = np.clip(r_i, SAMPLE_MIN, SAMPLE_MAX)
    a_q = np.clip(r_q, SAMPLE_MIN, SAMPLE_MAX)
    bypass = np.asarray(bypass, dtype=bool)
    a_i = np.where(bypass, delayed(x_i, x_delay[:, 0]), a_i)
    a_q = np.where(bypass, delayed(x_q, x_delay[:, 0]), a_q)
    saturated = saturated & ~bypass
    return a_i, a_q, saturated


def actuate_float(x, x_delay, mag_delay, base):
    """float64 GMP on the same base values: exact slope, real magnitude, no rounding.

    x is complex, x_delay and mag_delay are per branch, base is complex [branch][entry]
    in units of 2^14."""
    x = np.asarray(x, dtype=np.complex128)
    mag = np.minimum(np.abs(x), MAG_MAX)
    base = np.asarray(base, dtype=np.complex128) / 16384.0
    slope = np.empty_like(base)
    slope[:, :-1] = base[:, 1:] - base[:, :-1]
    slope[:, -1] = slope[:, -2]
    out = np.zeros(len(x), dtype=np.complex128)
    for b in range(NUM_BRANCHES):
        xd = np.concatenate([np.zeros(x_delay[b]), x])[: len(x)]
        md = np.concatenate([np.zeros(mag_delay[b]), mag])[: len(x)]
        position = md / (1 << FRAC_BITS)
        k = np.minimum(np.floor(position).astype(np.int64), LUT_ENTRIES - 1)
        frac = position - k
        out += xd * (base[b, k] + frac * slope[b, k])
    return out
