#!/usr/bin/env python3
"""Designs the cubic Farrow fractional delay and writes lbg_farrow_coeffs_pkg.sv.

The 16 tap weights are cubic polynomials in the delay mu. The 64 polynomial coefficients are a
weighted least-squares fit to the ideal delay exp(j*2*pi*F*mu) over the 64 delays of the grid,
with the occupied band weighted 10 and the adjacent channel up to 0.40 of the DPD rate weighted
1, constrained so that mu = 0 is the identity and mu = 1 the one-sample shift. A coefficient
that leaves the Q2.16 range is held at its limit and the rest are fitted again. Each phase
filter is then scaled so that its in-phase gain over the band is one, because the delay search
compares correlation powers of neighbouring phases, and a gain step of 50 ppm between phases
outweighs the power lost to a 1/64-sample error.
"""
import argparse
import sys
from pathlib import Path

import numpy as np

TAPS = 16
CENTRE = 7                      # tap t weighs o(m - CENTRE + t)
ORDERS = 4
PHASES = 64
COEFF_WIDTH = 18
COEFF_FRAC = 16
GAIN_WIDTH = 18
GAIN_FRAC = 17
BAND_EDGE = 0.1934              # of the DPD rate
FIT_EDGE = 0.40
BAND_WEIGHT = 10.0
FIT_GRID = 1601                 # points over the occupied band, the same density beyond it
GAIN_GRID = 2001
MEASURE_GRID = 8001
PEAK_EDGE = 0.30
PEAK_GRID = 6001                # points over 0 to PEAK_EDGE; |E(-F)| = |E(F)| for real taps
OFFSETS = np.arange(TAPS) - CENTRE
# Limits at every delay: band-averaged error over the occupied band, error up to PEAK_EDGE
MSE_LIMIT_DB = -46.0
PEAK_LIMIT_DB = -40.0

COEFF_MAX = (1 << (COEFF_WIDTH - 1)) - 1
COEFF_MIN = -(1 << (COEFF_WIDTH - 1))
PACKAGE = Path(__file__).with_name("lbg_farrow_coeffs_pkg.sv")


def fit_grid():
    inner = np.linspace(-BAND_EDGE, BAND_EDGE, FIT_GRID)
    step = inner[1] - inner[0]
    outer = np.arange(BAND_EDGE + step, FIT_EDGE + step / 2, step)
    freq = np.concatenate([inner, outer, -outer])
    weight = np.concatenate([np.full(inner.size, BAND_WEIGHT), np.ones(2 * outer.size)])
    return freq, weight


def fit():
    """Constrained weighted least-squares coefficients, float, indexed [p][t]."""
    freq, weight = fit_grid()
    root = np.sqrt(weight)
    basis = np.exp(2j * np.pi * np.outer(freq, OFFSETS)) * root[:, None]
    rows = []
    targets = []
    for phase in range(PHASES):
        mu = phase / PHASES
        rows.append(np.hstack([basis * mu ** p for p in range(ORDERS)]))
        targets.append(root * np.exp(2j * np.pi * freq * mu))
    design = np.vstack(rows)
    target = np.concatenate(targets)
    design = np.vstack([design.real, design.imag])
    target = np.concatenate([target.real, target.imag])
    normal = design.T @ design
    moment = design.T @ target

    # h(0) is the identity and h(1) the one-sample shift
    unknowns = ORDERS * TAPS
    constraints = []
    bounds = []
    for t in range(TAPS):
        row = np.zeros(unknowns)
        row[t] = 1.0
        constraints.append(row)
        bounds.append(1.0 if t == CENTRE else 0.0)
        row = np.zeros(unknowns)
        row[t::TAPS] = 1.0
        constraints.append(row)
        bounds.append(1.0 if t == CENTRE + 1 else 0.0)

    # Coefficients beyond the Q2.16 range are held at the limit they cross
    scale = float(1 << COEFF_FRAC)
    held = {}
    while True:
        rows = constraints + [np.eye(unknowns)[index] for index in held]
        values = bounds + list(held.values())
        matrix = np.array(rows)
        count = len(values)
        kkt = np.block([[normal, matrix.T], [matrix, np.zeros((count, count))]])
        solution = np.linalg.solve(kkt, np.concatenate([moment, values]))[:unknowns]
        outside = {index: (COEFF_MIN if value < 0 else COEFF_MAX) / scale
                   for index, value in enumerate(solution)
                   if index not in held and not COEFF_MIN <= value * scale <= COEFF_MAX}
        if not outside:
            return solution.reshape(ORDERS, TAPS)
        held.update(outside)


def quantize(poly):
    """Q2.16 coefficients; the cubic term absorbs the rounding so that h(1) stays exact."""
    coeffs = np.clip(np.round(poly * (1 << COEFF_FRAC)), COEFF_MIN, COEFF_MAX).astype(np.int64)
    shift = np.zeros(TAPS, dtype=np.int64)
    shift[CENTRE + 1] = 1 << COEFF_FRAC
    coeffs[ORDERS - 1] = shift - coeffs[:ORDERS - 1].sum(axis=0)
    return coeffs


def polynomial_taps(coeffs):
    """H[f][t] = sum_p C[p][t] * f^p * 64^(3-p), exact integers of scale 2^34."""
    return [[sum(int(coeffs[p][t]) * phase ** p * PHASES ** (ORDERS - 1 - p)
                 for p in range(ORDERS)) for t in range(TAPS)] for phase in range(PHASES)]


def phase_gains(coeffs):
    """K[f] = round(2^17 / g(f)), g the band-averaged in-phase gain of the polynomial filter."""
    scale = float(1 << (COEFF_FRAC + 3 * 6))
    freq = np.linspace(-BAND_EDGE, BAND_EDGE, GAIN_GRID)
    basis = np.exp(2j * np.pi * np.outer(freq, OFFSETS))
    gains = []
    for phase, row in enumerate(polynomial_taps(coeffs)):
        response = basis @ (np.array(row, dtype=float) / scale)
        in_phase = np.mean(response * np.exp(-2j * np.pi * freq * phase / PHASES)).real
        gains.append(int(np.round((1 << GAIN_FRAC) / in_phase)))
    return np.array(gains, dtype=np.int64)


def phase_taps(coeffs, gains):
    """h[f][t] = floor((H[f][t] * K[f] + 2^34) / 2^35), exact integers."""
    shift = 3 * 6 + GAIN_FRAC
    taps = []
    for phase, row in enumerate(polynomial_taps(coeffs)):
        taps.append([(total * int(gains[phase]) + (1 << (shift - 1))) >> shift for total in row])
    return np.array(taps, dtype=np.int64)


def error_db(taps, freq, phase):
    error = np.exp(2j * np.pi * np.outer(freq, OFFSETS)) @ taps - \
        np.exp(2j * np.pi * freq * phase / PHASES)
    return 10.0 * np.log10(np.maximum(np.abs(error) ** 2, 1e-30))


def errors(taps):
    """Per phase: band-averaged error, peak error up to PEAK_EDGE and error at FIT_EDGE, in dB."""
    band = np.linspace(-BAND_EDGE, BAND_EDGE, MEASURE_GRID)
    low = np.linspace(0.0, PEAK_EDGE, PEAK_GRID)
    mean_db = []
    peak_db = []
    edge_db = []
    for phase in range(PHASES):
        power = 10.0 ** (error_db(taps[phase], band, phase) / 10.0)
        mean_db.append(10.0 * np.log10(max(power.mean(), 1e-30)))
        peak_db.append(error_db(taps[phase], low, phase).max())
        edge_db.append(error_db(taps[phase], np.array([FIT_EDGE]), phase)[0])
    return np.array(mean_db), np.array(peak_db), np.array(edge_db)


def literal(value):
    return f"18'sd{value}" if value >= 0 else f"-18'sd{-value}"


def table_row(values):
    """One row of taps, highest tap first, one value a line as Verible lays it out."""
    body = ",\n".join(f"      {literal(int(v))}" for v in reversed(values))
    return f"    {{\n{body}\n    }}"


def package_text(coeffs, gains, taps):
    lines = [
        "// Generated by rtl/adapt/gen_farrow_coeffs.py, do not edit",
        "package lbg_farrow_coeffs_pkg;",
        "",
        f"  localparam int unsigned FarrowTaps = {TAPS};",
        f"  localparam int unsigned FarrowCentre = {CENTRE};",
        f"  localparam int unsigned FarrowOrders = {ORDERS};",
        f"  localparam int unsigned FarrowPhases = {PHASES};",
        f"  localparam int unsigned FarrowCoeffWidth = {COEFF_WIDTH};",
        f"  localparam int unsigned FarrowCoeffFrac = {COEFF_FRAC};",
        f"  localparam int unsigned FarrowGainWidth = {GAIN_WIDTH};",
        f"  localparam int unsigned FarrowGainFrac = {GAIN_FRAC};",
        "",
        f"  // Polynomial coefficients C[p][t] in Q2.16, tap t weighs o(m - {CENTRE} + t)",
        "  localparam logic [FarrowOrders-1:0][FarrowTaps-1:0][FarrowCoeffWidth-1:0] FarrowPoly = {",
    ]
    lines.append(",\n".join(table_row(coeffs[p]) for p in reversed(range(ORDERS))))
    lines += [
        "  };",
        "",
        "  // In-phase gain corrections K[f] in Q1.17",
        "  localparam logic [FarrowPhases-1:0][FarrowGainWidth-1:0] FarrowPhaseGain = {",
    ]
    lines.append(",\n".join(f"    18'd{int(v)}" for v in reversed(gains)))
    lines += [
        "  };",
        "",
        "  // Phase taps h[f][t] in Q2.16 for a delay of f/64 sample",
        "  localparam logic [FarrowPhases-1:0][FarrowTaps-1:0][FarrowCoeffWidth-1:0] "
        "FarrowPhaseTaps = {",
    ]
    lines.append(",\n".join(table_row(taps[phase]) for phase in reversed(range(PHASES))))
    lines += ["  };", "", "endpackage", ""]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--check", action="store_true",
                        help="compare with the committed package and measure the error")
    args = parser.parse_args()

    coeffs = quantize(fit())
    if np.any(coeffs > COEFF_MAX) or np.any(coeffs < COEFF_MIN):
        print("ERROR: a polynomial coefficient does not fit 18 bits")
        return 1
    gains = phase_gains(coeffs)
    if np.any(gains >= 1 << GAIN_WIDTH) or gains[0] != 1 << GAIN_FRAC:
        print("ERROR: a phase gain does not fit 18 bits or phase 0 is not exact")
        return 1
    taps = phase_taps(coeffs, gains)
    if np.any(taps > COEFF_MAX) or np.any(taps < COEFF_MIN):
        print("ERROR: a phase tap does not fit 18 bits")
        return 1
    text = package_text(coeffs, gains, taps)

    if not args.check:
        PACKAGE.write_text(text)
        print(f"wrote {PACKAGE}")
        return 0

    failed = False
    if not PACKAGE.exists() or PACKAGE.read_text() != text:
        print(f"ERROR: {PACKAGE.name} differs from the design, rerun the generator")
        failed = True
    identity = np.zeros(TAPS, dtype=np.int64)
    identity[CENTRE] = 1 << COEFF_FRAC
    if list(taps[0]) != list(identity):
        print("ERROR: phase 0 is not the identity")
        failed = True

    mean_db, peak_db, edge_db = errors(taps / float(1 << COEFF_FRAC))
    print(f"phase  band-averaged error (dB)  peak error to {PEAK_EDGE:.2f} (dB)  "
          f"error at {FIT_EDGE:.2f} (dB)")
    for phase in range(PHASES):
        print(f"{phase:5d}  {mean_db[phase]:24.2f}  {peak_db[phase]:24.2f}  "
              f"{edge_db[phase]:17.2f}")
    worst = int(np.argmax(mean_db[1:])) + 1
    print(f"worst band-averaged error {mean_db[worst]:.2f} dB at delay {worst}/64, "
          f"limit {MSE_LIMIT_DB:.1f} dB")
    worst = int(np.argmax(peak_db))
    print(f"worst error up to {PEAK_EDGE:.2f} {peak_db[worst]:.2f} dB at delay {worst}/64, "
          f"limit {PEAK_LIMIT_DB:.1f} dB")
    worst = int(np.argmax(edge_db))
    print(f"worst error at {FIT_EDGE:.2f} {edge_db[worst]:.2f} dB at delay {worst}/64, "
          "no limit")
    if mean_db.max() > MSE_LIMIT_DB:
        print(f"ERROR: band-averaged error above {MSE_LIMIT_DB:.1f} dB")
        failed = True
    if peak_db.max() > PEAK_LIMIT_DB:
        print(f"ERROR: error up to {PEAK_EDGE:.2f} of the rate above {PEAK_LIMIT_DB:.1f} dB")
        failed = True
    if failed:
        return 1
    print("farrow coefficients: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
