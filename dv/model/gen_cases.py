#!/usr/bin/env python3
"""Generates the top-level test cases of both builds from the reference model."""

import argparse
import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from lbg_model import (adapt, adapt_ctrl, capture, chain, compiler, fixed, hb,  # noqa: E402
                       obs_model, quality, regmap, solver, stimulus, update_bound)
from lbg_model.beam import Command  # noqa: E402
from lbg_model.casefile import Case, counter_checks  # noqa: E402
from lbg_model.gmp import identity_lut  # noqa: E402
from lbg_model.params import (ACTUATOR_INPUT_LATENCY, BEAM_AFTER_BEAM,  # noqa: E402
                              BEAM_AFTER_TX_OFF, BEAM_TX_OFF, BUILDS, CAP_WATCHDOG_RESET,
                              CAPTURE_COMPLETE_AFTER_WINDOW, CAPTURE_SAMPLES,
                              CAPTURE_STATE_ARMED, CAPTURE_STATE_COMPLETE,
                              CAPTURE_STATE_FILLING, CAPTURE_STATE_IDLE, DAC_AFTER_TAP_MAX,
                              DAC_AFTER_TAP_MIN, DAC_DECIDE_DELAY, DECIDE_AFTER_EXEC,
                              EXEC_AFTER_SWITCH_BEAT, LATE_SWITCH_BEATS, OBS_DECIDE_DELAY,
                              REJECT_CODES, REJECT_DAC_MISS, REJECT_NEXT_COMMAND,
                              REJECT_OBSERVATION_MISSING, REJECT_PORT_CHANGE,
                              REJECT_REFERENCE_MISSING, REJECT_SATURATION, REJECT_WATCHDOG,
                              REPO_ROOT, SLOT_STATE_FREE, TAP_AFTER_ACTUATOR_INPUT,
                              TAP_DECIDE_DELAY, TAP_LATENCY, TX_OFF_AFTER_BEAM,
                              WATCHDOG_AFTER_DECIDE)

DEFAULT_ROOT = REPO_ROOT / "build" / "cases"

# CFR tuning for the 8.0 dB PAPR target, thresholds in dB above the input rms
CFR_RMS_DBFS = -14.0
CFR_THRESHOLD_DB = (8.0, 7.7)
CFR_OCCUPIED_EDGE = 0.1934

# Clocks to let the first preload finish before samples arrive
PRELOAD_WAIT = 300

# Slot RAM against preloads (beam store section). A preload taken in D starts at the store in
# D+1 and reads the slot in D+2 to D+65, and late commands are taken 67 clocks apart. A slot
# window write that arrives in A reads in the first clock R from A+2 on and writes in the first
# clock W from R+3 on in which no preload reads, and is answered in W+1. A window access whose
# request comes in S+1 and is answered k clocks later completes in S+k+2 (register section).
PRELOAD_START = 1
PRELOAD_READS = (2, 65)
LATE_TAKE_SPACING = 67
SLOT_WRITE_READ_AFTER = 2
SLOT_WRITE_WRITE_AFTER = 3
WINDOW_COMPLETION = 2
WIN_MAX_LATENCY = 256


def slot_write_answer(arrival, takes):
    """Clock of the answer to a slot window write that arrives in a clock, with preloads taken
    in the given clocks."""
    def reading(clock):
        return any(d + PRELOAD_READS[0] <= clock <= d + PRELOAD_READS[1] for d in takes)

    read = arrival + SLOT_WRITE_READ_AFTER
    while reading(read):
        read += 1
    write = read + SLOT_WRITE_WRITE_AFTER
    while reading(write):
        write += 1
    return write + 1


# Capture cases: every capture interrupt enabled, the observation played this
# many clocks after the DAC handshake, and the status fields the cases check
CAPTURE_IRQS = ((1 << regmap.IRQ_CAP_DONE) | (1 << regmap.IRQ_CAP_REJECT)
                | (1 << regmap.IRQ_CAP_DECLINE))
PLAY_DELAY = 24
SLOT_STATUS_MASK = 0x373
CAPTURE_BUFFERS = (regmap.CAP_BUFFER_X, regmap.CAP_BUFFER_U, regmap.CAP_BUFFER_OBS)
CAPTURE_BUFFER_NAMES = {regmap.CAP_BUFFER_X: "x", regmap.CAP_BUFFER_U: "u",
                        regmap.CAP_BUFFER_OBS: "obs"}
RECORD_MASK_NO_PORT = 0xFF01F1F3
CAP_SLOT_BUSY = 1 << 9

# Rejections that capture_reject_before_handshake places ahead of its chain disable
HANDSHAKE_VARIANTS = ("watchdog", "tx_off", "input")

# Firmware capture mode: the result registers a case reads back
RESULT_NAMES = {adapt.RES_ALIGN: "lag and frac", adapt.RES_GAIN_I: "gain, real mantissa",
                adapt.RES_GAIN_Q: "gain, imaginary mantissa", adapt.RES_GAIN_EXP: "gain exponent",
                adapt.RES_NMSE: "NMSE", adapt.RES_ACP: "adjacent-channel power",
                adapt.RES_ENERGY: "reference energy"}


def q14(value):
    """A complex Q2.14 register value."""
    return int(round(value.real * 0x4000)), int(round(value.imag * 0x4000))


def equalizer_for(coupler):
    """Least-squares 5-tap inverse of a centred coupler filter, taps in Q2.14.

    Tap k of the equalizer delays by k - 2 samples and tap j of the coupler by
    j - centre, so their cascade should be a unit pulse at delay 0.
    """
    centre = len(coupler) // 2
    delays = range(-2 - centre, 3 + centre)
    matrix = np.zeros((len(delays), 5), dtype=np.complex128)
    for row, m in enumerate(delays):
        for k in range(5):
            j = m - (k - 2) + centre
            if 0 <= j < len(coupler):
                matrix[row, k] = coupler[j]
    target = np.array([1.0 if m == 0 else 0.0 for m in delays])
    taps = np.linalg.lstsq(matrix, target, rcond=None)[0]
    return tuple(q14(t) for t in taps)


def never_late_spacing(build):
    return BEAM_AFTER_BEAM[build.name]


def chain_mask(chains):
    return sum(1 << c for c in chains)


def threshold_code(rms_dbfs, above_db):
    return int(round(32768 * 10 ** ((rms_dbfs + above_db) / 20)))


def enable_and_commit(case, chains):
    case.wr(regmap.CHAIN_ENABLE, chain_mask(chains), "enable")
    case.wr(regmap.COMMIT, chain_mask(chains), "commit")


def write_meta(folder, meta):
    (folder / "case.json").write_text(json.dumps(meta, indent=1, sort_keys=True) + "\n")


class Generator:
    def __init__(self, build_name, root, hb_coeffs):
        self.build = BUILDS[build_name]
        self.root = Path(root)
        self.hb_coeffs = hb_coeffs
        self.written = []

    def config(self, **fields):
        return chain.ChainConfig(build=self.build.name, hb_coeffs=self.hb_coeffs, **fields)

    def save(self, case, meta=None):
        folder = case.write(self.root)
        write_meta(folder, dict(meta or {}, build=self.build.name, case=case.name))
        self.written.append(folder)

    def input_length(self, small, large):
        return small if self.build.name == "small" else large

    # register reset values
    def regs_reset(self):
        case = Case("regs_reset", self.build, "reset value of every register")
        case.wait(4)
        for register in regmap.reset_values(self.build):
            case.rd(register.address, register.reset, register.mask, register.name)
        self.save(case)

    # identity DPD, CFR off, one beam command
    def hb_passthrough(self):
        case = Case("hb_passthrough", self.build,
                    "CFR off, identity LUT on beam 0, one command at an odd start")
        rng = np.random.default_rng(101)
        chains = list(range(self.build.chains))
        count = self.input_length(4000, 3000)
        for c in chains:
            case.load_lut(c, 0, identity_lut())
        enable_and_commit(case, chains)
        results = {}
        for c in chains:
            start = 517 + 2 * c
            commands = [Command(start, 0)]
            x_i, x_q = stimulus.random_samples(rng, count, 24000)
            result = chain.run(x_i, x_q, self.config(luts={0: identity_lut()}, commands=commands))
            results[c] = (x_i, x_q, commands, result)
            case.beams(c, "pass", commands)
        case.wait(PRELOAD_WAIT)
        for c in chains:
            x_i, x_q, commands, result = results[c]
            case.expect(c, "pass", chain.dac_beats(*result.y, self.build.lanes))
            case.tx(c, "pass", x_i, x_q)
        for c in chains:
            case.op(f"drain {c}")
        for c in chains:
            counter_checks(case, c, results[c][3])
        self.save(case)

    # tone sweep for the interpolator's dynamic ripple and rejection
    def hb_tones(self):
        case = Case("hb_tones", self.build, "tone sweep through the interpolator, DPD identity")
        segment = 2048
        bins = [16, 96, 192, 288, 384, 480, 576, 640, 704, 760, 790, -400, -790]
        x_i, x_q = [], []
        for index, tone_bin in enumerate(bins):
            i, q = stimulus.tone(tone_bin / segment, segment, 0.7, phase=0.3 * index)
            x_i.append(i)
            x_q.append(q)
        x_i = np.concatenate(x_i)
        x_q = np.concatenate(x_q)
        start = 1
        commands = [Command(start, 0)]
        result = chain.run(x_i, x_q, self.config(luts={0: identity_lut()}, commands=commands))
        case.load_lut(0, 0, identity_lut())
        enable_and_commit(case, [0])
        case.beams(0, "tones", commands)
        case.wait(PRELOAD_WAIT)
        case.expect(0, "tones", chain.dac_beats(*result.y, self.build.lanes))
        case.op("dump 0 tones")
        case.tx(0, "tones", x_i, x_q)
        case.op("drain 0")
        self.save(case, {"segment": segment, "bins": bins, "amplitude": 0.7, "start": start})

    # OFDM through both CFR stages
    def cfr_ofdm(self):
        case = Case("cfr_ofdm", self.build, "OFDM through both CFR stages, identity DPD")
        carrier = stimulus.CARRIERS[self.build.name]
        symbols = self.input_length(32, 16)
        signal, _, _ = stimulus.ofdm(carrier, symbols, seed=7)
        x_i, x_q = stimulus.quantize(signal, CFR_RMS_DBFS)
        pulse = stimulus.cfr_pulse(CFR_OCCUPIED_EDGE)
        thresholds = tuple(threshold_code(CFR_RMS_DBFS, db) for db in CFR_THRESHOLD_DB)
        start = 1
        commands = [Command(start, 0)]
        result = chain.run(x_i, x_q, self.config(pulse=pulse, cfr_threshold=thresholds,
                                                 cfr_enable=(True, True),
                                                 luts={0: identity_lut()}, commands=commands))
        case.load_lut(0, 0, identity_lut())
        case.load_pulse(0, pulse)
        case.read_pulse(0, pulse, taps=(0, 62, 63, 64, 126))
        case.rd(regmap.pulse_address(0, 127), 0, comment="tap 127 reads zero")
        case.wr(regmap.chain_reg(0, regmap.CFR_THRESH0), thresholds[0])
        case.wr(regmap.chain_reg(0, regmap.CFR_THRESH1), thresholds[1])
        case.wr(regmap.chain_reg(0, regmap.CFR_CTRL), 3)
        enable_and_commit(case, [0])
        case.op(f"rderr {regmap.pulse_address(0, 63):05X}", "pulse locked while CFR is enabled")
        case.op(f"wrerr {regmap.pulse_address(0, 63):05X} 00000000")
        case.beams(0, "ofdm", commands)
        case.wait(PRELOAD_WAIT)
        case.expect(0, "ofdm", chain.dac_beats(*result.y, self.build.lanes))
        case.op("dump 0 ofdm")
        case.tx(0, "ofdm", x_i, x_q)
        case.op("drain 0")
        counter_checks(case, 0, result)
        self.save(case, {"start": start, "symbols": symbols, "seed": 7,
                         "rms_dbfs": CFR_RMS_DBFS, "thresholds": list(thresholds),
                         "peaks": [len(p) for p in result.cfr_peaks],
                         "dropped": list(result.cfr_dropped)})

    # low thresholds that run out of CPGs, random DPD, gaps and backpressure
    def cfr_stress(self):
        case = Case("cfr_stress", self.build,
                    "CFR thresholds that exhaust the CPGs, random LUT, gaps and backpressure")
        rng = np.random.default_rng(505)
        carrier = stimulus.CARRIERS[self.build.name]
        signal, _, _ = stimulus.ofdm(carrier, 2, seed=17)
        x_i, x_q = stimulus.quantize(signal, -12.0)
        pulse = stimulus.cfr_pulse(CFR_OCCUPIED_EDGE)
        pulse[:, 1] = np.round(pulse[:, 0] * 0.25 * np.cos(np.arange(len(pulse)) / 9.0))
        pulse[63, 1] = 0
        thresholds = (threshold_code(-12.0, 3.0), threshold_code(-12.0, 5.0))
        lut = stimulus.random_lut(rng, full_scale_steps=0)
        commands = [Command(3, 4)]
        result = chain.run(x_i, x_q, self.config(pulse=pulse, cfr_threshold=thresholds,
                                                 cfr_enable=(True, True), luts={4: lut},
                                                 commands=commands))
        case.load_lut(0, 4, lut)
        case.load_pulse(0, pulse)
        case.wr(regmap.chain_reg(0, regmap.CFR_THRESH0), thresholds[0])
        case.wr(regmap.chain_reg(0, regmap.CFR_THRESH1), thresholds[1])
        case.wr(regmap.chain_reg(0, regmap.CFR_CTRL), 3)
        enable_and_commit(case, [0])
        case.op("gap 0 25")
        case.op("bp 0 20")
        case.beams(0, "stress", commands)
        case.wait(PRELOAD_WAIT)
        case.expect(0, "stress", chain.dac_beats(*result.y, self.build.lanes))
        case.tx(0, "stress", x_i, x_q)
        case.op("drain 0")
        counter_checks(case, 0, result)
        drop = 1 << regmap.IRQ_CFR_DROP
        case.rd(regmap.IRQ_STATUS, drop if sum(result.cfr_dropped) else 0, drop, "CFR drop flag")
        self.save(case, {"peaks": [len(p) for p in result.cfr_peaks],
                         "dropped": list(result.cfr_dropped)})

    # actuator bypass passes x[n - d_0]
    def dpd_bypass(self):
        case = Case("dpd_bypass", self.build, "actuator bypass with a data delay on branch 0")
        rng = np.random.default_rng(606)
        count = self.input_length(3000, 2000)
        lut = stimulus.random_lut(rng)
        x_delay = (5, 1, 2, 3, 0, 0, 1, 2)
        commands = [Command(77, 2)]
        x_i, x_q = stimulus.random_samples(rng, count, 30000)
        result = chain.run(x_i, x_q, self.config(luts={2: lut}, commands=commands,
                                                 x_delay=x_delay, dpd_bypass=True))
        case.load_lut(0, 2, lut)
        case.wr(regmap.chain_reg(0, regmap.GMP_X_DELAY), regmap.delay_word(x_delay))
        case.wr(regmap.chain_reg(0, regmap.DPD_CTRL), 1)
        enable_and_commit(case, [0])
        case.rd(regmap.chain_reg(0, regmap.DPD_CTRL), 1, comment="shadow")
        case.beams(0, "bypass", commands)
        case.wait(PRELOAD_WAIT)
        case.expect(0, "bypass", chain.dac_beats(*result.y, self.build.lanes))
        case.tx(0, "bypass", x_i, x_q)
        case.op("drain 0")
        counter_checks(case, 0, result)
        self.save(case)

    def random_schedule(self, rng, samples, beams, first, invalid_id):
        """Odd and even starts, pairs at exactly the never-late spacing, TX off and on."""
        name = self.build.name
        commands = [Command(first, int(beams[0]))]
        last_beam = first
        last = first
        while True:
            tight = rng.integers(3) == 0
            extra = 0 if tight else int(rng.integers(1, 400))
            if rng.integers(5) == 0 and commands[-1].beam != BEAM_TX_OFF:
                start = last + TX_OFF_AFTER_BEAM[name] + extra
                beam = BEAM_TX_OFF
            else:
                start = max(last_beam + BEAM_AFTER_BEAM[name],
                            last + BEAM_AFTER_TX_OFF[name] if commands[-1].beam == BEAM_TX_OFF
                            else 0) + extra
                beam = int(rng.choice(beams))
            if start > samples - 200:
                break
            if invalid_id is not None and rng.integers(4) == 0:
                commands.append(Command(start, invalid_id))
                invalid_id = None
            commands.append(Command(start, beam))
            last = start
            if beam != BEAM_TX_OFF:
                last_beam = start
        if invalid_id is not None:
            commands.append(Command(samples - 100, invalid_id))
        return commands

    # random LUTs per beam with a schedule under gaps and backpressure
    def gmp_random(self, name="gmp_random", seed=202, gap=20, backpressure=15):
        case = Case(name, self.build,
                    "random LUTs and delays, random schedule, gaps and backpressure")
        rng = np.random.default_rng(seed)
        chains = [0] if self.build.chains == 1 else [0, 3]
        count = self.input_length(12000, 6000)
        beams = [0, 1, 2, 5] if self.build.name == "small" else [0, 3, 7, 15]
        invalid_id = self.build.beams + 3
        results = {}
        for c in chains:
            luts = {b: stimulus.random_lut(rng) for b in beams}
            x_delay = tuple(int(v) for v in rng.integers(0, 8, 8))
            mag_delay = tuple(int(v) for v in rng.integers(0, 8, 8))
            for beam, lut in luts.items():
                case.load_lut(c, beam, lut)
            case.wr(regmap.chain_reg(c, regmap.GMP_X_DELAY), regmap.delay_word(x_delay))
            case.wr(regmap.chain_reg(c, regmap.GMP_MAG_DELAY), regmap.delay_word(mag_delay))
            commands = self.random_schedule(rng, 2 * count, beams, 301 + 2 * c, invalid_id)
            x_i, x_q = stimulus.random_samples(rng, count, 26000)
            result = chain.run(x_i, x_q, self.config(luts=luts, commands=commands,
                                                     x_delay=x_delay, mag_delay=mag_delay))
            results[c] = (x_i, x_q, commands, result, luts)
        case.wr(regmap.IRQ_ENABLE, 0x7FFFF, "all interrupt sources")
        enable_and_commit(case, chains)
        spare = self.build.beams
        for c in chains:
            mapped = regmap.slot_address(c, beams[0], 0, 0)
            case.op(f"wrerr {mapped:05X} 12345678", "mapped slot is not writable while enabled")
            case.wr(regmap.slot_address(c, spare, 5, 3), 0x0BADCAFE, "a FREE spare is writable")
            case.rd(regmap.slot_address(c, spare, 5, 3), 0x0BADCAFE)
            case.read_lut(c, beams[1], results[c][4][beams[1]], entries=range(4))
            case.op(f"gap {c} {gap}")
            case.op(f"bp {c} {backpressure}")
            case.beams(c, "rand", results[c][2])
        case.wait(PRELOAD_WAIT)
        for c in chains:
            # one command pending and a full queue behind it, nothing switched yet
            case.rd(regmap.chain_reg(c, regmap.STATUS), 0x81F, 0x1F7F, "queue full, TX off")
            case.rd(regmap.chain_reg(c, regmap.SAMPLE_LO), 0)
        for c in chains:
            x_i, x_q, commands, result, _ = results[c]
            case.expect(c, "rand", chain.dac_beats(*result.y, self.build.lanes))
            case.tx(c, "rand", x_i, x_q)
        for c in chains:
            case.op(f"drain {c}")
        for c in chains:
            counter_checks(case, c, results[c][3])
            case.rd(regmap.IRQ_STATUS, 1 << (4 * c + regmap.IRQ_INVALID),
                    1 << (4 * c + regmap.IRQ_INVALID), "invalid id flagged")
        case.wait(4)
        case.op("irq 1")
        case.wr(regmap.IRQ_STATUS, 0x7FFFF, "clear every status bit")
        case.rd(regmap.IRQ_STATUS, 0)
        case.wait(4)
        case.op("irq 0")
        self.save(case, {"commands": {c: [(x.start, x.beam) for x in results[c][2]]
                                      for c in chains}})

    def gmp_random_heavy(self):
        self.gmp_random("gmp_random_heavy", seed=212, gap=45, backpressure=40)

    # reset in the middle of streaming, then a second configuration
    def reset_traffic(self):
        case = Case("reset_traffic", self.build, "reset under traffic, reconfigure, stream again")
        rng = np.random.default_rng(303)
        count = self.input_length(6000, 4000)
        lut = stimulus.random_lut(rng, full_scale_steps=0)
        commands = [Command(101, 0)]
        x_i, x_q = stimulus.random_samples(rng, count, 20000)
        x_delay = (0, 1, 2, 3, 4, 5, 6, 7)
        first = chain.run(x_i, x_q, self.config(luts={0: lut}, commands=commands, x_delay=x_delay))
        case.load_lut(0, 0, lut)
        case.wr(regmap.chain_reg(0, regmap.GMP_X_DELAY), regmap.delay_word(x_delay),
                "changed, reset must restore")
        enable_and_commit(case, [0])
        case.beams(0, "before", commands)
        case.wait(PRELOAD_WAIT)
        case.op("bp 0 10")
        case.expect(0, "before", chain.dac_beats(*first.y, self.build.lanes))
        case.tx(0, "before", x_i, x_q)
        case.wait(count * self.build.input_interval // 2)
        case.op("reset 7")
        case.wait(10)
        for register in regmap.reset_values(self.build):
            if register.name.startswith(("GMP_X_DELAY[0]", "CHAIN_ENABLE", "STATUS[0]",
                                         "SWITCH_COUNT[0]", "IRQ_STATUS")):
                case.rd(register.address, register.reset, register.mask, f"{register.name} reset")

        lut2 = stimulus.random_lut(rng)
        commands2 = [Command(33, 1), Command(33 + 3 * never_late_spacing(self.build), 0)]
        y_i, y_q = stimulus.random_samples(rng, count, 25000)
        second = chain.run(y_i, y_q, self.config(luts={0: lut, 1: lut2}, commands=commands2))
        case.load_lut(0, 0, lut)
        case.load_lut(0, 1, lut2)
        enable_and_commit(case, [0])
        case.beams(0, "after", commands2)
        case.wait(PRELOAD_WAIT)
        case.expect(0, "after", chain.dac_beats(*second.y, self.build.lanes))
        case.tx(0, "after", y_i, y_q)
        case.op("drain 0")
        counter_checks(case, 0, second)
        self.save(case)

    # disable after a stream, then enable again from zero history
    def reenable(self):
        case = Case("reenable", self.build, "chain disable clears history and sample count")
        rng = np.random.default_rng(707)
        count = self.input_length(2000, 1500)
        lut_a = stimulus.random_lut(rng, 0)
        lut_b = stimulus.random_lut(rng, 2)
        first_cmds = [Command(51, 0)]
        second_cmds = [Command(11, 2), Command(11 + 2 * BEAM_AFTER_BEAM[self.build.name], 0)]
        x_i, x_q = stimulus.random_samples(rng, count, 22000)
        y_i, y_q = stimulus.random_samples(rng, count, 22000)
        first = chain.run(x_i, x_q, self.config(luts={0: lut_a}, commands=first_cmds))
        second = chain.run(y_i, y_q, self.config(luts={0: lut_a, 2: lut_b},
                                                 commands=second_cmds))
        case.load_lut(0, 0, lut_a)
        enable_and_commit(case, [0])
        case.beams(0, "first", first_cmds)
        case.wait(PRELOAD_WAIT)
        case.expect(0, "first", chain.dac_beats(*first.y, self.build.lanes))
        case.tx(0, "first", x_i, x_q)
        case.op("drain 0")
        case.rd(regmap.chain_reg(0, regmap.SWITCH_COUNT), 1)
        case.wr(regmap.CHAIN_ENABLE, 0, "disable")
        case.wait(20)
        case.rd(regmap.chain_reg(0, regmap.STATUS), 0x1F, 0x1F7F, "TX off, no active half")
        case.rd(regmap.chain_reg(0, regmap.SAMPLE_LO), 0)
        case.load_lut(0, 2, lut_b)
        case.wr(regmap.CHAIN_ENABLE, 1, "enable again")
        case.beams(0, "second", second_cmds)
        case.wait(PRELOAD_WAIT)
        case.expect(0, "second", chain.dac_beats(*second.y, self.build.lanes))
        case.tx(0, "second", y_i, y_q)
        case.op("drain 0")
        case.rd(regmap.chain_reg(0, regmap.SWITCH_COUNT), 1 + second.switched,
                comment="counters survive a disable")
        case.rd(regmap.chain_reg(0, regmap.SAMPLE_LO), 2 * count)
        status, mask = second.plan.status()
        case.rd(regmap.chain_reg(0, regmap.STATUS), status, mask)
        case.wr(regmap.COUNTER_CLEAR, 1)
        case.rd(regmap.chain_reg(0, regmap.SWITCH_COUNT), 0, comment="cleared")
        self.save(case)

    # new thresholds and delays committed while the stream pauses
    def commit_idle(self):
        case = Case("commit_idle", self.build,
                    "thresholds and delays committed between two parts of one stream")
        rng = np.random.default_rng(808)
        carrier = stimulus.CARRIERS[self.build.name]
        signal, _, _ = stimulus.ofdm(carrier, 2, seed=27)
        x_i, x_q = stimulus.quantize(signal, -12.0)
        first_count = self.input_length(2000, 3000)
        samples = 2 * len(x_i)
        switch_beat = 2 * first_count // self.build.lanes
        beats = samples // self.build.lanes
        old = (threshold_code(-12.0, 6.0), threshold_code(-12.0, 7.0))
        new = (threshold_code(-12.0, 4.5), threshold_code(-12.0, 6.0))
        thresholds = tuple(np.where(np.arange(beats) < switch_beat, o, n)
                           for o, n in zip(old, new))
        pulse = stimulus.cfr_pulse(CFR_OCCUPIED_EDGE)
        luts = {0: stimulus.random_lut(rng, 0), 1: stimulus.random_lut(rng, 2)}
        commands = [Command(21, 0), Command(2 * first_count + 301, 1)]
        x_delay = (1, 2, 3, 4, 0, 1, 2, 3)
        mag_delay = (0, 0, 1, 1, 2, 2, 3, 7)
        before = chain.run(x_i, x_q, self.config(pulse=pulse, cfr_threshold=thresholds,
                                                 cfr_enable=(True, True), luts=luts,
                                                 commands=commands))
        after = chain.run(x_i, x_q, self.config(pulse=pulse, cfr_threshold=thresholds,
                                                cfr_enable=(True, True), luts=luts,
                                                commands=commands, x_delay=x_delay,
                                                mag_delay=mag_delay))
        cut = 2 * first_count
        y_i = np.concatenate((before.y[0][:cut], after.y[0][cut:]))
        y_q = np.concatenate((before.y[1][:cut], after.y[1][cut:]))
        beats_out = chain.dac_beats(y_i, y_q, self.build.lanes)
        cut_beat = cut // self.build.lanes

        for beam, lut in luts.items():
            case.load_lut(0, beam, lut)
        case.load_pulse(0, pulse)
        case.wr(regmap.chain_reg(0, regmap.CFR_THRESH0), old[0])
        case.wr(regmap.chain_reg(0, regmap.CFR_THRESH1), old[1])
        case.wr(regmap.chain_reg(0, regmap.CFR_CTRL), 3)
        enable_and_commit(case, [0])
        case.beams(0, "part", commands)
        case.wait(PRELOAD_WAIT)
        case.expect(0, "first", beats_out[:cut_beat])
        case.tx(0, "first", x_i[:first_count], x_q[:first_count])
        case.op("drain 0")
        case.wr(regmap.chain_reg(0, regmap.CFR_THRESH0), new[0])
        case.wr(regmap.chain_reg(0, regmap.CFR_THRESH1), new[1])
        case.wr(regmap.chain_reg(0, regmap.GMP_X_DELAY), regmap.delay_word(x_delay))
        case.wr(regmap.chain_reg(0, regmap.GMP_MAG_DELAY), regmap.delay_word(mag_delay))
        case.wr(regmap.COMMIT, 1, "commit while no beat is in flight")
        case.expect(0, "second", beats_out[cut_beat:])
        case.tx(0, "second", x_i[first_count:], x_q[first_count:])
        case.op("drain 0")
        saturated = int(np.sum(before.saturated[:cut]) + np.sum(after.saturated[cut:]))
        case.rd(regmap.chain_reg(0, regmap.SWITCH_COUNT), 2)
        case.rd(regmap.chain_reg(0, regmap.CFR_DROP0_COUNT), before.cfr_dropped[0])
        case.rd(regmap.chain_reg(0, regmap.CFR_DROP1_COUNT), before.cfr_dropped[1])
        case.rd(regmap.chain_reg(0, regmap.DPD_SAT_COUNT), saturated)
        case.rd(regmap.chain_reg(0, regmap.SAMPLE_LO), samples)
        self.save(case, {"peaks": [len(p) for p in before.cfr_peaks],
                         "dropped": list(before.cfr_dropped)})

    # TX off as the first command, TX off twice, the shortest TX-off spacings
    def tx_off_edges(self):
        case = Case("tx_off_edges", self.build, "TX off first and twice, shortest TX-off spacings")
        rng = np.random.default_rng(909)
        name = self.build.name
        count = self.input_length(2000, 1500)
        luts = {3: stimulus.random_lut(rng, 0), 6: stimulus.random_lut(rng, 0)}
        first_beam = 200
        off = first_beam + TX_OFF_AFTER_BEAM[name]
        second_off = off + 150
        back = max(second_off + BEAM_AFTER_TX_OFF[name], first_beam + BEAM_AFTER_BEAM[name])
        commands = [Command(5, BEAM_TX_OFF), Command(first_beam, 3), Command(off, BEAM_TX_OFF),
                    Command(second_off, BEAM_TX_OFF), Command(back, 6)]
        x_i, x_q = stimulus.random_samples(rng, count, 21000)
        result = chain.run(x_i, x_q, self.config(luts=luts, commands=commands))
        for beam, lut in luts.items():
            case.load_lut(0, beam, lut)
        enable_and_commit(case, [0])
        case.beams(0, "off", commands)
        case.wait(PRELOAD_WAIT)
        case.expect(0, "off", chain.dac_beats(*result.y, self.build.lanes))
        case.tx(0, "off", x_i, x_q)
        case.op("drain 0")
        counter_checks(case, 0, result)
        self.save(case)

    # a command whose start has passed when its preload can end
    def late_switch(self):
        case = Case("late_switch", self.build, "late command switches within a bound, late flag")
        rng = np.random.default_rng(404)
        count = self.input_length(4000, 3000)
        luts = {0: stimulus.random_lut(rng, 0), 1: stimulus.random_lut(rng, 0),
                2: stimulus.random_lut(rng, 0)}
        first_start = 401
        late_start = first_start + 4
        lanes = self.build.lanes
        switch_beat = first_start // lanes + LATE_SWITCH_BEATS
        bound = lanes * switch_beat
        final_start = bound + 3 * BEAM_AFTER_BEAM[self.build.name]
        x_i, x_q = stimulus.random_samples(rng, count, 20000)
        before = [Command(first_start, 0), Command(final_start, 2)]
        after = [Command(first_start, 0), Command(late_start, 1), Command(final_start, 2)]
        res_before = chain.run(x_i, x_q, self.config(luts=luts, commands=before))
        res_after = chain.run(x_i, x_q, self.config(luts=luts, commands=after))
        for beam, lut in luts.items():
            case.load_lut(0, beam, lut)
        case.wr(regmap.IRQ_ENABLE, 1 << regmap.IRQ_LATE)
        enable_and_commit(case, [0])
        case.beams(0, "late", after)
        case.wait(PRELOAD_WAIT)
        case.expect_file(0, "late", chain.dac_beats(*res_before.y, self.build.lanes))
        case.expect_file(0, "late", chain.dac_beats(*res_after.y, self.build.lanes), ".alt")
        case.op(f"expectsw 0 late {late_start} {bound}")
        case.tx(0, "late", x_i, x_q)
        case.op("drain 0")
        case.rd(regmap.chain_reg(0, regmap.SWITCH_COUNT), 3)
        case.rd(regmap.chain_reg(0, regmap.LATE_COUNT), 1)
        case.rd(regmap.IRQ_STATUS, 1 << regmap.IRQ_LATE, 1 << regmap.IRQ_LATE)
        case.wait(4)
        case.op("irq 1")
        self.save(case, {"late_start": late_start, "bound": bound})

    # a slot write whose request arrives in the take clock of a preload while late commands are
    # taken back to back, so it waits for that preload to read and then for the next one
    def slot_write_preloads(self):
        case = Case("slot_write_preloads", self.build,
                    "slot window write arriving on a preload take between late commands, "
                    "answered behind two preloads")
        rng = np.random.default_rng(1707)
        c = 0
        spare = self.build.beams
        entry = 37
        neighbour, branch = 2, 5
        first = int(rng.integers(0, 1 << 32))
        patch = int(rng.integers(0, 1 << 32))
        count = self.input_length(1500, 3000)
        commands = [Command(0, k % 2) for k in range(10)]
        x_i, x_q = stimulus.random_samples(rng, count, 20000)

        # Clocks from the take D0 whose preload start (D0+1) is the timed pulse. The write
        # arrives in the take D1 = D0+67, so it reads after preload D1 and writes after preload
        # D2 = D0+134.
        pulse = PRELOAD_START
        takes = [k * LATE_TAKE_SPACING for k in range(4)]
        arrival = takes[1]
        answer = slot_write_answer(arrival, takes)
        latency = answer - arrival
        done = arrival + latency + WINDOW_COMPLETION - 1
        wait_states = latency + 1
        assert latency == 2 * LATE_TAKE_SPACING and WIN_MAX_LATENCY >= latency

        enable_and_commit(case, [c])
        case.op(f"dacfree {c} 1", "the DAC beats are not checked")
        target = regmap.slot_address(c, spare, entry, branch)
        beside = regmap.slot_address(c, spare, entry, neighbour)
        case.wr(beside, first, "another branch of the same word")
        case.tx(c, "late", x_i, x_q)
        case.op(f"waitin {c} 200", "samples well past every start")
        case.beams(c, "late", commands)
        case.wait(100)
        case.op("pulse preload", "D0+1, a take after a late switch")
        case.op(f"wrfrom {arrival - pulse} {target:05X} {patch:08X}",
                f"request in D1, {wait_states} wait states")
        case.op(f"winat {c} {target:05X} {arrival - pulse} {done - pulse}",
                f"answered {latency} clocks after the request")
        case.op(f"evat preload {takes[1]}", "D1 is a take")
        case.op(f"evat preload {takes[2]}", "the next take D2")
        case.rd(target, patch, comment="the write reached the slot")
        case.rd(beside, first, comment="the rest of the word kept")
        case.rd(regmap.beam_reg(c, regmap.SLOT_STATE + 4 * spare), SLOT_STATE_FREE, 0x7,
                "the spare still FREE and unlocked")
        case.op(f"waittx {c}")
        case.wait(200)
        n = len(commands)
        case.rd(regmap.chain_reg(c, regmap.SWITCH_COUNT), n, comment="every command switched")
        case.rd(regmap.chain_reg(c, regmap.LATE_COUNT), n, comment="every one late")
        case.rd(regmap.chain_reg(c, regmap.INVALID_COUNT), 0)
        last = commands[-1].beam
        half = n % 2
        case.rd(regmap.chain_reg(c, regmap.STATUS), last | (1 << 5) | (half << 6) | (last << 16),
                0x001F1F7F, "last beam active from its own slot, queue empty, no preload")
        self.save(case, {"arrival": arrival, "latency": latency, "wait_states": wait_states})


    # Capture engine at the top level. The observation is played against the
    # DAC handshakes, so what each buffer must hold follows from the model's
    # actuator input x and output u, the trigger rule and the shift
    # S = Lanes*(CAP_DELAY - P).
    def tap_inputs(self, sample, margin=16):
        """Input beats accepted by the time the tap has shown the given sample."""
        return sample // 2 + TAP_LATENCY // self.build.input_interval + margin

    def wait_complete(self, case, win, margin=16):
        """Waits until the DAC has taken a few beats past the completion of a capture."""
        case.op(f"waitdac {win.chain} {win.complete_beat() + margin}")

    def capture_begin(self, case, c, settle, delay, bypass=True):
        self.keep_captures(case)
        if bypass:
            case.wr(regmap.chain_reg(c, regmap.DPD_CTRL), 1, "bypass, u = x")
        case.wr(regmap.chain_reg(c, regmap.CAP_SETTLE), settle)
        case.wr(regmap.chain_reg(c, regmap.CAP_DELAY), delay)
        case.wr(regmap.IRQ_ENABLE, CAPTURE_IRQS)
        enable_and_commit(case, [c])

    def keep_captures(self, case):
        case.wr(adapt.ADAPT_CTRL, 0, "the engine measures nothing, captures wait for firmware")

    def capture_config(self, case, c, settle, delay, comment=None):
        case.wr(regmap.chain_reg(c, regmap.CAP_SETTLE), settle, comment)
        case.wr(regmap.chain_reg(c, regmap.CAP_DELAY), delay)
        case.wr(regmap.COMMIT, 1 << c)

    def window(self, c, beam, start, settle, delay):
        return capture.Window(c, beam, start, settle, delay, PLAY_DELAY, self.build.lanes)

    def capture_stream(self, case, c, name, commands, count, rng, faults=(), present=None,
                       port=1, patch=None, fill=None, luts=None, input_faults=()):
        """Model run, beam file, DAC expectation, observation play and tx feed.

        Without luts the chain runs in bypass, where any set stands in for the
        LUTs. Input faults are (kind, input beat, offset) for obsfault.
        """
        x_i, x_q = stimulus.random_samples(rng, count, 24000)
        bypass = luts is None
        if bypass:
            luts = {cmd.beam: identity_lut() for cmd in commands if cmd.beam < self.build.beams}
        result = chain.run(x_i, x_q, self.config(commands=commands, luts=luts,
                                                 dpd_bypass=bypass))
        obs_i, obs_q = capture.observation(*result.a)
        if patch:
            patch(obs_i, obs_q)
        dac_beats = 2 * count // self.build.lanes
        lines = capture.play_lines(obs_i, obs_q, self.build.lanes, dac_beats, present)
        case.files[f"obs_{name}.hex"] = "".join(line + "\n" for line in lines)
        case.beams(c, name, commands)
        case.wait(PRELOAD_WAIT)
        case.expect(c, name, chain.dac_beats(*result.y, self.build.lanes))
        if fill is not None:
            case.op(f"obsfill {fill[0]} {fill[1]}", "filler beats in clocks of no window")
        fault_text = "".join(f" {kind} {beat}" for kind, beat in faults)
        case.op(f"obsplay {c} {name} {PLAY_DELAY} {port}{fault_text}")
        for kind, beat, offset in input_faults:
            case.op(f"obsfault {c} {kind} {beat} {offset}")
        case.tx(c, name, x_i, x_q)
        return capture.Stream(result.c2, result.a, (obs_i, obs_q), result)

    def slot_status(self, case, slot, state, code, queued, comment=None):
        case.rd(regmap.cap_slot_status(slot), state | (code << 4) | (int(queued) << 8),
                SLOT_STATUS_MASK, comment)

    def slot_record(self, case, slot, win, port, check_port=True):
        mask = 0xFFFFFFFF if check_port else RECORD_MASK_NO_PORT
        case.rd(regmap.cap_slot_record(slot), win.record(port), mask, "chain, port, beam, slot")
        case.rd(regmap.cap_slot_trigger_lo(slot), win.t & 0xFFFFFFFF, comment="trigger")
        case.rd(regmap.cap_slot_trigger_hi(slot), win.t >> 32, 0xFFFF)

    def capture_counts(self, case, complete, declined=0, rejected=None):
        rejected = rejected or {}
        case.rd(regmap.CAP_COMPLETE_COUNT, complete, comment="completed")
        case.rd(regmap.CAP_DECLINE_COUNT, declined, comment="declined")
        for code in REJECT_CODES:
            case.rd(regmap.cap_reject_count(code), rejected.get(code, 0),
                    comment=f"rejected with code {code}")

    def irq_status(self, case, bits, clear=True):
        expected = sum(1 << b for b in bits)
        case.rd(regmap.IRQ_STATUS, expected, CAPTURE_IRQS, "capture interrupt bits")
        case.wait(4)
        case.op(f"irq {int(bool(bits))}")
        if clear and bits:
            case.wr(regmap.IRQ_STATUS, CAPTURE_IRQS, "clear")
            case.rd(regmap.IRQ_STATUS, 0, CAPTURE_IRQS)
            case.wait(4)
            case.op("irq 0")

    def spot_check(self, case, slot, buffers, rng, ends=64, sample=32):
        """Reads x, u and o of a few samples: both ends of the buffers and random ones."""
        picks = sorted(set(range(ends)) | set(range(CAPTURE_SAMPLES - ends, CAPTURE_SAMPLES))
                       | set(int(v) for v in rng.integers(0, CAPTURE_SAMPLES, sample)))
        for buffer, words in zip(CAPTURE_BUFFERS, buffers):
            for i in picks:
                case.rd(regmap.cap_buffer(slot, buffer, i), int(words[i]))

    def full_readback(self, case, slot, name, buffers):
        for buffer, words in zip(CAPTURE_BUFFERS, buffers):
            label = f"{name}_{CAPTURE_BUFFER_NAMES[buffer]}"
            case.hexfile(f"mem_{label}.hex", words, 8)
            case.op(f"rdmem {regmap.cap_buffer(slot, buffer):05X} {label}",
                    "every word of the buffer")

    def capture_chain(self, default):
        return default if self.build.chains > 1 else 0

    # clean dwells at several settling offsets and loop delays, readout and release
    def capture_dwell(self):
        case = Case("capture_dwell", self.build,
                    "three clean captures at different CAP_SETTLE and CAP_DELAY, readout, release")
        rng = np.random.default_rng(1101)
        c = self.capture_chain(2)
        lanes = self.build.lanes
        settings = [(0, PLAY_DELAY), (37, PLAY_DELAY + 3), (1000, PLAY_DELAY - 8)]
        first = 301
        wins = [self.window(c, 1, first, *settings[0])]
        wins.append(self.window(c, 3, wins[0].t + CAPTURE_SAMPLES + 3000, *settings[1]))
        wins.append(self.window(c, 5, wins[1].t + CAPTURE_SAMPLES + 8000 + 1, *settings[2]))
        commands = [Command(w.start, w.beam, True) for w in wins]
        count = (wins[2].t + CAPTURE_SAMPLES + 4000) // 2
        spans = [w.beats for w in wins]
        margin = 16
        # a real predistorter on every beam, so x and u differ
        luts = {w.beam: stimulus.pa_inverse_lut(rng) for w in wins}

        def present(j):
            return any(lo - margin <= j <= hi + margin for lo, hi in spans)

        filler_tid = c if self.build.name == "small" else 0
        for beam, lut in luts.items():
            case.load_lut(c, beam, lut)
        self.capture_begin(case, c, *settings[0], bypass=False)
        case.rd(regmap.CAP_WATCHDOG, CAP_WATCHDOG_RESET, comment="watchdog reset value")
        case.rd(regmap.CAP_QUEUE, 0)
        case.rd(regmap.CAP_RELEASE, 0, comment="write-only reads zero")
        case.op(f"wrerr {regmap.CAP_QUEUE:05X} 00000000", "read-only")
        case.op(f"wrerr {regmap.CAP_COMPLETE_COUNT:05X} 00000000")
        case.op(f"wrerr {regmap.cap_reject_count(REJECT_DAC_MISS):05X} 00000000")
        case.op(f"rderr {regmap.CAP_WATCHDOG + 2:05X}", "not aligned")
        case.op(f"rderr {regmap.CAP_BASE + 0x64:05X}", "unlisted")
        case.op(f"wrerr {regmap.cap_buffer(0, 0, 3):05X} 00000000", "buffers are read-only")
        case.op(f"wrerr {regmap.cap_buffer(1, regmap.CAP_BUFFER_U, 3):05X} 00000000")
        for slot in range(2):
            case.op(f"rderr {regmap.cap_buffer(slot, 3, 0):05X}", "no fourth buffer")
            case.op(f"rderr {regmap.cap_buffer(slot, 3, CAPTURE_SAMPLES - 1):05X}")
        case.op(f"wrserr {regmap.CAP_WATCHDOG:05X} 00000123 3", "window write needs pstrb F")
        case.rd(regmap.CAP_WATCHDOG, CAP_WATCHDOG_RESET, comment="unchanged")
        stream = self.capture_stream(case, c, "dwell", commands, count, rng, present=present,
                                     port=2, fill=(filler_tid, 60), luts=luts)
        words = [w.buffers(stream) for w in wins]

        # first capture while it fills, later settings committed meanwhile
        case.op(f"waitin {c} {self.tap_inputs(wins[0].t + 2000)}")
        self.slot_status(case, 0, CAPTURE_STATE_FILLING, 0, False, "filling")
        case.op(f"rderr {regmap.cap_buffer(0, 0, 5):05X}", "slot being written")
        case.op(f"rderr {regmap.cap_buffer(0, regmap.CAP_BUFFER_U, 6000):05X}")
        case.op(f"rderr {regmap.cap_buffer(0, regmap.CAP_BUFFER_OBS, 8000):05X}")
        case.rd(regmap.cap_slot_record(0), wins[0].record(2), comment="window open, port known")
        case.wr(regmap.CAP_RELEASE, 3, "no effect on a filling or idle slot")
        self.slot_status(case, 0, CAPTURE_STATE_FILLING, 0, False)
        self.slot_status(case, 1, CAPTURE_STATE_IDLE, 0, False)
        self.capture_config(case, c, *settings[1], "used by the next allocation only")
        self.wait_complete(case, wins[0])
        self.slot_status(case, 0, CAPTURE_STATE_COMPLETE, 0, True, "complete and queued")
        self.slot_record(case, 0, wins[0], 2)
        case.rd(regmap.CAP_QUEUE, 0x11, comment="slot 0 queued and at the head")
        self.capture_counts(case, 1)
        self.irq_status(case, [regmap.IRQ_CAP_DONE])
        self.spot_check(case, 0, words[0], rng, ends=8, sample=8)

        # second capture into slot 1, settle rounded in the large build
        case.op(f"waitin {c} {self.tap_inputs(wins[1].start + 200)}")
        self.capture_config(case, c, *settings[2])
        if wins[1].t - wins[1].start > 400:
            self.slot_status(case, 1, CAPTURE_STATE_ARMED, 0, False, "armed")
            case.rd(regmap.cap_slot_record(1), wins[1].record(0), comment="port 0 until open")
        case.op(f"waitin {c} {self.tap_inputs(wins[1].t + 3000)}")
        self.slot_status(case, 1, CAPTURE_STATE_FILLING, 0, False)
        case.op(f"rderr {regmap.cap_buffer(1, 0, 0):05X}", "slot being written")
        case.rd(regmap.cap_buffer(0, regmap.CAP_BUFFER_OBS, 77), int(words[0][2][77]),
                comment="complete slot reads")
        self.wait_complete(case, wins[1])
        self.slot_status(case, 1, CAPTURE_STATE_COMPLETE, 0, True)
        self.slot_record(case, 1, wins[1], 2)
        case.rd(regmap.CAP_QUEUE, 0x13, comment="both queued, slot 0 at the head")
        self.spot_check(case, 1, words[1], rng)
        case.rd(0xA0014, int(words[1][0][5]), comment="x of sample 5 of slot 1")
        case.rd(0xA8014, int(words[1][1][5]), comment="its u")
        case.rd(0xB0014, int(words[1][2][5]), comment="its observation")

        # release slot 1, the third capture takes it
        case.wr(regmap.CAP_RELEASE, 2, "firmware release")
        self.slot_status(case, 1, CAPTURE_STATE_IDLE, 0, False, "released")
        case.rd(regmap.CAP_QUEUE, 0x11)
        case.op(f"waitin {c} {self.tap_inputs(wins[2].start + 400)}")
        self.slot_status(case, 1, CAPTURE_STATE_ARMED, 0, False, "reused, settling")
        case.rd(regmap.cap_slot_record(1), wins[2].record(0), comment="port 0 until open")
        case.op(f"rderr {regmap.cap_buffer(1, 1, 100):05X}", "armed slot is not readable")
        self.spot_check(case, 0, words[0], rng, ends=4, sample=16)
        self.wait_complete(case, wins[2])
        case.op(f"drain {c}")
        self.slot_status(case, 1, CAPTURE_STATE_COMPLETE, 0, True)
        self.slot_record(case, 1, wins[2], 2)
        case.rd(regmap.CAP_QUEUE, 0x13, comment="slot 0 is still the oldest")
        self.capture_counts(case, 3)
        self.irq_status(case, [regmap.IRQ_CAP_DONE])

        # every word of the first capture, spot checks of the third
        self.full_readback(case, 0, "first", words[0])
        self.spot_check(case, 1, words[2], rng)
        case.wr(regmap.CAP_RELEASE, 1)
        case.rd(regmap.CAP_QUEUE, 0x32, comment="slot 1 left, at the head")
        case.wr(regmap.CAP_RELEASE, 2)
        case.rd(regmap.CAP_QUEUE, 0)
        self.slot_status(case, 0, CAPTURE_STATE_IDLE, 0, False)
        case.rd(regmap.cap_buffer(0, 0, 4095), int(words[0][0][4095]),
                comment="an idle slot keeps its buffers")
        case.wr(regmap.CAP_COUNTER_CLEAR, 1)
        self.capture_counts(case, 0)
        self.save(case, {"triggers": [w.t for w in wins], "shifts": [w.shift for w in wins],
                         "lanes": lanes})

    # a next command inside the window, on its last sample and just past it
    def capture_reject_next(self):
        case = Case("capture_reject_next", self.build,
                    "beam switch inside the window rejects, one on t + 8192 does not")
        rng = np.random.default_rng(1102)
        c = self.capture_chain(3)
        settle, delay = 20, PLAY_DELAY
        a = self.window(c, 1, 1001, settle, delay)
        b = self.window(c, 2, a.t + CAPTURE_SAMPLES - 1, settle, delay)
        after_b = b.t + CAPTURE_SAMPLES
        d = self.window(c, 4, after_b + 3000, 1000, delay)
        e_start = d.start + 300
        commands = [Command(a.start, a.beam, True), Command(b.start, b.beam, True),
                    Command(after_b, 3), Command(d.start, d.beam, True), Command(e_start, 6)]
        assert capture.ends_capture(a.t, b.start) and not capture.ends_capture(b.t, after_b)
        assert capture.ends_capture(d.t, e_start)
        count = (e_start + 3000) // 2
        self.capture_begin(case, c, settle, delay)
        stream = self.capture_stream(case, c, "next", commands, count, rng)

        case.op(f"waitin {c} {self.tap_inputs(b.t + 200)}")
        self.slot_status(case, 0, CAPTURE_STATE_FILLING, REJECT_NEXT_COMMAND, False,
                         "rejected and taken again by the rejecting command")
        self.slot_status(case, 1, CAPTURE_STATE_IDLE, 0, False)
        self.capture_counts(case, 0, rejected={REJECT_NEXT_COMMAND: 1})
        self.irq_status(case, [regmap.IRQ_CAP_REJECT])
        self.capture_config(case, c, d.settle, delay, "long settling for the last capture")
        self.wait_complete(case, b)
        self.slot_status(case, 0, CAPTURE_STATE_COMPLETE, REJECT_NEXT_COMMAND, True,
                         "a start on t + 8192 does not reject")
        self.slot_record(case, 0, b, 1)
        self.capture_counts(case, 1, rejected={REJECT_NEXT_COMMAND: 1})
        self.spot_check(case, 0, b.buffers(stream), rng, ends=16, sample=16)
        case.wr(regmap.CAP_RELEASE, 1)
        case.op(f"waitin {c} {self.tap_inputs(e_start + 100)}")
        case.op(f"drain {c}")
        self.slot_status(case, 0, CAPTURE_STATE_IDLE, REJECT_NEXT_COMMAND, False,
                         "a start inside the settling time rejects")
        self.slot_record(case, 0, d, 0, check_port=False)
        self.capture_counts(case, 1, rejected={REJECT_NEXT_COMMAND: 2})
        self.irq_status(case, [regmap.IRQ_CAP_DONE, regmap.IRQ_CAP_REJECT])
        self.save(case, {"triggers": [a.t, b.t, d.t]})

    # TX off inside the window (TDD-truncated), then a capture after TX resumes
    def capture_reject_tx_off(self):
        case = Case("capture_reject_tx_off", self.build,
                    "TX off inside the window truncates the capture, the next dwell completes")
        rng = np.random.default_rng(1103)
        c = self.capture_chain(1)
        settle, delay = 64, PLAY_DELAY + 2
        a = self.window(c, 2, 401, settle, delay)
        off = a.t + 4000
        b = self.window(c, 7 if self.build.beams > 8 else 5,
                        off + BEAM_AFTER_TX_OFF[self.build.name] + 500, settle, delay)
        # the TX-off command carries the flag, so it rejects and is declined on one clock
        commands = [Command(a.start, a.beam, True), Command(off, BEAM_TX_OFF, True),
                    Command(b.start, b.beam, True)]
        count = (b.t + CAPTURE_SAMPLES + 2000) // 2
        self.capture_begin(case, c, settle, delay)
        stream = self.capture_stream(case, c, "tdd", commands, count, rng)
        case.op(f"waitin {c} {self.tap_inputs(off + 100)}")
        self.slot_status(case, 0, CAPTURE_STATE_IDLE, REJECT_NEXT_COMMAND, False, "truncated")
        self.capture_counts(case, 0, declined=1, rejected={REJECT_NEXT_COMMAND: 1})
        self.irq_status(case, [regmap.IRQ_CAP_REJECT, regmap.IRQ_CAP_DECLINE])
        self.wait_complete(case, b)
        case.op(f"drain {c}")
        self.slot_status(case, 0, CAPTURE_STATE_COMPLETE, REJECT_NEXT_COMMAND, True,
                         "the dwell after TX off")
        self.slot_record(case, 0, b, 1)
        self.spot_check(case, 0, b.buffers(stream), rng, ends=16, sample=16)
        self.capture_counts(case, 1, declined=1, rejected={REJECT_NEXT_COMMAND: 1})
        self.irq_status(case, [regmap.IRQ_CAP_DONE])
        self.save(case, {"triggers": [a.t, b.t], "tx_off": off})

    def reject_then_recover(self, name, description, seed, code, setup, during, c=0,
                            faults=(), patch=None, extra_check=None):
        """A capture rejected by a fault, then a clean capture into the freed slot."""
        case = Case(name, self.build, description)
        rng = np.random.default_rng(seed)
        settle, delay = 16, PLAY_DELAY
        a = self.window(c, 1, 501, settle, delay)
        b = self.window(c, 3, a.t + CAPTURE_SAMPLES + 4000, settle, delay)
        commands = [Command(a.start, a.beam, True), Command(b.start, b.beam, True)]
        count = (b.t + CAPTURE_SAMPLES + 2000) // 2
        self.capture_begin(case, c, settle, delay)
        setup(case, a, b)
        stream = self.capture_stream(case, c, "fault", commands, count, rng,
                                     faults=faults(a, b) if callable(faults) else faults,
                                     patch=patch(a, b) if patch else None)
        case.op(f"waitin {c} {self.tap_inputs(a.t + 1000)}")
        during(case, a, b)
        case.op(f"waitin {c} {self.tap_inputs(b.start - 600)}")
        self.slot_status(case, 0, CAPTURE_STATE_IDLE, code, False, "rejected")
        self.capture_counts(case, 0, rejected={code: 1})
        self.irq_status(case, [regmap.IRQ_CAP_REJECT])
        if extra_check:
            extra_check(case, a, b)
        self.wait_complete(case, b)
        case.op(f"drain {c}")
        self.slot_status(case, 0, CAPTURE_STATE_COMPLETE, code, True, "recovered")
        self.slot_record(case, 0, b, 1)
        self.spot_check(case, 0, b.buffers(stream), rng, ends=16, sample=16)
        self.capture_counts(case, 1, rejected={code: 1})
        self.irq_status(case, [regmap.IRQ_CAP_DONE])
        self.save(case, {"triggers": [a.t, b.t], "code": code})

    # a gap in the transmit input inside the reference window
    def capture_reject_gap(self):
        def during(case, a, b):
            case.op(f"gap {a.chain} 100", "a bubble of a few clocks")
            case.wait(6)
            case.op(f"gap {a.chain} 0")
        self.reject_then_recover("capture_reject_gap", "reference missing by a tx gap", 1104,
                                 REJECT_REFERENCE_MISSING, lambda *_: None, during,
                                 c=self.capture_chain(1))

    # DAC held for a while inside the window: a DAC miss, the chain resumes unharmed
    def capture_dac_stall(self):
        def during(case, a, b):
            case.op(f"bp {a.chain} 100", "DAC stalled")
            case.wait(2000)
            case.rd(regmap.CAP_QUEUE, 0)
            case.op(f"bp {a.chain} 0")
        self.reject_then_recover("capture_dac_stall",
                                 "stalled DAC rejects the capture without a hang", 1105,
                                 REJECT_DAC_MISS, lambda *_: None, during)

    # observation stream dead for longer than the window, then back
    def capture_obs_stall(self):
        def faults(a, b):
            return [("stall", a.beats[0] + 100), ("resume", a.beats[1] + 2000)]
        self.reject_then_recover("capture_obs_stall",
                                 "stalled observation stream rejects the capture", 1106,
                                 REJECT_OBSERVATION_MISSING, lambda *_: None,
                                 lambda *_: None, faults=faults)

    # watchdog shorter than the window, then W = 0 never expires
    def capture_reject_watchdog(self):
        def setup(case, a, b):
            case.wr(regmap.CAP_WATCHDOG, 3000, "shorter than the window")

        def check(case, a, b):
            case.wr(regmap.CAP_WATCHDOG, 0, "never expires")
            case.rd(regmap.CAP_WATCHDOG, 0)
        self.reject_then_recover("capture_reject_watchdog", "watchdog expires inside the window",
                                 1107, REJECT_WATCHDOG, setup, lambda *_: None,
                                 extra_check=check)

    def observation_fault(self, name, kind, code, seed, position, patch_kind=None):
        """Fault beats just outside a clean capture, then one inside the next capture."""
        case = Case(name, self.build, f"observation fault {kind} outside one window and inside "
                    "the next")
        rng = np.random.default_rng(seed)
        c = self.capture_chain(0)
        settle, delay = 8, PLAY_DELAY - 4
        a = self.window(c, 1, 601, settle, delay)
        b = self.window(c, 2, a.t + CAPTURE_SAMPLES + 3000, settle, delay)
        w3 = self.window(c, 4, b.t + CAPTURE_SAMPLES + 3000, settle, delay)
        first, last = b.beats
        inside = {"first": first, "middle": (first + last) // 2, "last": last}[position]
        faults = [(kind, a.beats[0] - 1), (kind, a.beats[1] + 1), (kind, inside)]
        commands = [Command(w.start, w.beam, True) for w in (a, b, w3)]
        count = (w3.t + CAPTURE_SAMPLES + 2000) // 2
        patch = None
        if patch_kind:
            target = w3.t + w3.shift + 4321

            def patch(obs_i, obs_q):
                obs_i[target] = 0x7FFF
        self.capture_begin(case, c, settle, delay)
        stream = self.capture_stream(case, c, "fault", commands, count, rng, faults=faults,
                                     patch=patch, port=3)
        case.op(f"waitin {c} {self.tap_inputs(b.start - 100)}")
        self.slot_status(case, 0, CAPTURE_STATE_COMPLETE, 0, True, "faults outside are ignored")
        self.slot_record(case, 0, a, 3)
        self.spot_check(case, 0, a.buffers(stream), rng, ends=16, sample=16)
        self.wait_complete(case, b)
        self.slot_status(case, 1, CAPTURE_STATE_IDLE, code, False, "fault inside rejects")
        self.slot_record(case, 1, b, 3, check_port=kind != "miss" or position != "first")
        self.slot_status(case, 0, CAPTURE_STATE_COMPLETE, 0, True, "other slot untouched")
        self.capture_counts(case, 1, rejected={code: 1})
        self.irq_status(case, [regmap.IRQ_CAP_DONE, regmap.IRQ_CAP_REJECT])
        self.wait_complete(case, w3)
        case.op(f"drain {c}")
        if patch_kind:
            self.slot_status(case, 1, CAPTURE_STATE_IDLE, code, False, "0x7FFF in the data")
            self.capture_counts(case, 1, rejected={code: 2})
        else:
            self.slot_status(case, 1, CAPTURE_STATE_COMPLETE, code, True)
            self.slot_record(case, 1, w3, 3)
            self.spot_check(case, 1, w3.buffers(stream), rng, ends=8, sample=8)
            self.capture_counts(case, 2, rejected={code: 1})
        self.save(case, {"triggers": [a.t, b.t, w3.t], "fault": kind, "beat": inside})

    def capture_reject_miss(self):
        self.observation_fault("capture_reject_miss", "miss", REJECT_OBSERVATION_MISSING, 1108,
                               "first")

    def capture_reject_tid(self):
        self.observation_fault("capture_reject_tid", "tid", REJECT_OBSERVATION_MISSING, 1109,
                               "middle")

    def capture_reject_port(self):
        self.observation_fault("capture_reject_port", "port", REJECT_PORT_CHANGE, 1110, "last")

    def capture_reject_ovr(self):
        self.observation_fault("capture_reject_ovr", "ovr", REJECT_SATURATION, 1111, "middle")

    def capture_reject_fs(self):
        self.observation_fault("capture_reject_fs", "fs", REJECT_SATURATION, 1112, "last",
                               patch_kind="max")

    # both slots busy, a third request declined, TX off with the flag declined
    def capture_decline(self):
        case = Case("capture_decline", self.build,
                    "both slots complete, a third request and a TX-off request declined")
        rng = np.random.default_rng(1113)
        c = self.capture_chain(1)
        settle, delay = 0, PLAY_DELAY
        a = self.window(c, 1, 201, settle, delay)
        b = self.window(c, 2, a.t + CAPTURE_SAMPLES + 1000, settle, delay)
        third = b.t + CAPTURE_SAMPLES + 1500
        off = third + 3000
        e = self.window(c, 6, off + BEAM_AFTER_TX_OFF[self.build.name] + 200, settle, delay)
        commands = [Command(a.start, a.beam, True), Command(b.start, b.beam, True),
                    Command(third, 3, True), Command(off, BEAM_TX_OFF, True),
                    Command(e.start, e.beam, True)]
        count = (e.t + CAPTURE_SAMPLES + 2000) // 2
        self.capture_begin(case, c, settle, delay)
        stream = self.capture_stream(case, c, "decline", commands, count, rng)
        case.op(f"waitin {c} {self.tap_inputs(third + 100)}")
        self.capture_counts(case, 2, declined=1)
        self.irq_status(case, [regmap.IRQ_CAP_DONE, regmap.IRQ_CAP_DECLINE])
        self.slot_record(case, 0, a, 1)
        self.slot_record(case, 1, b, 1)
        case.rd(regmap.CAP_QUEUE, 0x13)
        case.wr(regmap.CAP_RELEASE, 1, "slot 0 free again")
        case.rd(regmap.CAP_QUEUE, 0x32)
        case.op(f"waitin {c} {self.tap_inputs(off + 100)}")
        self.capture_counts(case, 2, declined=2)
        self.slot_status(case, 0, CAPTURE_STATE_IDLE, 0, False, "TX off never allocates")
        self.irq_status(case, [regmap.IRQ_CAP_DECLINE])
        self.wait_complete(case, e)
        case.op(f"drain {c}")
        self.slot_status(case, 0, CAPTURE_STATE_COMPLETE, 0, True)
        self.slot_record(case, 0, e, 1)
        case.rd(regmap.CAP_QUEUE, 0x33, comment="slot 1 still the oldest")
        self.spot_check(case, 0, e.buffers(stream), rng, ends=8, sample=8)
        self.spot_check(case, 1, b.buffers(stream), rng, ends=8, sample=8)
        self.capture_counts(case, 3, declined=2)
        self.irq_status(case, [regmap.IRQ_CAP_DONE])
        self.save(case, {"triggers": [a.t, b.t, e.t]})

    # watchdog one clock short of the completion, then long enough
    def capture_watchdog_edge(self):
        case = Case("capture_watchdog_edge", self.build,
                    "watchdog expiring on the completion decision rejects, one more completes")
        rng = np.random.default_rng(1114)
        c = self.capture_chain(0)
        lanes = self.build.lanes
        settle, delay = 40, PLAY_DELAY + 1
        a = self.window(c, 1, 701, settle, delay)
        b = self.window(c, 2, a.t + CAPTURE_SAMPLES + 3001, settle, delay)
        commands = [Command(a.start, a.beam, True), Command(b.start, b.beam, True)]
        count = (b.t + CAPTURE_SAMPLES + 2000) // 2

        # With c_s the clock of the start beat at the actuator input, the request
        # is decided in A = c_s + 4 + 3 and the watchdog in A + 1 + W. The
        # completion is decided in h_t + CAP_DELAY + 8192/Lanes + 4, and h_t is
        # (t - s0)/Lanes + D clocks after c_s with a continuous stream, D the
        # latency from the actuator input to the DAC handshake, which the
        # specification leaves open. The testbench measures D at the ports and
        # adds it (wrlat).
        def last_rejecting_without_latency(win):
            s0 = lanes * (win.start // lanes)
            complete_decision = ((win.t - s0) // lanes + win.cap_delay
                                 + CAPTURE_SAMPLES // lanes + CAPTURE_COMPLETE_AFTER_WINDOW - 1)
            return (complete_decision - EXEC_AFTER_SWITCH_BEAT - DECIDE_AFTER_EXEC
                    - WATCHDOG_AFTER_DECIDE)

        self.capture_begin(case, c, settle, delay)
        stream = self.capture_stream(case, c, "edge", commands, count, rng)
        case.op(f"waitdac {c} 4")
        case.op(f"wrlat {regmap.CAP_WATCHDOG:05X} {last_rejecting_without_latency(a):08X} {c}",
                "expires on the completion decision")
        case.op(f"waitin {c} {self.tap_inputs(a.start + 200)}")
        case.op(f"wrlat {regmap.CAP_WATCHDOG:05X} {last_rejecting_without_latency(b) + 1:08X} {c}",
                "one clock later")
        case.op(f"waitdac {c} {a.complete_beat() + 100}")
        self.slot_status(case, 0, CAPTURE_STATE_IDLE, REJECT_WATCHDOG, False, "watchdog wins")
        self.capture_counts(case, 0, rejected={REJECT_WATCHDOG: 1})
        self.irq_status(case, [regmap.IRQ_CAP_REJECT])
        self.wait_complete(case, b, margin=100)
        case.op(f"drain {c}")
        self.slot_status(case, 0, CAPTURE_STATE_COMPLETE, REJECT_WATCHDOG, True,
                         "completes one clock before the watchdog")
        self.slot_record(case, 0, b, 1)
        self.spot_check(case, 0, b.buffers(stream), rng, ends=8, sample=8)
        self.capture_counts(case, 1, rejected={REJECT_WATCHDOG: 1})
        self.irq_status(case, [regmap.IRQ_CAP_DONE])
        self.save(case, {"triggers": [a.t, b.t],
                         "watchdog_without_latency": [last_rejecting_without_latency(a),
                                                      last_rejecting_without_latency(b) + 1]})

    # requests of three chains on one clock (large), a far loop delay (small)
    def capture_chains(self):
        if self.build.chains == 1:
            self.capture_far_delay()
            return
        case = Case("capture_chains", self.build,
                    "three chains request on one clock, chain order, the third declined")
        rng = np.random.default_rng(1115)
        chains = [0, 1, 2]
        settle = 11
        start = 999
        # chain 1 observes from the clock after chain 0's last window beat on
        delays = {0: PLAY_DELAY, 1: PLAY_DELAY + CAPTURE_SAMPLES // 2, 2: PLAY_DELAY}
        wins = {c: self.window(c, 2 + c, start, settle, delays[c]) for c in chains}
        # far enough for the spot checks and the release to come first
        later = self.window(2, 9, wins[1].t + wins[1].shift + CAPTURE_SAMPLES + 10000, settle,
                            PLAY_DELAY)
        commands = {c: [Command(start, wins[c].beam, True)] for c in chains}
        commands[2].append(Command(later.start, later.beam, True))
        count = (later.t + CAPTURE_SAMPLES + 2000) // 2
        margin = 0
        spans = {0: [wins[0].beats], 1: [wins[1].beats], 2: [later.beats]}
        self.keep_captures(case)
        for c in chains:
            case.wr(regmap.chain_reg(c, regmap.DPD_CTRL), 1)
            case.wr(regmap.chain_reg(c, regmap.CAP_SETTLE), settle)
            case.wr(regmap.chain_reg(c, regmap.CAP_DELAY), delays[c])
        case.wr(regmap.IRQ_ENABLE, CAPTURE_IRQS)
        enable_and_commit(case, chains)
        streams = {}
        for c in chains:
            x_i, x_q = stimulus.random_samples(rng, count, 24000)
            luts = {cmd.beam: identity_lut() for cmd in commands[c]}
            result = chain.run(x_i, x_q, self.config(commands=commands[c], luts=luts,
                                                     dpd_bypass=True))
            obs = capture.observation(*result.a)
            lines = capture.play_lines(
                *obs, self.build.lanes, 2 * count // self.build.lanes,
                lambda j, c=c: any(lo - margin <= j <= hi + margin for lo, hi in spans[c]))
            case.files[f"obs_multi{c}.hex"] = "".join(line + "\n" for line in lines)
            streams[c] = ((x_i, x_q), capture.Stream(result.c2, result.a, obs, result))
            case.beams(c, "multi", commands[c])
        case.wait(PRELOAD_WAIT)
        case.op("obsfill 3 50", "a chain with no window")
        for c in chains:
            case.expect(c, "multi", chain.dac_beats(*streams[c][1].result.y, self.build.lanes))
            case.op(f"obsplay {c} multi{c} {PLAY_DELAY} {c + 1}")
        for c in chains:
            case.tx(c, "multi", *streams[c][0])
        case.op(f"waitin 0 {self.tap_inputs(wins[0].t + 100)}")
        self.slot_status(case, 0, CAPTURE_STATE_FILLING, 0, False, "chain 0 first")
        self.slot_status(case, 1, CAPTURE_STATE_FILLING, 0, False, "reference windows overlap")
        case.rd(regmap.cap_slot_record(0), wins[0].record(1), comment="chain 0 in slot 0")
        case.rd(regmap.cap_slot_record(1), wins[1].record(0), 0xFF01F1F3, "chain 1 in slot 1")
        self.capture_counts(case, 0, declined=1)
        self.irq_status(case, [regmap.IRQ_CAP_DECLINE])
        self.wait_complete(case, wins[1])
        for slot, c in ((0, 0), (1, 1)):
            self.slot_status(case, slot, CAPTURE_STATE_COMPLETE, 0, True)
            self.slot_record(case, slot, wins[c], c + 1)
            self.spot_check(case, slot, wins[c].buffers(streams[c][1]), rng, ends=16, sample=16)
        case.wr(regmap.CAP_RELEASE, 3, "release both")
        self.wait_complete(case, later)
        for c in chains:
            case.op(f"drain {c}")
        self.slot_status(case, 0, CAPTURE_STATE_COMPLETE, 0, True, "chain 2 again")
        self.slot_record(case, 0, later, 3)
        self.spot_check(case, 0, later.buffers(streams[2][1]), rng, ends=16, sample=16)
        self.capture_counts(case, 3, declined=1)
        self.save(case, {"triggers": [wins[c].t for c in chains] + [later.t]})

    def capture_far_delay(self):
        case = Case("capture_chains", self.build,
                    "loop delay beyond the reference window, other chains right up to its edges")
        rng = np.random.default_rng(1116)
        c = 0
        settle, delay = 3, PLAY_DELAY + CAPTURE_SAMPLES + 500
        a = self.window(c, 6, 255, settle, delay)
        commands = [Command(a.start, a.beam, True)]
        count = (a.t + a.shift + CAPTURE_SAMPLES + 2000) // 2
        low, high = a.beats
        self.capture_begin(case, c, settle, delay)
        stream = self.capture_stream(case, c, "far", commands, count, rng,
                                     present=lambda j: low <= j <= high, port=3, fill=(1, 100))
        case.op(f"waitin {c} {self.tap_inputs(a.t + CAPTURE_SAMPLES + 100)}")
        self.slot_status(case, 0, CAPTURE_STATE_FILLING, 0, False, "reference full, waiting")
        case.rd(regmap.cap_slot_record(0), a.record(0), comment="port 0 until the window opens")
        self.wait_complete(case, a)
        case.op(f"drain {c}")
        self.slot_status(case, 0, CAPTURE_STATE_COMPLETE, 0, True)
        self.slot_record(case, 0, a, 3)
        self.spot_check(case, 0, a.buffers(stream), rng)
        self.capture_counts(case, 1)
        self.save(case, {"trigger": a.t, "shift": a.shift})

    # an armed slot on a stopped tap, chain disable, then reset while filling
    def capture_disable_reset(self):
        case = Case("capture_disable_reset", self.build,
                    "armed slot on a stopped tap, disable rejects it, reset while filling")
        rng = np.random.default_rng(1117)
        c = self.capture_chain(1)
        first_count = 3000
        waiting = self.window(c, 1, 1001, 20000, PLAY_DELAY)
        self.capture_begin(case, c, waiting.settle, PLAY_DELAY)
        case.wr(regmap.CAP_WATCHDOG, 0, "never expires")
        x_i, x_q = stimulus.random_samples(rng, first_count, 24000)
        commands = [Command(waiting.start, waiting.beam, True)]
        result = chain.run(x_i, x_q, self.config(commands=commands, luts={1: identity_lut()},
                                                 dpd_bypass=True))
        case.beams(c, "stop", commands)
        case.wait(PRELOAD_WAIT)
        case.expect(c, "stop", chain.dac_beats(*result.y, self.build.lanes))
        case.tx(c, "stop", x_i, x_q)
        case.op(f"drain {c}")
        case.wait(2000)
        self.slot_status(case, 0, CAPTURE_STATE_ARMED, 0, False, "trigger not reached yet")
        self.slot_record(case, 0, waiting, 0)
        case.wr(regmap.CHAIN_ENABLE, 0, "disable")
        case.wait(8)
        self.slot_status(case, 0, CAPTURE_STATE_IDLE, REJECT_REFERENCE_MISSING, False,
                         "rejected by the disable")
        self.capture_counts(case, 0, rejected={REJECT_REFERENCE_MISSING: 1})
        self.irq_status(case, [regmap.IRQ_CAP_REJECT])

        # enabled again from zero history, a clean capture, reset in the next one
        settle = 16
        a = self.window(c, 2, 501, settle, PLAY_DELAY)
        b = self.window(c, 3, a.t + CAPTURE_SAMPLES + 3000, settle, PLAY_DELAY)
        case.wr(regmap.CAP_WATCHDOG, CAP_WATCHDOG_RESET)
        case.wr(regmap.chain_reg(c, regmap.CAP_SETTLE), settle)
        case.wr(regmap.COMMIT, 1 << c)
        case.wr(regmap.CHAIN_ENABLE, 1 << c, "enable again")
        commands = [Command(a.start, a.beam, True), Command(b.start, b.beam, True)]
        count = (b.t + CAPTURE_SAMPLES + 2000) // 2
        stream = self.capture_stream(case, c, "again", commands, count, rng)
        self.wait_complete(case, a)
        self.slot_status(case, 0, CAPTURE_STATE_COMPLETE, REJECT_REFERENCE_MISSING, True)
        self.slot_record(case, 0, a, 1)
        self.spot_check(case, 0, a.buffers(stream), rng, ends=8, sample=8)
        case.op(f"waitin {c} {self.tap_inputs(b.t + 3000)}")
        self.slot_status(case, 1, CAPTURE_STATE_FILLING, 0, False)
        case.op("reset 5")
        case.wait(10)
        for slot in range(2):
            self.slot_status(case, slot, CAPTURE_STATE_IDLE, 0, False, "reset")
            case.rd(regmap.cap_slot_record(slot), 0)
            case.rd(regmap.cap_slot_trigger_lo(slot), 0)
        case.rd(regmap.CAP_QUEUE, 0)
        case.rd(regmap.CAP_WATCHDOG, CAP_WATCHDOG_RESET)
        self.capture_counts(case, 0)
        case.rd(regmap.IRQ_STATUS, 0)
        self.save(case, {"triggers": [waiting.t, a.t, b.t]})

    def request_fault(self, win, before):
        """obsfault timing of a fault decided `before` clocks ahead of the request of win.

        The switch beat j of the start reaches the actuator input 89 clocks (plus
        one for the small build's second beat) after its input beat k is accepted,
        the request is decided 4 + 3 clocks later, and an observation beat sent in
        clock F is decided in F + 3. Returns (k, offset of F from the accept clock)
        and the DAC beats whose observation can be sent in F.
        """
        lanes = self.build.lanes
        per_input = 2 // lanes
        beat = win.start // lanes
        offset = (ACTUATOR_INPUT_LATENCY + beat % per_input + EXEC_AFTER_SWITCH_BEAT
                  + DECIDE_AFTER_EXEC - OBS_DECIDE_DELAY - before)
        # the beat sent in F was taken by the DAC in F - P, which is D clocks after
        # its actuator input, D between the tap latency plus 4 and a generous bound
        low = beat + offset - ACTUATOR_INPUT_LATENCY - (beat % per_input) - PLAY_DELAY
        dac_first = low - TAP_AFTER_ACTUATOR_INPUT - DAC_AFTER_TAP_MAX
        dac_last = low - TAP_AFTER_ACTUATOR_INPUT - DAC_AFTER_TAP_MIN
        return beat // per_input, offset, (dac_first, dac_last)

    # a rejection one clock before a request frees the slot for it, and one on
    # the clock of the request loses to the next-command rejection
    def capture_same_clock(self):
        case = Case("capture_same_clock", self.build,
                    "saturation decided one clock before and on the clock of a request")
        rng = np.random.default_rng(1118)
        c = self.capture_chain(0)
        lanes = self.build.lanes
        settle, delay = 0, PLAY_DELAY
        x1 = self.window(c, 1, 301, settle, delay)
        y1 = self.window(c, 2, x1.t + 2000, settle, delay)
        x2 = self.window(c, 3, y1.t + CAPTURE_SAMPLES + 3000, settle, delay)
        y2 = self.window(c, 4, x2.t + 2000, settle, delay)
        commands = [Command(w.start, w.beam, True) for w in (x1, y1, x2, y2)]
        count = (y2.t + CAPTURE_SAMPLES + 2000) // 2
        others = self.build.chains > 1
        if others:
            # chains 1 and 2 run in lockstep with chain 0 and request on the clock
            # of a saturation of chain 0 and one clock after it
            x3 = self.window(c, 7, y2.t + CAPTURE_SAMPLES + 8000, settle, delay)
            z1 = self.window(1, 5, x3.t + 3000, settle, delay)
            z2 = self.window(2, 6, z1.start + lanes, settle, delay)
            commands.append(Command(x3.start, x3.beam, True))
            count = (z2.t + CAPTURE_SAMPLES + 2000) // 2

        pairs = [(y1, 1, x1), (y2, 0, x2)] + ([(z1, 0, x3)] if others else [])
        input_faults = []
        for request, before, victim in pairs:
            beat, offset, (first, last) = self.request_fault(request, before)
            assert victim.beats[0] <= first and last <= victim.beats[1]
            input_faults.append(("ovr", beat, offset))
        if others:
            for w in (z1, z2):
                case.wr(regmap.chain_reg(w.chain, regmap.DPD_CTRL), 1)
                case.wr(regmap.chain_reg(w.chain, regmap.CAP_DELAY), delay)
            lockstep = {}
            for w in (z1, z2):
                z_i, z_q = stimulus.random_samples(rng, count, 24000)
                run = chain.run(z_i, z_q, self.config(commands=[Command(w.start, w.beam, True)],
                                                      luts={w.beam: identity_lut()},
                                                      dpd_bypass=True))
                lockstep[w.chain] = (z_i, z_q, run)
        self.capture_begin(case, c, settle, delay)
        if others:
            case.wr(regmap.CHAIN_ENABLE, 0x7, "three chains")
            case.wr(regmap.COMMIT, 0x7)
            for w in (z1, z2):
                case.beams(w.chain, "clock", [Command(w.start, w.beam, True)])
        stream = self.capture_stream(case, c, "clock", commands, count, rng,
                                     input_faults=input_faults)
        if others:
            for chain_index, (z_i, z_q, run) in lockstep.items():
                case.expect(chain_index, "clock", chain.dac_beats(*run.y, lanes))
                case.tx(chain_index, "clock", z_i, z_q)
        case.op(f"waitin {c} {self.tap_inputs(y1.t + 100)}")
        self.slot_status(case, 0, CAPTURE_STATE_FILLING, REJECT_SATURATION, False,
                         "rejected a clock early, so the request takes slot 0")
        self.slot_status(case, 1, CAPTURE_STATE_IDLE, 0, False)
        self.capture_counts(case, 0, rejected={REJECT_SATURATION: 1})
        self.wait_complete(case, y1)
        self.slot_status(case, 0, CAPTURE_STATE_COMPLETE, REJECT_SATURATION, True)
        self.slot_record(case, 0, y1, 1)
        case.op(f"waitin {c} {self.tap_inputs(y2.t + 100)}")
        self.slot_status(case, 1, CAPTURE_STATE_FILLING, REJECT_NEXT_COMMAND, False,
                         "both on one clock, the next command wins and frees the slot")
        self.capture_counts(case, 1, rejected={REJECT_SATURATION: 1, REJECT_NEXT_COMMAND: 1})
        self.wait_complete(case, y2)
        if not others:
            case.op(f"drain {c}")
        self.slot_status(case, 1, CAPTURE_STATE_COMPLETE, REJECT_NEXT_COMMAND, True)
        self.slot_record(case, 1, y2, 1)
        self.spot_check(case, 0, y1.buffers(stream), rng, ends=8, sample=8)
        self.spot_check(case, 1, y2.buffers(stream), rng, ends=8, sample=8)
        self.capture_counts(case, 2, rejected={REJECT_SATURATION: 1, REJECT_NEXT_COMMAND: 1})
        self.irq_status(case, [regmap.IRQ_CAP_DONE, regmap.IRQ_CAP_REJECT])
        if others:
            case.wr(regmap.CAP_RELEASE, 1, "slot 0 for chain 0 again")
            case.op(f"waitin {c} {self.tap_inputs(z2.start + 400)}")
            case.rd(regmap.CAP_DECLINE_COUNT, 1, comment="chain 1 finds no free slot")
            case.rd(regmap.cap_slot_record(0), z2.record(0), RECORD_MASK_NO_PORT,
                    "chain 2 takes the slot one clock later")
            self.slot_status(case, 1, CAPTURE_STATE_COMPLETE, REJECT_NEXT_COMMAND, True)
            for chain_index in range(3):
                case.op(f"drain {chain_index}")
            self.capture_counts(case, 2, declined=1,
                                rejected={REJECT_SATURATION: 2, REJECT_NEXT_COMMAND: 1,
                                          REJECT_OBSERVATION_MISSING: 1})
        self.save(case, {"triggers": [w.t for w in (x1, y1, x2, y2)],
                         "faults": input_faults})

    # DAC stalls before a trigger beat and after a DAC window move the
    # observation with the handshakes, so both captures complete aligned
    def capture_dac_outside(self):
        case = Case("capture_dac_outside", self.build,
                    "DAC stalls before the trigger beat and after the DAC window, both complete")
        rng = np.random.default_rng(1119)
        c = self.capture_chain(1)
        settle = 600
        a = self.window(c, 1, 1501, settle, PLAY_DELAY + 3)
        b = self.window(c, 2, a.t + CAPTURE_SAMPLES + 3000, settle, PLAY_DELAY)
        commands = [Command(a.start, a.beam, True), Command(b.start, b.beam, True)]
        count = (b.t + CAPTURE_SAMPLES + 2000) // 2
        luts = {w.beam: stimulus.pa_inverse_lut(rng) for w in (a, b)}
        for beam, lut in luts.items():
            case.load_lut(c, beam, lut)
        self.capture_begin(case, c, settle, a.cap_delay, bypass=False)
        stream = self.capture_stream(case, c, "outside", commands, count, rng, luts=luts)

        # random backpressure while the first capture is armed, then a 40-clock
        # stall right before its trigger beat is taken
        case.op(f"bpat {c} {a.trigger_beat} 40", "stall up to the trigger handshake")
        case.op(f"waitin {c} {self.tap_inputs(a.start + 50)}")
        self.slot_status(case, 0, CAPTURE_STATE_ARMED, 0, False, "armed")
        case.op(f"bp {c} 30")
        case.wait(100)
        case.op(f"bp {c} 0")
        self.slot_status(case, 0, CAPTURE_STATE_ARMED, 0, False, "armed through the backpressure")
        self.wait_complete(case, a)
        self.capture_config(case, c, settle, b.cap_delay, "for the second capture")
        self.slot_status(case, 0, CAPTURE_STATE_COMPLETE, 0, True, "aligned on the handshake")
        self.slot_record(case, 0, a, 1)
        self.capture_counts(case, 1)
        self.spot_check(case, 0, a.buffers(stream), rng, ends=16, sample=32)

        # the second capture looks at DAC beats t..t+8191 only (S = 0), so a stall
        # on the first beat after the DAC window rejects nothing
        case.op(f"bpat {c} {b.last_dac_beat + 1} 20", "stall just after the DAC window")
        self.wait_complete(case, b, margin=40)
        case.op(f"drain {c}")
        self.slot_status(case, 1, CAPTURE_STATE_COMPLETE, 0, True)
        self.slot_record(case, 1, b, 1)
        self.capture_counts(case, 2)
        self.spot_check(case, 1, b.buffers(stream), rng, ends=16, sample=16)
        self.irq_status(case, [regmap.IRQ_CAP_DONE])
        self.save(case, {"triggers": [a.t, b.t], "shifts": [a.shift, b.shift]})

    # single missed handshakes at both ends of the DAC window reject with code 7
    def capture_dac_miss(self):
        case = Case("capture_dac_miss", self.build,
                    "one missed DAC handshake after the trigger beat and one before the last "
                    "beat of the DAC window, then a clean capture")
        rng = np.random.default_rng(1120)
        c = self.capture_chain(3)
        settle, delay = 16, PLAY_DELAY + 2
        a = self.window(c, 1, 701, settle, delay)
        b = self.window(c, 2, a.t + CAPTURE_SAMPLES + 3000, settle, delay)
        d = self.window(c, 3, b.t + CAPTURE_SAMPLES + 3000, settle, delay)
        commands = [Command(w.start, w.beam, True) for w in (a, b, d)]
        count = (d.t + CAPTURE_SAMPLES + 2000) // 2
        self.capture_begin(case, c, settle, delay)
        stream = self.capture_stream(case, c, "miss", commands, count, rng)
        case.op(f"bpat {c} {a.trigger_beat + 1} 1", "the clock after the trigger handshake")
        case.op(f"bpat {c} {b.last_dac_beat} 1", "the last clock of the DAC window")
        case.op(f"waitdac {c} {a.trigger_beat + 200}")
        self.slot_status(case, 0, CAPTURE_STATE_IDLE, REJECT_DAC_MISS, False, "DAC miss")
        self.capture_counts(case, 0, rejected={REJECT_DAC_MISS: 1})
        self.irq_status(case, [regmap.IRQ_CAP_REJECT])
        case.op(f"waitdac {c} {b.last_dac_beat - 100}")
        self.slot_status(case, 0, CAPTURE_STATE_FILLING, REJECT_DAC_MISS, False)
        case.op(f"waitdac {c} {b.last_dac_beat + 10}")
        self.slot_status(case, 0, CAPTURE_STATE_IDLE, REJECT_DAC_MISS, False,
                         "missed on the last clock")
        self.capture_counts(case, 0, rejected={REJECT_DAC_MISS: 2})
        self.irq_status(case, [regmap.IRQ_CAP_REJECT])
        self.wait_complete(case, d)
        case.op(f"drain {c}")
        self.slot_status(case, 0, CAPTURE_STATE_COMPLETE, REJECT_DAC_MISS, True, "recovered")
        self.slot_record(case, 0, d, 1)
        self.spot_check(case, 0, d.buffers(stream), rng, ends=16, sample=16)
        self.capture_counts(case, 1, rejected={REJECT_DAC_MISS: 2})
        self.irq_status(case, [regmap.IRQ_CAP_DONE])
        self.save(case, {"triggers": [a.t, b.t, d.t]})

    def watchdog_base(self, win, after):
        """wrlat base that makes the watchdog of win expire in h_t + after.

        The request is decided in A = c_s + 4 + 3, c_s the clock of the start beat at
        the actuator input, and the watchdog in A + 1 + W. With a continuous stream
        h_t = c_s + (t - s0)/Lanes + D, D the latency from the actuator input to the
        DAC handshake that wrlat adds.
        """
        lanes = self.build.lanes
        s0 = lanes * (win.start // lanes)
        base = ((win.t - s0) // lanes + after - EXEC_AFTER_SWITCH_BEAT - DECIDE_AFTER_EXEC
                - WATCHDOG_AFTER_DECIDE)
        assert base >= 0
        return base

    # watchdog expiries and a DAC miss decided up to the clock before the slot
    # sees the first beat of its observation window, and one expiry after it
    def capture_reject_before_window(self):
        case = Case("capture_reject_before_window", self.build,
                    "rejections decided before the slot sees its first observation beat leave "
                    "the port at 0")
        rng = np.random.default_rng(1121)
        c = self.capture_chain(0)
        lanes = self.build.lanes
        settle, delay, port = 16, 20, 2
        spacing = 400 * lanes
        wins = [self.window(c, 1 + k, 600 + k * spacing, settle, delay) for k in range(5)]
        commands = [Command(w.start, w.beam, True) for w in wins]
        count = (wins[-1].t + spacing) // 2

        # The slot sees the observation beat of clock h_t + CAP_DELAY in clock seen.
        # Expiries on seen - 1 and seen - 2 leave the port at 0, and one on seen or
        # well after it records the port.
        seen = delay + OBS_DECIDE_DELAY
        expiries = [(wins[0], seen - 1, 0), (wins[1], seen - 2, 0), (wins[2], seen, port),
                    (wins[3], seen + 7, port)]
        miss = wins[4]
        miss_after = seen - 1 - DAC_DECIDE_DELAY

        self.capture_begin(case, c, settle, delay)
        self.capture_stream(case, c, "window", commands, count, rng, port=port)
        case.op(f"waitdac {c} 4")
        for win, after, recorded in expiries:
            case.op(f"wrlat {regmap.CAP_WATCHDOG:05X} {self.watchdog_base(win, after):08X} {c}",
                    f"expires in h_t + {after}")
            case.op(f"waitdac {c} {win.trigger_beat + seen + 40}")
            self.slot_status(case, 0, CAPTURE_STATE_IDLE, REJECT_WATCHDOG, False, "watchdog")
            self.slot_record(case, 0, win, recorded)

        case.wr(regmap.CAP_WATCHDOG, CAP_WATCHDOG_RESET)
        case.op(f"bpat {c} {miss.trigger_beat + miss_after} 1",
                f"no handshake in h_t + {miss_after}, decided in h_t + {seen - 1}")
        case.op(f"waitdac {c} {miss.trigger_beat + seen + 40}")
        self.slot_status(case, 0, CAPTURE_STATE_IDLE, REJECT_DAC_MISS, False, "DAC miss")
        self.slot_record(case, 0, miss, 0)
        case.op(f"drain {c}")
        self.capture_counts(case, 0, rejected={REJECT_WATCHDOG: 4, REJECT_DAC_MISS: 1})
        self.irq_status(case, [regmap.IRQ_CAP_REJECT])
        self.save(case, {"triggers": [w.t for w in wins], "expiries": [e[1] for e in expiries],
                         "dac_miss": miss_after})

    # rejections decided in h_t + 2, the clock before the slot sees the handshake
    # of its own trigger beat, one capture each and a chain disable last
    def capture_reject_before_handshake(self):
        case = Case("capture_reject_before_handshake", self.build,
                    "rejections decided the clock before the slot sees its trigger handshake")
        rng = np.random.default_rng(1122)
        c = self.capture_chain(0)
        lanes = self.build.lanes
        per_input = 2 // lanes
        settle, port = 16, 2
        spacing = 400 * lanes
        decided = DAC_DECIDE_DELAY - 1
        codes = {"watchdog": REJECT_WATCHDOG, "tx_off": REJECT_NEXT_COMMAND,
                 "input": REJECT_REFERENCE_MISSING, "disable": REJECT_REFERENCE_MISSING}
        delays = {"watchdog": 20, "tx_off": 0, "input": 0, "disable": 0}
        variants = HANDSHAKE_VARIANTS + ("disable",)
        wins = [self.window(c, 1 + k, 600 + k * spacing, settle, delays[v])
                for k, v in enumerate(variants)]
        commands = []
        for variant, win in zip(variants, wins):
            commands.append(Command(win.start, win.beam, True))
            if variant == "tx_off":
                # With the DAC always ready it takes each beat 4 clocks after the
                # tap, h_t = c_t + 4, so the command's switch beat goes 36 beats
                # after the trigger beat
                off_beats = (TAP_AFTER_ACTUATOR_INPUT + DAC_AFTER_TAP_MIN + decided
                             - EXEC_AFTER_SWITCH_BEAT - DECIDE_AFTER_EXEC)
                commands.append(Command(win.t + lanes * off_beats, BEAM_TX_OFF))
        count = (wins[-1].t + spacing) // 2

        self.capture_begin(case, c, settle, delays[variants[0]])
        self.capture_stream(case, c, "handshake", commands, count, rng, port=port)
        for variant, win in zip(variants, wins):
            if variant == "input":
                # The input beat of the tap beat of clock c_t + 4 comes one input
                # period late, so the tap has no beat in that clock
                beat = win.trigger_beat + DAC_AFTER_TAP_MIN + decided - TAP_DECIDE_DELAY
                assert beat % per_input == 0
                case.op(f"txgap {c} {beat // per_input} {self.build.input_interval}",
                        "one input period late, so the tap has no beat in h_t")
        case.op(f"waitdac {c} 4")

        current = delays[variants[0]]
        for variant, win in zip(variants, wins):
            if win.cap_delay != current:
                self.capture_config(case, c, settle, win.cap_delay)
                current = win.cap_delay
            if variant == "watchdog":
                case.op(f"wrlat {regmap.CAP_WATCHDOG:05X} "
                        f"{self.watchdog_base(win, decided):08X} {c}",
                        f"expires in h_t + {decided}")
            else:
                case.wr(regmap.CAP_WATCHDOG, CAP_WATCHDOG_RESET)
            if variant == "disable":
                # The enable falls at the end of the write's completing cycle S+2, so
                # the engine sees it low from S+3 and rejects in S+4 = h_t + 2
                case.op(f"pulsedac {c} {win.trigger_beat - 3}", "handshake of h_t - 3")
                case.op(f"wrfrom 2 {regmap.CHAIN_ENABLE:05X} 00000000",
                        "setup in h_t - 2, the capture engine sees the disable from h_t + 1")
                case.wait(8)
                case.op("evat enable 4", "the adaptation engine sees it in h_t + 1 too")
            else:
                case.op(f"waitdac {c} {win.trigger_beat + 40}")
            self.slot_status(case, 0, CAPTURE_STATE_IDLE, codes[variant], False,
                             f"{variant} decided in h_t + {decided}")
            self.slot_record(case, 0, win, 0)

        rejected = {}
        for variant in variants:
            rejected[codes[variant]] = rejected.get(codes[variant], 0) + 1
        self.capture_counts(case, 0, rejected=rejected)
        self.irq_status(case, [regmap.IRQ_CAP_REJECT])
        case.op("reset 5", "the disabled chain holds its feed and DAC beats")
        self.save(case, {"triggers": [w.t for w in wins], "variants": list(variants)})

    # chain disabled with a preload done and commands queued, then enabled: the
    # queue, the pending switch and both halves are gone, and a new command for
    # an early sample switches on time with the coefficients written while off
    def disable_queued(self):
        case = Case("disable_queued", self.build,
                    "disable with a preload done and commands queued, new command after enable")
        rng = np.random.default_rng(1201)
        c = self.capture_chain(1)
        spacing = BEAM_AFTER_BEAM[self.build.name]
        old_a = stimulus.random_lut(rng, 0)
        new_a = stimulus.random_lut(rng, 2)
        lut_b = stimulus.random_lut(rng, 0)
        lut_c = stimulus.random_lut(rng, 0)
        beam_a, beam_b, beam_c = 2, 3, 5
        old = [Command(60, beam_a), Command(60 + 2 * spacing, beam_b),
               Command(60 + 4 * spacing, BEAM_TX_OFF), Command(60 + 6 * spacing, beam_c)]
        new = [Command(100, beam_a), Command(100 + 3 * spacing, beam_b)]
        count = self.input_length(3000, 2000)
        x_i, x_q = stimulus.random_samples(rng, count, 22000)
        result = chain.run(x_i, x_q, self.config(luts={beam_a: new_a, beam_b: lut_b},
                                                 commands=new))
        for beam, lut in ((beam_a, old_a), (beam_b, lut_b), (beam_c, lut_c)):
            case.load_lut(c, beam, lut)
        enable_and_commit(case, [c])
        case.beams(c, "old", old)
        case.wait(PRELOAD_WAIT)
        case.rd(regmap.chain_reg(c, regmap.STATUS), 0x31F, 0x1F7F,
                "first command preloaded and pending, three queued, TX off")
        case.op(f"beamready {c} 1")
        case.wr(regmap.CHAIN_ENABLE, 0, "disable")
        case.wait(4)
        case.op(f"beamready {c} 0", "commands refused while disabled")
        case.rd(regmap.chain_reg(c, regmap.STATUS), 0x1F, 0x1F7F, "queue empty, no active half")
        case.op(f"cmd {c} {new[0].word():016X}", "offered while disabled, held until enable")
        case.wait(100)
        case.op(f"beamready {c} 0")
        case.rd(regmap.chain_reg(c, regmap.STATUS), 0x1F, 0x1F7F, "still nothing queued")
        case.rd(regmap.chain_reg(c, regmap.SWITCH_COUNT), 0, comment="nothing ever switched")
        case.load_lut(c, beam_a, new_a)
        case.read_lut(c, beam_a, new_a, entries=(0, 31, 63))
        case.wr(regmap.CHAIN_ENABLE, 1 << c, "enable again")
        case.op(f"cmd {c} {new[1].word():016X}")
        case.wait(PRELOAD_WAIT)
        case.op(f"beamready {c} 1")
        case.rd(regmap.chain_reg(c, regmap.STATUS), 0x11F, 0x1F7F,
                "the new command pending, the second queued behind it")
        case.expect(c, "new", chain.dac_beats(*result.y, self.build.lanes))
        case.tx(c, "new", x_i, x_q)
        case.op(f"drain {c}")
        counter_checks(case, c, result)
        self.save(case, {"old": [(x.start, x.beam) for x in old],
                         "new": [(x.start, x.beam) for x in new]})

    # Firmware capture mode: the engine measures every completed capture and
    # leaves its figures in the slot's result registers. The observation is u
    # through a small PA-like distortion, an ideal fractional delay, an optional
    # coupler filter and a complex gain, plus noise, quantized to 16 bits. With
    # CAP_DELAY = P + k the buffer shift is S = Lanes*k, so a plant delay of
    # lag + S samples puts the true lag at lag.
    def plant_observation(self, u, lag, shift, gain, distortion=0.0, noise_db=None,
                          coupler=None, rng=None, tone=None):
        u_c = (fixed.as_int(u[0]) + 1j * fixed.as_int(u[1])) / 32768.0
        driven = u_c - distortion * u_c * np.abs(u_c) ** 2
        delayed = stimulus.fractional_delay(driven, lag + shift)
        if coupler is not None:
            centre = len(coupler) // 2
            delayed = np.convolve(delayed, coupler)[centre:centre + len(delayed)]
        obs = gain * delayed * 32768.0
        if tone is not None:
            # a tone at frequency F of the DPD rate, level_db under the observation's power
            frequency, level_db = tone
            rms = np.sqrt(np.mean(np.abs(obs) ** 2))
            obs = obs + rms * 10 ** (level_db / 20) * np.exp(2j * np.pi * frequency
                                                             * np.arange(len(obs)))
        if noise_db is not None:
            rms = np.sqrt(np.mean(np.abs(obs) ** 2))
            sigma = rms * 10 ** (noise_db / 20) / np.sqrt(2)
            obs = obs + sigma * (rng.normal(size=len(obs)) + 1j * rng.normal(size=len(obs)))
        i = np.clip(np.round(obs.real), -32767, 32766).astype(np.int64)
        q = np.clip(np.round(obs.imag), -32767, 32766).astype(np.int64)
        return i, q

    def adapt_stream(self, case, c, name, wins, plants, luts, rng, port):
        """OFDM through a real predistorter, one plant per capture window."""
        carrier = stimulus.CARRIERS[self.build.name]
        count = (max(w.t for w in wins) + CAPTURE_SAMPLES + 2000) // 2
        symbols = -(-count // (carrier.fft_size + carrier.cp_length))
        signal, _, _ = stimulus.ofdm(carrier, symbols, seed=int(rng.integers(1 << 30)))
        x_i, x_q = stimulus.quantize(signal, -14.0)
        x_i, x_q = x_i[:count], x_q[:count]
        commands = [Command(w.start, w.beam, True) for w in wins]
        result = chain.run(x_i, x_q, self.config(commands=commands, luts=luts))
        obs_i = np.zeros(len(result.a[0]), dtype=np.int64)
        obs_q = np.zeros(len(result.a[0]), dtype=np.int64)
        for w, plant in zip(wins, plants):
            i, q = plant(result.a, w.shift)
            # each capture window sees its own plant, switched between the windows
            first = w.t + w.shift - 200
            last = w.t + w.shift + CAPTURE_SAMPLES + 200
            obs_i[first:last] = i[first:last]
            obs_q[first:last] = q[first:last]
        lines = capture.play_lines(obs_i, obs_q, self.build.lanes, 2 * count // self.build.lanes)
        case.files[f"obs_{name}.hex"] = "".join(line + "\n" for line in lines)
        case.beams(c, name, commands)
        case.wait(PRELOAD_WAIT)
        case.expect(c, name, chain.dac_beats(*result.y, self.build.lanes))
        case.op(f"obsplay {c} {name} {PLAY_DELAY} {port}")
        case.tx(c, name, x_i, x_q)
        return capture.Stream(result.c2, result.a, (obs_i, obs_q), result)

    def adapt_begin(self, case, c, settle, delay, luts, weights, eq=None, count=None):
        for beam, lut in luts.items():
            case.load_lut(c, beam, lut)
        case.wr(regmap.chain_reg(c, regmap.CAP_SETTLE), settle)
        case.wr(regmap.chain_reg(c, regmap.CAP_DELAY), delay)
        case.wr(regmap.IRQ_ENABLE, CAPTURE_IRQS)
        case.rd(adapt.ADAPT_CTRL, adapt.ADAPT_CTRL_MEASURE, comment="measuring from reset")
        case.rd(adapt.ADAPT_COUNT, adapt.ADAPT_COUNT_RESET, comment="N = 8064")
        for (beam, port), weight in weights.items():
            case.wr(adapt.weight_address(c, beam, port), adapt.iq_word(weight), "weight")
            case.rd(adapt.weight_address(c, beam, port), adapt.iq_word(weight))
        if eq is not None:
            port, taps = eq
            for k, tap in enumerate(taps):
                case.wr(adapt.eq_tap_address(c, port, k), adapt.iq_word(tap), f"equalizer tap {k}")
        if count is not None:
            case.wr(adapt.ADAPT_COUNT, count, "processed samples")
        enable_and_commit(case, [c])

    def expected_measurement(self, win, stream, settings):
        x, u, o = win.buffers(stream)
        return adapt.measure(fixed.unpack_iq(x), fixed.unpack_iq(u), fixed.unpack_iq(o),
                             settings)

    def check_results(self, case, slot, measurement, comment, held=False):
        """The results of a measurement. held: a job of the control may still hold the slot,
        so RES_STATUS.BUSY, which follows adapt_capture_busy, is left out of the check."""
        case.op(f"poll {adapt.result_reg(slot, adapt.RES_STATUS):05X} {adapt.RES_VALID:08X} "
                f"{adapt.RES_VALID:08X}", f"measured: {comment}")
        mask = 0x1F & ~adapt.RES_BUSY if held else 0x1F
        case.rd(adapt.result_reg(slot, adapt.RES_STATUS), measurement.status(), mask,
                "valid, flags" if held else "valid, idle, flags")
        for offset, value in measurement.registers():
            case.rd(adapt.result_reg(slot, offset), value, comment=RESULT_NAMES[offset])

    def adapt_case(self, name, description, seed, specs, weights, eq=None, checks=None,
                   readback=False, count=None, identity=False):
        """Captures measured by the engine, each spec (beam, start, lag, plant arguments,
        settings) one window, with the results read back bit for bit."""
        case = Case(name, self.build, description)
        rng = np.random.default_rng(seed)
        c = self.capture_chain(2)
        port = 1
        settle, k = 256, 3
        delay = PLAY_DELAY + k
        wins = []
        start = 1001
        for spec in specs:
            win = self.window(c, spec["beam"], start, settle, delay)
            wins.append(win)
            start = win.t + CAPTURE_SAMPLES + spec.get("gap", 4000)
        luts = {w.beam: identity_lut() if identity else stimulus.pa_inverse_lut(rng)
                for w in wins}
        plants = []
        for spec in specs:
            def plant(u, shift, spec=spec):
                return self.plant_observation(u, spec["lag"], shift, spec["gain"],
                                              spec.get("distortion", 0.0),
                                              spec.get("noise_db"), spec.get("coupler"), rng,
                                              spec.get("tone"))
            plants.append(plant)
        self.adapt_begin(case, c, settle, delay, luts, weights, eq, count)
        stream = self.adapt_stream(case, c, name, wins, plants, luts, rng, port)
        measured = []
        for slot, (win, spec) in enumerate(zip(wins, specs)):
            settings = adapt.Settings(count=spec.get("count", adapt.ADAPT_COUNT_RESET),
                                      eq_taps=eq[1] if eq else obs_model.IDENTITY_TAPS,
                                      weight=spec.get("weight", weights[(win.beam, port)]))
            measurement = self.expected_measurement(win, stream, settings)
            if "expect_lag" in spec:
                found = (measurement.alignment.lag, measurement.alignment.frac)
                assert found == spec["expect_lag"], (name, slot, found)
                assert not measurement.edge, (name, slot)
            measured.append(measurement)
        for slot, win in enumerate(wins):
            self.wait_complete(case, win)
            if checks and slot in checks:
                checks[slot](case, slot, win)
        for slot, win in enumerate(wins):
            self.check_results(case, slot, measured[slot], f"capture {slot}")
            self.slot_status(case, slot, CAPTURE_STATE_COMPLETE, 0, False, "stays for firmware")
            self.slot_record(case, slot, win, port)
        case.op(f"drain {c}")
        case.rd(adapt.ADAPT_STATUS, (len(wins) - 1) << 4, comment="idle, last slot taken")
        case.rd(regmap.CAP_QUEUE, 0, comment="every capture taken by the engine")
        self.capture_counts(case, len(wins))
        if readback:
            self.full_readback(case, 0, name, wins[0].buffers(stream))
        case.wr(regmap.CAP_RELEASE, (1 << len(wins)) - 1, "firmware release")
        for slot in range(len(wins)):
            self.slot_status(case, slot, CAPTURE_STATE_IDLE, 0, False)
            case.rd(adapt.result_reg(slot, adapt.RES_STATUS), adapt.RES_VALID, adapt.RES_VALID,
                    "results outlive the release")
        self.save(case, {"triggers": [w.t for w in wins],
                         "results": [[(RESULT_NAMES[o], v) for o, v in m.registers()]
                                     for m in measured],
                         "nmse_db": [None if m.edge else adapt_ctrl.nmse_db(m.quality.nmse)
                                     for m in measured]})
        return measured

    def measuring_checks(self, case, slot, win):
        """While the engine measures: busy everywhere, results not valid, release ignored."""
        case.op(f"poll {adapt.result_reg(slot, adapt.RES_STATUS):05X} {adapt.RES_BUSY:08X} "
                f"{adapt.RES_BUSY:08X}", "taken by the engine")
        case.rd(adapt.result_reg(slot, adapt.RES_STATUS), adapt.RES_BUSY, 0x3,
                "busy, not valid")
        case.rd(adapt.ADAPT_STATUS, 1 | (slot << 4), comment="busy with this slot")
        case.rd(regmap.cap_slot_status(slot), CAPTURE_STATE_COMPLETE | CAP_SLOT_BUSY,
                SLOT_STATUS_MASK, "complete, busy, out of the queue")
        case.wr(regmap.CAP_RELEASE, 1 << slot, "refused while measured")
        case.rd(regmap.cap_slot_status(slot), CAPTURE_STATE_COMPLETE | CAP_SLOT_BUSY,
                SLOT_STATUS_MASK, "still complete")

    # the largest lag that is processed at the largest count, buffers read back whole: a delay
    # just under 62.5 samples, so the search puts its peak on lag 62 and the refinement the
    # fraction near its top
    def adapt_lag62(self):
        specs = [dict(beam=4, lag=62 + 28 / 64, gain=0.55 * np.exp(-0.9j), distortion=0.08,
                      noise_db=-60.0, expect_lag=(62, 28))]
        self.adapt_case("adapt_lag62", "lag 62 at N = 8064, measured, buffers read back", 1301,
                        specs, {(4, 1): (0x4000, 0)}, checks={0: self.measuring_checks},
                        readback=True)

    # half-sample delays at the largest and the smallest count
    def adapt_half_sample(self):
        def count_change(case, slot, win):
            self.measuring_checks(case, slot, win)
            case.op(f"wrerr {adapt.ADAPT_COUNT:05X} {adapt.PROC_MIN - 1:08X}", "below 1024")
            case.op(f"wrerr {adapt.ADAPT_COUNT:05X} {adapt.PROC_MAX + 1:08X}", "above 8064")
            case.wr(adapt.ADAPT_COUNT, adapt.PROC_MIN, "for the next capture only")
            case.rd(adapt.ADAPT_COUNT, adapt.PROC_MIN)

        specs = [dict(beam=1, lag=17.5, gain=0.9 * np.exp(0.3j), distortion=0.05,
                      noise_db=-55.0, expect_lag=(17, 32)),
                 dict(beam=1, lag=40.5, gain=0.8 * np.exp(2.5j), distortion=0.05,
                      noise_db=-55.0, count=adapt.PROC_MIN, expect_lag=(40, 32))]
        self.adapt_case("adapt_half_sample", "half-sample delays at N = 8064 and N = 1024",
                        1302, specs, {(1, 1): (0x4000, 0)}, checks={0: count_change})

    # a coupler filter undone by the equalizer and weights that are not one
    def adapt_eq_weight(self):
        coupler = np.array([0.04 + 0.02j, 1.0, -0.1 + 0.05j])
        taps = equalizer_for(coupler)
        w1 = q14(0.75 * np.exp(0.4j))
        w2 = q14(0.5 * np.exp(-0.7j))

        def weight_change(case, slot, win):
            self.measuring_checks(case, slot, win)
            case.wr(adapt.weight_address(win.chain, win.beam, 1), adapt.iq_word(w2),
                    "used from the next capture on")

        specs = [dict(beam=3, lag=30.25, gain=0.7 * np.exp(1.1j), distortion=0.1,
                      noise_db=-60.0, coupler=coupler, weight=w1),
                 dict(beam=3, lag=30.25, gain=0.7 * np.exp(1.1j), distortion=0.1,
                      noise_db=-60.0, coupler=coupler, weight=w2)]
        self.adapt_case("adapt_eq_weight", "equalizer and weights loaded, weight changed while "
                        "a capture is measured", 1303, specs, {(3, 1): w1}, eq=(1, taps),
                        checks={0: weight_change})

    # nothing observed, then almost nothing: low-signal flags and no hang
    def adapt_low_power(self):
        specs = [dict(beam=6, lag=10.0, gain=0.0),
                 dict(beam=6, lag=10.0, gain=2.0 ** -11, noise_db=6.0)]
        self.adapt_case("adapt_low_power", "silent and near-silent observations", 1304, specs,
                        {(6, 1): (0x4000, 0)}, checks={0: self.measuring_checks})

    # the error low-pass on tones added to the observation at an integer lag, where the Farrow
    # filter is the identity: with identity LUTs and no distortion e holds the tone, which
    # reaches it whole inside 0.40 of the DPD rate and at least 30 dB down at 0.47
    def adapt_lowpass_tones(self):
        level = -6.0
        specs = [dict(beam=2, lag=21.0, gain=0.7 * np.exp(0.2j), noise_db=-70.0,
                      tone=(0.35, level), count=adapt.PROC_MIN, expect_lag=(21, 0)),
                 dict(beam=2, lag=21.0, gain=0.7 * np.exp(0.2j), noise_db=-70.0,
                      tone=(0.47, level), count=adapt.PROC_MIN, expect_lag=(21, 0))]
        measured = self.adapt_case("adapt_lowpass_tones", "tones at 0.35 and 0.47 of the DPD rate "
                                   "in the observation, measured through the error low-pass",
                                   1305, specs, {(2, 1): (0x4000, 0)}, count=adapt.PROC_MIN,
                                   identity=True)
        inside, outside = (adapt_ctrl.nmse_db(m.quality.nmse) for m in measured)
        assert abs(inside - level) < 1.0, inside
        assert outside < level - 30.0, outside

    # reset values and access rules of the adaptation engine's registers and windows
    def adapt_reset(self):
        case = Case("adapt_reset", self.build, "adaptation registers, equalizer and filter windows")
        case.wait(4)
        for address, value, name in (
                (adapt.ADAPT_CTRL, adapt.ADAPT_CTRL_MEASURE, "ADAPT_CTRL"),
                (adapt.ADAPT_STATUS, 0, "ADAPT_STATUS"),
                (adapt.ADAPT_COUNT, adapt.ADAPT_COUNT_RESET, "ADAPT_COUNT"),
                (adapt.SOLVE_REGULARIZATION, 0, "SOLVE_REGULARIZATION"),
                (adapt.SOLVE_STEP, adapt.SOLVE_STEP_RESET, "SOLVE_STEP"),
                (adapt.SOLVE_PIVOT, 0, "SOLVE_PIVOT"),
                (adapt.SOLVE_REFINE, adapt.SOLVE_REFINE_RESET, "SOLVE_REFINE"),
                (adapt.ACCUM_SHIFT, 0, "ACCUM_SHIFT")):
            case.rd(address, value, comment=name)
        for slot in range(2):
            for offset in (adapt.RES_STATUS, *RESULT_NAMES):
                case.rd(adapt.result_reg(slot, offset), 0, comment=f"result of slot {slot}")
        case.rd(regmap.cap_reject_count(REJECT_DAC_MISS), 0, comment="CAP_REJECT_COUNT[7]")
        for c in range(self.build.chains):
            for port in range(4):
                for k in range(5):
                    identity = obs_model.IDENTITY_TAPS[k]
                    case.rd(adapt.eq_tap_address(c, port, k), adapt.iq_word(identity))
                for k in range(5, 8):
                    case.op(f"rderr {adapt.eq_tap_address(c, port, k):05X}", "no tap 5 to 7")
        missing = self.build.chains
        case.op(f"rderr {adapt.eq_tap_address(missing, 0, 2):05X}", f"chain {missing} is not built")
        case.op(f"rderr {adapt.weight_address(missing, 0, 0):05X}")
        case.op(f"wrerr {adapt.weight_address(missing, 1, 3):05X} 00004000")
        if self.build.beams < 16:
            case.op(f"rderr {adapt.weight_address(0, self.build.beams, 0):05X}", "no such beam")
            case.op(f"wrerr {adapt.weight_address(0, 15, 3):05X} 00004000")
        for k, coefficient in enumerate(quality.SUGGESTED_FILTER):
            case.rd(adapt.filter_address(k), coefficient & 0x3FFFF, comment=f"filter {k}")
        case.op(f"rderr {adapt.filter_address(32):05X}", "no coefficient 32")
        for offset in (0x002, 0x00C, 0x028, 0x0BC, 0x140):
            case.op(f"rderr {adapt.ADAPT_BASE + offset:05X}", "unlisted or unaligned")
        case.op(f"wrerr {adapt.ADAPT_STATUS:05X} 00000000", "read-only")
        case.op(f"wrerr {adapt.result_reg(1, adapt.RES_NMSE):05X} 00000000")
        case.op(f"wrerr {adapt.ADAPT_COUNT:05X} {adapt.PROC_MIN - 1:08X}", "below 1024")
        case.op(f"wrerr {adapt.ADAPT_COUNT:05X} {adapt.PROC_MAX + 1:08X}", "above 8064")
        case.rd(adapt.ADAPT_COUNT, adapt.ADAPT_COUNT_RESET, comment="unchanged")
        case.wr(adapt.ADAPT_COUNT, adapt.PROC_MIN)
        case.rd(adapt.ADAPT_COUNT, adapt.PROC_MIN)
        case.wr(adapt.ADAPT_CTRL, 0xFFFFFFFF, "reserved bits ignored")
        case.rd(adapt.ADAPT_CTRL, adapt.ADAPT_CTRL_MEASURE)
        case.wr(adapt.SOLVE_REFINE, 0xFFFFFFFF)
        case.rd(adapt.SOLVE_REFINE, 0x3)
        case.wr(adapt.ACCUM_SHIFT, 0xFFFFFFFF)
        case.rd(adapt.ACCUM_SHIFT, 0x1FFFFF)
        case.wr(adapt.SOLVE_STEP, 0x3F000000)
        case.rd(adapt.SOLVE_STEP, 0x3F000000)
        case.wr(adapt.eq_tap_address(0, 3, 4), 0x8001FFFF, "equalizer taps are plain words")
        case.rd(adapt.eq_tap_address(0, 3, 4), 0x8001FFFF)
        case.wr(adapt.weight_address(0, 1, 2), 0x12345678)
        case.rd(adapt.weight_address(0, 1, 2), 0x12345678, comment="weight RAM")
        case.wr(adapt.filter_address(5), 0x2ABCD)
        case.rd(adapt.filter_address(5), 0x2ABCD, 0xFFFFFFFF, "18-bit coefficient")
        self.save(case)


    # adaptation loop: the control's registers and its expected decisions
    LOOP_COUNT = adapt.PROC_MIN
    LOOP_REGULARIZATION = 0x4B800000
    LOOP_SHIFTS = 0x22110
    LOOP_REFINE = 0
    LOOP_IRQS = sum(1 << bit for bit in (adapt_ctrl.IRQ_LOOP_ROLLBACK, adapt_ctrl.IRQ_LOOP_TIMEOUT,
                                         adapt_ctrl.IRQ_LOOP_PIVOT, adapt_ctrl.IRQ_LOOP_SATURATION,
                                         adapt_ctrl.IRQ_LOOP_TRIAL,
                                         adapt_ctrl.IRQ_LOOP_NONFINITE))

    def loop_config(self, **fields):
        base = dict(count=self.LOOP_COUNT, accum_shift=self.LOOP_SHIFTS,
                    regularization=self.LOOP_REGULARIZATION, refine=self.LOOP_REFINE)
        base.update(fields)
        return adapt_ctrl.Config(**base)

    def loop_begin(self, case, c, settle, delay, luts, cfg, port=1, enable=True, ports=None):
        for beam, lut in luts.items():
            case.load_lut(c, beam, lut)
            for weight_port in ports or (port,):
                case.wr(adapt.weight_address(c, beam, weight_port), adapt.iq_word((0x4000, 0)),
                        "weight 1.0")
        case.wr(regmap.chain_reg(c, regmap.CAP_SETTLE), settle)
        case.wr(regmap.chain_reg(c, regmap.CAP_DELAY), delay)
        case.wr(adapt.ADAPT_COUNT, cfg.count, "processed samples")
        case.wr(adapt.SOLVE_REGULARIZATION, cfg.regularization)
        case.wr(adapt.SOLVE_REFINE, cfg.refine)
        case.wr(adapt.SOLVE_PIVOT, cfg.pivot)
        case.wr(adapt.SOLVE_STEP, cfg.step)
        case.wr(adapt.ACCUM_SHIFT, cfg.accum_shift, "column shifts of orders 1 to 5")
        case.wr(adapt_ctrl.LOOP_CAPTURES, cfg.captures, "captures per iteration")
        case.wr(adapt_ctrl.LOOP_TRIAL_CAPTURES, cfg.trial_captures, "captures per trial")
        case.wr(adapt_ctrl.LOOP_MARGIN, adapt_ctrl.q88(cfg.margin))
        case.wr(adapt_ctrl.LOOP_ACP_TOL, adapt_ctrl.q88(cfg.tolerance))
        case.wr(adapt_ctrl.LOOP_ENERGY_FLOOR, adapt_ctrl.q88(cfg.floor))
        enabled = {}
        for chain_id, beam in (cfg.adapt_enable or {(c, beam) for beam in luts}):
            enabled[chain_id] = enabled.get(chain_id, 0) | (1 << beam)
        for chain_id, mask in sorted(enabled.items()):
            case.wr(adapt_ctrl.loop_beam_enable(chain_id), mask, "adapting beams")
        case.wr(regmap.IRQ_ENABLE, CAPTURE_IRQS | self.LOOP_IRQS)
        if enable:
            case.wr(adapt_ctrl.LOOP_CTRL, adapt_ctrl.LOOP_CTRL_ENABLE, "loop on")
        enable_and_commit(case, [c])

    def loop_ofdm(self, rng, samples, level=-14.0):
        carrier = stimulus.CARRIERS[self.build.name]
        count = samples // 2
        symbols = -(-count // (carrier.fft_size + carrier.cp_length))
        signal, _, _ = stimulus.ofdm(carrier, symbols, seed=int(rng.integers(1 << 30)))
        x_i, x_q = stimulus.quantize(signal, level)
        return x_i[:count], x_q[:count]

    def loop_run(self, x_i, x_q, commands, phases):
        """Chain output with the LUT sets of each phase, phases as (first sample, luts).

        The actuator reads the set of each sample's own switch, so splicing runs of the
        whole input at the phase starts is exact.
        """
        runs = [chain.run(x_i, x_q, self.config(commands=commands, luts=luts))
                for _, luts in phases]
        first = runs[0]
        a_i, a_q = (np.array(v) for v in first.a)
        y_i, y_q = (np.array(v) for v in first.y)
        for (start, _), run in zip(phases[1:], runs[1:]):
            a_i[start:], a_q[start:] = run.a[0][start:], run.a[1][start:]
            y_i[start:], y_q[start:] = run.y[0][start:], run.y[1][start:]
        return capture.Stream(first.c2, (a_i, a_q), None, first), (y_i, y_q)

    def loop_plant(self, stream, windows, seed):
        """Observation of each window through its own plant (lag, gain, distortion), with noise
        drawn per window, so a window observes the same whatever follows it."""
        obs_i = np.zeros(len(stream.u[0]), dtype=np.int64)
        obs_q = np.zeros(len(stream.u[0]), dtype=np.int64)
        for win, plant in windows:
            # the plant sees only the samples around its window, so the noise level and the
            # delay's history never depend on what the chain sends later
            rng = np.random.default_rng((seed, win.t))
            first = win.t + win.shift - 200
            last = win.t + win.shift + CAPTURE_SAMPLES + 200
            begin = max(first - 600, 0)
            end = min(last + 600, len(obs_i))
            segment = (stream.u[0][begin:end], stream.u[1][begin:end])
            i, q = self.plant_observation(segment, plant["lag"], win.shift, plant["gain"],
                                          plant.get("distortion", 0.0), plant.get("noise_db"),
                                          None, rng)
            if plant.get("outside_db") is not None:
                i, q = self.outside_noise(i, q, plant["outside_db"],
                                          np.random.default_rng((seed, win.t, 1)))
            obs_i[first:last] = i[first - begin:last - begin]
            obs_q[first:last] = q[first - begin:last - begin]
        stream.obs = (obs_i, obs_q)
        return stream

    def outside_noise(self, i, q, level_db, rng):
        """Adds noise outside the occupied band, level_db under the observation's power."""
        obs = i + 1j * q
        noise = rng.normal(size=len(obs)) + 1j * rng.normal(size=len(obs))
        spectrum = np.fft.fft(noise)
        spectrum[np.abs(np.fft.fftfreq(len(obs))) <= LOOP_OUTSIDE_EDGE] = 0
        noise = np.fft.ifft(spectrum)
        noise *= np.sqrt(np.mean(np.abs(obs) ** 2) / np.mean(np.abs(noise) ** 2))
        obs = obs + noise * 10 ** (level_db / 20)
        return (np.clip(np.round(obs.real), -32767, 32766).astype(np.int64),
                np.clip(np.round(obs.imag), -32767, 32766).astype(np.int64))

    def loop_measure(self, win, stream, cfg, control, generation=None, interrupted=False,
                     port=1, before_job=None, kill=None):
        """Measures a window and runs its job on the control model. before_job sees the
        measurement first and may change the control's settings, and kill names the point at
        which an abort or a disable ends the job (adapt_ctrl.KILLS)."""
        x, u, o = (fixed.unpack_iq(words) for words in win.buffers(stream))
        measurement = adapt.measure(x, u, o, adapt.Settings(count=cfg.count))
        if before_job is not None:
            before_job(measurement)
        store = control.stores[win.chain]
        generation = store.generation[win.beam] if generation is None else generation
        outcome = control.job(adapt_ctrl.Capture(win.chain, win.beam, generation, x,
                                                 measurement, port=port), interrupted, kill)
        return measurement, outcome

    def loop_fit_plant(self, win, stream, cfg, target, seed):
        """A plant whose white noise and noise outside the band give the window the target
        figures (NMSE, ACP in Q8.8 log2) as near as a few Newton steps get them."""
        def figures(knobs):
            plant = dict(LOOP_PLANT, noise_db=float(knobs[0]), outside_db=float(knobs[1]))
            self.loop_plant(stream, [(win, plant)], seed)
            x, u, o = (fixed.unpack_iq(words) for words in win.buffers(stream))
            found = adapt.measure(x, u, o, adapt.Settings(count=cfg.count)).quality
            return np.array([found.nmse, found.acp], dtype=float), plant

        want = np.array(target, dtype=float)
        knobs = np.array([adapt_ctrl.nmse_db(target[0]), adapt_ctrl.nmse_db(target[1])])
        steps = np.array([1.0, 1.0])
        best = None
        for _ in range(8):
            value, plant = figures(knobs)
            error = value - want
            if best is None or np.abs(error).max() < np.abs(best[0]).max():
                best = (error, plant)
            if np.abs(error).max() <= 4:
                break
            jacobian = np.zeros((2, 2))
            for k in range(2):
                probe = knobs.copy()
                probe[k] += steps[k]
                jacobian[:, k] = (figures(probe)[0] - value) / steps[k]
            move = np.linalg.lstsq(jacobian, -error, rcond=None)[0]
            knobs = np.clip(knobs + np.clip(move, -6.0, 6.0), -90.0, -6.0)
        stream.obs = None
        return best[1]

    def loop_files(self, case, c, name, stream, y, commands, port):
        lines = capture.play_lines(*stream.obs, self.build.lanes, len(y[0]) // self.build.lanes)
        case.files[f"obs_{name}.hex"] = "".join(line + "\n" for line in lines)
        case.beams(c, name, commands)
        case.wait(PRELOAD_WAIT)
        case.expect(c, name, chain.dac_beats(*y, self.build.lanes))
        case.op(f"obsplay {c} {name} {PLAY_DELAY} {port}")

    def loop_state_checks(self, case, control, c, beams, slots, comment):
        store = control.stores[c]
        for beam in beams:
            # the predecessor field is defined only on trial
            mask = 0xFFFFFFFF if store.on_trial(beam) else 0xFFFFE0FF
            case.rd(adapt_ctrl.beam_state_address(c, beam), control.beam_state_word(c, beam),
                    mask, f"{comment}: state of beam {beam}")
            for port in range(adapt_ctrl.PORTS):
                if (c, beam, port) in control.reference:
                    case.rd(adapt_ctrl.beam_ref_address(c, beam, port),
                            control.beam_ref_word(c, beam, port),
                            comment=f"reference NMSE and ACP of port {port}")
            case.rd(regmap.beam_reg(c, regmap.MAP + 4 * beam), store.map_word(beam),
                    0xFF1F, "slot and generation")
            busy = control.beam_state(c, beam) in (adapt_ctrl.COLLECTING, adapt_ctrl.SOLVING)
            case.rd(regmap.beam_reg(c, regmap.TRIAL + 4 * beam), store.trial_word(beam, busy),
                    0x31F if store.on_trial(beam) else 0x300, "predecessor, on trial, busy")
        for slot in slots:
            case.rd(regmap.beam_reg(c, regmap.SLOT_STATE + 4 * slot), store.state[slot], 0x3,
                    f"slot {slot} state")
        for t in range(adapt_ctrl.TRIAL_RECORDS):
            sum_nmse, sum_acp = control.trial_sums(c, t)
            case.rd(adapt_ctrl.trial_nmse_sum_address(c, t), adapt_ctrl.sum_word(sum_nmse),
                    adapt_ctrl.SUM_MASK, f"NMSE sum of trial record {t}")
            case.rd(adapt_ctrl.trial_acp_sum_address(c, t), adapt_ctrl.sum_word(sum_acp),
                    adapt_ctrl.SUM_MASK, f"ACP sum of trial record {t}")

    def loop_counter_checks(self, case, control):
        for name in adapt_ctrl.COUNTERS:
            case.rd(adapt_ctrl.COUNTER_ADDRESS[name], control.counts[name], 0xFFFF, name)
        bits = sum(1 << bit for bit in control.irq)
        case.rd(regmap.IRQ_STATUS, bits, self.LOOP_IRQS, "loop interrupt bits")
        case.rd(adapt_ctrl.SOLVE_STATUS, control.solve_status, 0x3, "end of the last solve")

    def loop_slot_readback(self, case, c, slot, words, label):
        case.hexfile(f"mem_{label}.hex", adapt_ctrl.window_words(words), 8)
        case.op(f"rdmem {regmap.slot_address(c, slot, 0, 0):05X} {label}",
                f"every entry of slot {slot}, bit for bit")

    def loop_wait_state(self, case, c, beam, state, generation, comment):
        value = adapt_ctrl.STATE_CODE[state] | (generation << 16)
        case.op(f"poll {adapt_ctrl.beam_state_address(c, beam):05X} {value:08X} 00FF0003",
                comment)

    def loop_iteration_case(self, name, description, seed, margin, drift, traffic=False,
                            accept=True):
        """One iteration end to end, the trial judged on the next capture of the beam. With
        traffic, random DAC backpressure and transmit gaps run outside the capture windows."""
        case = Case(name, self.build, description)
        rng = np.random.default_rng(seed)
        c = self.capture_chain(2)
        port = 1
        beam, other = 2, 5
        settle, delay = 256, PLAY_DELAY + 3
        cfg = self.loop_config(margin=margin)
        control = adapt_ctrl.Control(self.build, cfg)
        luts = {beam: stimulus.pa_inverse_lut(rng), other: stimulus.pa_inverse_lut(rng)}
        for slot, lut in luts.items():
            control.load(c, slot, lut)
        w1 = self.window(c, beam, 1001, settle, delay)
        switch = w1.t + CAPTURE_SAMPLES + 4000
        w3 = self.window(c, beam, switch + 2000, settle, delay)
        commands = [Command(w1.start, beam, True), Command(switch, other),
                    Command(w3.start, beam, True)]
        x_i, x_q = self.loop_ofdm(rng, w3.t + CAPTURE_SAMPLES + 4000)
        plant1 = dict(lag=12 + 19 / 64, gain=0.8 * np.exp(0.4j), distortion=0.05, noise_db=-60.0)
        plant3 = dict(plant1, gain=plant1["gain"] * drift[0], distortion=drift[1])

        # first capture: on trial with a new set
        stream, y = self.loop_run(x_i, x_q, commands, [(0, luts)])
        self.loop_plant(stream, [(w1, plant1)], seed)
        first, out1 = self.loop_measure(w1, stream, cfg, control)
        assert out1.kind == adapt_ctrl.ON_TRIAL, (name, out1.kind)
        snapshot1 = self.loop_snapshot(control, c, [beam], [beam, out1.target])

        # the trial: the beam's next dwell uses the new set
        trial_luts = {**luts, beam: adapt_ctrl.words_lut(out1.words)}
        stream, y = self.loop_run(x_i, x_q, commands, [(0, luts), (w3.start, trial_luts)])
        self.loop_plant(stream, [(w1, plant1), (w3, plant3)], seed)
        trial, out3 = self.loop_measure(w3, stream, cfg, control)
        assert out3.accepted == accept, (name, out3.kind)

        self.loop_begin(case, c, settle, delay, luts, cfg, port)
        self.loop_files(case, c, name, stream, y, commands, port)
        part = (switch - 600) // 2
        case.tx(c, f"{name}_a", x_i[:part], x_q[:part])
        if traffic:
            self.loop_traffic(case, c, w1.complete_beat() + 200, True)
        case.op(f"waittx {c}", "input paused before the switch away from the beam")
        if traffic:
            self.loop_traffic(case, c, None, False)
        self.loop_wait_state(case, c, beam, adapt_ctrl.TRIAL, 1, "new set on trial")
        self.check_results(case, 0, first, "first capture")
        self.loop_replay(case, snapshot1, "after MapTrial")
        self.loop_slot_readback(case, c, out1.target, out1.words, f"{name}_trial1")
        case.tx(c, f"{name}_b", x_i[part:], x_q[part:])
        if traffic:
            self.loop_traffic(case, c, None, True)
            self.loop_traffic(case, c, (w3.start - 1500) // self.build.lanes, False)
            self.loop_traffic(case, c, w3.complete_beat() + 200, True)
        case.op(f"waittx {c}")
        if traffic:
            self.loop_traffic(case, c, None, False)
        final = control.beam_state(c, beam)
        self.loop_wait_state(case, c, beam, final, control.stores[c].generation[beam],
                             "judged: " + ("accepted" if out3.accepted else "rolled back"))
        self.check_results(case, 0, trial, "trial capture")
        self.loop_state_checks(case, control, c, [beam], range(self.build.slots), "after judgment")
        self.loop_counter_checks(case, control)
        case.op(f"drain {c}")
        if out3.accepted:
            assert out3.kind == adapt_ctrl.ACCEPTED and out3.opened, out3.kind
            case.rd(adapt_ctrl.LOOP_STATUS, control.loop_status(), 0x1FFF,
                    "the next iteration open with no capture")
        else:
            case.rd(adapt_ctrl.LOOP_STATUS, 0, 0x1FFF, "no job, no iteration")
        self.slot_status(case, 0, CAPTURE_STATE_IDLE, 0, False, "released by the control")
        self.save(case, {"first": out1.kind, "trial": out3.kind, "accepted": out3.accepted,
                         "nmse_db": [adapt_ctrl.nmse_db(m.quality.nmse) for m in (first, trial)],
                         "acp_db": [adapt_ctrl.nmse_db(m.quality.acp) for m in (first, trial)]})

    # Gaps and backpressure are switched at DAC beats (counted from the expect), so a window
    # sees neither, since a stall inside the DAC window or a starved tap rejects the capture.
    LOOP_GAP_PCT = 20
    LOOP_BP_PCT = 25

    def loop_traffic(self, case, c, beat, on):
        if beat is not None:
            case.op(f"waitdac {c} {beat}")
        case.op(f"gap {c} {self.LOOP_GAP_PCT if on else 0}")
        case.op(f"bp {c} {self.LOOP_BP_PCT if on else 0}",
                "random stalls" if on else "clean stream")

    def loop_snapshot(self, control, c, beams, slots):
        """The expected control and store registers now, as (address, value, mask, comment)."""
        scratch = Case("snapshot", self.build, "")
        self.loop_state_checks(scratch, control, c, beams, slots, "snapshot")
        self.loop_counter_checks(scratch, control)
        return scratch.lines[1:]

    def loop_replay(self, case, lines, comment):
        case.op("wait 4", comment)
        case.lines.extend(lines)

    # one iteration, the trial accepted after a drive increase, which opens the next iteration
    def loop_iteration(self):
        self.loop_iteration_case("loop_iteration", "one iteration end to end, the trial judged "
                                 "after a gain drift", 1401, margin=0x80,
                                 drift=(10 ** (1.5 / 20), 0.055), accept=True)

    # the same iteration with a margin no set can meet, so the trial rolls back
    def loop_rollback(self):
        self.loop_iteration_case("loop_rollback", "one iteration end to end, the trial rolled "
                                 "back by a margin of 24 dB", 1402, margin=0x800,
                                 drift=(1.0, 0.05), accept=False)



    def loop_spare(self, index=0):
        return self.build.beams + index

    def loop_remap(self, case, c, beam, slot, accepted, comment):
        word = beam | (slot << 8)
        address = regmap.beam_reg(c, regmap.REMAP)
        if accepted:
            case.wr(address, word, comment)
        else:
            case.op(f"wrerr {address:05X} {word:08X}", comment)

    def loop_wait_cleanup(self, case, latches=False):
        """Polls LOOP_STATUS until no job, iteration or cleanup is left, and with latches until
        no chain's disable latch holds either."""
        mask = 0x1003 | (0xF << adapt_ctrl.LOOP_STATUS_LATCH_SHIFT if latches else 0)
        case.op(f"poll {adapt_ctrl.LOOP_STATUS:05X} 00000000 {mask:08X}", "cleanup over, no job")

    def loop_assert_dropped(self, name, control, c, beam, spare):
        """The model has left the beam IDLE and off trial, on a slot other than the spare, and
        the spare FREE, as a timeout, abort or disable does with an iteration or a trial."""
        store = control.stores[c]
        assert control.beam_state(c, beam) == adapt_ctrl.IDLE, (name, control.beam_state(c, beam))
        assert not store.on_trial(beam) and store.map[beam] != spare, (name, store.map[beam])
        assert store.state[spare] == adapt_ctrl.SLOT_FREE, (name, store.state[spare])
        it = control.iteration
        assert it is None or (it.chain, it.beam) != (c, beam), (name, "iteration open")

    # both spares held by trials, a third beam declined at once, abort, then a full iteration
    def loop_spares(self):
        a, b, third = 1, 2, 3
        sc = self.loop_scenario("loop_spares", "two trials hold both spares, a third beam is "
                                "declined, abort rolls both back, then a full iteration", 1410,
                                self.loop_config(), [a, b, third], 62000)
        sc.begin()
        case, c, control = sc.case, sc.c, sc.control
        store = control.stores[c]
        spares = (self.loop_spare(0), self.loop_spare(1))
        for beam, spare, comment in ((a, spares[0], "first spare"), (b, spares[1], "second spare")):
            (_, _, outcome), = sc.part([dict(beam=beam)])
            found = (outcome.kind, outcome.target)
            assert found == (adapt_ctrl.ON_TRIAL, spare), (sc.name, found)
            sc.wait_beam(beam, comment)
        (win, measurement, outcome), = sc.part([dict(beam=third)])
        assert outcome.kind == adapt_ctrl.NO_SPARE
        sc.wait_counter("DECLINE_COUNT", "declined at dequeue for lack of a spare")
        case.rd(adapt.result_reg(0, adapt.RES_STATUS), 0, adapt.RES_VALID,
                "no results for a declined capture")
        self.slot_status(case, 0, CAPTURE_STATE_IDLE, 0, False, "released at once")
        sc.check([a, b, third], "both spares on trial")
        case.wr(adapt_ctrl.LOOP_CTRL, adapt_ctrl.LOOP_CTRL_ENABLE | adapt_ctrl.LOOP_CTRL_ABORT,
                "abort with two trials")
        control.abort()
        assert not store.on_trial(a) and not store.on_trial(b), (sc.name, "trial left")
        assert [store.map[a], store.map[b]] == [a, b], (sc.name, store.map)
        assert all(store.state[spare] == adapt_ctrl.SLOT_FREE for spare in spares), sc.name
        self.loop_wait_cleanup(case)
        case.rd(adapt_ctrl.LOOP_CTRL, adapt_ctrl.LOOP_CTRL_ENABLE, comment="abort reads 0")
        sc.check([a, b, third], "after abort")
        (win, measurement, outcome), = sc.part([dict(beam=a)])
        assert outcome.kind == adapt_ctrl.ON_TRIAL
        sc.wait_beam(a, "a full iteration after the abort")
        sc.results(0, measurement, "capture after the abort")
        sc.check([a, b, third], "on trial again")
        sc.readback(outcome.target, "after_abort")
        sc.finish()

    # remap refused for the reserved spare and the open beam, iteration and trial timeouts
    def loop_remap_timeouts(self):
        a, idle = 1, 4
        cfg = self.loop_config(captures=2)
        sc = self.loop_scenario("loop_remap_timeouts", "REMAP to the reserved spare and of the "
                                "open or trial beam refused, an unscheduled iteration and trial "
                                "time out", 1411, cfg, [a, idle], 34000)
        sc.begin(before=lambda case: (case.wr(adapt_ctrl.LOOP_ITER_TIMEOUT, 60000),
                                      case.wr(adapt_ctrl.LOOP_TRIAL_TIMEOUT, 60000)))
        case, c, control = sc.case, sc.c, sc.control
        store = control.stores[c]
        spare0, spare1 = self.loop_spare(0), self.loop_spare(1)
        (win, measurement, outcome), = sc.part([dict(beam=a)])
        assert outcome.kind == adapt_ctrl.COLLECTED and outcome.target == spare0
        status = 2 | (c << 2) | (a << 4) | (1 << 9)
        case.op(f"poll {adapt_ctrl.LOOP_STATUS:05X} {status:08X} 00001FFF",
                "iteration open with one capture")
        sc.check([a, idle], "collecting")
        self.loop_remap(case, c, idle, spare0, False, "reserved spare is TARGET")
        self.loop_remap(case, c, a, spare1, False, "beam of the open iteration")
        assert not control.remap(c, idle, spare0) and not control.remap(c, a, spare1)
        self.loop_remap(case, c, idle, spare1, True, "an idle beam to a FREE spare")
        assert control.remap(c, idle, spare1)
        sc.check([a, idle], "after the remaps")
        control.iteration_timeout()
        assert control.counts["ITER_TIMEOUT_COUNT"] == 1, (sc.name, control.beam_state(c, a))
        assert store.state[spare0] == adapt_ctrl.SLOT_FREE, sc.name
        sc.wait_counter("ITER_TIMEOUT_COUNT", "no second capture, the iteration is dropped")
        sc.check([a, idle], "iteration dropped")
        case.wr(adapt_ctrl.LOOP_CAPTURES, 1)
        control.config.captures = 1
        (win, measurement, outcome), = sc.part([dict(beam=a)])
        assert outcome.kind == adapt_ctrl.ON_TRIAL
        sc.wait_beam(a, "on trial, never scheduled again")
        self.loop_remap(case, c, a, spare0, False, "beam on trial")
        sc.check([a, idle], "on trial")
        control.trial_timeout(c, a)
        assert control.counts["TRIAL_TIMEOUT_COUNT"] == 1 and not store.on_trial(a), sc.name
        sc.wait_counter("TRIAL_TIMEOUT_COUNT", "the trial times out")
        sc.check([a, idle], "trial rolled back by its timer")
        sc.finish()

    # a capture of another beam queued during a trial, discarded after the acceptance
    def loop_queued(self):
        a, b = 1, 2
        cfg = self.loop_config()
        sc = self.loop_scenario("loop_queued", "a capture of beam B queued while A is on trial "
                                "is discarded after A's acceptance opens an iteration", 1412, cfg,
                                [a, b], 64000)
        sc.begin()
        case, c, control = sc.case, sc.c, sc.control
        sc.part([dict(beam=a)])
        sc.wait_beam(a, "A on trial")
        jobs = sc.part([dict(beam=a), dict(beam=b)])
        assert [o.kind for _, _, o in jobs] == [adapt_ctrl.ACCEPTED, adapt_ctrl.OTHER_BEAM]
        assert jobs[0][2].opened
        sc.wait_counter("DISCARD_COUNT", "B discarded before any state changes")
        status = control.loop_status()
        assert status == 2 | (c << 2) | (a << 4)
        case.rd(adapt_ctrl.LOOP_STATUS, status, 0x1FFF, "A's iteration open with no capture")
        sc.check([a, b], "after the discard")
        (win, measurement, outcome), = sc.part([dict(beam=a)])
        assert outcome.kind == adapt_ctrl.ON_TRIAL
        sc.wait_beam(a, "A's second set on trial")
        sc.check([a, b], "A on trial again")
        sc.readback(outcome.target, "second_set")
        sc.finish()

    # a trial timer that would expire inside the evaluation of the trial's own capture
    def loop_trial_timer(self):
        a = 1
        cfg = self.loop_config()
        sc = self.loop_scenario("loop_trial_timer", "trial timer set to expire inside the "
                                "evaluation of the trial capture", 1413, cfg, [a], 34000)
        case, c, control = sc.case, sc.c, sc.control
        # the trial capture completes about this many clocks after the first set goes on trial,
        # and its job, which accumulates nothing, lasts about 13,000 clocks
        first = self.window(c, a, 1001, LOOP_SETTLE, PLAY_DELAY + 3)
        second_start = first.t + CAPTURE_SAMPLES + LOOP_GAP + LOOP_LEAD
        second = self.window(c, a, second_start, LOOP_SETTLE, PLAY_DELAY + 3)
        fed = (second_start - LOOP_LEAD - LOOP_PAUSE_MARGIN) // 2
        per_clock = 2 // self.build.input_interval
        to_complete = (second.complete_beat() * self.build.lanes - 2 * fed) // per_clock
        timeout = to_complete + 6500
        sc.begin(before=lambda case: case.wr(adapt_ctrl.LOOP_TRIAL_TIMEOUT, timeout,
                                             "expires inside the trial's job"))
        (_, _, outcome), = sc.part([dict(beam=a)])
        assert outcome.kind == adapt_ctrl.ON_TRIAL, (sc.name, outcome.kind)
        sc.wait_beam(a, "on trial, the timer starts")
        (win, measurement, outcome), = sc.part([dict(beam=a)])
        assert outcome.accepted and outcome.kind == adapt_ctrl.ACCEPTED
        assert win.t == second.t
        sc.wait_counter("ACCEPT_COUNT", "judged, not rolled back by the timer")
        case.wait(2 * timeout)
        sc.check([a], "accepted, the predecessor reserved")
        case.rd(adapt_ctrl.LOOP_STATUS, control.loop_status(), 0x1FFF,
                "the next iteration open with no capture")
        sc.finish()

    # chain disable while the compiler fills the TARGET slot
    def loop_disable_compile(self):
        a = 1
        cfg = self.loop_config()
        spare = self.loop_spare(0)
        sc = self.loop_scenario("loop_disable_compile", "chain disabled while the compiler "
                                "writes the TARGET slot", 1414, cfg, [a], 20000)
        case, c, control = sc.case, sc.c, sc.control
        sc.begin(before=lambda case: case.wr(regmap.slot_address(c, spare, 0, 0), 0,
                                             "known spare word"))
        (win, measurement, outcome), = sc.part([dict(beam=a, interrupted=True)])
        assert outcome.kind == adapt_ctrl.INTERRUPTED and outcome.target == spare
        i, q = outcome.words[0][0]
        word = (i & 0xFFFF) | ((q & 0xFFFF) << 16)
        assert word != 0
        self.loop_wait_state(case, c, a, adapt_ctrl.SOLVING, 0, "solving")
        case.op(f"poll {regmap.slot_address(c, spare, 0, 0):05X} {word:08X} FFFFFFFF",
                "the compiler has written entry 0")
        case.wr(regmap.CHAIN_ENABLE, 0, "disable during the compile")
        control.disable(c)
        self.loop_assert_dropped(sc.name, control, c, a, spare)
        case.wr(regmap.slot_address(c, spare, 5, 3), 0x12345678, "waits for the cleanup")
        case.rd(regmap.slot_address(c, spare, 5, 3), 0x12345678)
        sc.check([a], "compile dropped, no slot mapped")
        sc.finish(feed_rest=False)

    # a capture under the energy floor, then with the floor at zero a pivot failure
    def loop_low_power_pivot(self):
        a = 1
        cfg = self.loop_config(floor=0x7FFF)
        spare = self.loop_spare(0)
        sc = self.loop_scenario("loop_low_power_pivot", "a capture under the energy floor, then "
                                "with no floor and no regularization a pivot failure", 1415, cfg,
                                [a], 34000)
        case, c, control = sc.case, sc.c, sc.control
        known = stimulus.pa_inverse_lut(np.random.default_rng(77))
        sc.begin(before=lambda case: case.load_lut(c, spare, known))
        (win, measurement, outcome), = sc.part([dict(beam=a)])
        assert outcome.kind == adapt_ctrl.LOW_POWER
        sc.wait_counter("LOW_POWER_COUNT")
        sc.results(0, measurement, "low-power capture")
        sc.check([a], "low power")
        case.wr(adapt_ctrl.LOOP_ENERGY_FLOOR, 0x8000, "no floor")
        case.wr(adapt.SOLVE_REGULARIZATION, 0, "equal columns of the reset delays stay singular")
        control.config.floor = -0x8000
        control.config.regularization = 0
        (win, measurement, outcome), = sc.part([dict(beam=a)])
        assert outcome.kind == adapt_ctrl.PIVOT_FAIL
        sc.wait_counter("PIVOT_FAIL_COUNT")
        sc.check([a], "pivot failure")
        control.load(c, spare, known)
        sc.readback(spare, "spare_untouched")
        sc.finish()

    # abort during a solve, then reset during the next solve
    def loop_solve_abort_reset(self):
        a = 1
        cfg = self.loop_config()
        sc = self.loop_scenario("loop_solve_abort_reset", "abort during a solve, then reset "
                                "during the next solve", 1416, cfg, [a], 34000)
        sc.begin()
        case, c, control = sc.case, sc.c, sc.control
        (win, measurement, outcome), = sc.part([dict(beam=a, interrupted=True)])
        assert outcome.kind == adapt_ctrl.INTERRUPTED
        self.loop_wait_state(case, c, a, adapt_ctrl.SOLVING, 0, "solving")
        case.wait(5000)
        case.wr(adapt_ctrl.LOOP_CTRL, adapt_ctrl.LOOP_CTRL_ENABLE | adapt_ctrl.LOOP_CTRL_ABORT,
                "abort during the solve")
        control.abort()
        self.loop_assert_dropped(sc.name, control, c, a, self.loop_spare(0))
        self.loop_wait_cleanup(case)
        sc.check([a], "solve aborted, no slot mapped")
        (win, measurement, outcome), = sc.part([dict(beam=a, interrupted=True)])
        assert outcome.kind == adapt_ctrl.INTERRUPTED, (sc.name, outcome.kind)
        self.loop_wait_state(case, c, a, adapt_ctrl.SOLVING, 0, "solving again")
        case.wait(5000)
        case.op("reset 8", "reset during the solve")
        case.wait(40)
        fresh = adapt_ctrl.Control(self.build, cfg)
        self.loop_state_checks(case, fresh, c, [a], range(self.build.slots), "after reset")
        self.loop_counter_checks(case, fresh)
        case.rd(adapt_ctrl.LOOP_CTRL, 0, comment="loop off after reset")
        case.rd(adapt_ctrl.LOOP_STATUS, 0, comment="idle")
        for address, value in ((adapt_ctrl.LOOP_CAPTURES, 1), (adapt_ctrl.LOOP_MARGIN, 0),
                               (adapt_ctrl.LOOP_ACP_TOL, 0),
                               (adapt_ctrl.LOOP_ENERGY_FLOOR, adapt_ctrl.FLOOR_RESET),
                               (adapt_ctrl.LOOP_ITER_TIMEOUT, adapt_ctrl.TIMEOUT_RESET),
                               (adapt_ctrl.LOOP_TRIAL_TIMEOUT, adapt_ctrl.TIMEOUT_RESET),
                               (adapt_ctrl.loop_beam_enable(c), 0)):
            case.rd(address, value, comment="reset value")
        for captures in (0, 5):
            case.op(f"wrerr {adapt_ctrl.LOOP_CAPTURES:05X} {captures:08X}", "1 to 4 only")
        case.rd(adapt_ctrl.LOOP_CAPTURES, 1, comment="unchanged")
        sc.finish(feed_rest=False)


    # abort while the engine measures the capture that opened an iteration
    def loop_measure_abort(self):
        a = 1
        cfg = self.loop_config()
        sc = self.loop_scenario("loop_measure_abort", "abort during the measurement of a capture "
                                "that opened an iteration", 1432, cfg, [a], 20000)
        sc.begin()
        case, control = sc.case, sc.control
        abort = [f"poll {adapt_ctrl.LOOP_STATUS:05X} 00000003 00000003  # job in flight, "
                 "iteration open",
                 f"wr {adapt_ctrl.LOOP_CTRL:05X} "
                 f"{adapt_ctrl.LOOP_CTRL_ENABLE | adapt_ctrl.LOOP_CTRL_ABORT:08X}  # abort during "
                 "the measurement"]
        (win, measurement, outcome), = sc.part([dict(beam=a, kill=adapt_ctrl.KILL_MEASUREMENT,
                                                     during=abort)])
        assert outcome.kind == adapt_ctrl.INTERRUPTED and outcome.target == self.loop_spare(0)
        assert control.valid_bits(sc.c, a) == 0
        control.abort()
        self.loop_assert_dropped(sc.name, control, sc.c, a, self.loop_spare(0))
        self.loop_wait_cleanup(case, latches=True)
        sc.results(0, measurement, "the aborted measurement completes")
        sc.check([a], "nothing used, spare freed")
        case.rd(adapt_ctrl.LOOP_STATUS, control.loop_status(), adapt_ctrl.LOOP_STATUS_MASK,
                "no job, iteration, cleanup or latch")
        case.rd(adapt.ACCUM_STATUS, 0, 0x3F, "accumulator cleared by the abort")
        sc.finish()

    # a scenario whose chain is disabled while the capture that opened an iteration of the beam
    # is measured, up to the disable
    def loop_disable_measurement(self, name, description, seed, beam):
        spare = self.loop_spare(0)
        sc = self.loop_scenario(name, description, seed, self.loop_config(), [beam], 20000)
        sc.begin()
        case, c = sc.case, sc.c
        (_, _, outcome), = sc.part([dict(beam=beam, kill=adapt_ctrl.KILL_MEASUREMENT)])
        assert outcome.kind == adapt_ctrl.INTERRUPTED and outcome.target == spare
        latch = 1 << (adapt_ctrl.LOOP_STATUS_LATCH_SHIFT + c)
        case.op(f"drain {c}", "every beam of the part has left before the disable")
        case.rd(adapt_ctrl.LOOP_STATUS, 0x3, 0x3 | latch, "job in flight, iteration open, "
                "no latch")
        case.wr(regmap.CHAIN_ENABLE, 0, "disable during the measurement")
        sc.control.disable(c)
        self.loop_assert_dropped(name, sc.control, c, beam, spare)
        return sc, spare, latch

    # a chain disabled and enabled again while the capture that opened an iteration is measured,
    # which drops the iteration with the rest of the chain's work
    def loop_disable_pulse(self):
        a = 1
        sc, spare, latch = self.loop_disable_measurement(
            "loop_disable_pulse", "chain disabled and enabled again during the measurement of a "
            "capture that opened an iteration", 1434, a)
        case, c, control = sc.case, sc.c, sc.control
        case.wait(40)
        case.wr(regmap.CHAIN_ENABLE, 1 << c, "enable again while the job still measures")
        case.rd(adapt_ctrl.LOOP_STATUS, 0x1 | latch, 0x1 | latch,
                "job in flight, the latch holds after the enable")
        case.op(f"poll {adapt_ctrl.LOOP_STATUS:05X} 00000000 00000001", "job over")
        case.wait(200)
        case.rd(adapt_ctrl.LOOP_STATUS, control.loop_status(), adapt_ctrl.LOOP_STATUS_MASK,
                "no iteration open, the latch cleared")
        sc.check([a], "iteration dropped by the disable, spare freed")
        sc.finish(feed_rest=False)

    # the iteration timeout, and then the trial timeout, written below the time the open
    # iteration or the trial has already waited
    def loop_timeout_lowered(self):
        a = 1
        cfg = self.loop_config(captures=2)
        spare = self.loop_spare(0)
        sc = self.loop_scenario("loop_timeout_lowered", "LOOP_ITER_TIMEOUT and then "
                                "LOOP_TRIAL_TIMEOUT written below the clocks the open iteration "
                                "or the trial has already waited", 1435, cfg, [a], 34000)
        sc.begin()
        case, c, control = sc.case, sc.c, sc.control
        (win, measurement, outcome), = sc.part([dict(beam=a)])
        assert outcome.kind == adapt_ctrl.COLLECTED and outcome.target == spare
        status = 2 | (c << 2) | (a << 4) | (1 << 9)
        case.op(f"poll {adapt_ctrl.LOOP_STATUS:05X} {status:08X} 00001FFF",
                "iteration open with one capture")
        case.wait(3000)
        case.wr(adapt_ctrl.LOOP_ITER_TIMEOUT, 256, "below the clocks already waited")
        control.iteration_timeout()
        assert control.counts["ITER_TIMEOUT_COUNT"] == 1, (sc.name, control.beam_state(c, a))
        self.loop_assert_dropped(sc.name, control, c, a, spare)
        case.wait(100)
        sc.check([a], "iteration dropped by its timer")

        # the trial twin, on a set from a one-capture iteration
        case.wr(adapt_ctrl.LOOP_ITER_TIMEOUT, adapt_ctrl.TIMEOUT_RESET)
        case.wr(adapt_ctrl.LOOP_CAPTURES, 1)
        control.config.captures = 1
        (win, measurement, outcome), = sc.part([dict(beam=a)])
        assert outcome.kind == adapt_ctrl.ON_TRIAL
        sc.wait_beam(a, "on trial, never scheduled again")
        case.wait(3000)
        case.wr(adapt_ctrl.LOOP_TRIAL_TIMEOUT, 256, "below the clocks the trial has waited")
        control.trial_timeout(c, a)
        assert control.counts["TRIAL_TIMEOUT_COUNT"] == 1, (sc.name, control.beam_state(c, a))
        self.loop_assert_dropped(sc.name, control, c, a, spare)
        case.wait(100)
        sc.check([a], "trial rolled back by its timer")
        sc.finish(feed_rest=False)

    # a chain disabled while the capture that opened an iteration is measured, then a slot write
    # and table reads of that chain, which are answered within the window bound while the killed
    # job still measures
    def loop_disable_window(self):
        a = 1
        sc, spare, latch = self.loop_disable_measurement(
            "loop_disable_window", "chain disabled during the measurement of a capture that "
            "opened an iteration, and its windows accessed before the measurement ends", 1436, a)
        case, c, control = sc.case, sc.c, sc.control
        store = control.stores[c]
        assert store.state[spare] == 0
        case.wr(regmap.slot_address(c, spare, 9, 2), 0x2468ACE1,
                "slot write answered within the window bound")
        case.rd(regmap.slot_address(c, spare, 9, 2), 0x2468ACE1)
        case.rd(regmap.beam_reg(c, regmap.SLOT_STATE + 4 * spare), store.state[spare], 0x3,
                "the spare freed by the cleanup")
        case.rd(regmap.beam_reg(c, regmap.MAP + 4 * a), store.map_word(a), 0xFF1F,
                "slot and generation")
        case.rd(regmap.beam_reg(c, regmap.TRIAL + 4 * a), store.trial_word(a, False), 0x300,
                "not on trial, and not busy for the killed job")
        case.rd(adapt_ctrl.LOOP_STATUS, 0x1 | latch, 0x3 | latch,
                "the killed job still measures, the latch holds")
        case.op(f"poll {adapt_ctrl.LOOP_STATUS:05X} 00000000 00000001", "job over")
        case.wr(regmap.CHAIN_ENABLE, 1 << c, "enable again")
        case.rd(adapt_ctrl.LOOP_STATUS, control.loop_status(), adapt_ctrl.LOOP_STATUS_MASK,
                "no job or iteration, the latch cleared")
        sc.check([a], "iteration dropped by the disable, spare freed")
        sc.finish(feed_rest=False)

    # a step size large enough that the compile saturates, which is counted and flagged while
    # the set still goes on trial
    def loop_compile_saturation(self):
        a = 1
        cfg = self.loop_config(step=LOOP_SATURATING_STEP)
        sc = self.loop_scenario("loop_compile_saturation", "a step size of 512 saturates the "
                                "compiled entries, counted and flagged, and the set goes on trial",
                                1433, cfg, [a], 20000)
        sc.begin()
        (win, measurement, outcome), = sc.part([dict(beam=a)])
        assert outcome.kind == adapt_ctrl.ON_TRIAL and outcome.saturated, outcome.kind
        sc.wait_beam(a, "on trial")
        sc.results(0, measurement, "the capture")
        sc.check([a], "saturated set on trial")
        sc.readback(outcome.target, "saturated")
        sc.finish()

    # with the loop on, captures rejected by the capture engine leave the loop alone
    def loop_rejects(self):
        a = 1
        cfg = self.loop_config()
        sc = self.loop_scenario("loop_rejects", "saturated, TDD-truncated, DAC-stalled and "
                                "observation-stalled captures rejected with the loop on, then "
                                "an iteration", 1417, cfg, [a], 80000)
        sc.begin()
        case, c, control = sc.case, sc.c, sc.control
        jobs = sc.part([dict(beam=a, fault="ovr"), dict(beam=a, fault="tdd"),
                        dict(beam=a, fault="dac"), dict(beam=a, fault="obs"), dict(beam=a)])
        (win, measurement, outcome), = jobs
        assert outcome.kind == adapt_ctrl.ON_TRIAL
        sc.wait_beam(a, "only the clean capture reaches the control")
        self.capture_counts(case, 1, rejected=sc.rejected)
        sc.results(0, measurement, "clean capture")
        sc.check([a], "after the rejections")
        sc.readback(outcome.target, "after_rejects")
        sc.finish()


    # a slot id remapped and restored while a capture of the beam fills, so the capture is stale
    def loop_stale(self):
        a = 1
        cfg = self.loop_config()
        spare = self.loop_spare(0)
        sc = self.loop_scenario("loop_stale", "the beam remapped to a spare and back while its "
                                "capture fills, so the capture is stale and discarded, then an "
                                "iteration", 1418, cfg, [a], 34000)
        sc.begin()
        case, c, control = sc.case, sc.c, sc.control
        (win, measurement, outcome), = sc.part([dict(beam=a, remap=(spare, a))])
        assert outcome.kind == adapt_ctrl.STALE
        sc.wait_counter("DISCARD_COUNT", "stale generation")
        case.rd(adapt.result_reg(0, adapt.RES_STATUS), 0, adapt.RES_VALID, "no results")
        sc.check([a], "same slot id, generation 2")
        (win, measurement, outcome), = sc.part([dict(beam=a)])
        assert outcome.kind == adapt_ctrl.ON_TRIAL
        sc.wait_beam(a, "a fresh capture of the restored mapping")
        sc.check([a], "on trial")
        sc.readback(outcome.target, "after_stale")
        sc.finish()


    # firmware FORCE: refused without a trial, accept and rollback of a trial with no job
    def loop_force(self):
        a, idle = 1, 4
        cfg = self.loop_config()
        sc = self.loop_scenario("loop_force", "FORCE refused for a beam not on trial, then "
                                "FORCE accept and FORCE rollback of trials", 1419, cfg, [a], 34000)
        sc.begin()
        case, c, control = sc.case, sc.c, sc.control
        force = regmap.beam_reg(c, regmap.FORCE)
        (_, _, outcome), = sc.part([dict(beam=a)])
        assert outcome.kind == adapt_ctrl.ON_TRIAL, (sc.name, outcome.kind)
        sc.wait_beam(a, "first set on trial")
        case.op(f"wrerr {force:05X} {idle | (1 << 8):08X}", "beam not on trial")
        assert not control.force(c, idle, True)
        case.wr(force, a | (1 << 8), "accept by firmware")
        assert control.force(c, a, True)
        sc.check([a, idle], "forced accept")
        (win, measurement, outcome), = sc.part([dict(beam=a)])
        assert outcome.kind == adapt_ctrl.ON_TRIAL and not outcome.judged
        sc.wait_beam(a, "second set on trial")
        case.wr(force, a, "rollback by firmware")
        assert control.force(c, a, False)
        sc.check([a, idle], "forced rollback")
        case.op(f"wrerr {force:05X} {a:08X}", "no trial left")
        sc.finish()

    # REMAP of a SOLVING beam and FORCE while a job is in flight, both refused
    def loop_busy_refusals(self):
        a, b = 1, 2
        cfg = self.loop_config()
        sc = self.loop_scenario("loop_busy_refusals", "REMAP of a SOLVING beam and FORCE of a "
                                "trial while another beam's job runs, both refused", 1420, cfg,
                                [a, b], 34000)
        sc.begin()
        case, c, control = sc.case, sc.c, sc.control
        store = control.stores[c]
        force = regmap.beam_reg(c, regmap.FORCE)
        spare1 = self.loop_spare(1)
        (win, measurement, outcome), = sc.part([dict(beam=a)])
        assert outcome.kind == adapt_ctrl.ON_TRIAL and outcome.target == self.loop_spare(0)
        self.loop_wait_state(case, c, a, adapt_ctrl.SOLVING, 0, "solving")
        assert not store.remap_allowed(a, spare1, busy=True)
        self.loop_remap(case, c, a, spare1, False, "beam is SOLVING")
        case.op(f"wrerr {force:05X} {a | (1 << 8):08X}", "FORCE while the job is in flight")
        sc.wait_beam(a, "on trial, the refusals changed nothing")
        sc.check([a, b], "A on trial")
        (win, measurement, outcome), = sc.part([dict(beam=b)])
        assert outcome.kind == adapt_ctrl.ON_TRIAL and outcome.target == spare1
        case.rd(adapt_ctrl.LOOP_STATUS, 1, 1, "B's job in flight")
        case.op(f"wrerr {force:05X} {a | (1 << 8):08X}", "FORCE of A during B's job")
        case.op(f"wrerr {force:05X} {a:08X}")
        sc.wait_beam(b, "B on trial")
        sc.check([a, b], "A still on trial after the refused FORCE")
        case.wr(force, a | (1 << 8), "accepted once no job is in flight")
        assert control.force(c, a, True)
        sc.check([a, b], "A accepted by firmware")
        sc.finish()

    # abort during a compile, a full iteration, then reset during the next compile
    def loop_compile_abort_reset(self):
        a = 1
        cfg = self.loop_config()
        spare = self.loop_spare(0)
        sc = self.loop_scenario("loop_compile_abort_reset", "abort during a compile, a later "
                                "iteration completes, then reset during a compile", 1421, cfg,
                                [a], 48000)
        case, c, control = sc.case, sc.c, sc.control
        sc.begin(before=lambda case: case.wr(regmap.slot_address(c, spare, 0, 0), 0,
                                             "known spare word"))
        store = control.stores[c]
        map_before = store.map_word(a)
        (win, measurement, outcome), = sc.part([dict(beam=a, interrupted=True)])
        assert outcome.kind == adapt_ctrl.INTERRUPTED and outcome.target == spare
        i, q = outcome.words[0][0]
        word = (i & 0xFFFF) | ((q & 0xFFFF) << 16)
        assert word != 0
        self.loop_wait_state(case, c, a, adapt_ctrl.SOLVING, 0, "solving")
        case.op(f"poll {regmap.slot_address(c, spare, 0, 0):05X} {word:08X} FFFFFFFF",
                "the compiler has written entry 0")
        case.wr(adapt_ctrl.LOOP_CTRL, adapt_ctrl.LOOP_CTRL_ENABLE | adapt_ctrl.LOOP_CTRL_ABORT,
                "abort during the compile")
        control.abort()
        self.loop_wait_cleanup(case)
        assert store.map_word(a) == map_before and store.state[spare] == adapt_ctrl.SLOT_FREE
        sc.check([a], "compile aborted, TARGET freed, table unchanged")
        (win, measurement, outcome), = sc.part([dict(beam=a)])
        assert outcome.kind == adapt_ctrl.ON_TRIAL and outcome.target == spare
        sc.wait_beam(a, "a later iteration completes")
        sc.check([a], "on trial after the abort")
        sc.readback(spare, "after_abort")
        force = regmap.beam_reg(c, regmap.FORCE)
        case.wr(force, a | (1 << 8), "accept, so the next capture opens an iteration")
        assert control.force(c, a, True)
        (win, measurement, outcome), = sc.part([dict(beam=a, interrupted=True)])
        assert outcome.kind == adapt_ctrl.INTERRUPTED
        target = outcome.target
        i, q = outcome.words[0][0]
        word = (i & 0xFFFF) | ((q & 0xFFFF) << 16)
        old = control.slot_words(c, target)[0][0]
        assert word != ((old[0] & 0xFFFF) | ((old[1] & 0xFFFF) << 16))
        self.loop_wait_state(case, c, a, adapt_ctrl.SOLVING, store.generation[a], "solving again")
        case.op(f"poll {regmap.slot_address(c, target, 0, 0):05X} {word:08X} FFFFFFFF",
                "the compiler has written entry 0 of the freed predecessor")
        case.op("reset 8", "reset during the compile")
        case.wait(40)
        fresh = adapt_ctrl.Control(self.build, cfg)
        self.loop_state_checks(case, fresh, c, [a], range(self.build.slots), "after reset")
        self.loop_counter_checks(case, fresh)
        case.rd(adapt_ctrl.LOOP_CTRL, 0, comment="loop off after reset")
        case.rd(adapt_ctrl.LOOP_STATUS, 0, comment="idle")
        sc.finish(feed_rest=False)

    # an observation stalled from before the window, ended by the capture watchdog
    def loop_obs_watchdog(self):
        a = 1
        cfg = self.loop_config()
        sc = self.loop_scenario("loop_obs_watchdog", "observation stalled with the loop on, the "
                                "capture ends on its watchdog, then an iteration", 1422, cfg,
                                [a], 34000)
        case, c, control = sc.case, sc.c, sc.control
        # The slot is allocated on the command's switch at the actuator input, so half the
        # settling time expires the watchdog inside the stall and ahead of the observation
        # window, whose first missing beat would reject with code 3.
        watchdog = LOOP_SETTLE // (2 * self.build.lanes)
        sc.begin(before=lambda case: case.wr(regmap.CAP_WATCHDOG, watchdog,
                                             "expires ahead of the observation window"))
        jobs = sc.part([dict(beam=a, fault="watchdog")])
        assert jobs == []
        case.op(f"poll {regmap.cap_reject_count(REJECT_WATCHDOG):05X} 00000001 0000FFFF",
                "rejected by the watchdog")
        case.wr(regmap.CAP_WATCHDOG, 0, "never expires")
        self.slot_status(case, 0, CAPTURE_STATE_IDLE, REJECT_WATCHDOG, False, "slot freed")
        self.capture_counts(case, 0, rejected=sc.rejected)
        sc.check([a], "the loop saw nothing")
        case.rd(adapt_ctrl.LOOP_STATUS, 0, 0x1FFF, "no job, no iteration")
        (win, measurement, outcome), = sc.part([dict(beam=a)])
        assert outcome.kind == adapt_ctrl.ON_TRIAL
        sc.wait_beam(a, "a capture after the resume completes an iteration")
        self.capture_counts(case, 1, rejected=sc.rejected)
        sc.check([a], "on trial")
        sc.readback(outcome.target, "after_watchdog")
        sc.finish()

    # the beam's switch swept over the clocks around its MapTrial commit
    def loop_switch_commit_m4(self):
        self.loop_switch_commit_case("loop_switch_commit_m4", -4)

    def loop_switch_commit_m3(self):
        self.loop_switch_commit_case("loop_switch_commit_m3", -3)

    def loop_switch_commit_m2(self):
        self.loop_switch_commit_case("loop_switch_commit_m2", -2)

    def loop_switch_commit_m1(self):
        self.loop_switch_commit_case("loop_switch_commit_m1", -1)

    def loop_switch_commit(self):
        self.loop_switch_commit_case("loop_switch_commit", 0)

    def loop_switch_commit_p1(self):
        self.loop_switch_commit_case("loop_switch_commit_p1", 1)

    def loop_switch_commit_p2(self):
        self.loop_switch_commit_case("loop_switch_commit_p2", 2)

    def loop_switch_commit_p3(self):
        self.loop_switch_commit_case("loop_switch_commit_p3", 3)

    def loop_switch_commit_p4(self):
        self.loop_switch_commit_case("loop_switch_commit_p4", 4)

    def loop_switch_commit_case(self, name, offset):
        """One iteration of a beam whose next switch decision falls offset clocks from the clock
        in which its store executes the job's MapTrial. The switch uses the half already
        preloaded, and the trial set is used from the beam's next preload on."""
        from lbg_model import job_timing

        case = Case(name, self.build, f"the beam's switch decision {offset:+d} clocks from the "
                    "clock of its MapTrial commit, on the half already preloaded")
        rng = np.random.default_rng(1423)
        seed = 1423
        c = self.capture_chain(2)
        port = 1
        beam, spacer = 2, 5
        lanes = self.build.lanes
        settle, delay = LOOP_SETTLE, PLAY_DELAY + 3
        cfg = self.loop_config()
        control = adapt_ctrl.Control(self.build, cfg)
        luts = {beam: stimulus.pa_inverse_lut(rng), spacer: stimulus.pa_inverse_lut(rng)}
        for slot, lut in luts.items():
            control.load(c, slot, lut)
        w1 = self.window(c, beam, 1001, settle, delay)
        opening = [Command(w1.start, beam, True), Command(w1.t + CAPTURE_SAMPLES + 4000, spacer)]

        # The engine is idle, so it takes the capture in its completion clock T, that of the DAC
        # handshake of beat w1.complete_beat(), and the job commits in T + take_to_commit. The
        # DAC takes a beat in every clock and never stalls, so DAC beat j is taken in clock
        # T + j - w1.complete_beat(), and the output FIFO stays empty, so each beat reaches the
        # DAC at the lower bound of the chain timing after the actuator input. The switch beat
        # of a command is at the actuator input two clocks before its decision. Of the clock
        # count only the alignment's refinement term (sum of d) depends on the data, so it comes
        # from the capture's buffers, taken from a shorter run that ends after the window.
        dac_latency = TAP_AFTER_ACTUATOR_INPUT + DAC_AFTER_TAP_MIN
        decision_after_beat = 2
        longest = job_timing.take_to_commit(cfg.count, cfg.refine, 6) + 8
        dwell = LOOP_TRAIN_DWELL * lanes
        total = (w1.complete_beat() + longest + dac_latency) * lanes + 4 * dwell + 4000
        x_i, x_q = self.loop_ofdm(rng, total)
        head = (w1.t + CAPTURE_SAMPLES + 6000) // 2
        early, _ = self.loop_run(x_i[:head], x_q[:head], opening, [(0, luts)])
        self.loop_plant(early, [(w1, LOOP_PLANT)], seed)
        _, u, o = (fixed.unpack_iq(words) for words in w1.buffers(early))
        sum_d = job_timing.capture_sum_d(u, o)
        to_commit = job_timing.take_to_commit(cfg.count, cfg.refine, sum_d)
        beat = w1.complete_beat() + to_commit + offset - decision_after_beat + dac_latency
        switch = beat * lanes

        # Apart from the opening dwells the beam and the spacer alternate from the switch on.
        # The beam's command at the switch preloads right after the spacer's switch long before
        # the job, so no preload holds the slot RAM during the compile.
        commands = opening + [Command(switch + k * dwell, (beam, spacer)[k % 2])
                              for k in range(4)]
        old, y_old = self.loop_run(x_i, x_q, commands, [(0, luts)])
        self.loop_plant(old, [(w1, LOOP_PLANT)], seed)
        first, out1 = self.loop_measure(w1, old, cfg, control)
        assert out1.kind == adapt_ctrl.ON_TRIAL, out1.kind
        _, u_check, o_check = (fixed.unpack_iq(words) for words in w1.buffers(old))
        assert job_timing.capture_sum_d(u_check, o_check) == sum_d
        trial_luts = {**luts, beam: adapt_ctrl.words_lut(out1.words)}
        _, y_new = self.loop_run(x_i, x_q, commands, [(0, luts), (switch + dwell, trial_luts)])
        later = slice(switch + 2 * dwell, switch + 3 * dwell)
        assert not np.array_equal(y_old[0][later], y_new[0][later])

        self.loop_begin(case, c, settle, delay, luts, cfg, port)
        lines = capture.play_lines(*old.obs, lanes, len(y_old[0]) // lanes)
        case.files[f"obs_{name}.hex"] = "".join(line + "\n" for line in lines)
        case.beams(c, name, commands)
        case.wait(PRELOAD_WAIT)
        case.expect_file(c, name, chain.dac_beats(*y_old, lanes))
        case.expect_file(c, name, chain.dac_beats(*y_new, lanes), ".alt")
        case.op(f"expectsw {c} {name} {switch + dwell} {switch + 2 * dwell}",
                "old set up to the switch at the commit, the trial set from the next preload")
        case.op(f"obsplay {c} {name} {PLAY_DELAY} {port}")
        case.tx(c, name, x_i, x_q)
        case.op(f"waitdac {c} {(switch + 3 * dwell) // lanes}", "the spacer after the trial dwell")
        spare_tap = adapt.eq_tap_address(c, 3, 0)
        case.op(f"wrlat {spare_tap:05X} 00000000 {c}",
                "DAC latency into a tap of a port that no capture uses")
        case.rd(spare_tap, dac_latency, comment="the latency that placed the switch")
        self.loop_state_checks(case, control, c, [beam], range(self.build.slots), "on trial")
        self.loop_counter_checks(case, control)
        self.check_results(case, 0, first, "first capture")
        self.loop_slot_readback(case, c, out1.target, out1.words, f"{name}_trial")
        case.op(f"waittx {c}")
        case.op(f"drain {c}")
        case.rd(adapt_ctrl.LOOP_STATUS, 0, 0x1FFF, "no job, no iteration")
        self.save(case, {"offset": offset, "switch": switch, "take_to_commit": to_commit,
                         "sum_d": sum_d, "nmse_db": adapt_ctrl.nmse_db(first.quality.nmse)})

    # DR-19: a trial capture that is counted but not the last lets the trial timer run on
    def loop_trial_counted_timeout(self):
        a, b = 1, 2
        cfg = self.loop_config(trial_captures=2)
        spare = self.loop_spare(0)
        sc = self.loop_scenario("loop_trial_counted_timeout", "a 2-capture trial counts one "
                                "capture and leaves the schedule, its timer rolls it back and "
                                "the spare serves another beam", 1440, cfg, [a, b], 48000)
        sc.begin(before=lambda case: case.wr(adapt_ctrl.LOOP_TRIAL_TIMEOUT, 60000,
                                             "well past the trial capture's job"))
        case, c, control = sc.case, sc.c, sc.control
        (win, measurement, outcome), = sc.part([dict(beam=a)])
        assert outcome.kind == adapt_ctrl.ON_TRIAL and outcome.target == spare
        sc.wait_beam(a, "on trial, two captures to judge")
        (win, measurement, outcome), = sc.part([dict(beam=a)])
        assert outcome.kind == adapt_ctrl.COUNTED and outcome.counted == 1, outcome.kind
        sc.wait_counted(a, "one trial capture counted")
        sc.results(0, measurement, "the counted capture")
        sc.check([a, b], "one of two trial captures counted")
        case.rd(adapt_ctrl.LOOP_STATUS, 0, 0x1FFF, "no job, no iteration")
        control.trial_timeout(c, a)
        assert control.counts["TRIAL_TIMEOUT_COUNT"] == 1, (sc.name, control.beam_state(c, a))
        self.loop_assert_dropped(sc.name, control, c, a, spare)
        sc.wait_counter("TRIAL_TIMEOUT_COUNT", "the timer ran on after the counted capture")
        sc.check([a, b], "rolled back by its timer, the spare FREE")
        (win, measurement, outcome), = sc.part([dict(beam=b)])
        assert outcome.kind == adapt_ctrl.ON_TRIAL and outcome.target == spare
        sc.wait_beam(b, "another beam takes the returned spare")
        sc.check([a, b], "B on trial in the spare")
        sc.readback(spare, "second_beam")
        sc.finish()

    # DR-20: an iteration over two ports, its trial judged on one of them and accepted
    def loop_trial_port(self):
        a = 1
        cfg = self.loop_config(captures=2, margin=0x80)
        sc = self.loop_scenario("loop_trial_port", "an iteration of captures on ports 0 and 2, "
                                "the trial judged on port 2 against that port's reference and "
                                "accepted", 1441, cfg, [a], 48000, port=0, ports=(0, 2))
        sc.begin()
        case, c, control = sc.case, sc.c, sc.control
        (win, measurement, outcome), = sc.part([dict(beam=a)])
        assert outcome.kind == adapt_ctrl.COLLECTED and outcome.opened
        sc.results(0, measurement, "port 0 capture")
        (win, measurement, outcome), = sc.part([dict(beam=a)], port=2)
        assert outcome.kind == adapt_ctrl.ON_TRIAL
        assert control.valid_bits(c, a) == 0b0101
        sc.wait_beam(a, "on trial with references on ports 0 and 2")
        sc.check([a], "on trial")
        sc.readback(outcome.target, "trial")
        (win, measurement, outcome), = sc.part([dict(beam=a)])
        assert outcome.kind == adapt_ctrl.ACCEPTED and outcome.opened, outcome.kind
        sc.wait_beam(a, "accepted, the next iteration open")
        sc.results(0, measurement, "the trial capture on port 2")
        sc.check([a], "accepted, valid bits cleared by the open")
        case.rd(adapt_ctrl.LOOP_STATUS, control.loop_status(), 0x1FFF,
                "open with no capture accumulated")
        sc.meta["sums"] = outcome.sums
        sc.finish()

    # DR-21: the decision needs the improvement, at the boundary, on one and on four captures
    def loop_margin_case(self, name, captures, seed):
        a = 1
        # Trial captures come further apart than a trial job lasts, so no more than two capture
        # slots are ever held
        per_clock = 2 // self.build.input_interval
        gap = per_clock * LOOP_TRIAL_SPACING - LOOP_SETTLE - CAPTURE_SAMPLES
        cfg = self.loop_config(trial_captures=captures, tolerance=0x1000)
        worse = dict(noise_db=-32.0)
        sc = self.loop_scenario(name, f"a {captures}-capture trial of a worse set rolls back with "
                                "a margin that a sum of at most K times the margin passes, and a "
                                "better one is accepted with the sum at minus K times the margin",
                                seed, cfg, [a],
                                40000 + 2 * captures * per_clock * LOOP_TRIAL_SPACING)
        sc.begin()
        case, c, control = sc.case, sc.c, sc.control

        def trial(plant, rule, kind):
            dwells = [dict(beam=a, plant=plant, gap=gap) for _ in range(captures)]
            dwells[-1]["before_job"] = sc.margin(a, captures, rule)
            jobs = sc.part(dwells)
            kinds = [o.kind for _, _, o in jobs]
            assert kinds == [adapt_ctrl.COUNTED] * (captures - 1) + [kind], (name, kinds)
            return jobs[-1]

        (win, measurement, outcome), = sc.part([dict(beam=a)])
        assert outcome.kind == adapt_ctrl.ON_TRIAL
        sc.wait_beam(a, "first set on trial")
        win, measurement, outcome = trial(worse, lambda total: -(-total // captures),
                                          adapt_ctrl.ROLLED_BACK)
        total, margin = sc.meta["margins"][-1]
        assert 0 < total <= captures * margin, (total, margin)
        sc.wait_counter("ROLLBACK_COUNT", "worse set rolled back")
        # each trial capture of a part is taken while the one before is in its job, so the
        # captures of a part take the two capture slots in turn
        last = (captures - 1) % 2
        sc.results(last, measurement, "last trial capture of the worse set")
        sc.check([a], "rolled back")
        (win, measurement, outcome), = sc.part([dict(beam=a)])
        assert outcome.kind == adapt_ctrl.ON_TRIAL
        sc.wait_beam(a, "second set on trial")
        win, measurement, outcome = trial({}, lambda total: -total // captures,
                                          adapt_ctrl.ACCEPTED)
        total, margin = sc.meta["margins"][-1]
        assert total <= -captures * margin < total + captures, (total, margin)
        sc.wait_counter("ACCEPT_COUNT", "better set accepted")
        sc.results(last, measurement, "last trial capture of the better set")
        sc.check([a], "accepted")
        sc.finish()

    def loop_margin_one(self):
        self.loop_margin_case("loop_margin_one", 1, 1442)

    def loop_margin_four(self):
        self.loop_margin_case("loop_margin_four", 4, 1443)

    # DR-22: a slot reloaded while the chain is disabled, an iteration on one port and trials on
    # another port and on the measured one
    def loop_reload_noref(self):
        a = 1
        cfg = self.loop_config()
        sc = self.loop_scenario("loop_reload_noref", "references cleared by a chain disable in "
                                "which a slot is reloaded, then an iteration on port 1 whose "
                                "trial capture on port 2 is discarded and the one on port 1 "
                                "judged", 1444, cfg, [a], 20000, port=2, ports=(1, 2))
        sc.begin()
        case, c, control = sc.case, sc.c, sc.control
        (win, measurement, outcome), = sc.part([dict(beam=a)])
        assert outcome.kind == adapt_ctrl.ON_TRIAL and control.valid_bits(c, a) == 0b0100
        sc.wait_beam(a, "on trial, port 2 measured")
        sc.check([a], "port 2 reference valid")
        sc.finish(save=False)

        # the disable rolls the trial back, and the mapped slot is written while it lasts
        case.wr(regmap.CHAIN_ENABLE, 0, "disable, so the mapped slot can be written")
        control.disable(c)
        self.loop_wait_cleanup(case)
        assert control.valid_bits(c, a) == 0 and control.stores[c].map[a] == a
        sc.check([a], "trial rolled back, no valid reference")
        reload = stimulus.pa_inverse_lut(np.random.default_rng(1445))
        case.load_lut(c, a, reload)
        control.load(c, a, reload)
        enable_and_commit(case, [c])

        sc = self.loop_scenario("loop_reload_noref_after", "", 1450, cfg, [a], 60000, port=1,
                                ports=(1, 2), after=sc)
        sc.begin()
        (win, measurement, outcome), = sc.part([dict(beam=a)])
        assert outcome.kind == adapt_ctrl.ON_TRIAL and control.valid_bits(c, a) == 0b0010
        sc.wait_beam(a, "a set from the reloaded slot on trial")
        sc.check([a], "port 1 measured only")
        sc.readback(outcome.target, "from_reload")
        (win, measurement, outcome), = sc.part([dict(beam=a)], port=2)
        assert outcome.kind == adapt_ctrl.NO_REFERENCE
        sc.wait_counter("TRIAL_NOREF_COUNT", "port 2 has no reference of this iteration")
        sc.results(0, measurement, "the discarded trial capture")
        sc.check([a], "still on trial")
        (win, measurement, outcome), = sc.part([dict(beam=a)], port=1)
        assert outcome.kind in (adapt_ctrl.ACCEPTED, adapt_ctrl.ROLLED_BACK), outcome.kind
        sc.wait_beam(a, "judged on port 1")
        sc.check([a], "judged against port 1")
        sc.meta["decision"] = (outcome.kind, outcome.sums)
        sc.finish()

    # DR-23: a 2-capture trial on one port, then a timeout after one capture and a worse set
    def loop_trial_one_port(self):
        a = 1
        cfg = self.loop_config(trial_captures=2, margin=0x40, tolerance=0x1000)
        worse = dict(noise_db=-32.0)
        sc = self.loop_scenario("loop_trial_one_port", "a 2-capture trial on one port accepted, "
                                "a trial timed out after one capture, and the worse set after it "
                                "rolled back on its own two captures", 1446, cfg, [a], 130000)
        sc.begin(before=lambda case: case.wr(adapt_ctrl.LOOP_TRIAL_TIMEOUT, 60000,
                                             "well past a trial capture's job"))
        case, c, control = sc.case, sc.c, sc.control
        (_, _, outcome), = sc.part([dict(beam=a)])
        assert outcome.kind == adapt_ctrl.ON_TRIAL, (sc.name, outcome.kind)
        sc.wait_beam(a, "first set on trial")
        jobs = sc.part([dict(beam=a), dict(beam=a)])
        assert [o.kind for _, _, o in jobs] == [adapt_ctrl.COUNTED, adapt_ctrl.ACCEPTED]
        sc.wait_counter("ACCEPT_COUNT", "both captures found the port's reference")
        sc.check([a], "accepted")
        (win, measurement, outcome), = sc.part([dict(beam=a)])
        assert outcome.kind == adapt_ctrl.ON_TRIAL
        sc.wait_beam(a, "second set on trial")
        (win, measurement, outcome), = sc.part([dict(beam=a)])
        assert outcome.kind == adapt_ctrl.COUNTED
        sc.wait_counted(a, "one capture counted")
        sc.check([a], "one capture counted")
        control.trial_timeout(c, a)
        assert control.counts["TRIAL_TIMEOUT_COUNT"] == 1, (sc.name, control.beam_state(c, a))
        assert not control.stores[c].on_trial(a), (sc.name, "trial left")
        assert control.record_of(c, a) == (None, None), (sc.name, "trial record left")
        sc.wait_counter("TRIAL_TIMEOUT_COUNT", "the trial times out after one capture")
        sc.check([a], "timed out, record cleared")
        (win, measurement, outcome), = sc.part([dict(beam=a)])
        assert outcome.kind == adapt_ctrl.ON_TRIAL
        sc.wait_beam(a, "third set on trial")
        jobs = sc.part([dict(beam=a, plant=worse), dict(beam=a, plant=worse)])
        assert [o.kind for _, _, o in jobs] == [adapt_ctrl.COUNTED, adapt_ctrl.ROLLED_BACK]
        assert jobs[-1][2].sums[0] > -2 * cfg.margin
        sc.wait_counter("ROLLBACK_COUNT", "the worse set rolled back on its own sums")
        sc.check([a], "rolled back")
        sc.finish()

    # loop delays just outside the search put the peak on lag 0 and lag 63, and those captures
    # are rejected and counted while the open iteration keeps what it holds; a capture at lag
    # 62 is used and the set is bit exact; a trial capture at lag 0 is not judged (DR-25)
    def loop_edge_lags(self):
        a = 1
        cfg = self.loop_config(captures=2)
        sc = self.loop_scenario("loop_edge_lags", "captures at lag 0 and lag 63 of the search "
                                "rejected with EDGE_LAG_COUNT, a capture at lag 62 used, and a "
                                "trial capture at lag 0 not judged", 1450, cfg, [a], 70000)
        sc.begin()
        case, c, control = sc.case, sc.c, sc.control
        jobs = sc.part([dict(beam=a, plant=dict(lag=-0.4)), dict(beam=a, plant=dict(lag=62.25))])
        assert [o.kind for _, _, o in jobs] == [adapt_ctrl.EDGE, adapt_ctrl.COLLECTED], jobs
        assert jobs[0][2].opened and jobs[0][1].alignment.search.integer_lag == 0
        assert jobs[1][1].alignment.lag == 62 and not jobs[1][1].edge
        case.op(f"poll {adapt_ctrl.LOOP_STATUS:05X} {control.loop_status():08X} 00001FFF",
                "the iteration opened by the edge capture holds the capture at lag 62")
        for slot, (_, measurement, _) in enumerate(jobs):
            sc.results(slot, measurement, f"capture at lag {measurement.alignment.lag}")
        sc.check([a], "one capture in the iteration")
        jobs = sc.part([dict(beam=a, plant=dict(lag=63.5)), dict(beam=a, plant=dict(lag=20.5))])
        assert [o.kind for _, _, o in jobs] == [adapt_ctrl.EDGE, adapt_ctrl.ON_TRIAL], jobs
        assert jobs[0][1].alignment.search.integer_lag == 63
        target = jobs[1][2].target
        sc.wait_beam(a, "on trial with the sums of the captures at lags 62 and 20")
        for slot, (_, measurement, _) in enumerate(jobs):
            sc.results(slot, measurement, f"capture at lag {measurement.alignment.lag}")
        sc.check([a], "on trial")
        sc.readback(target, "trial")
        (_, measurement, outcome), = sc.part([dict(beam=a, plant=dict(lag=-0.4))])
        assert outcome.kind == adapt_ctrl.EDGE and not outcome.judged
        sc.wait_counter("EDGE_LAG_COUNT", "the trial capture at lag 0 is not judged")
        sc.results(0, measurement, "trial capture at lag 0")
        sc.check([a], "still on trial, nothing counted")
        case.wr(adapt_ctrl.LOOP_COUNT_CLEAR, 1, "clears every counter")
        control.counts = dict.fromkeys(adapt_ctrl.COUNTERS, 0)
        self.loop_counter_checks(case, control)
        sc.finish()

    # captures that reach only the lower half of the LUT, so the compile holds its update
    # above them
    def loop_held_compile(self):
        a = 1
        cfg = self.loop_config(accum_shift=0x33221)
        sc = self.loop_scenario("loop_held_compile", "captures of a -26 dBFS signal reach the "
                                "lower half of the LUT, and the compiled slot holds the update "
                                "constant above k_max + 1", 1447, cfg, [a], 20000, level=-26.0)
        sc.begin()
        case, c, control = sc.case, sc.c, sc.control
        (win, measurement, outcome), = sc.part([dict(beam=a)])
        assert outcome.kind == adapt_ctrl.ON_TRIAL and outcome.k_max < 31, outcome.k_max
        source = control.stores[c].contents[outcome.source]
        unheld, _ = compiler.compile_slot(source, outcome.solve.coef)
        hold = compiler.hold_index(outcome.k_max)
        assert outcome.words[:hold + 1] == unheld[:hold + 1]
        assert outcome.words[hold + 1:] != unheld[hold + 1:]
        sc.wait_beam(a, "on trial")
        case.rd(adapt.ACCUM_STATUS, outcome.k_max, 0x3F, "k_max of the accumulated samples")
        sc.check([a], "held set on trial")
        sc.readback(outcome.target, "held")
        sc.meta["k_max"] = outcome.k_max
        sc.finish()

    # a huge finite step makes coefficients infinite: the job ends and nothing is compiled
    def loop_nonfinite(self):
        a = 1
        cfg = self.loop_config(step=LOOP_HUGE_STEP)
        spare = self.loop_spare(0)
        sc = self.loop_scenario("loop_nonfinite", "SOLVE_STEP 0x7F7FFFFF overflows scaled "
                                "coefficients, the job ends with LOOP_NONFINITE and nothing "
                                "compiled, then a solve with step 1 goes on trial", 1448, cfg,
                                [a], 34000)
        case, c, control = sc.case, sc.c, sc.control
        known = stimulus.pa_inverse_lut(np.random.default_rng(78))
        sc.begin(before=lambda case: case.load_lut(c, spare, known))
        (win, measurement, outcome), = sc.part([dict(beam=a)])
        assert outcome.kind == adapt_ctrl.NONFINITE and not outcome.solve.pivot_fail
        sc.wait_counter("NONFINITE_COUNT", "a coefficient is not finite")
        case.rd(adapt_ctrl.SOLVE_STATUS, adapt_ctrl.SOLVE_STATUS_NONFINITE, 0x3,
                "ended by a coefficient that is not finite")
        sc.check([a], "nothing mapped, the spare FREE")
        control.load(c, spare, known)
        sc.readback(spare, "spare_untouched")
        nonfinite = 1 << adapt_ctrl.IRQ_LOOP_NONFINITE
        case.wr(regmap.IRQ_ENABLE, nonfinite, "LOOP_NONFINITE alone onto irq")
        case.op("wait 4")
        case.op("irq 1")
        case.wr(regmap.IRQ_STATUS, nonfinite, "clear LOOP_NONFINITE")
        control.irq.discard(adapt_ctrl.IRQ_LOOP_NONFINITE)
        case.op("wait 4")
        case.op("irq 0")
        case.wr(regmap.IRQ_ENABLE, CAPTURE_IRQS | self.LOOP_IRQS)
        case.wr(adapt.SOLVE_STEP, solver.ONE, "step 1")
        control.config.step = solver.ONE
        (win, measurement, outcome), = sc.part([dict(beam=a)])
        assert outcome.kind == adapt_ctrl.ON_TRIAL and outcome.target == spare
        sc.wait_beam(a, "the next solve goes on trial")
        sc.check([a], "SOLVE_STATUS cleared by the next solve")
        sc.readback(spare, "after_nonfinite")
        sc.finish()

    # a set that every port measures better, which a single reference from another port
    # rolled back, from the per-port figures of the model's closed loop
    def loop_port_figures(self):
        a = 1
        rows = [line.split(",") for line in LOOP_PORT_FIGURES.read_text().splitlines()
                if line and not line.startswith("#")][1:]
        figures = {}
        for chain_id, beam, number, port, nmse, acp in rows:
            figures[int(number), int(port)] = (int(nmse), int(acp))
        tolerance = LOOP_PORT_TOLERANCE
        sets = sorted({number for number, _ in figures})
        pick = None
        for number in sets[:-1]:
            latest = figures[number, 3]
            for port in range(adapt_ctrl.PORTS):
                trial, reference = figures[number + 1, port], figures[number, port]
                if (not adapt_ctrl.improves(trial, latest, 0, tolerance)
                        and adapt_ctrl.improves(trial, reference, 0, tolerance)):
                    pick = pick or (number, port)
        assert pick is not None, "no recorded set that only the per-port rule accepts"
        number, trial_port = pick
        offset = LOOP_PORT_FLOOR - min(figures[number, port][0] for port in range(adapt_ctrl.PORTS))
        figures = {key: (nmse + max(offset, 0), acp + max(offset, 0))
                   for key, (nmse, acp) in figures.items()}
        cfg = self.loop_config(captures=4, tolerance=tolerance)
        sc = self.loop_scenario("loop_port_figures", "captures fitted to the per-port figures "
                                f"of closed-loop sets {number} and {number + 1}: the new set, "
                                f"better on port {trial_port}, is accepted, where the figure of "
                                "the iteration's last port would have rolled it back", 1449, cfg,
                                [a], 90000, port=0, ports=tuple(range(adapt_ctrl.PORTS)))
        sc.begin()
        case, c, control = sc.case, sc.c, sc.control

        def fitted(target):
            return lambda win, stream: self.loop_fit_plant(win, stream, cfg, target, sc.seed)

        # each capture's job ends before the next part, which keeps a capture slot free
        measured = []
        for port in range(adapt_ctrl.PORTS):
            (win, measurement, outcome), = sc.part(
                [dict(beam=a, plant=fitted(figures[number, port]))], port=port or None)
            measured.append((measurement.quality.nmse, measurement.quality.acp))
            if outcome.kind == adapt_ctrl.COLLECTED:
                case.op(f"poll {adapt_ctrl.LOOP_STATUS:05X} {control.loop_status():08X} 00001FFF",
                        f"capture on port {port} accumulated")
        assert outcome.kind == adapt_ctrl.ON_TRIAL, outcome.kind
        sc.wait_beam(a, "on trial after captures on ports 0 to 3")
        sc.check([a], "references on every port")
        (win, measurement, outcome), = sc.part(
            [dict(beam=a, plant=fitted(figures[number + 1, trial_port]))], port=trial_port)
        trial = (measurement.quality.nmse, measurement.quality.acp)
        assert not adapt_ctrl.improves(trial, measured[-1], 0, tolerance), (trial, measured)
        assert outcome.kind == adapt_ctrl.ACCEPTED, (outcome.kind, trial, measured)
        sc.wait_counter("ACCEPT_COUNT", f"accepted on port {trial_port}")
        sc.results(0, measurement, "the trial capture")
        sc.check([a], "accepted")
        sc.meta.update(recorded={f"{n} {p}": v for (n, p), v in figures.items()},
                       measured=measured, trial=trial, trial_port=trial_port)
        sc.finish()

    # loop_iteration with DAC backpressure and transmit gaps outside the capture windows
    def loop_iteration_traffic(self):
        self.loop_iteration_case("loop_iteration_traffic", "one iteration end to end with random "
                                 "DAC backpressure and transmit gaps outside the capture windows",
                                 1401, margin=0x80, drift=(10 ** (1.5 / 20), 0.055), traffic=True,
                                 accept=True)

    def loop_scenario(self, name, description, seed, cfg, beams, total, port=1, ports=None,
                      level=-14.0, after=None):
        return LoopScenario(self, name, description, seed, cfg, beams, total, port, ports, level,
                            after)

    # one iteration on a distortion-free observation of an identity set: u delayed by a half
    # sample, the Farrow filter's worst phase, and scaled, with no noise and a weight of 0.75 at
    # 23 degrees, so e holds only rounding and the alignment's residual, and every component of
    # the compiled update must stay within the bound that these give
    def loop_distortion_free(self):
        name = "loop_distortion_free"
        case = Case(name, self.build, "one iteration on a distortion-free observation of an "
                    "identity set, the update within the bound of rounding and the alignment's "
                    "residual")
        rng = np.random.default_rng(1461)
        c = self.capture_chain(2)
        port = 1
        beam = 2
        settle, delay = LOOP_SETTLE, PLAY_DELAY + 3
        cfg = self.loop_config()
        weight = q14(0.75 * np.exp(0.4j))
        settings = adapt.Settings(count=cfg.count, weight=weight)
        control = adapt_ctrl.Control(self.build, cfg)
        luts = {beam: identity_lut()}
        control.load(c, beam, luts[beam])
        win = self.window(c, beam, 1001, settle, delay)
        commands = [Command(win.start, beam, True)]
        x_i, x_q = self.loop_ofdm(rng, win.t + CAPTURE_SAMPLES + 4000)
        plant = dict(lag=12.5, gain=0.8 * np.exp(0.4j), noise_db=None)

        # the expected job and the bound of its update
        stream, y = self.loop_run(x_i, x_q, commands, [(0, luts)])
        self.loop_plant(stream, [(win, plant)], 1461)
        x, u, o = (fixed.unpack_iq(words) for words in win.buffers(stream))
        assert np.array_equal(x[0], u[0]) and np.array_equal(x[1], u[1]), "u is x at identity"
        measurement = adapt.measure(x, u, o, settings)
        found = (measurement.alignment.lag, measurement.alignment.frac)
        assert found == (12, 32), (name, found)
        outcome = control.job(adapt_ctrl.Capture(c, beam, 0, x, measurement, port=port))
        assert outcome.kind == adapt_ctrl.ON_TRIAL, (name, outcome.kind)
        change = adapt_ctrl.words_lut(outcome.words) - luts[beam]
        bound = update_bound.distortion_free_bound(x, u, o, measurement, settings, cfg)
        beyond = bound.check(change)
        assert not len(beyond), (name, "update beyond the distortion-free bound",
                                 [(tuple(int(v) for v in k), int(change[tuple(k)]),
                                   float(bound.limit[tuple(k)])) for k in beyond[:8]])

        self.loop_begin(case, c, settle, delay, luts, cfg, port)
        case.wr(adapt.weight_address(c, beam, port), adapt.iq_word(weight),
                "weight 0.75 at 23 degrees")
        self.loop_files(case, c, name, stream, y, commands, port)
        case.tx(c, f"{name}_a", x_i, x_q)
        case.op(f"waittx {c}")
        self.loop_wait_state(case, c, beam, adapt_ctrl.TRIAL, control.stores[c].generation[beam],
                             "the update on trial")
        self.check_results(case, 0, measurement, "the distortion-free capture")
        self.loop_state_checks(case, control, c, [beam], range(self.build.slots), "on trial")
        self.loop_counter_checks(case, control)
        self.loop_slot_readback(case, c, outcome.target, outcome.words, f"{name}_trial")
        case.op(f"drain {c}")
        self.slot_status(case, 0, CAPTURE_STATE_IDLE, 0, False, "released by the control")
        self.save(case, {"nmse_db": adapt_ctrl.nmse_db(measurement.quality.nmse),
                         "residual_db": float(bound.residual_db),
                         "rounding_db": float(bound.rounding_db),
                         "largest_update": int(np.abs(change).max()),
                         "largest_bound": float(bound.limit.max()),
                         "least_margin": float(np.min(bound.limit - np.abs(change))),
                         "k_max": int(outcome.k_max)})



LOOP_SPACER = 7
LOOP_TRAIN_DWELL = 100
LOOP_SETTLE = 256
LOOP_LEAD = 1000
LOOP_GAP = 4000
LOOP_PAUSE_MARGIN = 600
# Clocks from one trial capture to the next in a part, more than a trial capture's job
LOOP_TRIAL_SPACING = 14000
# Per-port figures recorded from the model's closed loop, and its ACP tolerance of 0.5 dB
LOOP_PORT_FIGURES = REPO_ROOT / "dv" / "tests" / "cases" / "loop_port_figures.csv"
LOOP_PORT_TOLERANCE = 43
# Noise outside the occupied band starts above this fraction of the DPD rate
LOOP_OUTSIDE_EDGE = 0.25
# The model's chain with a random set reaches about -33 dB of NMSE in these captures, so the
# recorded figures are all moved up by one offset, which leaves every difference between them
LOOP_PORT_FLOOR = -2700
# Binary32 512.0 as SOLVE_STEP
LOOP_SATURATING_STEP = 0x44000000
# The largest finite binary32, which overflows every column with a shift of 1 or more
LOOP_HUGE_STEP = 0x7F7FFFFF
LOOP_PLANT = dict(lag=12 + 19 / 64, gain=0.8 * np.exp(0.4j), distortion=0.05, noise_db=-60.0)


class LoopScenario:
    """A loop case in parts. Each part is a run of dwells fed in one piece, after which the
    input pauses and the script waits for the control. A part after the first starts with a
    dwell of the spacer beam, which never adapts, so every dwell of a part preloads after the
    pause and uses the table as the model has it when the part begins. A beam whose mapping a
    job changes is not captured again in the same part. A scenario after another one goes on
    with its script and control after a chain disable and enable, which restart the chain's
    sample count and history, so its stream starts from sample 0.
    """

    def __init__(self, gen, name, description, seed, cfg, beams, total, port, ports=None,
                 level=-14.0, after=None):
        self.gen = gen
        self.build = gen.build
        self.after = after
        self.case = Case(name, gen.build, description) if after is None else after.case
        self.name = name
        self.rng = np.random.default_rng(seed)
        self.seed = seed
        self.cfg = cfg
        self.c = gen.capture_chain(2)
        self.port = port
        self.first_port = port
        self.ports = tuple(ports or (port,))
        if after is None:
            self.control = adapt_ctrl.Control(gen.build, cfg)
            self.luts = {beam: stimulus.pa_inverse_lut(self.rng) for beam in beams}
            self.luts[LOOP_SPACER] = stimulus.pa_inverse_lut(self.rng)
            for slot, lut in self.luts.items():
                self.control.load(self.c, slot, lut)
        else:
            self.control = after.control
            self.luts = dict.fromkeys(after.luts)
        self.x = gen.loop_ofdm(self.rng, total, level)
        self.pending = []
        self.commands = []
        self.windows = []
        self.phases = []
        self.part_cut = 0
        self.position = 1001
        self.parts = 0
        self.fed = 0
        self.feeds = 0
        self.meta = {"jobs": []} if after is None else after.meta
        self.faults = []
        self.stalls = []
        self.rejected = {}

    # setup and the first lines of the script
    def begin(self, enable=True, before=None):
        gen, case, c = self.gen, self.case, self.c
        delay = PLAY_DELAY + 3
        if before:
            before(case)
        if self.after is None:
            gen.loop_begin(case, c, LOOP_SETTLE, delay, self.luts, self.cfg, self.port, enable,
                           self.ports)
        case.beams(c, self.name, [])
        case.wait(PRELOAD_WAIT)
        case.op(f"expect {c} {self.name}")
        self.play_line = len(case.lines)
        case.op(f"obsplay {c} {self.name} {PLAY_DELAY} {self.first_port}")

    def table(self):
        store = self.control.stores[self.c]
        return {beam: adapt_ctrl.words_lut(store.contents[store.map[beam]])
                for beam in self.luts if store.map[beam] in store.contents}

    def part(self, dwells, port=None):
        """Feeds one part. dwells are dicts with beam, capture (default True) and plant, kill
        (the point at which its job is killed, adapt_ctrl.KILLS), and during, script lines run
        while the part is fed. The part's observation comes from port (default the port of the
        part before). Returns the job outcomes of its captures in completion order."""
        gen = self.gen
        start = self.position
        if port is not None and port != self.port:
            assert port in self.ports, f"{self.name}: no weight loaded for port {port}"
            assert self.parts, "the first part plays the scenario's port"
            self.port = port
            self.case.op(f"obsport {self.c} {port}", "observation from the next part on")
        if self.parts:
            self.commands.append(Command(start, LOOP_SPACER))
            start += LOOP_LEAD
        self.phases.append((self.position if self.parts else 0, self.table()))
        wins = []
        for dwell in dwells:
            beam = dwell["beam"]
            capture_flag = dwell.get("capture", True)
            self.commands.append(Command(start, beam, capture_flag))
            win = gen.window(self.c, beam, start, LOOP_SETTLE, PLAY_DELAY + 3)
            fault = dwell.get("fault")
            if fault:
                self.reject(win, fault)
            elif capture_flag:
                plant = dwell.get("plant", {})
                plant = plant if callable(plant) else dict(LOOP_PLANT, **plant)
                wins.append((win, plant, dwell.get("interrupted", False)))
            start = win.t + CAPTURE_SAMPLES + dwell.get("gap", LOOP_GAP)
        self.position = start
        self.windows.extend((win, plant) for win, plant, _ in wins)
        self.parts += 1

        # the stream so far, the plants that are fitted to it and the jobs of this part's
        # captures
        stream, _ = gen.loop_run(*self.x, self.commands, self.phases)
        for k, (win, plant) in enumerate(self.windows):
            if callable(plant):
                self.windows[k] = (win, plant(win, stream))
        resolved = dict((win.t, plant) for win, plant in self.windows)
        wins = [(win, resolved[win.t], interrupted) for win, _, interrupted in wins]
        gen.loop_plant(stream, self.windows, self.seed)
        outcomes = []
        changed = set()
        remaps = [(slot, dwell) for dwell in dwells for slot in dwell.get("remap", ())]
        for (win, plant, interrupted), dwell in zip(wins, [d for d in dwells
                                                          if d.get("capture", True)
                                                          and not d.get("fault")]):
            if win.beam in changed:
                raise AssertionError(f"{self.name}: beam {win.beam} changed inside a part")
            before = self.control.stores[self.c].map[win.beam]
            generation = self.control.stores[self.c].generation[win.beam]
            for slot, dwell in remaps:
                if dwell["beam"] == win.beam:
                    assert self.control.remap(self.c, win.beam, slot)
            measurement, outcome = gen.loop_measure(win, stream, self.cfg, self.control,
                                                    generation, interrupted, self.port,
                                                    dwell.get("before_job"), dwell.get("kill"))
            if self.control.stores[self.c].map[win.beam] != before:
                changed.add(win.beam)
            outcomes.append((win, measurement, outcome))
            self.meta["jobs"].append((win.beam, outcome.kind, None if measurement.edge
                                      else adapt_ctrl.nmse_db(measurement.quality.nmse)))

        # feed up to shortly before the next part's spacer switch, with remaps in the middle
        # of a capture window
        cut = (self.position - LOOP_PAUSE_MARGIN) // 2
        during = [line for dwell in dwells for line in dwell.get("during", ())]
        during += self.pending
        self.pending = []
        for win, _, _ in wins:
            for dwell in dwells:
                if dwell["beam"] == win.beam and dwell.get("remap"):
                    during.append(f"waitin {self.c} {(win.t + 4000) // 2 - self.fed}")
                    for slot in dwell["remap"]:
                        address = regmap.beam_reg(self.c, regmap.REMAP)
                        during.append(f"wr {address:05X} {win.beam | (slot << 8):08X}  # remap "
                                      "while the capture fills")
        self.feed(cut, during)
        return outcomes

    def reject(self, win, fault):
        """A capture that the capture engine rejects before the control sees it."""
        first, last = win.beats
        if fault == "ovr":
            self.faults.append(("ovr", first + 100))
            code = REJECT_SATURATION
        elif fault == "tdd":
            self.commands.append(Command(win.t + 4000, BEAM_TX_OFF))
            code = REJECT_NEXT_COMMAND
        elif fault == "dac":
            self.stalls.append((win.trigger_beat + 1000, 40))
            code = REJECT_DAC_MISS
        elif fault == "obs":
            self.faults += [("stall", first + 100), ("resume", last + 500 // self.build.lanes)]
            code = REJECT_OBSERVATION_MISSING
        elif fault == "watchdog":
            self.faults += [("stall", 1), ("resume", last + 500 // self.build.lanes)]
            code = REJECT_WATCHDOG
        else:
            raise ValueError(fault)
        self.rejected[code] = self.rejected.get(code, 0) + 1

    def feed(self, cut, during=()):
        x_i, x_q = self.x
        self.feeds += 1
        part = f"{self.name}_{self.feeds}"
        self.case.tx(self.c, part, x_i[self.fed:cut], x_q[self.fed:cut])
        for line in during:
            self.case.op(line)
        self.case.op(f"waittx {self.c}")
        self.fed = cut

    # waiting and checking
    def wait_beam(self, beam, comment):
        store = self.control.stores[self.c]
        self.gen.loop_wait_state(self.case, self.c, beam, self.control.beam_state(self.c, beam),
                                 store.generation[beam], comment)

    def wait_counted(self, beam, comment):
        """Polls BEAM_STATE until the trial of the beam has counted its captures so far."""
        store = self.control.stores[self.c]
        word = self.control.beam_state_word(self.c, beam)
        assert word & 0x3 == adapt_ctrl.STATE_CODE[adapt_ctrl.TRIAL]
        assert (word >> 16) & 0xFF == store.generation[beam]
        address = adapt_ctrl.beam_state_address(self.c, beam)
        self.case.op(f"poll {address:05X} {word & 0x07FF0003:08X} 07FF0003", comment)

    def margin(self, beam, captures, rule):
        """A before_job hook for the last capture of a trial of the beam: it picks LOOP_MARGIN
        from the model's sum of the capture, rule(S_n) giving the margin, and writes it while
        the part is fed."""
        def hook(measurement):
            control = self.control
            _, record = control.record_of(self.c, beam)
            assert record is not None and record.counted == captures - 1
            reference = control.reference[(self.c, beam, self.port)]
            total = record.sum_nmse + measurement.quality.nmse - reference[0]
            value = rule(total)
            assert 0 <= value < 0x8000, value
            control.config.margin = value
            self.meta.setdefault("margins", []).append((total, value))
            self.pending.append(f"wr {adapt_ctrl.LOOP_MARGIN:05X} {value:08X}  # margin "
                                f"{value} against the sum {total} of {captures} captures")
        return hook

    def wait_counter(self, name, comment=None):
        value = self.control.counts[name]
        self.case.op(f"poll {adapt_ctrl.COUNTER_ADDRESS[name]:05X} {value:08X} 0000FFFF",
                     comment or f"{name} reaches {value}")

    def check(self, beams, comment, slots=None):
        slots = range(self.build.slots) if slots is None else slots
        self.gen.loop_state_checks(self.case, self.control, self.c, beams, slots, comment)
        self.gen.loop_counter_checks(self.case, self.control)

    def results(self, slot, measurement, comment):
        self.gen.check_results(self.case, slot, measurement, comment, held=True)

    def readback(self, slot, label):
        words = self.control.stores[self.c].contents[slot]
        self.gen.loop_slot_readback(self.case, self.c, slot, words, f"{self.name}_{label}")

    def finish(self, feed_rest=True, save=True):
        gen, case, c = self.gen, self.case, self.c
        x_i, x_q = self.x
        last = min(len(x_i), self.position // 2 + 200) if feed_rest else self.fed
        if self.fed < last:
            self.feed(last)
        # the whole input as in the parts, so every window observes the same noise
        stream, y = gen.loop_run(x_i, x_q, self.commands, self.phases)
        gen.loop_plant(stream, self.windows, self.seed)
        y = (y[0][:2 * last], y[1][:2 * last])
        lines = capture.play_lines(*stream.obs, self.build.lanes, len(y[0]) // self.build.lanes)
        case.files[f"obs_{self.name}.hex"] = "".join(line + "\n" for line in lines)
        case.hexfile(f"beam_{self.name}_{c}.hex", [cmd.word() for cmd in self.commands], 16)
        case.expect_file(c, self.name, chain.dac_beats(*y, self.build.lanes))
        assert len(self.faults) <= 3
        play = f"obsplay {c} {self.name} {PLAY_DELAY} {self.first_port}"
        play += "".join(f" {kind} {beat}" for kind, beat in self.faults)
        stalls = [f"bpat {c} {beat} {clocks}" for beat, clocks in self.stalls]
        case.lines[self.play_line:self.play_line + 1] = [play] + stalls
        case.op(f"drain {c}")
        if save:
            gen.save(case, self.meta)


CASES = ["regs_reset", "hb_passthrough", "hb_tones", "cfr_ofdm", "cfr_stress", "dpd_bypass",
         "gmp_random", "gmp_random_heavy", "reset_traffic", "reenable", "commit_idle", "tx_off_edges",
         "late_switch", "slot_write_preloads", "capture_dwell", "capture_reject_next",
         "capture_reject_tx_off",
         "capture_reject_gap", "capture_dac_stall", "capture_obs_stall", "capture_reject_watchdog",
         "capture_reject_miss", "capture_reject_tid", "capture_reject_port", "capture_reject_ovr",
         "capture_reject_fs", "capture_decline", "capture_watchdog_edge", "capture_chains",
         "capture_disable_reset", "capture_same_clock", "capture_dac_outside",
         "capture_dac_miss", "capture_reject_before_window",
         "capture_reject_before_handshake", "disable_queued", "adapt_lag62", "adapt_half_sample",
         "adapt_eq_weight", "adapt_low_power", "adapt_reset", "loop_iteration", "loop_rollback",
         "loop_spares", "loop_remap_timeouts", "loop_queued", "loop_trial_timer",
         "loop_disable_compile", "loop_low_power_pivot", "loop_solve_abort_reset", "loop_rejects",
         "loop_stale", "loop_force", "loop_switch_commit_m4", "loop_switch_commit_m3",
         "loop_switch_commit_m2", "loop_switch_commit_m1", "loop_switch_commit",
         "loop_switch_commit_p1", "loop_switch_commit_p2", "loop_switch_commit_p3",
         "loop_switch_commit_p4", "loop_busy_refusals",
         "loop_compile_abort_reset", "loop_obs_watchdog", "loop_iteration_traffic",
         "loop_measure_abort", "loop_compile_saturation", "loop_trial_counted_timeout",
         "loop_trial_port", "loop_margin_one", "loop_margin_four", "loop_reload_noref",
         "loop_trial_one_port", "loop_held_compile", "loop_nonfinite", "loop_port_figures",
         "adapt_lowpass_tones", "loop_edge_lags",
         "loop_disable_pulse", "loop_timeout_lowered", "loop_disable_window",
         "loop_distortion_free"]


def run_cases(description, cases, builds=("small",)):
    """Command line of a generator of further cases, whose cases map each name to a function
    of a Generator. builds are the builds the cases are written for, and the default."""
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("--out", default=str(DEFAULT_ROOT), help="root of build/cases")
    parser.add_argument("--build", choices=sorted(builds), action="append")
    parser.add_argument("--case", choices=sorted(cases), action="append")
    args = parser.parse_args()

    coeffs = hb.coefficients_from_spec()
    for build_name in args.build or sorted(builds):
        generator = Generator(build_name, args.out, coeffs)
        for name in args.case or sorted(cases):
            cases[name](generator)
        for folder in generator.written:
            print(f"wrote {folder}")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=str(DEFAULT_ROOT), help="root of build/cases")
    parser.add_argument("--build", choices=sorted(BUILDS), action="append")
    parser.add_argument("--case", choices=CASES, action="append")
    args = parser.parse_args()

    coeffs = hb.coefficients_from_spec()
    for build_name in args.build or sorted(BUILDS):
        generator = Generator(build_name, args.out, coeffs)
        for name in args.case or CASES:
            getattr(generator, name)()
        for folder in generator.written:
            print(f"wrote {folder}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
