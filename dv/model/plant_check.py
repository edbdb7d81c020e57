#!/usr/bin/env python3
"""Testbench plant against the Python plant on the same DAC stream.

The testbench plant draws its own parameters and saves them, and we load them into
plant.Subarray and compare the main lobe, the ports and the ADC samples that the testbench
recorded. Exit status: 0 when every comparison is within its bound, 1 when one is not, 2 when
the run or a record is missing.
"""

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from lbg_model import adapt, capture, fixed, plant, regmap, stimulus  # noqa: E402
from lbg_model.beam import Command  # noqa: E402
from lbg_model.casefile import Case  # noqa: E402
from lbg_model.params import (BUILDS, CAPTURE_SAMPLES, CAPTURE_STATE_COMPLETE,  # noqa: E402
                              CAPTURE_STATE_IDLE, REJECT_SATURATION)

RELATIVE_LIMIT = 1e-6
NAME = "check"
RMS_DBFS = -14.0
INPUT_SAMPLES = 8000
PLAY_DELAY = 24
BEAM_START = 64
PRELOAD_WAIT = 300
DEFAULT_GAIN = plant.FULL_SCALE
FIRST_GAIN = 20000.0
CLIP_GAIN = 500000.0

# A firmware-mode capture of the observed chain, CAP_DELAY equal to DELAY so buffer sample i is
# the ADC sample of DAC sample t + i, and then in DAC samples: the beam switch, the port switch
# and the receiver gain that clips, with a second capture that the clipping rejects
CAPTURE_START = 264
CAPTURE_SETTLE = 64
SWITCH_SAMPLE = 10000
PORT_SAMPLE = 12000
CLIP_SAMPLE = 14000
CLIP_CAPTURE_AFTER = 200
STATUS_COMPLETE_QUEUED = CAPTURE_STATE_COMPLETE | (1 << 8)
STATUS_MASK = 0x373

# Per chain: seed, first and second beam, first and second port. The large build runs two
# chains and observes the second.
SETUPS = {"large": {0: (11, 1, 2, 0, 3), 1: (12, 0, 5, 2, 1)}, "small": {0: (13, 1, 2, 1, 2)}}
OBSERVED = {"large": 1, "small": 0}

# Draws with one value per element or port
VECTOR_DRAWS = ("gain_db", "phase_deg", "element_phase_deg", "shifter_spread_db",
                "routing_gain_db", "routing_phase_deg", "coupling_gain_db", "coupling_phase")
APB_READ = re.compile(r"APB\s+read ([0-9a-fA-F]+) data ([0-9a-fA-F]+) strobe \S+ pslverr 0")


def capture_window(build):
    return capture.Window(OBSERVED[build], 0, CAPTURE_START, CAPTURE_SETTLE, PLAY_DELAY,
                          PLAY_DELAY, BUILDS[build].lanes)


def write_case(build, folder):
    """Bypassed DPD, CFR off, OFDM at -14 dBFS, one capture of the plant's observation, a beam
    switch, a port switch and a receiver gain high enough to clip near the end, where a second
    capture must be rejected."""
    spec = BUILDS[build]
    lanes = spec.lanes
    case = Case(NAME, spec, "testbench plant against the Python plant")
    carrier = stimulus.CARRIERS[build]
    chains = sorted(SETUPS[build])
    observed = OBSERVED[build]
    window = capture_window(build)
    case.wr(adapt.ADAPT_CTRL, 0, "captures wait for firmware")
    for c in chains:
        case.wr(regmap.chain_reg(c, regmap.DPD_CTRL), 1, "DPD bypass")
    case.wr(regmap.chain_reg(observed, regmap.CAP_SETTLE), CAPTURE_SETTLE)
    case.wr(regmap.chain_reg(observed, regmap.CAP_DELAY), PLAY_DELAY)
    case.wr(regmap.CHAIN_ENABLE, sum(1 << c for c in chains), "enable")
    case.wr(regmap.COMMIT, sum(1 << c for c in chains), "commit")
    for c in chains:
        commands = [Command(BEAM_START, 0)]
        if c == observed:
            commands.append(Command(CAPTURE_START, 0, capture=True))
            commands.append(Command(CLIP_SAMPLE + CLIP_CAPTURE_AFTER, 0, capture=True))
        case.beams(c, NAME, commands)
    case.wait(PRELOAD_WAIT)
    for c in chains:
        seed, first_beam, _, first_port, _ = SETUPS[build][c]
        case.op(f"plant {c} {seed} {PLAY_DELAY}")
        case.op(f"plantsave {c} {NAME}")
        case.op(f"plantprobe {c} {NAME}")
        case.op(f"mlrec {c} {NAME}")
        case.op(f"histstart {c}")
        case.op(f"plantbeam {c} {first_beam}")
        case.op(f"plantport {c} {first_port}")
        case.op(f"plantgain {c} {first_beam} {first_port} {FIRST_GAIN}")
        case.op(f"dump {c} {NAME}")
    case.op(f"adc {observed}")
    for c in chains:
        signal, _, _ = stimulus.ofdm(carrier, 4, seed=[SETUPS[build][c][0], 77])
        x_i, x_q = stimulus.quantize(signal[:INPUT_SAMPLES], RMS_DBFS)
        case.tx(c, NAME, x_i, x_q)
    _, _, second_beam, _, second_port = SETUPS[build][observed]
    case.op(f"waitdac {observed} {window.complete_beat() + 16}")
    case.op(f"poll {regmap.cap_slot_status(0):05X} {STATUS_COMPLETE_QUEUED:08X} "
            f"{STATUS_MASK:08X}", "capture complete and queued")
    case.rd(regmap.cap_slot_record(0), window.record(SETUPS[build][observed][3]),
            comment="chain, port, beam, slot")
    case.op(f"waitdac {observed} {SWITCH_SAMPLE // lanes}")
    for c in chains:
        case.op(f"plantbeam {c} {SETUPS[build][c][2]}")
    case.op(f"waitdac {observed} {PORT_SAMPLE // lanes}")
    case.op(f"plantport {observed} {second_port}")
    case.op(f"waitdac {observed} {CLIP_SAMPLE // lanes}")
    case.op(f"plantgain {observed} {second_beam} {second_port} {CLIP_GAIN}")
    for c in chains:
        case.op(f"waittx {c}")
    case.wait(400)
    case.rd(regmap.cap_slot_status(1), CAPTURE_STATE_IDLE | (REJECT_SATURATION << 4),
            STATUS_MASK, "the clipped capture is rejected for saturation")
    case.rd(regmap.cap_reject_count(REJECT_SATURATION), 1)
    case.rd(regmap.CAP_COMPLETE_COUNT, 1)
    for c in chains:
        case.op(f"histwrite {c} {NAME}")
    for i in range(CAPTURE_SAMPLES):
        case.op(f"rd {regmap.cap_buffer(0, regmap.CAP_BUFFER_OBS, i):05X} 00000000 00000000")
    case.lines.append("end")
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "script.txt").write_text("\n".join(case.lines) + "\n")
    for filename, text in case.files.items():
        (folder / filename).write_text(text)


def read_parameters(path):
    draws = defaultdict(dict)
    header = {}
    for line in path.read_text().splitlines():
        name, *fields = line.split()
        if len(fields) == 1:
            header[name] = float(fields[0])
        else:
            draws[name][tuple(int(f) for f in fields[:-1])] = float(fields[-1])
    arrays = {}
    for name in VECTOR_DRAWS:
        values = draws[name]
        arrays[name] = np.array([values[(k,)] for k in range(len(values))])
    for order in plant.PA_ORDERS[1:]:
        arrays[f"nonlinear_spread_{order}"] = np.array(
            [draws["nonlinear_spread"][(order, k)] for k in range(plant.ELEMENTS)])
        arrays[f"nonlinear_phase_deg_{order}"] = np.array(
            [draws["nonlinear_phase_deg"][(order, k)] for k in range(plant.ELEMENTS)])
        memory = np.zeros((plant.ELEMENTS, plant.PA_MEMORY))
        for k in range(plant.ELEMENTS):
            for m in range(1, plant.PA_MEMORY):
                memory[k, m] = draws["memory_spread"][(order, k, m)]
        arrays[f"memory_spread_{order}"] = memory
    arrays["path_magnitude"] = np.ones((plant.PORTS, 3))
    arrays["path_phase"] = np.zeros((plant.PORTS, 3))
    for (port, tap), value in draws["path_magnitude"].items():
        arrays["path_magnitude"][port, tap] = value
    for (port, tap), value in draws["path_phase"].items():
        arrays["path_phase"][port, tap] = value
    return int(header["chain"]), int(header["seed"]), header["loop_delay"], arrays


def read_dac(path, lanes):
    words = [int(line, 16) for line in path.read_text().split()]
    lane_words = [(w >> (32 * lane)) & 0xFFFFFFFF for w in words for lane in range(lanes)]
    i = fixed.as_int([w & 0xFFFF for w in lane_words])
    q = fixed.as_int([w >> 16 for w in lane_words])
    i = np.where(i >= 32768, i - 65536, i)
    q = np.where(q >= 32768, q - 65536, q)
    return i + 1j * q


def read_probe(path):
    events = []
    rows = []
    for line in path.read_text().splitlines():
        if line.startswith("#"):
            fields = line.split()[1:]
            events.append((fields[0], [float(f) for f in fields[1:]]))
        else:
            rows.append([float(f) for f in line.split()])
    return events, np.array(rows)


def transmit_switched(sub, u, plant_beams):
    """Main lobe and ports like Subarray.transmit, with the beam given per plant sample. A PA
    memory tap sees the steering its sample was sent with, and the load pull and far-field
    response of the output sample's own beam."""
    drive = plant.fir(plant.interpolate(np.asarray(u) / plant.FULL_SCALE * plant.DRIVE),
                      plant.ANALOG_TAPS)
    count = len(drive)
    steering = np.array([sub.steering[b] for b in plant_beams])
    load = np.array([sub.load[b] for b in plant_beams])
    response = np.array([sub.response[b] for b in plant_beams])
    z = steering * drive[:, None]
    outputs = np.zeros((count, plant.ELEMENTS), dtype=np.complex128)
    for index, order in enumerate(plant.PA_ORDERS):
        term = z * np.abs(z) ** (order - 1)
        for m in range(plant.PA_MEMORY):
            lag = m * plant.OVERSAMPLE
            coefficient = sub.pa[:, index, m][None, :] * (load if order > 1 else np.ones_like(load))
            outputs[lag:] += coefficient[lag:] * term[:count - lag]
    main_lobe = np.sum(response * outputs, axis=1) / plant.ELEMENTS
    ports = np.zeros((plant.PORTS, len(u)), dtype=np.complex128)
    for port in range(plant.PORTS):
        members = sub.port_of == port
        summed = sub.coupling[port] * (outputs[:, members] @ sub.routing[members])
        ports[port] = plant.fir(plant.decimate(summed), sub.port_path[port])
    return plant.Transmission(main_lobe, plant.decimate(main_lobe), ports)


class Checker:
    def __init__(self):
        self.failures = []
        self.lines = []

    def relative(self, label, seen, expected, count_expected=None):
        seen = np.asarray(seen)
        expected = np.asarray(expected)
        if count_expected is not None and len(seen) < count_expected:
            self.failures.append(f"{label}: {len(seen)} samples, expected {count_expected}")
        if len(seen) == 0:
            self.failures.append(f"{label}: nothing to compare")
            return
        scale = np.sqrt(np.mean(np.abs(expected) ** 2))
        error = np.max(np.abs(seen - expected)) / scale
        self.lines.append(f"{label:52s} {len(seen):6d} samples, max error {error:.2e} of rms")
        if error > RELATIVE_LIMIT:
            self.failures.append(f"{label}: max error {error:.2e} of rms, bound "
                                 f"{RELATIVE_LIMIT:.0e}")

    def condition(self, label, ok, detail):
        self.lines.append(f"{label:52s} {detail}")
        if not ok:
            self.failures.append(f"{label}: {detail}")


def check_chain(build, folder, chain, observed, checker):
    lanes = BUILDS[build].lanes
    seed, first_beam, second_beam, _, _ = SETUPS[build][chain]
    files = {kind: folder / f"{kind}_{NAME}_{chain}.{ext}"
             for kind, ext in (("plant", "txt"), ("out", "hex"), ("ml", "txt"), ("ports", "txt"),
                               ("adc", "txt"), ("hist", "txt"))}
    for path in files.values():
        if not path.exists():
            raise FileNotFoundError(path)
    saved_chain, saved_seed, loop_delay, draws = read_parameters(files["plant"])
    checker.condition(f"chain {chain}: saved chain and seed", (saved_chain, saved_seed)
                      == (chain, seed), f"chain {saved_chain}, seed {saved_seed}")
    u = read_dac(files["out"], lanes)
    samples = len(u)
    inputs = len((folder / f"tx_{NAME}_{chain}.hex").read_text().split())
    checker.condition(f"chain {chain}: DAC samples", samples == 2 * inputs and np.any(u != 0),
                      f"{samples} samples, rms {np.sqrt(np.mean(np.abs(u) ** 2)):.0f} LSB")
    sub = plant.Subarray(build, chain, seed, [0, first_beam, second_beam], loop_delay, draws)

    events, port_rows = read_probe(files["ports"])
    points = [(int(v[1]), int(v[0])) for kind, v in events if kind == "point"]
    selects = [(int(v[1]), int(v[0])) for kind, v in events if kind == "select"]
    gains = [(int(v[3]), int(v[0]), int(v[1]), v[2]) for kind, v in events if kind == "gain"]
    checker.condition(f"chain {chain}: beam switches", [b for _, b in points]
                      == [first_beam, second_beam], f"{points}")
    switch = points[-1][0]

    # Beam of every plant sample, aligned
    plant_beams = np.zeros(2 * samples, dtype=np.int64)
    for start, beam in points:
        plant_beams[2 * start:] = beam
    switched = transmit_switched(sub, u, plant_beams)
    before = sub.transmit(u, first_beam)
    after = sub.transmit(u, second_beam)

    # Main lobe at the plant rate
    ml = np.loadtxt(files["ml"], ndmin=2)
    index = np.round(2 * ml[:, 0]).astype(np.int64)
    seen = ml[:, 1] + 1j * ml[:, 2]
    checker.condition(f"chain {chain}: main-lobe record indices",
                      np.array_equal(index, np.arange(len(index))), f"0 to {index[-1]}")
    checker.relative(f"chain {chain}: main lobe, plant rate", seen,
                     switched.main_lobe[index], 2 * samples - 48)
    keep = index < 2 * switch
    checker.relative(f"chain {chain}: main lobe before switch, Python plant", seen[keep],
                     before.main_lobe[index[keep]])
    keep = index >= 2 * switch + plant.OVERSAMPLE * (plant.PA_MEMORY - 1)
    checker.relative(f"chain {chain}: main lobe after switch, Python plant", seen[keep],
                     after.main_lobe[index[keep]])

    # Main lobe and ports at the DPD rate
    j = port_rows[:, 0].astype(np.int64)
    checker.condition(f"chain {chain}: port record indices", np.array_equal(j, np.arange(len(j))),
                      f"0 to {j[-1]}")
    lobe = port_rows[:, 1] + 1j * port_rows[:, 2]
    checker.relative(f"chain {chain}: main lobe, DPD rate", lobe, switched.main_lobe_dpd[j],
                     samples - 47)
    early = j < switch - 30
    late = j >= switch + 30
    checker.relative(f"chain {chain}: main lobe DPD before switch, Python plant", lobe[early],
                     before.main_lobe_dpd[j[early]])
    checker.relative(f"chain {chain}: main lobe DPD after switch, Python plant", lobe[late],
                     after.main_lobe_dpd[j[late]])
    for port in range(plant.PORTS):
        values = port_rows[:, 3 + 2 * port] + 1j * port_rows[:, 4 + 2 * port]
        checker.relative(f"chain {chain}: port {port}", values, switched.ports[port][j])
        checker.relative(f"chain {chain}: port {port} before switch, Python plant",
                         values[early], before.ports[port][j[early]])
        checker.relative(f"chain {chain}: port {port} after switch, Python plant",
                         values[late], after.ports[port][j[late]])

    # History kept for the firmware
    history = np.loadtxt(files["hist"], ndmin=2)
    k = history[:, 0].astype(np.int64)
    checker.relative(f"chain {chain}: main-lobe history", history[:, 1] + 1j * history[:, 2],
                     switched.main_lobe_dpd[k], samples - 47)

    # ADC
    if chain != observed:
        lines = len(files["adc"].read_text().splitlines())
        checker.condition(f"chain {chain}: no ADC samples off the ADC's chain", lines == 0,
                          f"{lines} samples")
        return
    adc = np.loadtxt(files["adc"], ndmin=2)
    n = adc[:, 0].astype(np.int64)
    port_seen = adc[:, 1].astype(np.int64)
    gain_seen = adc[:, 2]
    analog = adc[:, 3] + 1j * adc[:, 4]
    code = adc[:, 5] + 1j * adc[:, 6]
    checker.condition(f"chain {chain}: ADC indices", np.array_equal(n, np.arange(len(n)))
                      and len(n) == samples, f"{len(n)} of {samples}")
    port_expected = np.zeros(samples, dtype=np.int64)
    for start, port in selects:
        port_expected[start:] = port
    checker.condition(f"chain {chain}: ADC port", np.array_equal(port_seen, port_expected[n]),
                      f"ports {sorted(set(port_seen.tolist()))}")
    beam_at = np.zeros(samples, dtype=np.int64)
    for start, beam in points:
        beam_at[start:] = beam
    gain_expected = np.full(samples, DEFAULT_GAIN)
    table = {}
    events_in_order = sorted([(s, 0, b) for s, b in points] + [(s, 1, p) for s, p in selects]
                             + [(s, 2, (b, p, g)) for s, b, p, g in gains], key=lambda e: e[0])
    beam, port = 0, 0
    for position in range(samples):
        while events_in_order and events_in_order[0][0] <= position:
            _, kind, value = events_in_order.pop(0)
            if kind == 0:
                beam = value
            elif kind == 1:
                port = value
            else:
                table[value[0], value[1]] = value[2]
        gain_expected[position] = table.get((beam, port), DEFAULT_GAIN)
    checker.condition(f"chain {chain}: receiver gain", np.array_equal(gain_seen, gain_expected[n]),
                      f"gains {sorted(set(gain_seen.tolist()))}")
    delayed = np.array([stimulus.fractional_delay(switched.ports[p], loop_delay, half_width=64)
                        for p in range(plant.PORTS)])
    checker.relative(f"chain {chain}: ADC before noise, delay {loop_delay}", analog,
                     gain_expected[n] * delayed[port_expected[n], n])
    reach = int(np.floor(loop_delay)) + 64
    clean = (n < switch + int(np.floor(loop_delay)) - 100) | (n > switch + reach + 40)
    direct = np.where(n < switch + int(np.floor(loop_delay)), 0, 1)
    reference = np.array([[stimulus.fractional_delay(t.ports[p], loop_delay, half_width=64)
                           for p in range(plant.PORTS)] for t in (before, after)])
    checker.relative(f"chain {chain}: ADC away from switch, Python plant", analog[clean],
                     gain_expected[n[clean]]
                     * reference[direct[clean], port_expected[n[clean]], n[clean]])

    # Noise, rounding and clipping
    sigma = plant.FULL_SCALE * 10 ** (plant.NOISE_DBFS / 20) / np.sqrt(2)
    inside = (np.abs(analog.real) < 32767 - 8 * sigma) & (np.abs(analog.imag) < 32767 - 8 * sigma)
    residual = (code - analog)[inside]
    spread = np.sqrt(np.mean(np.concatenate((residual.real, residual.imag)) ** 2))
    expected_spread = np.sqrt(sigma ** 2 + 1 / 12)
    checker.condition(f"chain {chain}: ADC noise rms", abs(spread / expected_spread - 1) < 0.05,
                      f"{spread:.3f} LSB, expected {expected_spread:.3f}")
    checker.condition(f"chain {chain}: ADC noise mean and I/Q correlation",
                      abs(np.mean(residual.real)) < 0.3 and abs(np.mean(residual.imag)) < 0.3
                      and abs(np.corrcoef(residual.real, residual.imag)[0, 1]) < 0.06,
                      f"mean {np.mean(residual):.3f}")
    checker.condition(f"chain {chain}: ADC codes within noise",
                      np.all(np.abs(residual.real) < 8 * sigma + 1)
                      and np.all(np.abs(residual.imag) < 8 * sigma + 1), "8 sigma")
    rails = 0
    for part_analog, part_code in ((analog.real, code.real), (analog.imag, code.imag)):
        high = part_analog > 32767 + 8 * sigma
        low = part_analog < -32768 - 8 * sigma
        rails += int(np.sum(high) + np.sum(low))
        checker.condition(f"chain {chain}: clipping", np.all(part_code[high] == 32767)
                          and np.all(part_code[low] == -32768)
                          and np.all((part_code >= -32768) & (part_code <= 32767)),
                          f"{int(np.sum(high) + np.sum(low))} samples beyond full scale")
    checker.condition(f"chain {chain}: clipping exercised", rails > 0, f"{rails} clipped")

    # The capture engine's observation buffer against the ADC samples
    reads = {}
    for address, data in APB_READ.findall((folder / "sim.log").read_text()):
        reads[int(address, 16)] = int(data, 16)
    window = capture_window(build)
    base = regmap.cap_buffer(0, regmap.CAP_BUFFER_OBS)
    words = [reads.get(base + 4 * i) for i in range(CAPTURE_SAMPLES)]
    sent = fixed.pack_iq(code.real[window.t:window.t + CAPTURE_SAMPLES].astype(np.int64),
                         code.imag[window.t:window.t + CAPTURE_SAMPLES].astype(np.int64))
    wrong = sum(1 for w, e in zip(words, sent) if w != int(e))
    checker.condition(f"chain {chain}: capture buffer against the ADC", wrong == 0
                      and len(sent) == CAPTURE_SAMPLES,
                      f"{CAPTURE_SAMPLES - wrong} of {CAPTURE_SAMPLES} words, trigger {window.t}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", choices=sorted(BUILDS), required=True)
    parser.add_argument("--sim", help="testbench binary; without it the records in --out "
                        "are checked as they are")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    folder = Path(args.out)

    if args.sim:
        write_case(args.build, folder)
        command = [args.sim, f"+case={folder}", f"+outdir={folder}", "+seed=1", "+verbose",
                   "+verilator+seed+1", "+verilator+rand+reset+2"]
        with open(folder / "sim.log", "w") as log:
            status = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                    stdin=subprocess.DEVNULL).returncode
        if status != 0 or "PASS" not in (folder / "sim.log").read_text():
            print(f"plant check {args.build}: simulation failed, see {folder / 'sim.log'}")
            return 2

    checker = Checker()
    try:
        for chain in sorted(SETUPS[args.build]):
            check_chain(args.build, folder, chain, OBSERVED[args.build], checker)
    except (FileNotFoundError, ValueError, IndexError, KeyError) as problem:
        print(f"plant check {args.build}: cannot compare ({type(problem).__name__}: {problem})")
        return 2
    for line in checker.lines:
        print(line)
    for failure in checker.failures:
        print(f"ERROR: {failure}")
    print(f"plant check {args.build}: {'FAIL' if checker.failures else 'PASS'}")
    return 1 if checker.failures else 0


if __name__ == "__main__":
    sys.exit(main())
