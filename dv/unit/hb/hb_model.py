#!/usr/bin/env python3
"""Reference model of lbg_hb_interp and the unit test vectors."""
import argparse
import random
from pathlib import Path

TAPS = 20
HALF = [-93, 291, -705, 1459, -2721, 4750, -8015, 13667, -25901, 82788]
COEFFS = HALF + HALF[::-1]


def sat16(v):
    return max(-32768, min(32767, v))


def interpolate(samples):
    """h[2k], h[2k+1] for every input sample, zero history before the first."""
    out = []
    for k in range(len(samples)):
        def x(n):
            return samples[n] if n >= 0 else (0, 0)
        even = x(k - TAPS // 2)
        odd = tuple(
            sat16((sum(COEFFS[j] * x(k - j)[comp] for j in range(TAPS)) + (1 << 16)) >> 17)
            for comp in (0, 1))
        out += [even, odd]
    return out


def random_sample(rng, mode, index):
    if mode == 0:
        return rng.randrange(-32768, 32768), rng.randrange(-32768, 32768)
    if mode == 1:
        scale = 1 << rng.randrange(1, 15)
        return rng.randrange(-scale, scale), rng.randrange(-scale, scale)
    if mode == 2:
        return rng.choice((-32768, 32767)), rng.choice((-32768, 32767))
    # Signs matched to the taps drive the odd phase past full scale
    level = 32767 if COEFFS[TAPS - 1 - index % TAPS] > 0 else -32768
    return level, -level - 1


def write_vectors(out_dir, cycles, seed, small):
    rng = random.Random(seed)
    out_dir.mkdir(parents=True, exist_ok=True)
    stimulus = []
    expected = []
    segment = []
    mode = 0
    last_valid = -100
    t = 0
    while t < cycles:
        # Clear with the pipeline idle, as the chain does while disabled
        if rng.random() < 0.002:
            while t - last_valid < 16:
                stimulus.append((0, 0, (0, 0)))
                t += 1
            stimulus += [(1, 0, (0, 0))] * rng.randrange(1, 4)
            t = len(stimulus)
            expected += interpolate(segment)
            segment = []
            continue
        if rng.random() < 0.02:
            mode = rng.randrange(4)
        busy = 0.9 if (t // 500) % 2 else 0.5
        valid = rng.random() < busy and not (small and last_valid == t - 1)
        if valid:
            sample = random_sample(rng, mode, len(segment))
            segment.append(sample)
            last_valid = t
        else:
            sample = (rng.randrange(-32768, 32768), rng.randrange(-32768, 32768))
        stimulus.append((0, int(valid), sample))
        t += 1
    stimulus += [(0, 0, (0, 0))] * 32
    expected += interpolate(segment)

    with open(out_dir / "hb_stimulus.hex", "w") as f:
        for clear, valid, (i, q) in stimulus:
            f.write(f"{clear * 2 + valid:01x}{q & 0xFFFF:04x}{i & 0xFFFF:04x}\n")
    with open(out_dir / "hb_expected.hex", "w") as f:
        for i, q in expected:
            f.write(f"{q & 0xFFFF:04x}{i & 0xFFFF:04x}\n")
    saturated = sum(1 for i, q in expected[1::2] if 32767 in (i, q) or -32768 in (i, q))
    print(f"{len(stimulus)} cycles, {len(expected)} output samples, "
          f"{saturated} odd samples at full scale")
    return len(stimulus), len(expected)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--cycles", type=int, default=20000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--small", action="store_true")
    args = parser.parse_args()
    cycles, samples = write_vectors(args.out, args.cycles, args.seed, args.small)
    (args.out / "counts.txt").write_text(f"{cycles} {samples}\n")


if __name__ == "__main__":
    main()
