#!/usr/bin/env python3
"""Model of the quality monitor section and the directed cases of its unit testbench.

Writes captures.hex (per capture: beat count and the 32 coefficients), beats.hex (first,
last, x, ml, e of every beat) and expected.hex (nmse, acp, ref_energy per capture).
"""
import argparse
import math
import random
from pathlib import Path

import numpy as np

TAPS = 32
SPAN = 2 * TAPS - 1
ENERGY_MASK = (1 << 48) - 1
LOG_ZERO = -32768
LOG_NO_REFERENCE = 32767
TABLE = [math.floor(4096 * math.log2(1 + i / 32) + 0.5) for i in range(33)]
DEFAULT_TAPS = [36, -46, -56, 80, 113, -108, -213, 110, 361, -53, -551, -101, 754, 392, -919,
                -850, 970, 1486, -804, -2283, 295, 3195, 723, -4144, -2504, 5034, 5627, -5763,
                -12169, 6242, 41123, 59127]


def log2_q88(energy):
    z = 48 - energy.bit_length()
    m = (energy << z) & ENERGY_MASK
    i = (m >> 42) % 32
    r = (m >> 34) % 256
    t = TABLE[i] + (((TABLE[i + 1] - TABLE[i]) * r) >> 8)
    return 256 * (47 - z) + ((t + 8) >> 4)


def ratio(num, den):
    if den == 0:
        return LOG_NO_REFERENCE
    if num == 0:
        return LOG_ZERO
    return log2_q88(num) - log2_q88(den)


def filter_out(ml, n, taps):
    """y(n) and g(n) of one component."""
    acc = 0
    for k in range(TAPS):
        p = ml[n - k] + ml[n - SPAN + 1 + k] if k < TAPS - 1 else ml[n - k]
        acc += (p * taps[k]) >> 8
    y = min(max((acc + 256) >> 9, -65536), 65535)
    return y, ml[n - (TAPS - 1)] - y


def figures(x, ml, e, taps):
    """x, ml and e are lists of (i, q) integer pairs."""
    e_ref = sum(a * a + b * b for a, b in x) & ENERGY_MASK
    e_err = sum(a * a + b * b for a, b in e) & ENERGY_MASK
    e_in = e_out = 0
    ml_i = [s[0] for s in ml]
    ml_q = [s[1] for s in ml]
    for n in range(SPAN - 1, len(ml)):
        yi, gi = filter_out(ml_i, n, taps)
        yq, gq = filter_out(ml_q, n, taps)
        e_in += yi * yi + yq * yq
        e_out += gi * gi + gq * gq
    e_in &= ENERGY_MASK
    e_out &= ENERGY_MASK
    ref = LOG_ZERO if e_ref == 0 else log2_q88(e_ref)
    return ratio(e_err, e_ref), ratio(e_out, e_in), ref


def clip(v):
    return [(int(min(max(a, -32768), 32767)), int(min(max(b, -32768), 32767))) for a, b in v]


def carrier(rng, count, rms):
    """Band-limited complex noise inside 0.19 of the rate."""
    spectrum = np.zeros(4 * count, complex)
    band = max(1, int(0.19 * 4 * count))
    spectrum[:band] = rng.normal(size=band) + 1j * rng.normal(size=band)
    spectrum[-band:] = rng.normal(size=band) + 1j * rng.normal(size=band)
    signal = np.fft.ifft(spectrum)[:count]
    signal *= rms / np.sqrt(np.mean(np.abs(signal) ** 2))
    return clip([(round(s.real), round(s.imag)) for s in signal])


def cases(seed):
    rng = np.random.default_rng(seed)
    pyrng = random.Random(seed)
    out = []

    # Carrier with out-of-band distortion on the default filter
    x = carrier(rng, 2048, 4000)
    ml = clip([(a + 0.01 * a * (a * a + b * b) / 4000 ** 2, b) for a, b in x])
    e = clip([(m[0] - s[0], m[1] - s[1]) for m, s in zip(ml, x)])
    out.append((x, ml, e, DEFAULT_TAPS))

    # Random samples and random coefficients
    x = [(pyrng.randrange(-32768, 32768), pyrng.randrange(-32768, 32768)) for _ in range(1100)]
    ml = [(pyrng.randrange(-32768, 32768), pyrng.randrange(-32768, 32768)) for _ in range(1100)]
    e = [(pyrng.randrange(-300, 300), pyrng.randrange(-300, 300)) for _ in range(1100)]
    taps = [pyrng.randrange(-(1 << 17), 1 << 17) for _ in range(TAPS)]
    out.append((x, ml, e, taps))

    # Full scale at the maximum length, with saturating coefficients
    full = [(-32768, -32768)] * 8064
    out.append((full, full, full, [(1 << 17) - 1] * TAPS))
    out.append((full, [(32767, -32768)] * 8064, full, [-(1 << 17)] * TAPS))

    # Zero energies
    zero = [(0, 0)] * 1024
    small = carrier(rng, 1024, 100)
    out.append((small, small, zero, DEFAULT_TAPS))
    out.append((zero, zero, small, DEFAULT_TAPS))

    # Short captures, one with no complete span
    x = carrier(rng, 70, 3000)
    out.append((x, x, x, DEFAULT_TAPS))
    x = carrier(rng, 10, 3000)
    out.append((x, x, x, DEFAULT_TAPS))
    x = carrier(rng, 1, 3000)
    out.append((x, x, x, DEFAULT_TAPS))
    x = carrier(rng, 1500, 20000)
    out.append((x, clip([(a * 1.5, b * 1.5) for a, b in x]), x, DEFAULT_TAPS))

    # One-sample captures in a row, so that energies of one component follow each other closely
    for _ in range(9):
        x = carrier(rng, 1, 3000)
        out.append((x, x, x, DEFAULT_TAPS))
    return out


def word(values, width):
    text = ""
    for v in values:
        text += f"{v & ((1 << width) - 1):0{width // 4}x}"
    return text


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    args.out.mkdir(parents=True, exist_ok=True)
    captures, beats, expected = [], [], []
    for x, ml, e, taps in cases(args.seed):
        captures.append(f"{len(x):04x}" + word(reversed(taps), 20))
        for n, (xs, ms, es) in enumerate(zip(x, ml, e)):
            flags = (n == 0) | ((n == len(x) - 1) << 1)
            beats.append(f"{flags:01x}" + word([xs[1], xs[0], ms[1], ms[0], es[1], es[0]], 16))
        nmse, acp, ref = figures(x, ml, e, taps)
        expected.append(word([nmse, acp, ref], 16))
        print(f"capture {len(expected) - 1}: {len(x)} beats, nmse {nmse}, acp {acp}, "
              f"ref {ref}")
    captures.append("0000" + "0" * 160)
    (args.out / "captures.hex").write_text("\n".join(captures) + "\n")
    (args.out / "beats.hex").write_text("\n".join(beats) + "\n")
    (args.out / "expected.hex").write_text("\n".join(expected) + "\n")


if __name__ == "__main__":
    main()
