"""Reference model of the CFR, written from the specification's CFR and primitives sections."""

from math import isqrt

PULSE_TAPS = 127
PULSE_CENTRE = 63
CPGS = 8
BUSY_SPAN = 126


def build_constants(lanes):
    test_beats = 3 if lanes == 1 else 2
    delay = 67 if lanes == 1 else 69
    return test_beats, delay


def sat16(value):
    return max(-32768, min(32767, value))


def clz32(value):
    return 32 - value.bit_length()


def seed_rsqrt(index):
    b = index >> 8
    j = 256 + (index & 255)
    return (isqrt((1 << (43 - b)) // (2 * j + 1)) + 1) >> 1


def recip_sqrt(x):
    """Mantissa and shift of 1/sqrt(x) as the primitives section defines them."""
    if x == 0:
        return (1 << 18) - 1, 0
    lz = clz32(x)
    k = lz - (lz % 2)
    xn = x << k
    e = 16 - k // 2
    b = xn >> 31
    idx = 256 * b + ((xn >> (22 + b)) % 256)
    xt = xn >> 9
    s0 = seed_rsqrt(idx)
    st = (s0 * s0) >> 9
    xh, xl = xt >> 5, xt % 32
    sh, sl = st >> 5, st % 32
    p = ((xh * sh) >> 12) + ((xh * sl + xl * sh) >> 17)
    d = p - (1 << 22)
    t = s0 * d
    u = (s0 << 6) - (t >> 17)
    y = max(1 << 17, min((1 << 18) - 1, (u + 8) >> 4))
    return y, e


def midpoint(a, b, c, d):
    return sat16((-a + 9 * b + 9 * c - d + 8) >> 4)


def run_stage(samples, enables, thresholds, pulse, lanes):
    """One stage over one run from zero history.

    samples: list of (i, q) per input sample, len = lanes * beats.
    enables, thresholds: per input beat of this stage.
    pulse: 127 (i, q) taps.
    Returns output samples and the dropped-peak count.
    """
    beats = len(enables)
    count = len(samples)
    assert count == lanes * beats
    test_beats, delay = build_constants(lanes)

    def x(n):
        return samples[n] if 0 <= n < count else (0, 0)

    def grid(j):
        if j < 0:
            return 0, (0, 0)
        n = j // 2
        if j % 2 == 0:
            z = x(n)
        else:
            z = tuple(midpoint(x(n - 1)[c], x(n)[c], x(n + 1)[c], x(n + 2)[c]) for c in range(2))
        return z[0] * z[0] + z[1] * z[1], z

    points = 2 * lanes
    cache = {}

    def q(j):
        if j not in cache:
            cache[j] = grid(j)
        return cache[j]

    cpg_until = [None] * CPGS      # last group start sample for which the CPG is busy
    cpg_index = [None] * CPGS      # index into peaks
    peaks = []                     # (centre, amp_i, amp_q, killed_beat)
    dropped = 0

    for beat in range(beats):
        if not enables[beat]:
            for i in range(CPGS):
                if cpg_index[i] is not None and peaks[cpg_index[i]][3] is None:
                    centre, ai, aq, _ = peaks[cpg_index[i]]
                    peaks[cpg_index[i]] = (centre, ai, aq, beat)
                cpg_until[i] = None
                cpg_index[i] = None
            continue
        group = beat - test_beats
        if group < 0:
            continue
        threshold = thresholds[beat]
        tsq = threshold * threshold
        first = points * group
        found = []
        for j in range(first, first + points):
            qj = q(j)[0]
            if qj > tsq and qj > q(j - 1)[0] and qj >= q(j + 1)[0]:
                found.append(j)
        if not found:
            continue
        best = found[0]
        for j in found[1:]:
            if q(j)[0] > q(best)[0]:
                best = j
        dropped += len(found) - 1
        start = lanes * group
        free = [i for i in range(CPGS) if cpg_until[i] is None or start > cpg_until[i]]
        if not free:
            dropped += 1
            continue
        n = best // 2
        if best % 2 == 0:
            centre = n
        else:
            centre = n if q(2 * n)[0] >= q(2 * n + 2)[0] else n + 1
        power, z = q(best)
        y, e = recip_sqrt(power)
        gain = min(max((1 << 16) - ((threshold * y) >> (e + 1)), 0), (1 << 16) - 1)
        amp_i = (z[0] * gain + (1 << 15)) >> 16
        amp_q = (z[1] * gain + (1 << 15)) >> 16
        cpg = free[0]
        cpg_until[cpg] = centre + BUSY_SPAN
        cpg_index[cpg] = len(peaks)
        peaks.append((centre, amp_i, amp_q, None))

    # Contributions by input sample index, cut where a disabled beat freed the CPG
    cancel = {}
    for centre, amp_i, amp_q, killed in peaks:
        for t in range(PULSE_TAPS):
            m = centre - PULSE_CENTRE + t
            if killed is not None and (m + delay) // lanes >= killed:
                continue
            p_i, p_q = pulse[t]
            u_i = (amp_i * p_i - amp_q * p_q + (1 << 14)) >> 15
            u_q = (amp_i * p_q + amp_q * p_i + (1 << 14)) >> 15
            old = cancel.get(m, (0, 0))
            cancel[m] = (old[0] + u_i, old[1] + u_q)

    out = []
    for n in range(count):
        beat = n // lanes
        xi, xq = x(n - delay)
        if enables[beat]:
            ci, cq = cancel.get(n - delay, (0, 0))
            out.append((sat16(xi - ci), sat16(xq - cq)))
        else:
            out.append((xi, xq))
    return out, dropped, peaks
