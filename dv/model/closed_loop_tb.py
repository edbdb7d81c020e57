#!/usr/bin/env python3
"""Closed loop of the design on the testbench plant, calibrated and scheduled by the testbench
firmware, measured on the far-field combiner's main lobe.

Exit status: 0 when every beam meets both targets after its last iteration, 1 when a target
is missed, 2 when the run could not complete.
"""

import argparse
import re
import subprocess
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import closed_loop  # noqa: E402
from closed_loop import (CAP_SETTLE, CFR_EDGE, ITERATION_LIMIT, RMS_DBFS,  # noqa: E402
                         TARGET_ACLR_DB, TARGET_NMSE_DB, aclr_db, spectrum)
from gen_cases import CAPTURE_IRQS, enable_and_commit  # noqa: E402
from lbg_model import adapt, adapt_ctrl, chain, fixed, fp32, gmp, hb, plant  # noqa: E402
from lbg_model import regmap, stimulus  # noqa: E402
from lbg_model.beam import Command  # noqa: E402
from lbg_model.casefile import Case  # noqa: E402
from lbg_model.params import BUILDS, REPO_ROOT  # noqa: E402

# Trial judgment over TRIAL_CAPTURES captures, one per port: no NMSE margin, and the
# adjacent-channel power may rise by 43/256 of a log2 step (0.5 dB) a capture on average
TRIAL_CAPTURES = 4
TRIAL_MARGIN_Q88 = 0
TRIAL_ACP_TOLERANCE_Q88 = 43
LOOP_TRIAL_CAPTURES = adapt.ADAPT_BASE + 0x074
LOOP_IRQS = sum(1 << bit for bit in (adapt_ctrl.IRQ_LOOP_ROLLBACK, adapt_ctrl.IRQ_LOOP_TIMEOUT,
                                     adapt_ctrl.IRQ_LOOP_PIVOT, adapt_ctrl.IRQ_LOOP_SATURATION,
                                     adapt_ctrl.IRQ_LOOP_TRIAL))
# ADC beats leave the plant this many clocks after their DAC handshake
ADC_DELAY = 24
# OFDM symbols of the transmit file, which the firmware feeds in a cycle
SYMBOLS = {"large": 8, "small": 16}
# Beam dwell of the schedule in samples, long enough for a capture's two windows
DWELL = 12288
# Samples the firmware keeps on either side of a measured dwell for the filters
MEASURE_EDGE = 1024
# Two measured dwells of one set must agree this closely in ACLR
ACLR_AGREEMENT_DB = 0.1
# Dwell lengths of the ACLR study
STUDY_LENGTHS = (8192, 16384, 32768, 65536, 131072)
# Shorter dwells for the CI smoke run
SMOKE_DWELL = 10240
# Clock period in the testbench's time unit
CLOCK_PERIOD = 2034
CAPTURE_LINE = re.compile(
    r"fw loop chain (\d+) beam (\d+) capture (\d+) set (\d+) port (\d+) window (\d+) (\d+) "
    r"outcome (\S+) .* engine (\S+) (\S+) words")
MEASURE_LINE = re.compile(
    r"fw measure chain (\d+) beam (\d+) iteration (\d+) set (\d+) dwell (\d+) "
    r"range (\d+) (\d+)")
# Fixed-width line of a measurement file: plant sample index, re and im as IEEE 754 bits
MEASURE_WIDTH = 51
HEX_VALUE = np.full(256, 255, dtype=np.uint64)
HEX_VALUE[np.frombuffer(b"0123456789", dtype=np.uint8)] = np.arange(10, dtype=np.uint64)
HEX_VALUE[np.frombuffer(b"abcdef", dtype=np.uint8)] = np.arange(10, 16, dtype=np.uint64)


def shift_word(shifts):
    return sum(s << (4 * p) for p, s in enumerate(shifts))


def split_word(word):
    """(I, Q) of a register word, I in 15:0 and Q in 31:16."""
    i, q = fixed.unpack_iq(word)
    return int(i), int(q)


def targets(build, beams, one_beam=False):
    """(chain, beam) pairs: beams 0 to beams-1 on every chain of the build, or with one_beam
    only beam 0 on the even chains and beam 1, the tapered one, on the odd chains."""
    chains = range(BUILDS[build].chains)
    if one_beam:
        return [(c, c % 2) for c in chains]
    return [(c, b) for c in chains for b in range(beams)]


def period_spectrum(main_lobe, rate):
    """Power spectrum of exactly one period of the cyclic feed. The main lobe repeats with the
    feed while one set is on the air, so a rectangular window over one period leaks nothing and
    gives the same spectrum from whatever sample the period starts."""
    power = np.abs(np.fft.fft(main_lobe)) ** 2 / len(main_lobe)
    return np.fft.fftfreq(len(main_lobe), 1 / rate), power


def read_measurements(path):
    """Plant sample indices and main lobe of a measurement file."""
    raw = np.frombuffer(path.read_bytes(), dtype=np.uint8)

    # A file still being written ends in part of a line, which no range can need
    lines = raw[:raw.size - raw.size % MEASURE_WIDTH].reshape(-1, MEASURE_WIDTH)
    if np.any(lines[:, [16, 33]] != ord(" ")) or np.any(lines[:, 50] != ord("\n")):
        raise ValueError(f"{path} has a line of the wrong form")
    fields = []
    for first in (0, 17, 34):
        digits = HEX_VALUE[lines[:, first:first + 16]]
        if np.any(digits > 15):
            raise ValueError(f"{path} holds a field that is not hex")
        value = np.zeros(len(lines), dtype=np.uint64)
        for k in range(16):
            value = (value << np.uint64(4)) | digits[:, k]
        fields.append(value)
    lobe = fields[1].view(np.float64) + 1j * fields[2].view(np.float64)
    return fields[0].astype(np.int64), lobe


class Run:
    def __init__(self, args):
        self.args = args
        self.build = BUILDS[args.build]
        self.carrier = stimulus.CARRIERS[args.build]
        self.root = Path(args.out) / args.build
        self.targets = targets(args.build, args.beams, args.one_beam)[:1 if args.smoke else None]
        self.pulse = stimulus.cfr_pulse(CFR_EDGE)
        self.thresholds = tuple(closed_loop.threshold_code(db) for db in
                                closed_loop.CFR_THRESHOLD_DB)
        symbol = self.carrier.fft_size + self.carrier.cp_length
        signal, _, _ = stimulus.ofdm(self.carrier, SYMBOLS[args.build], seed=[args.seed, 0x7f])
        self.tx = stimulus.quantize(signal[:SYMBOLS[args.build] * symbol], RMS_DBFS)
        self.period = 2 * len(self.tx[0])
        self.x = self.actuator_input()

    def actuator_input(self):
        """x of three periods of the cyclic feed; from the second period on it repeats."""
        x_i, x_q = (np.tile(v, 3) for v in self.tx)
        config = chain.ChainConfig(build=self.args.build, hb_coeffs=hb.coefficients_from_spec(),
                                   pulse=self.pulse, cfr_threshold=self.thresholds,
                                   cfr_enable=(True, True), luts={0: gmp.identity_lut()},
                                   commands=[Command(1, 0)])
        c2 = chain.run(x_i, x_q, config).c2
        x = c2[0] + 1j * c2[1]
        self.periodic = np.array_equal(x[self.period:2 * self.period], x[2 * self.period:])
        return x

    def x_at(self, first, last):
        n = np.arange(first, last)
        folded = np.where(n < self.period, n, self.period + (n - self.period) % self.period)
        return self.x[folded]

    # The case

    def cases(self):
        """Case name, calibrated and adapted (chain, beam) pairs: one simulation for the build."""
        if self.args.smoke:
            return [("closed_loop_smoke", self.targets, self.targets)]
        return [("closed_loop", self.targets, self.targets)]

    def write_case(self, name, calibrated, adapted):
        args = self.args
        case = Case(name, self.build, f"closed loop on the plant, seed {args.seed}")
        peak = np.max(np.abs(self.x))
        shifts = closed_loop.Loop.shifts_for_peak(None, peak)
        x_rms = 32768 * 10 ** (RMS_DBFS / 20)
        diagonal = args.captures * args.count * (x_rms * 2 ** shifts[0]) ** 2
        chains = sorted({c for c, _ in calibrated})
        schedule = {c: list(range(args.beams)) if not args.smoke else [0, 1] for c in chains}
        for c in chains:
            for b in schedule[c]:
                case.load_lut(c, b, gmp.identity_lut())
            case.load_pulse(c, self.pulse)
            case.wr(regmap.chain_reg(c, regmap.CFR_THRESH0), self.thresholds[0])
            case.wr(regmap.chain_reg(c, regmap.CFR_THRESH1), self.thresholds[1])
            case.wr(regmap.chain_reg(c, regmap.CFR_CTRL), 3)
            case.wr(regmap.chain_reg(c, regmap.CAP_SETTLE), CAP_SETTLE)
            case.wr(regmap.chain_reg(c, regmap.CAP_DELAY), ADC_DELAY)
        case.wr(adapt.ADAPT_COUNT, args.count)
        case.wr(adapt.SOLVE_REGULARIZATION, fp32.from_double(args.regularization * diagonal))
        case.wr(adapt.SOLVE_REFINE, 2)
        case.wr(adapt.SOLVE_STEP, fp32.from_double(1.0))
        case.wr(adapt.ACCUM_SHIFT, shift_word(shifts))
        case.wr(adapt_ctrl.LOOP_CAPTURES, args.captures)
        case.wr(LOOP_TRIAL_CAPTURES, args.trial_captures)
        case.wr(adapt_ctrl.LOOP_MARGIN, TRIAL_MARGIN_Q88)
        case.wr(adapt_ctrl.LOOP_ACP_TOL, TRIAL_ACP_TOLERANCE_Q88)
        case.wr(regmap.IRQ_ENABLE, CAPTURE_IRQS | LOOP_IRQS)
        enable_and_commit(case, chains)
        case.hexfile("tx_ofdm.hex", fixed.pack_iq(*self.tx), 8)
        case.op(f"fw count {args.count}")
        case.op(f"fw measure {self.period}")
        for c in chains:
            case.op(f"plant {c} {args.seed} {ADC_DELAY}")
            case.op(f"plantsched {c}")
            case.op(f"dacfree {c} 1")
            case.op(f"fw settle {c} {CAP_SETTLE}")
            case.op(f"fw delay {c} {ADC_DELAY}")
        for c in chains:
            case.op(f"fw feed {c} tx_ofdm.hex")
            case.op(f"fw schedule {c} {args.dwell} {' '.join(map(str, schedule[c]))}")
        for c in chains:
            beams = [b for cc, b in calibrated if cc == c]
            case.op(f"fw calibrate {c} {' '.join(map(str, beams))}")
        case.op(f"fw adapt {args.iterations}{' dump' if args.smoke else ''} "
                + " ".join(f"{c}:{b}" for c, b in adapted))
        for c in chains:
            case.op(f"fw stop {c}")
        return case.write(Path(args.out))

    # Figures of the main lobe

    def dwell_figures(self, index, lobe, first, last):
        """NMSE against x and ACLR of the main lobe over DPD samples [first, last), less the
        edges kept for the decimation filter and the delay search."""
        wanted = np.arange(2 * first, 2 * last)
        position = np.searchsorted(index, wanted)
        if position[-1] >= len(index) or not np.array_equal(index[position], wanted):
            raise ValueError(f"the measurement file does not cover samples {first} to {last}")
        main_lobe = lobe[position]
        dpd = plant.decimate(main_lobe)
        _, _, error = plant.best_delay(self.x_at(first, last), dpd, margin=MEASURE_EDGE)
        inner = main_lobe[2 * MEASURE_EDGE:2 * (last - first - MEASURE_EDGE)]
        frequency, power = period_spectrum(inner, plant.OVERSAMPLE * self.build.dpd_rate)
        return 10 * np.log10(error), aclr_db(frequency, power, self.carrier, self.args.build)

    def measure(self, folder):
        log = (folder / "sim.log").read_text(errors="replace").splitlines()
        captures = []
        measured = []
        for line in log:
            found = CAPTURE_LINE.search(line)
            if found:
                c, b, n, s, p, first, last = (int(found.group(k)) for k in range(1, 8))
                captures.append(dict(chain=c, beam=b, number=n, set=s, port=p, first=first,
                                     outcome=found.group(8), nmse=float(found.group(9)),
                                     acp=float(found.group(10))))
                continue
            found = MEASURE_LINE.search(line)
            if found:
                c, b, i, s, d, first, last = (int(found.group(k)) for k in range(1, 8))
                measured.append(dict(chain=c, beam=b, iteration=i, set=s, dwell=d, first=first,
                                     last=last))
            elif "fw calibrate" in line:
                print("  " + line.split("] ", 1)[-1])
        records = {}
        for c in sorted({m["chain"] for m in measured}):
            records[c] = read_measurements(folder / f"measure_{c}.txt")
        passed = True
        incomplete = False
        summary = []
        for c, b in self.targets:
            mine = [e for e in captures if e["chain"] == c and e["beam"] == b]
            print(f"\nChain {c} beam {b}: {len(mine)} captures")
            print("  capture  set  port  outcome                   engine NMSE  engine ACP")
            for e in mine:
                print(f"  {e['number']:7d}  {e['set']:3d}  {e['port']:4d}  {e['outcome']:25s} "
                      f"{e['nmse']:11.2f}  {e['acp']:10.2f}")
            rows = []
            print("  iteration  set  dwell  first sample  ML NMSE    ACLR")
            for m in (m for m in measured if m["chain"] == c and m["beam"] == b):
                try:
                    nmse, aclr = self.dwell_figures(*records[c], m["first"], m["last"])
                except ValueError as failure:
                    print(f"  {m['iteration']:9d}  {m['set']:3d}  {m['dwell']:5d}  "
                          f"{m['first']:12d}  ERROR: {failure}")
                    incomplete = True
                    continue
                rows.append((m["iteration"], m["set"], m["dwell"], nmse, aclr))
                print(f"  {m['iteration']:9d}  {m['set']:3d}  {m['dwell']:5d}  {m['first']:12d}  "
                      f"{nmse:7.2f}  {aclr:7.2f}")
            final = [r for r in rows if r[0] == self.args.iterations]
            if len(final) < 2:
                print(f"  ERROR: {len(final)} measured dwells after iteration "
                      f"{self.args.iterations}")
                incomplete = True
                continue
            _, final_set, _, nmse, aclr = final[0]
            agreement = abs(final[1][4] - final[0][4])
            met = nmse <= TARGET_NMSE_DB and aclr <= TARGET_ACLR_DB
            best = min(rows, key=lambda r: max(r[3] - TARGET_NMSE_DB, r[4] - TARGET_ACLR_DB))
            print(f"  set on air after {self.args.iterations} iterations: set {final_set}, NMSE "
                  f"{nmse:.2f} dB, ACLR {aclr:.2f} dBc: {'met' if met else 'MISSED'} (best "
                  f"after iteration {best[0]}: {best[3]:.2f} dB, {best[4]:.2f} dBc); second "
                  f"dwell {final[1][3]:.2f} dB, {final[1][4]:.2f} dBc, ACLR within "
                  f"{agreement:.3f} dB")
            if agreement > ACLR_AGREEMENT_DB:
                print(f"  ERROR: the two measured dwells differ by more than "
                      f"{ACLR_AGREEMENT_DB} dB")
                passed = False
            passed = passed and met
            summary.append((c, b, final_set, nmse, aclr))
        return (2 if incomplete else 0 if passed else 1), summary

    # CI smoke run: one iteration of one capture, and the trial decision against the model

    def smoke(self, folder):
        log = (folder / "sim.log").read_text(errors="replace")
        c, b = self.targets[0]
        taps = {}
        weights = {}
        for found in re.finditer(r"chain (\d+) port (\d+) equalizer ((?:[0-9a-f]{8} ?){5})", log):
            taps[int(found.group(2))] = tuple(split_word(int(w, 16))
                                              for w in found.group(3).split())
        for found in re.finditer(r"beam (\d+) port (\d+) weight .*?\(([0-9a-f]{8})\)", log):
            weights[int(found.group(1)), int(found.group(2))] = split_word(int(found.group(3), 16))
        lines = [found for found in CAPTURE_LINE.finditer(log)]
        words = re.findall(r"words ([0-9a-f]{4}) ([0-9a-f]{4})", log)
        if len(lines) < 2 or len(words) < 2 or "PASS" not in log:
            print(f"ERROR: the smoke run ended with {len(lines)} captures logged")
            return 2
        seen = [found.group(8) for found in lines[:2]]
        figures = []
        for number, found in enumerate(lines[:2]):
            port = int(found.group(5))
            data = np.array([[int(v, 16) for v in line.split()] for line in
                             (folder / f"cap_b{b}_n{number}_{c}.hex").read_text().splitlines()],
                            dtype=np.int64)
            x, u, o = (fixed.unpack_iq(data[:, k]) for k in range(3))
            settings = adapt.Settings(count=self.args.count, eq_taps=taps[port],
                                      weight=weights[b, port])
            quality = adapt.measure(x, u, o, settings).quality.words()[:2]
            design = tuple(int(w, 16) for w in words[number])
            print(f"capture {number} port {port}: {seen[number]}, NMSE and ACP words design "
                  f"{design[0]:04x} {design[1]:04x}, model {quality[0]:04x} {quality[1]:04x}")
            if design != tuple(quality):
                print(f"ERROR: capture {number} figures differ from the model")
                return 1
            figures.append(tuple(adapt_ctrl.signed16(v) for v in quality))
        trials = self.args.trial_captures
        accepted = (figures[1][0] - figures[0][0] <= -trials * TRIAL_MARGIN_Q88
                    and figures[1][1] - figures[0][1] <= trials * TRIAL_ACP_TOLERANCE_Q88)
        expected = "accepted" if accepted else "rolled-back"
        if "+trial" not in seen[0] or not seen[1].startswith(expected):
            print(f"ERROR: outcomes {seen}, expected opened+trial and then {expected}")
            return 1
        print(f"trial {expected} as the model decides")
        return 0

    def run(self):
        args = self.args
        print(f"Build {args.build}: beams {self.targets}, N = {args.count}, {args.captures} "
              f"captures an iteration, {args.trial_captures} a trial, {args.iterations} "
              f"iterations, dwells of {args.dwell} samples, x periodic over {self.period} "
              f"samples: {self.periodic}")
        folders = []
        for name, calibrated, adapted in self.cases():
            folder = (self.root / name if args.measure_only
                      else self.write_case(name, calibrated, adapted))
            folders.append((folder, adapted))
        failed = False
        if not args.measure_only:
            start = time.time()
            running = []
            for folder, _ in folders:
                command = [args.sim, f"+case={folder}", f"+seed={args.seed}",
                           "+timeout=2000000000", "+optimeout=2000000"]
                handle = open(folder / "sim.log", "w")
                running.append((folder, handle, subprocess.Popen(
                    command, stdout=handle, stderr=subprocess.STDOUT)))
            for folder, handle, process in running:
                code = process.wait()
                handle.close()
                seconds = time.time() - start
                stamps = re.findall(r"^\[(\d+)\]", (folder / "sim.log").read_text(
                    errors="replace"), re.MULTILINE)
                clocks = int(stamps[-1]) // CLOCK_PERIOD if stamps else 0
                print(f"{folder.name}: simulation ended after {seconds:.0f} s, exit {code}, "
                      f"{clocks} clocks ({clocks / max(seconds, 1):.0f} a second)")
                if code != 0:
                    failed = True
                    print("ERROR: " + next((line for line in (folder / "sim.log").read_text(
                        errors="replace").splitlines() if "ERROR" in line or "FAIL" in line),
                        "simulation failed"))
        if args.smoke:
            return 2 if failed else self.smoke(folders[0][0])
        status, _ = self.measure(folders[0][0])
        return 2 if failed else status


def aclr_dwell_study(args):
    """ACLR of consecutive dwells of one set on the model's plant, fed with OFDM that never
    repeats, for the dwell length at which two dwells agree within ACLR_AGREEMENT_DB."""
    carrier = stimulus.CARRIERS[args.build]
    symbol = 2 * (carrier.fft_size + carrier.cp_length)
    total = 16 * STUDY_LENGTHS[-1]
    signal, _, _ = stimulus.ofdm(carrier, -(-total // symbol), seed=[args.seed, 0x51])
    x_i, x_q = stimulus.quantize(signal, RMS_DBFS)
    config = chain.ChainConfig(build=args.build, hb_coeffs=hb.coefficients_from_spec(),
                               pulse=stimulus.cfr_pulse(CFR_EDGE),
                               cfr_threshold=tuple(closed_loop.threshold_code(db) for db in
                                                   closed_loop.CFR_THRESHOLD_DB),
                               cfr_enable=(True, True), luts={0: gmp.identity_lut()},
                               commands=[Command(1, 0)])
    result = chain.run(x_i, x_q, config)
    u = result.a[0] + 1j * result.a[1]
    subarray = plant.Subarray(args.build, 0, args.seed, [0, 1], closed_loop.LOOP_DELAY[args.build])
    rate = plant.OVERSAMPLE * BUILDS[args.build].dpd_rate
    print(f"Build {args.build}: identity LUTs, {len(u)} samples of OFDM that never repeats")
    print("  beam  dwell  dwells  mean ACLR  spread  worst pair  mean pair")
    for beam in (0, 1):
        lobe = subarray.transmit(u, beam).main_lobe
        for length in STUDY_LENGTHS:
            values = []
            for first in range(MEASURE_EDGE, len(u) - length - MEASURE_EDGE, length):
                frequency, power = spectrum(lobe[2 * first:2 * (first + length)], rate)
                values.append(aclr_db(frequency, power, carrier, args.build))
            pairs = np.abs(np.diff(values))
            print(f"  {beam:4d}  {length:6d}  {len(values):6d}  {np.mean(values):9.2f}  "
                  f"{np.std(values):6.3f}  {np.max(pairs):10.3f}  {np.mean(pairs):9.3f}")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", choices=sorted(BUILDS), default="small")
    parser.add_argument("--beams", type=int, default=2, help="adapted beams on every chain")
    parser.add_argument("--one-beam", action="store_true",
                        help="every chain transmits beams 0 and 1 and adapts one of them, "
                             "beam 0 on the even chains and beam 1 on the odd ones")
    parser.add_argument("--iterations", type=int, default=ITERATION_LIMIT)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--captures", type=int, default=4, choices=range(1, 5),
                        help="LOOP_CAPTURES")
    parser.add_argument("--trial-captures", type=int, default=TRIAL_CAPTURES,
                        choices=range(1, 5), help="LOOP_TRIAL_CAPTURES")
    parser.add_argument("--count", type=int, default=adapt.PROC_MAX, help="processed samples N")
    parser.add_argument("--dwell", type=int, default=DWELL, help="beam dwell in samples")
    parser.add_argument("--regularization", type=float, default=1e-6,
                        help="SOLVE_REGULARIZATION as a fraction of the order-1 diagonal")
    parser.add_argument("--sim", help="Vlbg_tb of the build")
    parser.add_argument("--out", default=str(REPO_ROOT / "build" / "closed_loop_tb"))
    parser.add_argument("--aclr-dwell", action="store_true",
                        help="spread of ACLR over dwells of several lengths on the model's plant")
    parser.add_argument("--smoke", action="store_true",
                        help="one beam, one iteration of one capture, trial decision checked")
    parser.add_argument("--measure-only", action="store_true",
                        help="measure the records of an earlier run")
    args = parser.parse_args()
    if args.aclr_dwell:
        return aclr_dwell_study(args)
    if args.smoke:
        args.beams, args.iterations, args.captures, args.trial_captures = 1, 1, 1, 1
        args.dwell = SMOKE_DWELL
        args.one_beam = False
    if args.one_beam and args.beams != 2:
        print("ERROR: --one-beam schedules two beams on every chain, so it needs --beams 2")
        return 2
    if not args.measure_only and not (args.sim and Path(args.sim).is_file()):
        print(f"ERROR: no simulator at {args.sim}")
        return 2
    try:
        return Run(args).run()
    except (OSError, ValueError) as failure:
        print(f"ERROR: {failure}")
        return 2


if __name__ == "__main__":
    sys.exit(main())
