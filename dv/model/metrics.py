#!/usr/bin/env python3
"""Measures the stated targets from the model and from dumped DAC output.

Exit status: 0 when every figure is computed and meets its target, 1 when a
figure misses its target, 2 when a figure cannot be computed.
"""

import argparse
import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from lbg_model import chain, fixed, gmp, hb, stimulus  # noqa: E402
from lbg_model.params import BUILDS, CFR_STAGE_DELAY, REPO_ROOT  # noqa: E402

DEFAULT_CASES = REPO_ROOT / "build" / "cases"

# Targets of the requirements
RIPPLE_TARGET_DB = 0.01
REJECTION_TARGET_DB = 70.0
PAPR_TARGET_DB = 8.0
EVM_TARGET_PCT = 3.0
ACTUATOR_TARGET_DB = -60.0

PASSBAND_EDGE = 0.3867 / 2      # of the DPD rate
STOPBAND_EDGE = 0.6133 / 2
CCDF_LEVEL = 1e-4


class Unavailable(Exception):
    pass


def read_hex(path):
    if not path.exists():
        raise Unavailable(f"{path} is missing")
    words = [int(line, 16) for line in path.read_text().split()]
    return np.array(words, dtype=np.uint64)


def beats_to_samples(words, lanes):
    words = words.astype(np.int64) if lanes == 1 else words
    if lanes == 1:
        return fixed.unpack_iq(words)
    low = (words & np.uint64(0xFFFFFFFF)).astype(np.int64)
    high = (words >> np.uint64(32)).astype(np.int64)
    i0, q0 = fixed.unpack_iq(low)
    i1, q1 = fixed.unpack_iq(high)
    i = np.empty(2 * len(low), dtype=np.int64)
    q = np.empty_like(i)
    i[0::2], i[1::2] = i0, i1
    q[0::2], q[1::2] = q0, q1
    return i, q


def case_output(folder, name, build, dump_dir):
    """DUT output when the testbench dumped it, else the model's expected output.

    dump_dir is a root with one folder per build, "required" when a missing dump
    must fail, or None for the case folder.
    """
    required = dump_dir is not None
    dump = (Path(dump_dir) / build.name if required else folder) / f"out_{name}_0.hex"
    if dump.exists():
        source = "DUT"
        words = read_hex(dump)
    elif required:
        raise Unavailable(f"{dump} is missing")
    else:
        source = "model"
        words = read_hex(folder / f"dac_{name}_0.hex")
    i, q = beats_to_samples(words, build.lanes)
    return i + 1j * q, source


def case_input(folder, name):
    words = read_hex(folder / f"tx_{name}_0.hex").astype(np.int64)
    return fixed.unpack_iq(words)


def static_interpolator(coeffs):
    response = hb.impulse_response(coeffs)
    freqs = np.linspace(0, 0.5, 20001)
    spectrum = np.abs(np.fft.rfft(response, 2 * (len(freqs) - 1))) / 2
    gain_db = 20 * np.log10(np.maximum(spectrum, 1e-30))
    passband = gain_db[freqs <= PASSBAND_EDGE]
    stopband = gain_db[freqs >= STOPBAND_EDGE]
    return float(np.max(np.abs(passband))), float(-np.max(stopband))


def dynamic_interpolator(folder, build, dump_dir):
    meta = json.loads((folder / "case.json").read_text())
    output, source = case_output(folder, "tones", build, dump_dir)
    segment = meta["segment"]
    out_segment = 2 * segment
    amplitude = meta["amplitude"] * 32768
    ripple = 0.0
    rejection = np.inf
    # the second half of each output segment holds whole cycles of the tone at half the
    # input frequency, and the filter has settled on it there
    for index, tone_bin in enumerate(meta["bins"]):
        first = index * out_segment + segment
        window = output[first: first + segment]
        if len(window) < segment:
            raise Unavailable("tone output shorter than its sweep")
        spectrum = np.fft.fft(window) / segment
        tone_index = (tone_bin // 2) % segment
        image_index = (tone_bin // 2 + segment // 2) % segment
        gain = np.abs(spectrum[tone_index]) / amplitude
        image = np.abs(spectrum[image_index]) / amplitude
        ripple = max(ripple, abs(20 * np.log10(max(gain, 1e-30))))
        rejection = min(rejection, -20 * np.log10(max(image, 1e-30)))
    return float(ripple), float(rejection), source


def papr_db(signal):
    power = np.abs(signal) ** 2
    return float(10 * np.log10(np.quantile(power, 1 - CCDF_LEVEL) / np.mean(power)))


def cfr_figures(folder, build, coeffs, dump_dir):
    """PAPR at 1e-4 CCDF and demodulated in-band EVM of the OFDM symbols.

    The EVM compares the occupied subcarriers of every complete symbol with those
    of the same chain run with CFR disabled, which is the unclipped interpolated
    input at the same delay.
    """
    meta = json.loads((folder / "case.json").read_text())
    output, source = case_output(folder, "ofdm", build, dump_dir)
    x_i, x_q = case_input(folder, "ofdm")
    reference = chain.run(x_i, x_q, chain.ChainConfig(build=build.name, hb_coeffs=coeffs,
                                                      luts={0: gmp.identity_lut()},
                                                      commands=[]))
    ref = reference.c2[0] + 1j * reference.c2[1]
    carrier = stimulus.CARRIERS[build.name]
    delay = len(coeffs) + 2 * CFR_STAGE_DELAY[build.name]
    fft = 2 * carrier.fft_size
    cp = 2 * carrier.cp_length
    symbol = fft + cp
    bins = np.arange(-carrier.subcarriers // 2, carrier.subcarriers // 2) % fft

    error = 0.0
    power = 0.0
    used = 0
    for index in range(meta["symbols"]):
        first = delay + index * symbol + cp
        if first < meta["start"] or first + fft > len(output):
            continue
        got = np.fft.fft(output[first: first + fft])[bins]
        want = np.fft.fft(ref[first: first + fft])[bins]
        error += np.sum(np.abs(got - want) ** 2)
        power += np.sum(np.abs(want) ** 2)
        used += 1
    if used == 0 or power == 0:
        raise Unavailable("no complete OFDM symbol in the output")
    steady = output[max(delay, meta["start"]):]
    evm = 100 * np.sqrt(error / power)
    return papr_db(steady), papr_db(ref[delay:]), float(evm), used, source


def actuator_error(seed=11, levels=np.arange(-32.0, -11.0, 2.0)):
    """Fixed-point actuator against the float64 GMP across a 20 dB input range (model level)."""
    rng = np.random.default_rng(seed)
    lut = stimulus.pa_inverse_lut(rng)
    signal, _, _ = stimulus.ofdm(stimulus.CARRIERS["small"], 4, seed)
    worst = -np.inf
    for level in levels:
        x_i, x_q = stimulus.quantize(signal, level)
        fixed_i, fixed_q, _ = gmp.actuate(x_i, x_q, [lut], np.zeros(len(x_i), dtype=np.int64))
        reference = gmp.actuate_float(x_i + 1j * x_q, lut)
        error = (fixed_i + 1j * fixed_q) - reference
        ratio = 10 * np.log10(np.mean(np.abs(error) ** 2) / np.mean(np.abs(reference) ** 2))
        worst = max(worst, ratio)
    return float(worst), float(levels[0]), float(levels[-1])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cases", default=str(DEFAULT_CASES), help="root of build/cases")
    parser.add_argument("--dump-dir",
                        help="root of the DUT dumps, DIR/<build>/out_*.hex, which must then exist"
                        " (default: the case folder, falling back to the model output)")
    parser.add_argument("--build", choices=sorted(BUILDS), action="append")
    parser.add_argument("--no-model", action="store_true",
                        help="skip the figures that need no case (static interpolator, actuator)")
    parser.add_argument("--no-cases", action="store_true", help="skip the per-build figures")
    args = parser.parse_args()

    rows = []
    status = 0

    def add(name, build, figure, target, source, ok):
        nonlocal status
        rows.append((name, build, figure, target, source, "met" if ok else "MISS"))
        if not ok:
            status = max(status, 1)

    def unavailable(name, build, reason):
        nonlocal status
        rows.append((name, build, "n/a", "", "", f"NOT COMPUTED: {reason}"))
        status = 2

    try:
        coeffs = hb.coefficients_from_spec()
    except (ValueError, OSError) as failure:
        coeffs = None
        unavailable("interpolator coefficients", "both", str(failure))

    if coeffs is not None and not args.no_model:
        ripple, rejection = static_interpolator(coeffs)
        add("interpolator ripple (static)", "both", f"{ripple:.4f} dB",
            f"<= {RIPPLE_TARGET_DB} dB", "coefficients", ripple <= RIPPLE_TARGET_DB)
        add("interpolator rejection (static)", "both", f"{rejection:.1f} dB",
            f">= {REJECTION_TARGET_DB} dB", "coefficients", rejection >= REJECTION_TARGET_DB)

    if not args.no_model:
        worst, low, high = actuator_error()
        add(f"actuator error, {low:.0f} to {high:.0f} dBFS rms", "both", f"{worst:.1f} dB",
            f"<= {ACTUATOR_TARGET_DB} dB", "model", worst <= ACTUATOR_TARGET_DB)

    for build_name in [] if args.no_cases else args.build or sorted(BUILDS):
        build = BUILDS[build_name]
        root = Path(args.cases) / build_name
        if coeffs is None:
            unavailable("interpolator and CFR", build_name, "no coefficients")
            continue
        try:
            ripple, rejection, source = dynamic_interpolator(root / "hb_tones", build,
                                                             args.dump_dir)
            add("interpolator ripple (tones)", build_name, f"{ripple:.4f} dB",
                f"<= {RIPPLE_TARGET_DB} dB", source, ripple <= RIPPLE_TARGET_DB)
            add("interpolator rejection (tones)", build_name, f"{rejection:.1f} dB",
                f">= {REJECTION_TARGET_DB} dB", source, rejection >= REJECTION_TARGET_DB)
        except (Unavailable, OSError, KeyError) as failure:
            unavailable("interpolator (tones)", build_name, str(failure))
        try:
            papr, papr_in, evm, symbols, source = cfr_figures(root / "cfr_ofdm", build, coeffs,
                                                              args.dump_dir)
            add(f"CFR PAPR at 1e-4 (unclipped {papr_in:.2f} dB)", build_name, f"{papr:.2f} dB",
                f"<= {PAPR_TARGET_DB} dB", source, papr <= PAPR_TARGET_DB)
            add(f"CFR EVM, {symbols} symbols demodulated vs unclipped", build_name, f"{evm:.2f} %",
                f"<= {EVM_TARGET_PCT} %", source, evm <= EVM_TARGET_PCT)
        except (Unavailable, OSError, KeyError) as failure:
            unavailable("CFR", build_name, str(failure))

    widths = [max(len(str(row[k])) for row in rows + [HEADER]) for k in range(len(HEADER))]
    for row in [HEADER] + rows:
        print("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip())
    return status


HEADER = ("figure", "build", "value", "target", "from", "result")

if __name__ == "__main__":
    sys.exit(main())
