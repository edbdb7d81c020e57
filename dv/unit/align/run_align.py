#!/usr/bin/env python3
"""Alignment unit test: captures of known delay and gain through tb_align, checked within tolerances."""
import argparse
import math
import os
import subprocess
import sys
from dataclasses import dataclass

import numpy as np

REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))

SAMPLES = 8192
SEARCH = 1024
PERIOD = 16384
BAND_EDGE = 0.1934
STIMULUS_EDGE = 0.98 * BAND_EDGE
FARROW_FLOOR_DB = -46.0
PROC_START = 32
APPLY_MARGIN = 18
EDGE_LAGS = (0, 63)
EDGE_MARGIN = 1.01             # the edge flag is checked where the largest |c(k)|^2 leads by 1%
ROUNDING_POWER = 1.0 / 3.0     # two roundings of 1/12 per component, two components
FULL_SCALE = 32767
MANT_LOW = 1 << 16
MANT_HIGH = 1 << 17

# Clocks of the search and gain phase, as the specification states them, with R the clocks
# from the clock that takes a request to beat 0
FILL_BEATS = 15
CORR_OVERHEAD = 36
REFINE_OVERHEAD = 25
GAIN_OVERHEAD = 53
APPLY_BEATS = 2 * APPLY_MARGIN + FILL_BEATS
APPLY_OVERHEAD = 14


@dataclass
class Case:
    name: str
    count: int = 1024
    tau: float = 0.0
    gain: complex = 0.5
    snr_db: float = math.inf
    ref_rms: float = 6000.0
    kind: str = "signal"
    gapless: bool = False
    abort: int = 0
    restart: bool = False
    latency: int = 3


def position_tolerance(snr_db):
    """Allowed error of lag*64 + frac, in 1/64 sample."""
    if snr_db >= 20.0:
        return 1
    if snr_db >= 10.0:
        return 2
    return 6


def gain_tolerance(case):
    noise = 10.0 ** (-case.snr_db / 20.0) if math.isfinite(case.snr_db) else 0.0
    quant = math.sqrt(ROUNDING_POWER) / (abs(case.gain) * case.ref_rms)
    return 2e-3 + 4.0 * (noise + quant) / math.sqrt(case.count)


def build_cases(rng):
    cases = []

    # Every integer lag, the fraction cycling through 0, 1/64, 1/2, 63/64 and a random one
    fractions = [0, 1, 32, 63, None]
    for lag in range(64):
        frac = fractions[lag % len(fractions)]
        if frac is None:
            frac = int(rng.integers(0, 64))
        gain = 0.5 * np.exp(2j * np.pi * rng.random())
        cases.append(Case(f"lag{lag}_frac{frac}", tau=lag + frac / 64.0, gain=gain,
                          latency=int(rng.integers(1, 6))))

    # Grid ends and the edges of the lag range
    cases.append(Case("lag0_frac0_exact", tau=0.0, gain=1.0))
    cases.append(Case("lag0_frac1", tau=1 / 64.0, gain=-0.7j))
    cases.append(Case("below_lag0", tau=-0.2, gain=0.9))
    cases.append(Case("lag63_frac32", tau=63.5, gain=0.6 + 0.3j))
    cases.append(Case("lag63_frac63", tau=63 + 63 / 64.0, gain=-0.5))
    cases.append(Case("offgrid", tau=float(rng.uniform(1.0, 62.0)), gain=0.8j))

    # Gains over the range, all quadrants; large gains drive a smaller reference
    for magnitude in (1 / 256.0, 1 / 16.0, 1.0, 2.0, 4.0):
        for phase in (0.0, 0.25, 0.5, 0.75, 0.125, float(rng.random())):
            gain = magnitude * np.exp(2j * np.pi * phase)
            rms = min(8000.0, 5000.0 / magnitude)
            tau = float(rng.integers(0, 64 * 64)) / 64.0
            cases.append(Case(f"gain{magnitude:g}_phase{phase:.3f}", tau=tau, gain=gain,
                              ref_rms=rms))

    # Noise
    for snr in (40.0, 20.0, 10.0, 0.0):
        tau = float(rng.integers(64, 63 * 64)) / 64.0
        cases.append(Case(f"snr{snr:g}", tau=tau, gain=0.4 - 0.2j, snr_db=snr))

    # Processed counts, the largest with the largest delay
    cases.append(Case("count8064_lag63", count=8064, tau=63 + 63 / 64.0, gain=0.5j, snr_db=40.0))
    cases.append(Case("count_random", count=int(rng.integers(1024, 8065)),
                      tau=float(rng.integers(0, 4096)) / 64.0, gain=0.3))

    # Low signal
    cases.append(Case("zero_observation", kind="zero_obs", tau=10.0))
    cases.append(Case("zero_reference", kind="zero_ref", tau=10.0))
    cases.append(Case("uncorrelated", kind="noise", tau=10.0))
    cases.append(Case("tiny_reference", tau=20.25, gain=1.0, ref_rms=24.0))

    # Control: timing without gaps, abort in a pass, a restart while waiting for apply
    cases.append(Case("gapless_r2", tau=17.5, gain=0.5, gapless=True, latency=1))
    cases.append(Case("gapless_r6_count8064", count=8064, tau=40.25, gain=0.5, gapless=True,
                      latency=5))
    cases.append(Case("abort_correlation", tau=30.125, gain=0.5, abort=700))
    cases.append(Case("abort_refinement", tau=5.75, gain=0.5, abort=7000))
    cases.append(Case("restart_in_wait", tau=12.375, gain=-0.25, restart=True))
    return cases


def band_limited(rng, rms):
    freq = np.fft.fftfreq(PERIOD)
    spectrum = (rng.normal(size=PERIOD) + 1j * rng.normal(size=PERIOD)) * \
        (np.abs(freq) <= STIMULUS_EDGE)
    signal = np.fft.ifft(spectrum)
    return signal * rms / np.sqrt(np.mean(np.abs(signal) ** 2)), freq


def quantize(values):
    re = np.clip(np.rint(values.real), -FULL_SCALE, FULL_SCALE).astype(np.int64)
    im = np.clip(np.rint(values.imag), -FULL_SCALE, FULL_SCALE).astype(np.int64)
    return re, im


def capture(rng, case):
    """Reference x and u, observation o (all integer pairs), and the ideal delayed observation."""
    reference, freq = band_limited(rng, case.ref_rms)
    delayed = np.fft.ifft(np.fft.fft(reference) * np.exp(-2j * np.pi * freq * case.tau))
    observed = case.gain * delayed
    if math.isfinite(case.snr_db):
        power = np.mean(np.abs(observed) ** 2)
        sigma = math.sqrt(power / 2.0) * 10.0 ** (-case.snr_db / 20.0)
        observed = observed + sigma * (rng.normal(size=PERIOD) + 1j * rng.normal(size=PERIOD))
    if case.kind == "zero_obs":
        observed = np.zeros(PERIOD, complex)
    elif case.kind == "zero_ref":
        reference = np.zeros(PERIOD, complex)
        observed, _ = band_limited(rng, 3000.0)
    elif case.kind == "noise":
        observed, _ = band_limited(rng, 3000.0)
    ideal = case.gain * reference
    actuator_in = rng.integers(-20000, 20000, (2, SAMPLES))
    u = quantize(reference[:SAMPLES])
    o = quantize(observed[:SAMPLES])
    return (actuator_in[0], actuator_in[1]), u, o, ideal[:SAMPLES]


def word16(value):
    return int(value) & 0xFFFF


def write_case(directory, index, case, x, u, o):
    with open(os.path.join(directory, f"case{index}_ref.hex"), "w") as out:
        for n in range(SAMPLES):
            out.write(f"{word16(u[1][n]):04x}{word16(u[0][n]):04x}"
                      f"{word16(x[1][n]):04x}{word16(x[0][n]):04x}\n")
    with open(os.path.join(directory, f"case{index}_obs.hex"), "w") as out:
        for n in range(SAMPLES):
            out.write(f"{word16(o[1][n]):04x}{word16(o[0][n]):04x}\n")
    with open(os.path.join(directory, f"case{index}_cfg.hex"), "w") as out:
        words = [case.count, int(case.gapless), case.abort, int(case.restart), case.latency, 0,
                 0, 0]
        out.write("".join(f"{w:08x}\n" for w in words))


def cgain(re, im, exponent):
    return complex(re, im) * 2.0 ** exponent


def normalized(re, im):
    return MANT_LOW <= max(abs(re), abs(im)) < MANT_HIGH


def spec_clocks(case, straddles):
    reader = case.latency + 1
    corr = 4 * (SEARCH + 15 + reader + CORR_OVERHEAD)
    refine = 6 * (SEARCH + FILL_BEATS + reader + REFINE_OVERHEAD) + straddles
    return corr + refine + case.count + FILL_BEATS + reader + GAIN_OVERHEAD


def search_lag(u, o):
    """Lag of the largest |c(k)|^2 and whether it leads the next largest by EDGE_MARGIN."""
    ref = u[0][PROC_START:PROC_START + SEARCH] + 1j * u[1][PROC_START:PROC_START + SEARCH]
    obs = o[0] + 1j * o[1]
    power = np.array([abs(np.sum(obs[PROC_START + k:PROC_START + k + SEARCH] * np.conj(ref))) ** 2
                      for k in range(64)])
    order = np.argsort(power)
    clear = power[order[-1]] > EDGE_MARGIN * power[order[-2]]
    return int(order[-1]), bool(clear)


def check_case(case, fields, ideal, search, apply_path, log):
    """Error messages of one case."""
    errors = []
    (lag, frac, g_re, g_im, g_exp, i_re, i_im, i_exp, no_peak, no_gain, clocks, apply_last,
     busy_tail, straddles, edge) = fields
    position = 64 * lag + frac

    # Edge flag from the integer lag of the search, where that lag is clear
    peak, clear = search
    if case.kind in ("zero_obs", "zero_ref"):
        if not edge:
            errors.append("no edge flag with all correlations zero")
    elif clear and edge != (peak in EDGE_LAGS):
        errors.append(f"edge flag {edge} with the correlation peak at lag {peak}")
    log.append(f"search peak {peak}{'' if clear else ' (close)'} edge {edge}")

    if case.kind in ("zero_obs", "zero_ref"):
        if (lag, frac, no_peak, no_gain) != (0, 0, 1, 1):
            errors.append(f"lag {lag} frac {frac} no_peak {no_peak} no_gain {no_gain}, "
                          "expected 0 0 1 1")
        if (g_re, g_im, g_exp) != (0, 0, 0) or (i_re, i_im, i_exp) != (131071, 0, 127):
            errors.append("zero gain or saturated inverse not as specified")
    elif case.kind == "noise":
        if no_peak or no_gain or not normalized(g_re, g_im) or not normalized(i_re, i_im):
            errors.append("uncorrelated capture gave a flag or an unnormalized gain")
    else:
        want = max(0, round(64.0 * case.tau))
        tolerance = position_tolerance(case.snr_db)
        if case.ref_rms < 100.0:
            tolerance = 2
        if abs(position - want) > tolerance:
            errors.append(f"position {lag}+{frac}/64, injected {case.tau * 64:.2f}/64, "
                          f"tolerance {tolerance}/64")
        if no_peak or no_gain:
            errors.append("low-signal flag on a live capture")
        if not normalized(g_re, g_im) or not normalized(i_re, i_im):
            errors.append("gain mantissa not normalized")
        tolerance = gain_tolerance(case)
        if case.tau < 0:
            tolerance += 0.02
        gain = cgain(g_re, g_im, g_exp)
        inverse = cgain(i_re, i_im, i_exp)
        gain_error = abs(gain / case.gain - 1.0)
        inverse_error = abs(inverse * case.gain - 1.0)
        if gain_error > tolerance or inverse_error > tolerance:
            errors.append(f"gain error {gain_error:.2e}, inverse {inverse_error:.2e}, "
                          f"tolerance {tolerance:.2e}")

        # Apply beats against the ideal delayed observation, where the delay was found
        if abs(position - 64.0 * case.tau) <= 0.5:
            data = np.loadtxt(apply_path, dtype=np.int64, ndmin=2)
            delayed = data[:, 0] + 1j * data[:, 1]
            target = ideal[PROC_START - APPLY_MARGIN:PROC_START + case.count + APPLY_MARGIN]
            power = np.mean(np.abs(target) ** 2)
            noise = 10.0 ** (-case.snr_db / 10.0) if math.isfinite(case.snr_db) else 0.0
            # a delay error of e samples costs (2 pi e)^2 times the mean of f^2 over the band
            offset = (position - 64.0 * case.tau) / 64.0
            mistiming = (2.0 * math.pi * offset) ** 2 * STIMULUS_EDGE ** 2 / 3.0
            limit = 10.0 * math.log10(10.0 ** (FARROW_FLOOR_DB / 10.0) +
                                      1.5 * (noise + ROUNDING_POWER / power + mistiming))
            nmse = 10.0 * math.log10(np.mean(np.abs(delayed - target) ** 2) / power)
            log.append(f"apply nmse {nmse:.1f} dB limit {limit:.1f} dB")
            if nmse > limit:
                errors.append(f"apply NMSE {nmse:.1f} dB above {limit:.1f} dB")

    # The last apply beat comes exactly at its clock without gaps and never earlier with them,
    # and busy falls in the clock after it
    want_apply = case.count + APPLY_BEATS + case.latency + 1 + APPLY_OVERHEAD
    if case.gapless:
        want = spec_clocks(case, straddles)
        if clocks != want:
            errors.append(f"{clocks} clocks from start to done, the specification gives {want}")
        if apply_last != want_apply:
            errors.append(f"last apply beat {apply_last} clocks after the pulse, the "
                          f"specification gives {want_apply}")
    elif apply_last < want_apply:
        errors.append(f"last apply beat {apply_last} clocks after the pulse, before the "
                      f"{want_apply} of a reader without gaps")
    if busy_tail != 0:
        errors.append(f"busy high {busy_tail} clocks after the last apply beat")
    log.append(f"clocks {clocks} apply {apply_last}")
    return errors


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", choices=("large", "small"), default="large")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build-dir", default="build", help="BUILD_DIR of the make run")
    parser.add_argument("--verbose", action="store_true")
    args = parser.parse_args()

    suffix = "_small" if args.build == "small" else ""
    unit_dir = os.path.join(REPO, args.build_dir, f"unit_align{suffix}")
    binary = os.path.join(unit_dir, "Vtb")
    directory = os.path.join(unit_dir, f"cases_seed{args.seed}")
    os.makedirs(directory, exist_ok=True)
    if not os.path.exists(binary):
        print(f"ERROR: {binary} missing, build it with make unit-align{suffix.replace('_', '-')}")
        return 1

    rng = np.random.default_rng(args.seed)
    cases = build_cases(rng)
    ideals = []
    searches = []
    for index, case in enumerate(cases):
        x, u, o, ideal = capture(rng, case)
        write_case(directory, index, case, x, u, o)
        ideals.append(ideal)
        searches.append(search_lag(u, o))

    run = subprocess.run([binary, f"+cases={directory}", f"+count={len(cases)}",
                          f"+verilator+seed+{args.seed}", "+verilator+rand+reset+2"],
                         capture_output=True, text=True, timeout=600)
    sys.stdout.write(run.stdout)
    sys.stderr.write(run.stderr)
    if run.returncode != 0:
        print(f"ERROR: tb_align exited with {run.returncode}")
        return 1

    results = {}
    with open(os.path.join(directory, "results.txt")) as source:
        for line in source:
            values = [int(v) for v in line.split()]
            results[values[0]] = values[1:]

    failures = 0
    for index, case in enumerate(cases):
        if index not in results:
            print(f"ERROR: case {index} ({case.name}) has no result")
            failures += 1
            continue
        log = []
        errors = check_case(case, results[index], ideals[index], searches[index],
                            os.path.join(directory, f"case{index}_apply.txt"), log)
        fields = results[index]
        if args.verbose or errors:
            print(f"case {index} {case.name}: lag {fields[0]} frac {fields[1]} "
                  f"injected {case.tau * 64:.2f}/64 " + " ".join(log))
        for error in errors:
            print(f"ERROR: case {index} ({case.name}): {error}")
        failures += bool(errors)

    print(f"align unit: {len(cases)} cases, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
