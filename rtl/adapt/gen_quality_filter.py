#!/usr/bin/env python3
"""Designs the suggested default channel filter of the quality monitor.

The filter is a 63-tap least-squares lowpass at the DPD rate. Its complement (centre tap
minus the filter) gives the outside power, so the passband error |1 - H| sets how much of
the carrier is counted as adjacent-channel power. The same normalized band fits the 400 MHz
carrier of the large build and the 200 MHz carrier of the small build.
"""
import argparse
import sys

import numpy as np
from scipy import signal

UNIQUE_TAPS = 32
TAPS = 2 * UNIQUE_TAPS - 1
COEF_WIDTH = 18
COEF_FRAC = 17
PASS_EDGE = 0.1934      # of the DPD rate
STOP_EDGE = 0.25
PASS_WEIGHT = 100.0
PASS_ERROR_DB = -60.0   # largest |1 - H| over the passband
STOP_GAIN_DB = -40.0    # largest |H| over the stopband
GRID = 1 << 14


def design():
    taps = signal.firls(TAPS, [0.0, PASS_EDGE, STOP_EDGE, 0.5], [1.0, 1.0, 0.0, 0.0],
                        weight=[PASS_WEIGHT, 1.0], fs=1.0)
    return np.round(taps[:UNIQUE_TAPS] * (1 << COEF_FRAC)).astype(np.int64)


def measure(unique):
    full = np.concatenate([unique, unique[-2::-1]]) / float(1 << COEF_FRAC)
    freq = np.arange(GRID + 1) / (2.0 * GRID)
    offset = np.arange(TAPS) - (UNIQUE_TAPS - 1)
    gain = np.cos(2.0 * np.pi * np.outer(freq, offset)) @ full
    pass_error = 20.0 * np.log10(np.abs(1.0 - gain[freq <= PASS_EDGE]).max())
    stop_gain = 20.0 * np.log10(np.abs(gain[freq >= STOP_EDGE]).max())
    return pass_error, stop_gain, np.abs(full).sum()


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--check", action="store_true",
                        help="exit nonzero if the quantized design misses its figures")
    args = parser.parse_args()

    unique = design()
    pass_error, stop_gain, abs_sum = measure(unique)
    print(f"passband |1-H| {pass_error:.1f} dB up to {PASS_EDGE}, "
          f"stopband |H| {stop_gain:.1f} dB from {STOP_EDGE}, sum |h| {abs_sum:.4f}")
    print("h[0..31] =", ", ".join(str(v) for v in unique))
    print("hex      =", ", ".join(f"{v & ((1 << COEF_WIDTH) - 1):05x}" for v in unique))

    # The sum below 2 keeps the filter output inside 17 bits for any input
    fits = np.all(np.abs(unique) < 1 << (COEF_WIDTH - 1))
    if args.check and not (fits and pass_error <= PASS_ERROR_DB and stop_gain <= STOP_GAIN_DB
                           and abs_sum < 2.0):
        print("the quantized filter misses its figures")
        sys.exit(1)


if __name__ == "__main__":
    main()
