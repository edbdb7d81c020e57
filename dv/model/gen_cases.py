#!/usr/bin/env python3
"""Generates the top-level test cases of both builds from the reference model."""

import argparse
import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from lbg_model import chain, hb, regmap, stimulus  # noqa: E402
from lbg_model.beam import Command  # noqa: E402
from lbg_model.casefile import Case, counter_checks  # noqa: E402
from lbg_model.gmp import identity_lut  # noqa: E402
from lbg_model.params import (BEAM_AFTER_BEAM, BEAM_AFTER_TX_OFF, BEAM_TX_OFF,  # noqa: E402
                              BUILDS, LATE_SWITCH_BEATS, REPO_ROOT, TX_OFF_AFTER_BEAM)

DEFAULT_ROOT = REPO_ROOT / "build" / "cases"

# CFR tuning for the 8.0 dB PAPR target, thresholds in dB above the input rms
CFR_RMS_DBFS = -14.0
CFR_THRESHOLD_DB = (8.0, 7.7)
CFR_OCCUPIED_EDGE = 0.1934

# Clocks to let the first preload finish before samples arrive
PRELOAD_WAIT = 300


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


CASES = ["regs_reset", "hb_passthrough", "hb_tones", "cfr_ofdm", "cfr_stress", "dpd_bypass",
         "gmp_random", "gmp_random_heavy", "reset_traffic", "reenable", "commit_idle", "tx_off_edges",
         "late_switch"]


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
