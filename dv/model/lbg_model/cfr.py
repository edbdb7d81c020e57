"""Peak-cancellation CFR stage."""

from dataclasses import dataclass, field

import numpy as np

from . import fixed
from .params import PULSE_CENTRE, PULSE_TAPS
from .primitives import recip_sqrt

NUM_CPGS = 8


@dataclass
class StageResult:
    y_i: np.ndarray
    y_q: np.ndarray
    peaks: list = field(default_factory=list)
    dropped: int = 0


def midpoints(x_i, x_q):
    """v[n+1/2] for n = 0..L-1 from x[n-1], x[n], x[n+1], x[n+2], zero outside."""

    def one(component):
        padded = np.concatenate(([0], fixed.as_int(component), [0, 0]))
        value = -padded[:-3] + 9 * padded[1:-2] + 9 * padded[2:-1] - padded[3:]
        return fixed.sat16((value + 8) >> 4)

    return one(x_i), one(x_q)


def grid_power(x_i, x_q):
    """q[j] on the twice-rate grid and the complex value at every grid point."""
    count = len(x_i)
    v_i, v_q = midpoints(x_i, x_q)
    z_i = np.empty(2 * count, dtype=np.int64)
    z_q = np.empty_like(z_i)
    z_i[0::2] = x_i
    z_q[0::2] = x_q
    z_i[1::2] = v_i
    z_q[1::2] = v_q
    return z_i * z_i + z_q * z_q, z_i, z_q


def local_maxima(q, threshold):
    """threshold is one value or one value per grid point."""
    previous = np.concatenate(([0], q[:-1]))
    following = np.concatenate((q[1:], [0]))
    level = fixed.as_int(threshold)
    return np.nonzero((q > level * level) & (q > previous) & (q >= following))[0]


def group_thresholds(threshold, count, lanes, test_lag):
    """Threshold of every group: that of stage input beat g + G, the last one past the end."""
    beats = count // lanes
    per_beat = np.broadcast_to(fixed.as_int(threshold), (beats,))
    index = np.minimum(np.arange(beats) + test_lag, beats - 1)
    return per_beat[index]


def peak_gain(power, threshold):
    """g = clamp(2^16 - floor(T*y / 2^(e+1)), 0, 2^16 - 1)"""
    mant, shift = recip_sqrt(power)
    return min(max((1 << 16) - ((threshold * mant) >> (shift + 1)), 0), (1 << 16) - 1)


def stage(x_i, x_q, pulse, threshold, enable, stage_delay, lanes, busy_after_centre,
          test_lag=0):
    """One CFR stage. pulse is an int array of shape (127, 2) in Q1.15.

    threshold is one value or one per stage input beat, and group g uses the
    value of beat g + test_lag.
    """
    x_i = fixed.as_int(x_i)
    x_q = fixed.as_int(x_q)
    count = len(x_i)
    if not enable:
        return StageResult(fixed.delay(x_i, stage_delay), fixed.delay(x_q, stage_delay))

    q, z_i, z_q = grid_power(x_i, x_q)
    levels = group_thresholds(threshold, count, lanes, test_lag)
    candidates = local_maxima(q, np.repeat(levels, 2 * lanes))
    pulse = fixed.as_int(pulse)
    cancel_i = np.zeros(count, dtype=np.int64)
    cancel_q = np.zeros_like(cancel_i)
    busy_until = [None] * NUM_CPGS
    peaks = []
    dropped = 0

    group_width = 2 * lanes
    groups = candidates // group_width
    position = 0
    while position < len(candidates):
        group = groups[position]
        members = []
        while position < len(candidates) and groups[position] == group:
            members.append(candidates[position])
            position += 1
        # largest q of the clock group, ties to the lowest position
        best = max(members, key=lambda j: (q[j], -j))
        dropped += len(members) - 1

        group_start = group * lanes
        free = [i for i in range(NUM_CPGS)
                if busy_until[i] is None or group_start > busy_until[i]]
        if not free:
            dropped += 1
            continue

        sample = best // 2
        if best % 2 == 0:
            centre = sample
        else:
            following = q[2 * sample + 2] if 2 * sample + 2 < len(q) else 0
            centre = sample if q[2 * sample] >= following else sample + 1
        gain = peak_gain(int(q[best]), int(levels[group]))
        amp_i = (int(z_i[best]) * gain + (1 << 15)) >> 16
        amp_q = (int(z_q[best]) * gain + (1 << 15)) >> 16
        cpg = free[0]
        busy_until[cpg] = centre + busy_after_centre
        peaks.append((best, centre, cpg, amp_i, amp_q))

        u_i = (amp_i * pulse[:, 0] - amp_q * pulse[:, 1] + (1 << 14)) >> 15
        u_q = (amp_i * pulse[:, 1] + amp_q * pulse[:, 0] + (1 << 14)) >> 15
        # the pulse centred on input sample c lands on output sample c + D
        first = centre - PULSE_CENTRE + stage_delay
        lo = max(first, 0)
        hi = min(first + PULSE_TAPS, count)
        if hi > lo:
            cancel_i[lo:hi] += u_i[lo - first: hi - first]
            cancel_q[lo:hi] += u_q[lo - first: hi - first]

    y_i = fixed.sat16(fixed.delay(x_i, stage_delay) - cancel_i)
    y_q = fixed.sat16(fixed.delay(x_q, stage_delay) - cancel_q)
    return StageResult(y_i, y_q, peaks, dropped)
