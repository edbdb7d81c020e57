#!/usr/bin/env python3
"""Reference models of lbg_magnitude and lbg_recip, and the unit test vectors."""
import argparse
import random
import sys
from math import isqrt
from pathlib import Path

import numpy as np

MANT_WIDTH = 18
MANT_MIN = 1 << (MANT_WIDTH - 1)
MANT_MAX = (1 << MANT_WIDTH) - 1
MAG_MAX = 32767


def magnitude(i, q):
    return min(isqrt(i * i + q * q), MAG_MAX)


def seed_recip(i):
    j = 256 + i
    return ((1 << 26) // (2 * j + 1) + 1) >> 1


def seed_rsqrt(index):
    b = index >> 8
    j = 256 + (index & 255)
    return (isqrt((1 << (43 - b)) // (2 * j + 1)) + 1) >> 1


SEED_RECIP = [seed_recip(i) for i in range(256)]
SEED_RSQRT = [seed_rsqrt(i) for i in range(512)]


def clz32(x):
    return 32 - x.bit_length()


def recip(x, rsqrt):
    """Mantissa and shift, result = y * 2^-(17 + e)."""
    if x == 0:
        return MANT_MAX, 0
    lz = clz32(x)
    if rsqrt:
        k = lz - (lz % 2)
        xn = (x << k) & 0xFFFFFFFF
        e = 16 - k // 2
        b = xn >> 31
        idx = 256 * b + ((xn >> (22 + b)) % 256)
        xt = xn >> 9
        s0 = SEED_RSQRT[idx]
        st = (s0 * s0) >> 9
    else:
        k = lz
        xn = (x << k) & 0xFFFFFFFF
        e = 32 - k
        idx = (xn >> 23) % 256
        xt = xn >> 10
        s0 = SEED_RECIP[idx]
        st = s0 << 7
    xh, xl = xt >> 5, xt % 32
    sh, sl = st >> 5, st % 32
    p = ((xh * sh) >> 12) + ((xh * sl + xl * sh) >> 17)
    d = p - (1 << 22)
    assert -(1 << 14) <= d < (1 << 14)
    t = s0 * d
    u = (s0 << 6) - (t >> (17 if rsqrt else 16))
    y = min(max((u + 8) >> 4, MANT_MIN), MANT_MAX)
    return y, e


def accuracy(rsqrt):
    """Worst relative error over every normalized operand, vectorized."""
    lo = 1 << 30 if rsqrt else 1 << 31
    drop = 9 if rsqrt else 10
    xt = np.arange(lo >> drop, 1 << (32 - drop), dtype=np.int64)
    xn = xt << drop
    if rsqrt:
        b = xn >> 31
        idx = 256 * b + ((xn >> (22 + b)) % 256)
        s0 = np.array(SEED_RSQRT, dtype=np.int64)[idx]
        st = (s0 * s0) >> 9
    else:
        idx = (xn >> 23) % 256
        s0 = np.array(SEED_RECIP, dtype=np.int64)[idx]
        st = s0 << 7
    xh, xl = xt >> 5, xt % 32
    sh, sl = st >> 5, st % 32
    p = ((xh * sh) >> 12) + ((xh * sl + xl * sh) >> 17)
    d = p - (1 << 22)
    assert d.min() >= -(1 << 14) and d.max() < (1 << 14)
    u = (s0 << 6) - ((s0 * d) >> (17 if rsqrt else 16))
    y = np.clip((u + 8) >> 4, MANT_MIN, MANT_MAX).astype(np.float64)
    # Normalized value y * 2^-18 stands for f(X) with X = xn / 2^30 or xn / 2^31
    scale = 2.0 ** (30 if rsqrt else 31)
    worst = 0.0
    for offset in (0, (1 << drop) - 1):
        big_x = (xn + offset).astype(np.float64) / scale
        exact = big_x ** -0.5 if rsqrt else 1.0 / big_x
        worst = max(worst, float(np.max(np.abs(y * 2.0 ** -18 / exact - 1.0))))
    return worst


def recip_operands(count, rng):
    ops = [0, 1, 2, 3, 0xFFFFFFFF, 0xFFFFFFFE, 0x80000000, 0x7FFFFFFF]
    for k in range(32):
        for delta in (-1, 0, 1):
            value = (1 << k) + delta
            if 0 <= value < 1 << 32:
                ops.append(value)
    while len(ops) < count:
        width = rng.randrange(1, 33)
        ops.append(rng.randrange(0, 1 << width))
    return ops


def iq_samples(count, rng):
    full = [-32768, -32767, -1, 0, 1, 32767]
    samples = [(i, q) for i in full for q in full]
    while len(samples) < count:
        if rng.random() < 0.5:
            samples.append((rng.randrange(-32768, 32768), rng.randrange(-32768, 32768)))
        else:
            scale = 1 << rng.randrange(1, 16)
            samples.append((rng.randrange(-scale, scale), rng.randrange(-scale, scale)))
    return samples


def write_vectors(out_dir, count, seed):
    rng = random.Random(seed)
    out_dir.mkdir(parents=True, exist_ok=True)
    with open(out_dir / "recip_cases.hex", "w") as f:
        for x in recip_operands(count, rng):
            yr, er = recip(x, False)
            ys, es = recip(x, True)
            # operand, recip mantissa and shift, rsqrt mantissa and shift
            f.write(f"{x:08x}{yr:05x}{er:02x}{ys:05x}{es:02x}\n")
    with open(out_dir / "mag_cases.hex", "w") as f:
        for i, q in iq_samples(count, rng):
            f.write(f"{q & 0xFFFF:04x}{i & 0xFFFF:04x}{magnitude(i, q):04x}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=Path, help="folder for the test vectors")
    parser.add_argument("--count", type=int, default=20000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--accuracy", action="store_true",
                        help="measure the error over every normalized operand")
    args = parser.parse_args()
    if args.out:
        write_vectors(args.out, args.count, args.seed)
    if args.accuracy:
        limit = 2.0 ** -16
        failed = False
        for rsqrt in (False, True):
            worst = accuracy(rsqrt)
            name = "rsqrt" if rsqrt else "recip"
            print(f"{name}: worst relative error {worst:.3e} (2^{np.log2(worst):.2f}), "
                  f"limit 2^-16")
            failed |= worst >= limit
        sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
