#!/usr/bin/env python3
"""Closed-loop adaptation with the new slots compiled by the design, against the testbench plant.

Exit status: 0 when every beam meets both targets, 1 when a target is missed or a new slot of
the design differs from the model's, 2 when the run could not complete.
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
from closed_loop import (CAP_SETTLE, FIRST_START, ITERATION_LIMIT, STREAM_TAIL,  # noqa: E402
                         TARGET_ACLR_DB, TARGET_NMSE_DB, Loop)
from gen_cases import CAPTURE_IRQS, PRELOAD_WAIT, enable_and_commit  # noqa: E402
from lbg_model import (adapt, adapt_ctrl, capture, chain, fixed, fp32, plant,  # noqa: E402
                       regmap, stimulus)
from lbg_model.beam import Command  # noqa: E402
from lbg_model.casefile import Case  # noqa: E402
from lbg_model.params import CAPTURE_SAMPLES, REJECT_CODES, REPO_ROOT  # noqa: E402

DEFAULT_ROOT = REPO_ROOT / "build" / "rloop" / "closed_loop"

# Observation played this many clocks after each DAC handshake. The played file carries the
# rest of the loop delay, so the buffers see the plant's own delay.
PLAY_DELAY = 24

# Captures of a dwell are apart by the window and the clocks of one job (measurement with the
# accumulator at 27 clocks a sample), so each job is done before the next request
JOB_MARGIN = 4000


def job_clocks(count):
    return 11000 + 2 * count + 27 * count + JOB_MARGIN


# The port changes between captures through a new play. The DAC stalls for these clocks at the
# first beat of each new play, so the play starts exactly at that beat.
PORT_STALL = 64

TRIAL_ACP_TOLERANCE_Q88 = 43
LOOP_IRQS = sum(1 << bit for bit in (adapt_ctrl.IRQ_LOOP_ROLLBACK, adapt_ctrl.IRQ_LOOP_TIMEOUT,
                                     adapt_ctrl.IRQ_LOOP_PIVOT, adapt_ctrl.IRQ_LOOP_SATURATION,
                                     adapt_ctrl.IRQ_LOOP_TRIAL))
APB_READ = re.compile(r"APB\s+read ([0-9a-fA-F]+) data ([0-9a-fA-FxXzZ]+)")


def shift_word(shifts):
    return sum(s << (4 * p) for p, s in enumerate(shifts))


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def words_from_window(values):
    """Slot words of 8 (i, q) pairs from the slot window's reads, entry by entry."""
    words = []
    for k in range(0, len(values), adapt_ctrl.accum.NUM_BRANCHES):
        words.append([(signed16(v), signed16(v >> 16))
                      for v in values[k:k + adapt_ctrl.accum.NUM_BRANCHES]])
    return words


class RtlLoop(Loop):
    def __init__(self, args):
        super().__init__(args)
        self.root = Path(args.out)
        self.failures = []
        self.sim_seconds = 0.0

    # One dwell of the design: four captures on ports 0 to 3

    def dwell(self, target, tag, lut):
        lanes = self.build.lanes
        subarray = self.subarrays[target.chain]
        spacing = CAP_SETTLE + CAPTURE_SAMPLES + lanes * (subarray.cap_delay
                                                          + job_clocks(self.args.count))
        needed = FIRST_START + self.args.captures * spacing + STREAM_TAIL
        symbol = 2 * (self.carrier.fft_size + self.carrier.cp_length)
        symbols = -(-needed // symbol)
        seed = [self.args.seed, target.chain, target.beam, tag]
        signal, _, _ = stimulus.ofdm(self.carrier, symbols, seed=seed)
        x_i, x_q = stimulus.quantize(signal, closed_loop.RMS_DBFS)
        starts = [FIRST_START + c * spacing for c in range(self.args.captures)]
        commands = [Command(1, target.beam)]
        commands += [Command(start, target.beam, capture=True) for start in starts]
        config = chain.ChainConfig(build=self.args.build, hb_coeffs=self.coeffs,
                                   pulse=self.pulse, cfr_threshold=self.thresholds,
                                   cfr_enable=(True, True), luts={target.beam: lut},
                                   commands=commands)
        result = chain.run(x_i, x_q, config)
        u = result.a[0] + 1j * result.a[1]
        sent = subarray.transmit(u, target.beam)
        wins = [capture.Window(target.chain, target.beam, start, CAP_SETTLE, subarray.cap_delay,
                               PLAY_DELAY, lanes) for start in starts]

        # played observation: the port of each capture, switched between the windows
        beats = len(u) // lanes
        bounds = [0]
        for number in range(1, len(wins)):
            last = wins[number - 1].beats[1]
            bounds.append((last + starts[number] // lanes) // 2)
        bounds.append(beats)
        lag = subarray.loop_delay - lanes * PLAY_DELAY
        sigma = plant.FULL_SCALE * 10 ** (plant.NOISE_DBFS / 20) / np.sqrt(2)
        rng = np.random.default_rng([self.args.seed, target.chain, target.beam, tag, 0x0b5])
        obs_i = np.zeros(len(u), dtype=np.int64)
        obs_q = np.zeros(len(u), dtype=np.int64)
        ports = []
        over = []
        for number in range(len(wins)):
            port = number % plant.PORTS
            ports.append(port)
            delayed = stimulus.fractional_delay(sent.ports[port], lag, half_width=64)
            analog = subarray.receiver_gain[target.beam, port] * delayed
            analog = analog + sigma * (rng.normal(size=len(u)) + 1j * rng.normal(size=len(u)))
            first, last = lanes * bounds[number], lanes * bounds[number + 1]
            obs_i[first:last] = np.clip(np.round(analog.real[first:last]), -32768, 32767)
            obs_q[first:last] = np.clip(np.round(analog.imag[first:last]), -32768, 32767)
        stream = capture.Stream(result.c2, result.a, (obs_i, obs_q), result)
        for win in wins:
            o = fixed.unpack_iq(capture.buffer_words(*stream.obs, win.t + win.shift))
            over.append(bool(np.any(np.isin(o[0], (-32768, 32767)))
                             or np.any(np.isin(o[1], (-32768, 32767)))))
        return dict(x=(x_i, x_q), commands=commands, result=result, stream=stream, wins=wins,
                    bounds=bounds, ports=ports, over=over)

    # What the model compiles from the same captures

    def settings_for(self, dwell):
        peak = max(np.max(np.abs(dwell["stream"].x[0][w.t:w.t + CAPTURE_SAMPLES]
                                 + 1j * dwell["stream"].x[1][w.t:w.t + CAPTURE_SAMPLES]))
                   for w in dwell["wins"])
        shifts = self.shifts_for_peak(peak)
        return adapt_ctrl.Config(captures=self.args.captures, margin=0,
                                 tolerance=TRIAL_ACP_TOLERANCE_Q88, count=self.args.count,
                                 accum_shift=shift_word(shifts),
                                 regularization=self.regularization(shifts),
                                 step=fp32.from_double(self.args.step),
                                 refine=self.args.refine), shifts

    def expected(self, target, dwell, lut, cfg):
        control = adapt_ctrl.Control(self.build, cfg)
        control.load(target.chain, target.beam, lut)
        outcome = None
        figures = []
        for win, port in zip(dwell["wins"], dwell["ports"]):
            x, u, o = (fixed.unpack_iq(words) for words in win.buffers(dwell["stream"]))
            settings = adapt.Settings(count=cfg.count, eq_taps=self.eq[target.chain, port],
                                      weight=self.weight[target.beam, port])
            measurement = adapt.measure(x, u, o, settings)
            figures.append((closed_loop.log_db(measurement.quality.nmse),
                            closed_loop.log_db(measurement.quality.acp)))
            store = control.stores[target.chain]
            outcome = control.job(adapt_ctrl.Capture(target.chain, target.beam,
                                                     store.generation[target.beam], x,
                                                     measurement))
        return control, outcome, figures

    # The case of one iteration

    def write_case(self, target, iteration, lut, dwell, cfg, outcome):
        c, beam = target.chain, target.beam
        name = f"b{beam}_i{iteration}"
        case = Case(name, self.build, f"closed loop, beam {beam}, iteration {iteration}")
        lanes = self.build.lanes
        subarray = self.subarrays[c]

        # slot, CFR, observation model
        case.load_lut(c, beam, lut)
        case.load_pulse(c, self.pulse)
        case.wr(regmap.chain_reg(c, regmap.CFR_THRESH0), self.thresholds[0])
        case.wr(regmap.chain_reg(c, regmap.CFR_THRESH1), self.thresholds[1])
        case.wr(regmap.chain_reg(c, regmap.CFR_CTRL), 3)
        for port in range(plant.PORTS):
            for k, tap in enumerate(self.eq[c, port]):
                case.wr(adapt.eq_tap_address(c, port, k), adapt.iq_word(tap))
            case.wr(adapt.weight_address(c, beam, port), adapt.iq_word(self.weight[beam, port]))

        # capture and loop settings
        case.wr(regmap.chain_reg(c, regmap.CAP_SETTLE), CAP_SETTLE)
        case.wr(regmap.chain_reg(c, regmap.CAP_DELAY), subarray.cap_delay)
        case.wr(adapt.ADAPT_COUNT, cfg.count)
        case.wr(adapt.SOLVE_REGULARIZATION, cfg.regularization)
        case.wr(adapt.SOLVE_REFINE, cfg.refine)
        case.wr(adapt.SOLVE_PIVOT, cfg.pivot)
        case.wr(adapt.SOLVE_STEP, cfg.step)
        case.wr(adapt.ACCUM_SHIFT, cfg.accum_shift)
        case.wr(adapt_ctrl.LOOP_CAPTURES, cfg.captures)
        case.wr(adapt_ctrl.LOOP_MARGIN, adapt_ctrl.q88(cfg.margin))
        case.wr(adapt_ctrl.LOOP_ACP_TOL, adapt_ctrl.q88(cfg.tolerance))
        case.wr(adapt_ctrl.LOOP_ENERGY_FLOOR, adapt_ctrl.q88(cfg.floor))
        case.wr(adapt_ctrl.loop_beam_enable(c), 1 << beam)
        case.wr(regmap.IRQ_ENABLE, CAPTURE_IRQS | LOOP_IRQS)
        case.wr(adapt_ctrl.LOOP_CTRL, adapt_ctrl.LOOP_CTRL_ENABLE)
        enable_and_commit(case, [c])

        # stream, with a new play for the port of each capture
        stream = dwell["stream"]
        bounds = dwell["bounds"]
        lines = capture.play_lines(*stream.obs, lanes, bounds[-1])
        for number in range(len(dwell["wins"])):
            part = lines[bounds[number]:bounds[number + 1]]
            case.files[f"obs_{name}_{number}.hex"] = "".join(line + "\n" for line in part)
        case.beams(c, name, dwell["commands"])
        case.wait(PRELOAD_WAIT)
        case.expect(c, name, chain.dac_beats(*dwell["result"].y, lanes))
        for bound in bounds[1:-1]:
            case.op(f"bpat {c} {bound} {PORT_STALL}")
        case.op(f"obsplay {c} {name}_0 {PLAY_DELAY} {dwell['ports'][0]}")
        case.tx(c, name, *dwell["x"])
        for number in range(1, len(dwell["wins"])):
            case.op(f"waitdac {c} {bounds[number]}")
            case.op(f"obsplay {c} {name}_{number} {PLAY_DELAY} {dwell['ports'][number]}")

        # capture counts once the last window is complete, then MapTrial, the table and the
        # new slot
        last = dwell["wins"][-1]
        case.op(f"waitdac {c} {last.complete_beat() + 64}")
        case.rd(regmap.CAP_COMPLETE_COUNT, 0, 0)
        case.rd(regmap.CAP_DECLINE_COUNT, 0, 0)
        for code in REJECT_CODES:
            case.rd(regmap.cap_reject_count(code), 0, 0)
        case.rd(adapt_ctrl.beam_state_address(c, beam), 0, 0)
        value = adapt_ctrl.STATE_CODE[adapt_ctrl.TRIAL] | (1 << 16)
        case.op(f"poll {adapt_ctrl.beam_state_address(c, beam):05X} {value:08X} 00FF0003",
                "new set on trial")
        case.rd(regmap.beam_reg(c, regmap.MAP + 4 * beam), 0, 0)
        case.rd(regmap.beam_reg(c, regmap.TRIAL + 4 * beam), 0, 0)
        for slot in range(self.build.slots):
            case.rd(regmap.beam_reg(c, regmap.SLOT_STATE + 4 * slot), 0, 0)
        slot = outcome.target
        case.hexfile(f"mem_{name}_slot.hex", adapt_ctrl.window_words(outcome.words), 8)
        case.op(f"rdmem {regmap.slot_address(c, slot, 0, 0):05X} {name}_slot")
        case.op(f"drain {c}")
        for counter in adapt_ctrl.COUNTERS:
            case.rd(adapt_ctrl.COUNTER_ADDRESS[counter], 0, 0)
        folder = case.write(self.root)
        return folder, slot

    def run_case(self, folder, target, slot):
        c, beam = target.chain, target.beam
        log = folder / "sim.log"
        command = [self.args.sim, f"+case={folder}", f"+seed={self.args.seed}", "+verbose",
                   "+timeout=20000000", "+optimeout=1500000"]
        start = time.time()
        with open(log, "w") as handle:
            done = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT)
        self.sim_seconds += time.time() - start
        reads = []
        errors = []
        passed = False
        for line in log.read_text(errors="replace").splitlines():
            found = APB_READ.search(line)
            if found:
                reads.append((int(found.group(1), 16), found.group(2)))
            if " ERROR " in line or line.startswith("%Error") or line.startswith("%Fatal"):
                errors.append(line.strip())
            if line.strip() == "PASS":
                passed = True
        values = {}
        for address, data in reads:
            values[address] = int(data, 16) if re.fullmatch(r"[0-9a-fA-F]+", data) else None
        base = regmap.slot_address(c, slot, 0, 0)
        size = adapt_ctrl.compiler.LUT_ENTRIES * adapt_ctrl.accum.NUM_BRANCHES
        window = [values.get(base + 4 * k) for k in range(size)]
        mapped = values.get(regmap.beam_reg(c, regmap.MAP + 4 * beam))
        trial = values.get(regmap.beam_reg(c, regmap.TRIAL + 4 * beam))
        counts = {name: values.get(address) for name, address in
                  adapt_ctrl.COUNTER_ADDRESS.items()}
        captures = (values.get(regmap.CAP_COMPLETE_COUNT), values.get(regmap.CAP_DECLINE_COUNT),
                    [values.get(regmap.cap_reject_count(code)) for code in REJECT_CODES])
        return dict(passed=passed and done.returncode == 0, captures=captures, returncode=done.returncode,
                    errors=errors, window=window, mapped=mapped, trial=trial, counts=counts,
                    log=log)

    # Iterations of one beam

    def adapt_beam(self, target):
        args = self.args
        print(f"\nChain {target.chain} beam {target.beam}")
        print("  set  ML NMSE    ACLR  engine NMSE  engine ACP  design")
        met_at = None
        rows = []
        for iteration in range(args.iterations + 1):
            nmse, aclr = self.figures(self.stream(target, iteration))
            if nmse <= TARGET_NMSE_DB and aclr <= TARGET_ACLR_DB and met_at is None:
                met_at = iteration
            if iteration == args.iterations:
                print(f"  {iteration:3d}  {nmse:7.2f}  {aclr:7.2f}")
                rows.append((iteration, nmse, aclr))
                break
            dwell = self.dwell(target, iteration, target.lut)
            cfg, shifts = self.settings_for(dwell)
            control, outcome, engine = self.expected(target, dwell, target.lut, cfg)
            if outcome is None or outcome.kind != adapt_ctrl.ON_TRIAL:
                kind = None if outcome is None else outcome.kind
                print(f"  ERROR: beam {target.beam} iteration {iteration}: the model ends the "
                      f"iteration as {kind}, no set to compare")
                return False, rows
            folder, slot = self.write_case(target, iteration, target.lut, dwell, cfg, outcome)
            seen = self.run_case(folder, target, slot)
            notes = [f"shifts {shifts}"]
            if any(dwell["over"]):
                notes.append(f"over range in captures {np.flatnonzero(dwell['over']).tolist()}")
            expected_words = adapt_ctrl.window_words(outcome.words)
            mapped_slot = None if seen["mapped"] is None else seen["mapped"] & 0x1F
            complete, declined, rejected = seen["captures"]
            notes.append(f"captures complete {complete} declined {declined} rejected "
                         f"{rejected}")
            if None in seen["window"] or mapped_slot is None:
                self.failures.append(f"beam {target.beam} iteration {iteration}: no readback of "
                                     f"the table or slot {slot} (case {folder}, exit "
                                     f"{seen['returncode']}, {seen['errors'][:2]})")
                print(f"  {iteration:3d}  {nmse:7.2f}  {aclr:7.2f}  ERROR: no readback, "
                      f"see {seen['log']}; {'; '.join(notes)}")
                return False, rows
            differ = [k for k, (e, s) in enumerate(zip(expected_words, seen["window"]))
                      if (e & 0xFFFFFFFF) != s]
            if mapped_slot != slot:
                self.failures.append(f"beam {target.beam} iteration {iteration}: MAP slot "
                                     f"{mapped_slot}, the model maps slot {slot} (case {folder})")
            if differ:
                k = differ[0]
                self.failures.append(
                    f"beam {target.beam} iteration {iteration}: {len(differ)} of "
                    f"{len(expected_words)} words of slot {slot} differ, first word {k} "
                    f"(entry {k // 8}, branch {k % 8}) seen {seen['window'][k]:08X}, expected "
                    f"{expected_words[k] & 0xFFFFFFFF:08X} (case {folder})")
            if not seen["passed"]:
                self.failures.append(f"beam {target.beam} iteration {iteration}: simulation "
                                     f"failed, {seen['errors'][:1]} (case {folder})")
            notes.append(f"MAP slot {mapped_slot}, TRIAL {seen['trial']:03X}, "
                         f"{'bit-exact' if not differ else f'{len(differ)} words differ'}"
                         f"{'' if seen['passed'] else ', simulation FAILED'}")
            engine_nmse = np.mean([v[0] for v in engine])
            engine_acp = np.mean([v[1] for v in engine])
            print(f"  {iteration:3d}  {nmse:7.2f}  {aclr:7.2f}  {engine_nmse:11.2f}  "
                  f"{engine_acp:10.2f}  {'; '.join(notes)}", flush=True)
            rows.append((iteration, nmse, aclr))

            # the next set is the design's own slot, as the table maps it
            target.lut = adapt_ctrl.words_lut(words_from_window(seen["window"]))
        passed = nmse <= TARGET_NMSE_DB and aclr <= TARGET_ACLR_DB
        first = "" if met_at is None else f", first met by set {met_at}"
        print(f"  NMSE <= {TARGET_NMSE_DB} dB and ACLR <= {TARGET_ACLR_DB} dBc with set "
              f"{args.iterations}: {'met' if passed else 'MISSED'}{first}")
        return passed, rows

    def run(self):
        start = time.time()
        self.describe()
        print(f"Design: {self.args.sim}, cases in {self.root}, captures "
              f"{job_clocks(self.args.count)} clocks apart beyond the window, port changed by a "
              f"new play at a {PORT_STALL}-clock DAC stall between windows")
        self.calibrate()
        print(f"Calibrated in {time.time() - start:.0f} s", flush=True)
        results = [self.adapt_beam(target) for target in self.targets]
        print("\nNMSE (dB) and ACLR (dBc) on the combiner's main lobe, set by set")
        header = "  set" + "".join(f"   beam {t.beam} NMSE   ACLR" for t in self.targets)
        print(header)
        for iteration in range(self.args.iterations + 1):
            cells = []
            for _, rows in results:
                row = next((r for r in rows if r[0] == iteration), None)
                cells.append("           -      -" if row is None
                             else f"        {row[1]:7.2f} {row[2]:6.2f}")
            print(f"  {iteration:3d}" + "".join(cells))
        for failure in self.failures:
            print(f"ERROR: {failure}")
        print(f"\nRun time {time.time() - start:.0f} s, of which simulation "
              f"{self.sim_seconds:.0f} s")
        return all(passed for passed, _ in results) and not self.failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", choices=("large", "small"), default="large")
    parser.add_argument("--beams", type=int, default=2)
    parser.add_argument("--iterations", type=int, default=ITERATION_LIMIT)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sim", required=True, help="Vlbg_tb of the build")
    parser.add_argument("--out", default=None, help="case folder root")
    parser.add_argument("--captures", type=int, default=4, choices=range(1, 5))
    parser.add_argument("--count", type=int, default=2048,
                        help="processed samples N per capture")
    parser.add_argument("--step", type=float, default=1.0)
    parser.add_argument("--regularization", type=float, default=1e-6)
    parser.add_argument("--refine", type=int, default=2)
    args = parser.parse_args()
    args.out = args.out or str(DEFAULT_ROOT)
    args.loop_delay = None
    args.unit_weight = False
    args.float = []
    if args.iterations < 1 or args.beams < 1:
        parser.error("at least one beam and one iteration")
    if not Path(args.sim).is_file():
        print(f"ERROR: no simulator at {args.sim}")
        return 2
    try:
        passed = RtlLoop(args).run()
    except (OSError, ValueError) as failure:
        print(f"ERROR: {failure}")
        return 2
    if not passed:
        print("ERROR: closed-loop target missed or design slot mismatch")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
