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
from lbg_model.params import BUILDS, CAPTURE_SAMPLES, REPO_ROOT  # noqa: E402

# Trial judgment: no NMSE margin, and the adjacent-channel power may rise by 43/256 of a log2
# step (0.5 dB)
TRIAL_ACP_TOLERANCE_Q88 = 43
LOOP_IRQS = sum(1 << bit for bit in (adapt_ctrl.IRQ_LOOP_ROLLBACK, adapt_ctrl.IRQ_LOOP_TIMEOUT,
                                     adapt_ctrl.IRQ_LOOP_PIVOT, adapt_ctrl.IRQ_LOOP_SATURATION,
                                     adapt_ctrl.IRQ_LOOP_TRIAL))
# ADC beats leave the plant this many clocks after their DAC handshake
ADC_DELAY = 24
# OFDM symbols of the transmit file, which the firmware feeds in a cycle
SYMBOLS = {"large": 8, "small": 16}
# Samples kept around a window for the decimation filter and the delay search
MARGIN = 1024
CAPTURE_LINE = re.compile(
    r"fw loop chain (\d+) beam (\d+) capture (\d+) set (\d+) port (\d+) window (\d+) (\d+) "
    r"outcome (\S+) .* engine (\S+) (\S+) .* file (\S+)")


def shift_word(shifts):
    return sum(s << (4 * p) for p, s in enumerate(shifts))


def split_word(word):
    """(I, Q) of a register word, I in 15:0 and Q in 31:16."""
    i, q = fixed.unpack_iq(word)
    return int(i), int(q)


def targets(build, beams):
    """(chain, beam) pairs: one beam on each of two chains, or two beams on the one chain."""
    return [(index % BUILDS[build].chains, index) for index in range(beams)]


class Run:
    def __init__(self, args):
        self.args = args
        self.build = BUILDS[args.build]
        self.carrier = stimulus.CARRIERS[args.build]
        self.root = Path(args.out) / args.build
        self.targets = targets(args.build, args.beams)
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
        """Case name and (chain, beam) pairs of each simulation: one for the whole build, or one
        per beam, which calibrates from every beam of its chain and adapts only its own."""
        if self.args.smoke:
            return [("closed_loop_smoke", self.targets[:1], self.targets[:1])]
        if not self.args.split:
            return [("closed_loop", self.targets, self.targets)]
        return [(f"closed_loop_{c}_{b}", [t for t in self.targets if t[0] == c], [(c, b)])
                for c, b in self.targets]

    def write_case(self, name, calibrated, adapted):
        args = self.args
        case = Case(name, self.build, f"closed loop on the plant, seed {args.seed}")
        peak = np.max(np.abs(self.x))
        shifts = closed_loop.Loop.shifts_for_peak(None, peak)
        x_rms = 32768 * 10 ** (RMS_DBFS / 20)
        diagonal = args.captures * args.count * (x_rms * 2 ** shifts[0]) ** 2
        chains = sorted({c for c, _ in calibrated})
        for c in chains:
            for _, b in (t for t in calibrated if t[0] == c):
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
        case.wr(adapt_ctrl.LOOP_MARGIN, 0)
        case.wr(adapt_ctrl.LOOP_ACP_TOL, TRIAL_ACP_TOLERANCE_Q88)
        case.wr(regmap.IRQ_ENABLE, CAPTURE_IRQS | LOOP_IRQS)
        enable_and_commit(case, chains)
        case.hexfile("tx_ofdm.hex", fixed.pack_iq(*self.tx), 8)
        case.op(f"fw count {args.count}")
        for c in chains:
            case.op(f"plant {c} {args.seed} {ADC_DELAY}")
            case.op(f"dacfree {c} 1")
            case.op(f"fw settle {c} {CAP_SETTLE}")
            case.op(f"fw delay {c} {ADC_DELAY}")
        for c in chains:
            beams = [b for cc, b in calibrated if cc == c]
            case.op(f"fw feed {c} tx_ofdm.hex")
            case.op(f"fw calibrate {c} {' '.join(map(str, beams))}")
            for b in beams:
                if (c, b) in adapted:
                    case.op(f"fw loop {c} {b} {args.iterations}{' dump' if args.smoke else ''}")
            case.op(f"fw stop {c}")
        return case.write(Path(args.out))

    # Figures of the main lobe

    def window(self, entry):
        """NMSE of one capture window against x, and its main lobe at the plant rate."""
        path = entry["folder"] / entry["file"]
        data = np.loadtxt(path, ndmin=2)
        index = np.round(2 * data[:, 0]).astype(np.int64)
        lobe = data[:, 1] + 1j * data[:, 2]
        t = entry["first"]
        first, last = t - MARGIN, t + CAPTURE_SAMPLES + MARGIN // 4
        wanted = np.arange(2 * first, 2 * last)
        position = np.searchsorted(index, wanted)
        if position[-1] >= len(index) or not np.array_equal(index[position], wanted):
            raise ValueError(f"{path} does not cover samples {first} to {last}")
        main_lobe = lobe[position]
        dpd = plant.decimate(main_lobe)
        _, _, error = plant.best_delay(self.x_at(first, last), dpd)
        inner = main_lobe[2 * MARGIN:2 * (MARGIN + CAPTURE_SAMPLES)]
        return error, inner

    def figures(self, entries):
        rate = plant.OVERSAMPLE * self.build.dpd_rate
        errors = []
        spectra = []
        for entry in entries:
            error, inner = self.window(entry)
            errors.append(error)
            frequency, power = spectrum(inner, rate)
            spectra.append(power)
        power = np.mean(spectra, axis=0)
        return (10 * np.log10(np.mean(errors)),
                aclr_db(frequency, power, self.carrier, self.args.build))

    def measure(self, folders):
        captures = []
        for folder, adapted in folders:
            print(f"Calibration in {folder.name}")
            for line in (folder / "sim.log").read_text(errors="replace").splitlines():
                found = CAPTURE_LINE.search(line)
                if found:
                    c, b, n, s, p, first, last = (int(found.group(k)) for k in range(1, 8))
                    if (c, b) in adapted:
                        captures.append(dict(chain=c, beam=b, number=n, set=s, port=p,
                                             first=first, outcome=found.group(8),
                                             nmse=float(found.group(9)),
                                             acp=float(found.group(10)), file=found.group(11),
                                             folder=folder))
                elif "fw calibrate" in line:
                    print("  " + line.split("] ", 1)[-1])
        passed = True
        summary = []
        for c, b in self.targets:
            mine = [e for e in captures if e["chain"] == c and e["beam"] == b]
            print(f"\nChain {c} beam {b}: {len(mine)} captures")
            print("  capture  set  port  outcome              engine NMSE  engine ACP")
            for e in mine:
                print(f"  {e['number']:7d}  {e['set']:3d}  {e['port']:4d}  {e['outcome']:20s} "
                      f"{e['nmse']:11.2f}  {e['acp']:10.2f}")
            print("  set  windows  ML NMSE    ACLR")
            rows = []
            for s in sorted({e["set"] for e in mine}):
                entries = [e for e in mine if e["set"] == s]
                nmse, aclr = self.figures(entries)
                rows.append((s, nmse, aclr))
                print(f"  {s:3d}  {len(entries):7d}  {nmse:7.2f}  {aclr:7.2f}")
            if not mine:
                print("  ERROR: no capture of this beam")
                return 2, summary
            final = mine[-1]["set"]
            nmse, aclr = next((n, a) for s, n, a in rows if s == final)
            met = nmse <= TARGET_NMSE_DB and aclr <= TARGET_ACLR_DB
            best = min(rows, key=lambda r: max(r[1] - TARGET_NMSE_DB, r[2] - TARGET_ACLR_DB))
            trials = max(e["set"] for e in mine)
            print(f"  set on air after {trials} iterations: set {final}, NMSE {nmse:.2f} dB, "
                  f"ACLR {aclr:.2f} dBc: {'met' if met else 'MISSED'} (best set {best[0]}: "
                  f"{best[1]:.2f} dB, {best[2]:.2f} dBc)")
            passed = passed and met and trials >= self.args.iterations
            summary.append((c, b, final, nmse, aclr))
        return (0 if passed else 1), summary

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
        accepted = adapt_ctrl.improves(figures[1], figures[0], 0, TRIAL_ACP_TOLERANCE_Q88)
        expected = "accepted" if accepted else "rolled-back"
        if "+trial" not in seen[0] or not seen[1].startswith(expected):
            print(f"ERROR: outcomes {seen}, expected opened+trial and then {expected}")
            return 1
        print(f"trial {expected} as the model decides")
        return 0

    def run(self):
        args = self.args
        print(f"Build {args.build}: beams {self.targets}, N = {args.count}, {args.captures} "
              f"captures an iteration, {args.iterations} iterations, x periodic over "
              f"{self.period} samples: {self.periodic}")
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
                           "+timeout=400000000", "+optimeout=2000000"]
                handle = open(folder / "sim.log", "w")
                running.append((folder, handle, subprocess.Popen(
                    command, stdout=handle, stderr=subprocess.STDOUT)))
            for folder, handle, process in running:
                code = process.wait()
                handle.close()
                print(f"{folder.name}: simulation ended after {time.time() - start:.0f} s, "
                      f"exit {code}")
                if code != 0:
                    failed = True
                    print("ERROR: " + next((line for line in (folder / "sim.log").read_text(
                        errors="replace").splitlines() if "ERROR" in line or "FAIL" in line),
                        "simulation failed"))
        if args.smoke:
            return 2 if failed else self.smoke(folders[0][0])
        status, _ = self.measure(folders)
        return 2 if failed else status


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", choices=sorted(BUILDS), default="small")
    parser.add_argument("--beams", type=int, default=2)
    parser.add_argument("--iterations", type=int, default=ITERATION_LIMIT)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--captures", type=int, default=4, choices=range(1, 5))
    parser.add_argument("--count", type=int, default=2048, help="processed samples N")
    parser.add_argument("--regularization", type=float, default=1e-6,
                        help="SOLVE_REGULARIZATION as a fraction of the order-1 diagonal")
    parser.add_argument("--sim", help="Vlbg_tb of the build")
    parser.add_argument("--out", default=str(REPO_ROOT / "build" / "closed_loop_tb"))
    parser.add_argument("--split", action="store_true",
                        help="one simulation per beam, run side by side")
    parser.add_argument("--smoke", action="store_true",
                        help="one beam, one iteration of one capture, trial decision checked")
    parser.add_argument("--measure-only", action="store_true",
                        help="measure the records of an earlier run")
    args = parser.parse_args()
    if args.smoke:
        args.beams, args.iterations, args.captures = 1, 1, 1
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
