#!/usr/bin/env python3
"""Fixed-point actuator error against the float64 GMP over a 20 dB input range."""

import argparse
import sys

import numpy as np

import gmp_model

TARGET_DB = -60.0
X_DELAY = [0, 1, 2, 3, 0, 0, 1, 2]
MAG_DELAY = [0, 1, 2, 3, 1, 2, 0, 0]


def ofdm(rng, samples, occupied=0.39, papr_db=8.0):
    """Unit-rms OFDM-like signal, hard clipped to the PAPR a CFR would leave."""
    spectrum = np.zeros(samples, dtype=np.complex128)
    bins = np.fft.fftfreq(samples)
    used = np.abs(bins) < occupied / 2
    spectrum[used] = (rng.choice([-1, 1], used.sum()) + 1j * rng.choice([-1, 1], used.sum()))
    x = np.fft.ifft(spectrum)
    x /= np.sqrt(np.mean(np.abs(x) ** 2))
    limit = 10 ** (papr_db / 20)
    big = np.abs(x) > limit
    x[big] = x[big] / np.abs(x[big]) * limit
    return x / np.sqrt(np.mean(np.abs(x) ** 2))


def dpd_lut():
    """A plausible inverse-PA LUT set: expansion on the main tap, small memory terms."""
    r = np.arange(gmp_model.LUT_ENTRIES) / gmp_model.LUT_ENTRIES
    gains = np.zeros((gmp_model.NUM_BRANCHES, gmp_model.LUT_ENTRIES), dtype=np.complex128)
    gains[0] = (1 + 0.15 * r ** 2 + 0.05 * r ** 4) * np.exp(0.12j * r ** 2)
    gains[1] = -0.06 * (1 + 0.4 * r ** 2) * np.exp(0.3j)
    gains[2] = 0.02 * (1 + r ** 2) * np.exp(-0.5j)
    gains[3] = -0.008 * (1 + r)
    gains[4] = 0.03j * r ** 2
    gains[5] = -0.015 * r ** 2
    gains[6] = 0.02 * r ** 2 * np.exp(1.0j)
    gains[7] = -0.01j * r
    base = np.rint(gains * 16384)
    return np.clip(base.real, -32768, 32767), np.clip(base.imag, -32768, 32767)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--samples", type=int, default=1 << 15)
    parser.add_argument("--seed", type=int, default=5)
    parser.add_argument("--top", type=float, default=-10.0, help="highest input rms in dBFS")
    parser.add_argument("--range", type=float, default=20.0, help="input range in dB")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    base_i, base_q = dpd_lut()
    lut = gmp_model.Lut(base_i.astype(np.int64), base_q.astype(np.int64))
    base = base_i + 1j * base_q
    count = args.samples
    x_delay = np.tile(X_DELAY, (count, 1))
    mag_delay = np.tile(MAG_DELAY, (count, 1))
    signal = ofdm(rng, count)

    print("| input rms (dBFS) | output rms (dBFS) | error (dB of output rms) |")
    print("| --- | --- | --- |")
    worst = -np.inf
    for level in np.arange(args.top - args.range, args.top + 0.01, 2.0):
        x = signal * 32768 * 10 ** (level / 20)
        x_i = np.clip(np.rint(x.real), -32768, 32767).astype(np.int64)
        x_q = np.clip(np.rint(x.imag), -32768, 32767).astype(np.int64)
        a_i, a_q, _ = gmp_model.actuate(x_i, x_q, x_delay, mag_delay, np.zeros(count),
                                        np.zeros(count, dtype=np.int64), {0: lut})
        reference = gmp_model.actuate_float(x_i + 1j * x_q, X_DELAY, MAG_DELAY, base)
        fixed = a_i + 1j * a_q
        power = np.mean(np.abs(reference) ** 2)
        error_db = 10 * np.log10(np.mean(np.abs(fixed - reference) ** 2) / power)
        output_db = 10 * np.log10(power) - 20 * np.log10(32768)
        worst = max(worst, error_db)
        print(f"| {level:.1f} | {output_db:.1f} | {error_db:.1f} |")
    verdict = "meets" if worst <= TARGET_DB else "misses"
    print(f"worst error {worst:.1f} dB over {args.range:.0f} dB, {verdict} the {TARGET_DB:.0f} dB target")
    return 0 if worst <= TARGET_DB else 1


if __name__ == "__main__":
    sys.exit(main())
