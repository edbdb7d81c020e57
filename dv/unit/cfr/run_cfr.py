#!/usr/bin/env python3
"""Builds and runs the lbg_cfr unit testbench and compares it with the reference model."""

import argparse
import os
import subprocess
import sys

import numpy as np

import cfr_ref

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
CFR_LATENCY = 78
STAGE_LATENCY = 39
OCCUPIED = 0.39


def build(name):
    """The binary of `make unit-cfr` or `make unit-cfr-small`, built when missing."""
    target = "unit-cfr-small" if name == "small" else "unit-cfr"
    binary = os.path.join(ROOT, "build", target.replace("-", "_"), "Vtb")
    if not os.path.exists(binary):
        subprocess.run(["make", "-s", target], cwd=ROOT, check=True, stdout=subprocess.DEVNULL)
    return binary, 1 if name == "small" else 2


def ofdm(count, rng, rms, occupied=OCCUPIED, fft=1024):
    """OFDM-like signal at the DPD rate with the given occupied fraction of the rate."""
    used = int(occupied * fft / 2)
    bins = np.r_[1:used + 1, fft - used:fft]
    symbols = []
    total = 0
    while total < count:
        spectrum = np.zeros(fft, complex)
        levels = np.array([-3, -1, 1, 3])
        qam = rng.choice(levels, len(bins)) + 1j * rng.choice(levels, len(bins))
        spectrum[bins] = qam
        symbol = np.fft.ifft(spectrum)
        symbols.append(np.r_[symbol[-fft // 8:], symbol])
        total += fft + fft // 8
    signal = np.concatenate(symbols)[:count]
    return signal * rms / np.sqrt(np.mean(np.abs(signal) ** 2))


def make_pulse(occupied=OCCUPIED, complex_taps=False, rng=None):
    t = np.arange(cfr_ref.PULSE_TAPS) - cfr_ref.PULSE_CENTRE
    shape = np.sinc(occupied * t) * np.kaiser(cfr_ref.PULSE_TAPS, 6.0)
    taps = np.round(shape * 32767).astype(int)
    pulse = [(int(v), 0) for v in taps]
    if complex_taps:
        pulse = [(int(np.clip(i + rng.integers(-600, 600), -32768, 32767)),
                  int(rng.integers(-900, 900))) for i, _ in pulse]
        pulse[cfr_ref.PULSE_CENTRE] = (32767, 0)
    return pulse


def to_word(i, q):
    return ((q & 0xFFFF) << 16) | (i & 0xFFFF)


def from_word(word):
    i = word & 0xFFFF
    q = (word >> 16) & 0xFFFF
    return (i - 65536 if i >= 32768 else i, q - 65536 if q >= 32768 else q)


def split_beat(text, lanes):
    word = int(text, 16)
    return [from_word((word >> (32 * l)) & 0xFFFFFFFF) for l in range(lanes)]


def parse_log(path, lanes):
    inputs, outputs, drops, changes, clears, tb_errors = [], [], [], [], [], None
    with open(path) as handle:
        for line in handle:
            kind, *rest = line.split()
            if kind == "I":
                inputs.append((int(rest[0]), split_beat(rest[1], lanes)))
            elif kind == "O":
                outputs.append((int(rest[0]), split_beat(rest[1], lanes)))
            elif kind == "D":
                drops.append((int(rest[0]), int(rest[1]), int(rest[2])))
            elif kind == "C":
                changes.append((int(rest[0]), int(rest[1]), int(rest[2]), int(rest[3])))
            elif kind == "X":
                clears.append(int(rest[0]))
            elif kind == "E":
                tb_errors = int(rest[1])
    return inputs, outputs, drops, changes, clears, tb_errors


def config_at(changes, cycle):
    value = (0, 0x7FFF, 0x7FFF)
    for when, enable, t0, t1 in changes:
        if when > cycle:
            break
        value = (enable, t0, t1)
    return value


def model_chain(beats, cycles, changes, pulse, lanes):
    """Both stages over one run, each taking its configuration on the clock of its input beat."""
    samples = [s for beat in beats for s in beat]
    drops = []
    peaks = []
    for stage in range(2):
        offset = STAGE_LATENCY * stage
        enables, thresholds = [], []
        for cycle in cycles:
            enable, t0, t1 = config_at(changes, cycle + offset)
            enables.append(bool((enable >> stage) & 1))
            thresholds.append(t0 if stage == 0 else t1)
        samples, dropped, found = cfr_ref.run_stage(samples, enables, thresholds, pulse, lanes)
        drops.append(dropped)
        peaks.append(len(found))
    return samples, drops, peaks


def papr_db(signal, probability=1e-4):
    power = np.abs(signal) ** 2
    level = np.quantile(power, 1 - probability)
    return 10 * np.log10(level / np.mean(power))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="large", choices=["large", "small"])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--samples", type=int, default=20000)
    parser.add_argument("--gap", type=int, default=30)
    parser.add_argument("--change", type=int, default=0)
    parser.add_argument("--clear-at", type=int, default=0)
    parser.add_argument("--rms", type=float, default=4000.0)
    parser.add_argument("--papr", type=float, default=7.3, help="threshold over rms in dB")
    parser.add_argument("--bursts", type=int, default=40)
    parser.add_argument("--complex-pulse", action="store_true")
    parser.add_argument("--measure", action="store_true")
    args = parser.parse_args()

    work = os.path.join(ROOT, "build", "cfr", args.build)
    os.makedirs(work, exist_ok=True)
    binary, lanes = build(args.build)
    rng = np.random.default_rng(args.seed)
    count = args.samples - args.samples % lanes

    # Stimulus with bursts of large peaks that exhaust the CPGs
    signal = ofdm(count, rng, args.rms)
    for _ in range(args.bursts):
        at = int(rng.integers(0, count - 64))
        for k in range(int(rng.integers(3, 12))):
            position = at + int(rng.integers(0, 64))
            signal[position] += rng.uniform(0.5, 1.2) * 32767 * np.exp(2j * np.pi * rng.random())
    data_i = np.clip(np.round(signal.real), -32768, 32767).astype(int)
    data_q = np.clip(np.round(signal.imag), -32768, 32767).astype(int)
    pulse = make_pulse(complex_taps=args.complex_pulse, rng=rng)
    threshold = int(round(args.rms * 10 ** (args.papr / 20)))

    tag = "%d_%d" % (args.seed, os.getpid())
    input_file = os.path.join(work, "input_%s.hex" % tag)
    pulse_file = os.path.join(work, "pulse_%s.hex" % tag)
    log_file = os.path.join(work, "log_%s.txt" % tag)
    with open(input_file, "w") as handle:
        for i, q in zip(data_i, data_q):
            handle.write("%08x\n" % to_word(int(i), int(q)))
    with open(pulse_file, "w") as handle:
        for i, q in pulse + [(0x1234, 0x5678)]:
            handle.write("%08x\n" % to_word(i, q))

    cmd = [binary, "+input=" + input_file, "+pulse=" + pulse_file, "+log=" + log_file,
           "+samples=%d" % count, "+seed=%d" % args.seed, "+gap=%d" % args.gap,
           "+change=%d" % args.change, "+clear_at=%d" % args.clear_at,
           "+t0=%d" % threshold, "+t1=%d" % threshold, "+enable=3",
           "+verilator+seed+%d" % args.seed, "+verilator+rand+reset+2"]
    result = subprocess.run(cmd, capture_output=True, text=True, timeout=1200)
    sys.stdout.write(result.stdout)
    if result.returncode != 0:
        sys.stdout.write(result.stderr)
        print("FAIL: simulation exited with %d" % result.returncode)
        return 1

    inputs, outputs, drops, changes, clears, tb_errors = parse_log(log_file, lanes)
    failures = 0 if tb_errors == 0 else 1
    if tb_errors is None:
        print("FAIL: simulation log incomplete")
        return 1

    # Split the run at clears, each run starts from zero history
    runs = [[]]
    clear_iter = iter(clears + [None])
    next_clear = next(clear_iter)
    for cycle, beat in inputs:
        while next_clear is not None and cycle > next_clear:
            runs.append([])
            next_clear = next(clear_iter)
        runs[-1].append((cycle, beat))

    expected = []
    total_drops = [0, 0]
    total_peaks = [0, 0]
    expected_cycles = []
    cleared_cycles = set()
    for run in runs:
        if not run:
            continue
        beats = [beat for _, beat in run]
        cycles = [cycle for cycle, _ in run]
        out, dropped, peaks = model_chain(beats, cycles, changes, pulse, lanes)
        for k, cycle in enumerate(cycles):
            expected.append(out[lanes * k:lanes * k + lanes])
            expected_cycles.append(cycle + CFR_LATENCY)
        total_drops = [a + b for a, b in zip(total_drops, dropped)]
        total_peaks = [a + b for a, b in zip(total_peaks, peaks)]

    # Beats caught by a clear inside the pipeline never come out
    for clear in clears:
        for cycle, _ in inputs:
            if clear - CFR_LATENCY < cycle <= clear:
                cleared_cycles.add(cycle + CFR_LATENCY)
    kept = [(e, c) for e, c in zip(expected, expected_cycles) if c not in cleared_cycles]

    if len(outputs) != len(kept):
        print("FAIL: %d output beats, expected %d" % (len(outputs), len(kept)))
        failures += 1
    mismatches = 0
    for index, ((cycle, beat), (want, want_cycle)) in enumerate(zip(outputs, kept)):
        if beat != want or cycle != want_cycle:
            if mismatches < 10:
                print("MISMATCH beat %d: cycle %d data %s, expected cycle %d data %s"
                      % (index, cycle, beat, want_cycle, want))
            mismatches += 1
    if mismatches:
        print("FAIL: %d of %d output beats differ" % (mismatches, len(kept)))
        failures += 1
    seen_drops = [sum(d[1] for d in drops), sum(d[2] for d in drops)]
    if not clears and seen_drops != total_drops:
        print("FAIL: drop counts %s, expected %s" % (seen_drops, total_drops))
        failures += 1
    print("beats %d, peaks taken %s, dropped %s (seen %s)"
          % (len(kept), total_peaks, total_drops, seen_drops))

    if args.measure:
        out = np.array([complex(i, q) for beat in [b for _, b in outputs] for i, q in beat])
        delay = 2 * cfr_ref.build_constants(lanes)[1]
        settle = delay + 200
        reference = (data_i + 1j * data_q)[settle - delay:len(out) - delay]
        clipped = out[settle:]
        error = clipped - reference
        evm = np.sqrt(np.mean(np.abs(error) ** 2) / np.mean(np.abs(reference) ** 2))
        print("PAPR at 1e-4: input %.2f dB, output %.2f dB, EVM %.2f %%"
              % (papr_db(reference), papr_db(clipped), 100 * evm))

    print("PASS" if failures == 0 else "FAIL")
    return 0 if failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
