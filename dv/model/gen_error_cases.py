#!/usr/bin/env python3
"""Generates the top-level cases of refused accesses and of requests that meet on one slot,
register or job."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import gen_cases  # noqa: E402
from gen_cases import (CAP_SLOT_BUSY, PLAY_DELAY, SLOT_STATUS_MASK,  # noqa: E402
                       enable_and_commit, equalizer_for, never_late_spacing, q14)
from lbg_model import adapt, adapt_ctrl, chain, obs_model, quality, regmap, stimulus  # noqa: E402
from lbg_model.beam import Command  # noqa: E402
from lbg_model.casefile import Case  # noqa: E402
from lbg_model.params import (CAPTURE_SAMPLES, CAPTURE_STATE_COMPLETE,  # noqa: E402
                              CAPTURE_STATE_IDLE, SLOT_STATE_FREE, SLOT_STATE_MAPPED)

SLOT_LOCKED = 1 << 2
TRIAL_ON = 1 << 8
TRIAL_BUSY = 1 << 9

# The quality monitor's done pulse R comes 25 clocks after the capture's last beat into it
QUALITY_LAST_TO_DONE = 25


def pulse_word(i, q):
    return (i & 0xFFFF) | ((q & 0xFFFF) << 16)


def slot_state(case, c, slot, value, comment=None):
    case.rd(regmap.beam_reg(c, regmap.SLOT_STATE + 4 * slot), value, 0x7, comment)


def remap_word(beam, slot):
    return beam | (slot << 8)


# CFR pulse window against the active CFR_CTRL bits

def cfr_pulse_gate(gen):
    case = Case("cfr_pulse_gate", gen.build, "pulse window refused while either CFR stage is "
                "enabled in the active copy, whatever the shadow and the chain enable, with "
                "nothing written by a refused access")
    c = 0
    ctrl = regmap.chain_reg(c, regmap.CFR_CTRL)
    tap = regmap.pulse_address(c, 10)
    last = regmap.pulse_address(c, 126)
    missing = regmap.pulse_address(c, 127)
    first_word = pulse_word(0x1111, 0x2222)
    kept_word = pulse_word(0x3333, -0x4444)

    case.wr(tap, first_word, "CFR off, chain disabled")
    case.rd(tap, first_word)
    case.wr(last, pulse_word(-5, 7))
    case.rd(last, pulse_word(-5, 7))
    case.wr(missing, 0x7FFF7FFF, "tap 127 accepted and ignored")
    case.rd(missing, 0, comment="tap 127 reads zero")

    case.wr(ctrl, 2, "stage 1 in the shadow only")
    case.rd(ctrl, 2, comment="the shadow")
    case.wr(tap, kept_word, "the active copy still has both stages off")
    case.rd(tap, kept_word)

    case.wr(regmap.COMMIT, 1, "stage 1 active")
    for address in (tap, last, missing):
        case.op(f"rderr {address:05X}", "stage 1 enabled")
        case.op(f"wrerr {address:05X} 55556666")
    case.wr(ctrl, 0, "both stages off in the shadow only")
    case.op(f"rderr {tap:05X}", "the active copy still has stage 1 on")
    case.op(f"wrerr {tap:05X} 77778888")
    case.wr(regmap.COMMIT, 1, "both stages off")
    case.rd(tap, kept_word, comment="refused writes changed nothing")
    case.rd(last, pulse_word(-5, 7))

    case.wr(ctrl, 1, "stage 0 only")
    case.wr(regmap.COMMIT, 1)
    case.op(f"wrerr {tap:05X} 9999AAAA", "stage 0 enabled")
    case.op(f"rderr {last:05X}")

    # the chain enable does not open the window, only the active CFR_CTRL does
    case.wr(regmap.CHAIN_ENABLE, 1, "chain on with stage 0 still active")
    case.op(f"wrerr {tap:05X} BBBBCCCC")
    case.wr(ctrl, 0)
    case.wr(regmap.COMMIT, 1, "both stages off, chain on")
    case.rd(tap, kept_word, comment="nothing written while stage 0 was on")
    case.wr(tap, first_word, "accepted with the chain on and CFR off")
    case.rd(tap, first_word)
    case.wr(regmap.CHAIN_ENABLE, 0)
    gen.save(case)


# Unaligned addresses: the bank ignores bits 1:0, the windows refuse them

def window_align(gen):
    case = Case("window_align", gen.build, "unaligned addresses reach the register in the bank "
                "and are refused by every window, a refused write changing nothing, and the "
                "beam enables of chains and beams the build lacks")
    c = 0
    case.wr(regmap.SCRATCH + 3, 0x12345678, "bits 1:0 ignored in the bank")
    case.rd(regmap.SCRATCH, 0x12345678)
    case.rd(regmap.SCRATCH + 1, 0x12345678)
    case.wr(regmap.IRQ_ENABLE + 2, 0x00010000)
    case.rd(regmap.IRQ_ENABLE, 0x00010000)
    case.wr(regmap.IRQ_ENABLE, 0)

    # beam registers
    for offset in (1, 2, 3):
        case.op(f"rderr {regmap.beam_reg(c, regmap.MAP) + offset:05X}", "MAP, unaligned")
        case.op(f"rderr {regmap.beam_reg(c, regmap.SLOT_STATE) + offset:05X}")
    spare = gen.build.beams
    for offset in (1, 2, 3):
        case.op(f"wrerr {regmap.beam_reg(c, regmap.REMAP) + offset:05X} "
                f"{remap_word(0, spare):08X}", "REMAP, unaligned")
    case.rd(regmap.beam_reg(c, regmap.MAP), 0, 0xFF1F, "beam 0 still in slot 0, generation 0")
    slot_state(case, c, spare, SLOT_STATE_FREE, "the spare still FREE")
    slot_state(case, c, 0, SLOT_STATE_MAPPED)

    # slot window
    word = regmap.slot_address(c, spare, 7, 2)
    case.wr(word, 0x0F0F0F0F)
    for offset in (1, 2, 3):
        case.op(f"wrerr {word + offset:05X} 12121212", "slot word, unaligned")
        case.op(f"rderr {word + offset:05X}")
    case.rd(word, 0x0F0F0F0F, comment="unchanged")
    case.rd(regmap.slot_address(c, spare, 7, 3), 0, 0, "the neighbour answers")

    # capture registers
    case.op(f"wrerr {regmap.CAP_WATCHDOG + 1:05X} 00000010", "CAP_WATCHDOG, unaligned")
    case.rd(regmap.CAP_WATCHDOG, 0x00040000, comment="unchanged")

    # adaptation registers and windows
    case.op(f"wrerr {adapt.ADAPT_COUNT + 2:05X} {adapt.PROC_MIN:08X}", "ADAPT_COUNT, unaligned")
    case.rd(adapt.ADAPT_COUNT, adapt.ADAPT_COUNT_RESET, comment="unchanged")
    case.op(f"wrerr {adapt_ctrl.LOOP_CTRL + 1:05X} 00000001", "LOOP_CTRL, unaligned")
    case.rd(adapt_ctrl.LOOP_CTRL, 0, comment="loop still off")
    tap = adapt.eq_tap_address(c, 1, 2)
    case.op(f"wrerr {tap + 3:05X} 00002000", "equalizer tap, unaligned")
    case.rd(tap, adapt.iq_word(obs_model.IDENTITY_TAPS[2]), comment="still the identity")
    case.op(f"wrerr {adapt.filter_address(0) + 1:05X} 00000001", "filter, unaligned")
    case.rd(adapt.filter_address(0), quality.SUGGESTED_FILTER[0] & 0x3FFFF,
            comment="still the reset filter")
    weight = adapt.weight_address(c, 1, 1)
    case.wr(weight, 0x00004000)
    case.op(f"wrerr {weight + 2:05X} 00001000", "weight, unaligned")
    case.rd(weight, 0x00004000, comment="unchanged")

    # beam enables of chains the build lacks, and bits of beams it lacks
    beams = gen.build.beams
    for chain_id in range(gen.build.chains, 4):
        address = adapt_ctrl.loop_beam_enable(chain_id)
        case.op(f"rderr {address:05X}", f"no chain {chain_id}")
        case.op(f"wrerr {address:05X} 0000FFFF")
    enable = adapt_ctrl.loop_beam_enable(c)
    case.wr(enable, 0xFFFFFFFF, "every bit")
    case.rd(enable, (1 << beams) - 1, comment="only the beams of the build")
    case.wr(enable, 0)
    gen.save(case)


# COMMIT while samples flow through the actuator

def commit_streaming(gen):
    case = Case("commit_streaming", gen.build, "branch delays and then DPD bypass committed "
                "while samples flow, with input gaps and DAC backpressure; each commit switches "
                "every branch on one sample")
    rng = np.random.default_rng(1805)
    c = 0
    lut = stimulus.random_lut(rng)
    first_count, second_count = 2500, 2500
    count = first_count + second_count
    commands = [Command(41, 0)]
    x_i, x_q = stimulus.random_samples(rng, count, 24000)
    delays = (3, 0, 1, 2, 7, 6, 5, 4)
    magnitudes = (1, 1, 0, 0, 3, 3, 2, 2)
    runs = [chain.run(x_i, x_q, gen.config(luts={0: lut}, commands=commands, **settings))
            for settings in ({}, dict(x_delay=delays, mag_delay=magnitudes),
                             dict(x_delay=delays, mag_delay=magnitudes, dpd_bypass=True))]
    beats = [chain.dac_beats(*r.y, gen.build.lanes) for r in runs]
    lanes = gen.build.lanes
    cut = 2 * first_count // lanes

    # a commit written after K input beats of a part reaches the actuator about 45 input
    # samples earlier, so the switch lies well inside 2K - 600 to 2K + 400 of the part
    commit_at = (1500, 1200)

    case.load_lut(c, 0, lut)
    enable_and_commit(case, [c])
    case.beams(c, "commit", commands)
    case.wait(gen_cases.PRELOAD_WAIT)
    case.op(f"gap {c} 20")
    case.op(f"bp {c} 15")
    case.wr(regmap.chain_reg(c, regmap.GMP_X_DELAY), regmap.delay_word(delays), "shadow only")
    case.wr(regmap.chain_reg(c, regmap.GMP_MAG_DELAY), regmap.delay_word(magnitudes))
    case.expect_file(c, "delays", beats[0][:cut])
    case.expect_file(c, "delays", beats[1][:cut], ".alt")
    k = commit_at[0]
    case.op(f"expectsw {c} delays {2 * k - 600} {2 * k + 400}")
    case.tx(c, "delays", x_i[:first_count], x_q[:first_count])
    case.op(f"waitin {c} {k}")
    case.wr(regmap.COMMIT, 1, "new branch delays while samples flow")
    case.op(f"drain {c}")

    case.wr(regmap.chain_reg(c, regmap.DPD_CTRL), 1, "shadow only")
    case.rd(regmap.chain_reg(c, regmap.DPD_CTRL), 1)
    case.expect_file(c, "bypass", beats[1][cut:])
    case.expect_file(c, "bypass", beats[2][cut:], ".alt")
    k = commit_at[1]
    case.op(f"expectsw {c} bypass {2 * k - 600} {2 * k + 400}")
    case.tx(c, "bypass", x_i[first_count:], x_q[first_count:])
    case.op(f"waitin {c} {k}")
    case.wr(regmap.COMMIT, 1, "bypass while samples flow")
    case.op(f"drain {c}")
    case.rd(regmap.chain_reg(c, regmap.SWITCH_COUNT), 1, comment="one switch")
    case.rd(regmap.chain_reg(c, regmap.SAMPLE_LO), 2 * count, comment="samples")
    gen.save(case, {"commit_after_input": list(commit_at)})


# Start samples compared modulo 2^48 as a signed difference

def beam_start_wrap(gen):
    case = Case("beam_start_wrap", gen.build, "starts whose upper bits lie far ahead never "
                "switch, whatever their low bits, and a start just below 2^48 has passed and "
                "switches late; the chain is disabled and enabled between the schedules")
    rng = np.random.default_rng(1808)
    c = 0
    luts = {0: stimulus.random_lut(rng, 0), 1: stimulus.random_lut(rng, 0)}
    count = 1500
    first = 301
    lanes = gen.build.lanes
    bound = lanes * (first // lanes + gen_cases.LATE_SWITCH_BEATS)
    wrap = 1 << 48
    # 2^47 + 301 still lies ahead from sample 301 on, where the command can first switch,
    # because the difference then has bit 47 set
    starts = [(1 << 24) + first, (1 << 32) + first, (1 << 47) + first, wrap - 700]
    passed_starts = {wrap - 700}
    for beam, lut in luts.items():
        case.load_lut(c, beam, lut)
    case.wr(regmap.IRQ_ENABLE, 1 << regmap.IRQ_LATE)
    for index, start in enumerate(starts):
        name = f"wrap{index}"
        x_i, x_q = stimulus.random_samples(rng, count, 22000)
        held = chain.run(x_i, x_q, gen.config(luts=luts, commands=[Command(first, 0)]))
        late = start in passed_starts
        enable_and_commit(case, [c])
        case.beams(c, name, [Command(first, 0), Command(start, 1)])
        case.wait(gen_cases.PRELOAD_WAIT)
        if late:
            # a start that has passed switches like one a few samples after the first
            passed = chain.run(x_i, x_q, gen.config(luts=luts, commands=[
                Command(first, 0), Command(first + 4, 1)]))
            case.expect_file(c, name, chain.dac_beats(*held.y, lanes))
            case.expect_file(c, name, chain.dac_beats(*passed.y, lanes), ".alt")
            case.op(f"expectsw {c} {name} {first + 1} {bound}", f"start {start:012X} passed")
        else:
            case.expect(c, name, chain.dac_beats(*held.y, lanes))
        case.tx(c, name, x_i, x_q)
        case.op(f"drain {c}")
        if late:
            status = 1 | (1 << 5) | (1 << 16)
            comment = "beam 1 active, nothing pending"
        else:
            status = (1 << 5) | (1 << 6)
            comment = f"beam 0 active, start {start:012X} still pending"
        case.rd(regmap.chain_reg(c, regmap.STATUS), status, 0x001F1F7F, comment)
        case.rd(regmap.chain_reg(c, regmap.SWITCH_COUNT), index + 1 + int(late),
                comment="switches so far")
        case.rd(regmap.chain_reg(c, regmap.LATE_COUNT), int(late), comment="late so far")
        case.wr(regmap.CHAIN_ENABLE, 0, "clears the pending command")
    # a first command more than 2^47 ahead of sample 0 has passed, so it switches late on the
    # first beat
    name = "wrap_first"
    x_i, x_q = stimulus.random_samples(rng, count, 22000)
    now = chain.run(x_i, x_q, gen.config(luts=luts, commands=[Command(0, 1)]))
    enable_and_commit(case, [c])
    case.beams(c, name, [Command((1 << 47) + 1000, 1)])
    case.wait(gen_cases.PRELOAD_WAIT)
    case.expect(c, name, chain.dac_beats(*now.y, lanes))
    case.tx(c, name, x_i, x_q)
    case.op(f"drain {c}")
    case.rd(regmap.chain_reg(c, regmap.STATUS), 1 | (1 << 5) | (1 << 6) | (1 << 16), 0x001F1F7F,
            "beam 1 active in half 1")
    case.wr(regmap.CHAIN_ENABLE, 0)

    case.rd(regmap.chain_reg(c, regmap.SWITCH_COUNT), len(starts) + 2, comment="one switch a "
            "schedule and the two late ones")
    case.rd(regmap.chain_reg(c, regmap.LATE_COUNT), 2, comment="the passed starts only")
    case.wr(regmap.COUNTER_CLEAR, 1, "every counter of the chain")
    for offset in (regmap.SWITCH_COUNT, regmap.LATE_COUNT, regmap.INVALID_COUNT,
                   regmap.CFR_DROP0_COUNT, regmap.CFR_DROP1_COUNT, regmap.DPD_SAT_COUNT):
        case.rd(regmap.chain_reg(c, offset), 0, comment="cleared")
    case.rd(regmap.IRQ_STATUS, 1 << regmap.IRQ_LATE, 1 << regmap.IRQ_LATE, "LATE set")
    gen.save(case, {"starts": starts})


# REMAP of a beam while its slot is preloaded

def remap_preload(gen):
    case = Case("remap_preload", gen.build, "REMAP of beam 0 while its slot is preloaded: the "
                "switch uses the latched slot, the old slot reads FREE and locked, a REMAP to it "
                "is refused until the preload ends, a slot write to it waits for the preload, "
                "and the next dwell of beam 0 uses the new slot")
    rng = np.random.default_rng(1801)
    c = 0
    old, new = 0, gen.build.beams
    lut_old = stimulus.random_lut(rng)
    lut_new = stimulus.random_lut(rng)
    count = 3000
    first = 301
    second = first + 2 * never_late_spacing(gen.build) + 1000
    x_i, x_q = stimulus.random_samples(rng, count, 26000)

    # the model knows beams only by their sets, so the second dwell of beam 0 is modelled as a
    # beam holding the set of the new slot
    result = chain.run(x_i, x_q, gen.config(luts={old: lut_old, 1: lut_new},
                                            commands=[Command(first, old), Command(second, 1)]))
    case.load_lut(c, old, lut_old)
    case.load_lut(c, new, lut_new)
    enable_and_commit(case, [c])
    case.beams(c, "remap", [Command(first, old), Command(second, old)])
    state = regmap.beam_reg(c, regmap.SLOT_STATE + 4 * old)
    case.op(f"poll {state:05X} {SLOT_STATE_MAPPED | SLOT_LOCKED:08X} 00000007",
            "the first preload reads slot 0")
    case.wr(regmap.beam_reg(c, regmap.REMAP), remap_word(old, new), "beam 0 to the spare")
    slot_state(case, c, old, SLOT_STATE_FREE | SLOT_LOCKED, "FREE and still locked")
    slot_state(case, c, new, SLOT_STATE_MAPPED)
    case.op(f"wrerr {regmap.beam_reg(c, regmap.REMAP):05X} {remap_word(1, old):08X}",
            "slot 0 is locked")
    case.rd(regmap.beam_reg(c, regmap.MAP + 4), 1, 0xFF1F, "beam 1 still in slot 1")

    # entry 63 is the last word the preload reads, so a write that did not wait for the
    # preload would reach the working LUT
    patched = regmap.slot_address(c, old, 63, 0)
    patch = pulse_word(-0x7000, 0x6000)
    case.wr(patched, patch, "waits for the preload, then slot 0 is FREE and unlocked")
    slot_state(case, c, old, SLOT_STATE_FREE, "lock released")
    case.rd(regmap.beam_reg(c, regmap.MAP), new | (1 << 8), 0xFF1F, "beam 0 in the spare")

    case.expect(c, "remap", chain.dac_beats(*result.y, gen.build.lanes))
    case.tx(c, "remap", x_i, x_q)
    case.op(f"drain {c}")
    case.rd(patched, patch, comment="the patch stayed in the FREE slot")
    case.rd(regmap.chain_reg(c, regmap.SWITCH_COUNT), 2, comment="switches")
    case.rd(regmap.chain_reg(c, regmap.LATE_COUNT), 0, comment="none late")
    case.rd(regmap.chain_reg(c, regmap.STATUS), old | (1 << 5) | (new << 16), 0x001F1F7F,
            "beam 0 active from the spare, half 0, queue empty")
    case.wr(regmap.beam_reg(c, regmap.REMAP), remap_word(1, old), "slot 0 takes a REMAP now")
    case.rd(regmap.beam_reg(c, regmap.MAP + 4), old | (1 << 8), 0xFF1F)

    # a disable abandons a running preload and releases its lock at once
    far = Command(second + 100000, old)
    case.op(f"cmd {c} {far.word():016X}", "beam 0 again, far ahead")
    state = regmap.beam_reg(c, regmap.SLOT_STATE + 4 * new)
    case.op(f"poll {state:05X} {SLOT_STATE_MAPPED | SLOT_LOCKED:08X} 00000007",
            "the preload reads the spare")
    case.wr(regmap.CHAIN_ENABLE, 0, "disable during the preload")
    slot_state(case, c, new, SLOT_STATE_MAPPED, "lock released by the disable")
    case.rd(regmap.chain_reg(c, regmap.STATUS), 0x1F, 0x1F7F,
            "TX off, no active half, queue empty, no preload")
    case.op(f"beamready {c} 0")
    case.wr(regmap.beam_reg(c, regmap.REMAP), remap_word(old, 1), "beam 0 back to slot 1")
    slot_state(case, c, new, SLOT_STATE_FREE)
    gen.save(case, {"starts": [first, second]})


# Firmware release against the end of a measurement, and settings written during one

def adapt_release_edge(gen):
    name = "adapt_release_edge"
    case = Case(name, gen.build, "firmware releases that arrive in R-1 and R of a measurement, "
                "checked against the busy slot in the clock after, and equalizer and channel "
                "filter writes during the first measurement used from the second")
    rng = np.random.default_rng(1802)
    c = 0
    port = 1
    beam = 2
    settle = 256
    delay = PLAY_DELAY + 3
    count = adapt.PROC_MIN
    coupler = np.array([0.05 - 0.02j, 1.0, -0.08 + 0.04j])
    first_taps = equalizer_for(coupler)
    second_taps = tuple(q14((complex(*tap) / 16384.0) * 0.9 * np.exp(0.2j))
                        for tap in first_taps)
    first_filter = quality.SUGGESTED_FILTER
    second_filter = tuple(v + 700 if k in (25, 30) else v for k, v in enumerate(first_filter))
    weight = q14(0.8 * np.exp(-0.3j))

    wins = []
    start = 1001
    for _ in range(2):
        win = gen.window(c, beam, start, settle, delay)
        wins.append(win)
        start = win.t + CAPTURE_SAMPLES + 9000
    luts = {beam: stimulus.pa_inverse_lut(rng)}
    specs = [dict(lag=25.4, gain=0.7 * np.exp(0.8j)), dict(lag=26.6, gain=0.6 * np.exp(-1.2j))]
    plants = []
    for spec in specs:
        def plant(u, shift, spec=spec):
            return gen.plant_observation(u, spec["lag"], shift, spec["gain"], 0.08, -58.0,
                                         coupler, rng)
        plants.append(plant)
    gen.adapt_begin(case, c, settle, delay, luts, {(beam, port): weight}, (port, first_taps),
                    count)
    stream = gen.adapt_stream(case, c, name, wins, plants, luts, rng, port)
    settings = [adapt.Settings(count=count, eq_taps=taps, weight=weight, filter_taps=taps_f)
                for taps, taps_f in ((first_taps, first_filter), (second_taps, second_filter))]
    measured = [gen.expected_measurement(win, stream, s) for win, s in zip(wins, settings)]
    for m in measured:
        assert not m.edge and not m.alignment.no_peak

    # first capture: new settings while it is measured, then a release in R-1, ignored
    gen.wait_complete(case, wins[0])
    gen.measuring_checks(case, 0, wins[0])
    for k, tap in enumerate(second_taps):
        case.wr(adapt.eq_tap_address(c, port, k), adapt.iq_word(tap), "for the next capture")
    for k in (25, 30):
        case.wr(adapt.filter_address(k), second_filter[k] & 0x3FFFF, "for the next capture")
    case.op(f"wrat qlast {QUALITY_LAST_TO_DONE - 1} {regmap.CAP_RELEASE:05X} 00000001",
            "release arriving in R-1, checked in R while the slot is busy")
    case.op(f"evat quality {QUALITY_LAST_TO_DONE}", "R is 25 clocks after the last beat")
    gen.check_results(case, 0, measured[0], "first capture, settings of its take")
    gen.slot_status(case, 0, CAPTURE_STATE_COMPLETE, 0, False, "the release had no effect")

    # second capture: a release in R, checked in R+1 when the slot is no longer busy
    gen.wait_complete(case, wins[1])
    case.op(f"poll {adapt.result_reg(1, adapt.RES_STATUS):05X} {adapt.RES_BUSY:08X} "
            f"{adapt.RES_BUSY:08X}", "taken by the engine")
    case.rd(regmap.cap_slot_status(1), CAPTURE_STATE_COMPLETE | CAP_SLOT_BUSY, SLOT_STATUS_MASK,
            "complete and busy")
    case.op(f"wrat qlast {QUALITY_LAST_TO_DONE} {regmap.CAP_RELEASE:05X} 00000002",
            "release arriving in R, checked in R+1 after the busy bit fell")
    case.op(f"evat quality {QUALITY_LAST_TO_DONE}")
    gen.check_results(case, 1, measured[1], "second capture, settings written during the first")
    gen.slot_status(case, 1, CAPTURE_STATE_IDLE, 0, False, "released")
    gen.slot_status(case, 0, CAPTURE_STATE_COMPLETE, 0, False, "still for firmware")
    case.op(f"drain {c}")
    case.rd(regmap.CAP_QUEUE, 0, comment="nothing queued")
    gen.capture_counts(case, 2)
    case.wr(regmap.CAP_RELEASE, 1, "the first slot released now")
    gen.slot_status(case, 0, CAPTURE_STATE_IDLE, 0, False)
    case.rd(adapt.result_reg(0, adapt.RES_STATUS), adapt.RES_VALID, adapt.RES_VALID,
            "results outlive the release")
    gen.save(case, {"triggers": [w.t for w in wins],
                    "nmse_db": [adapt_ctrl.nmse_db(m.quality.nmse) for m in measured]})


# A weight written in the take clock of a queued capture and in the clock after it

def queued_captures(gen, case, name, rng, first_weight, weights):
    """Four captures of one beam and port, each after the first completing while the one
    before it is measured (about 13,200 clocks at N = 1,024), and the third starting after the
    first slot's release. Returns the windows and the measurements with the given weights."""
    c = 0
    port = 1
    beam = 3
    settle = 256
    delay = PLAY_DELAY + 3
    count = adapt.PROC_MIN
    starts = [1001, 1001 + settle + CAPTURE_SAMPLES + 200, 1001 + 24000, 1001 + 41000]
    wins = [gen.window(c, beam, start, settle, delay) for start in starts]
    luts = {beam: stimulus.pa_inverse_lut(rng)}
    lags = (30.3, 31.7, 29.1, 33.9)
    gains = (0.7 * np.exp(0.4j), 0.65 * np.exp(-0.6j), 0.8 * np.exp(2.0j), 0.6 * np.exp(-2.2j))
    plants = []
    for lag, gain in zip(lags, gains):
        def plant(u, shift, lag=lag, gain=gain):
            return gen.plant_observation(u, lag, shift, gain, 0.07, -58.0, None, rng)
        plants.append(plant)
    gen.adapt_begin(case, c, settle, delay, luts, {(beam, port): first_weight}, None, count)
    stream = gen.adapt_stream(case, c, name, wins, plants, luts, rng, port)
    measured = [gen.expected_measurement(win, stream, adapt.Settings(count=count, weight=w))
                for win, w in zip(wins, weights)]
    for m in measured:
        assert not m.edge and not m.alignment.no_peak
    return wins, measured


def adapt_weight_take(gen):
    name = "adapt_weight_take"
    case = Case(name, gen.build, "weight writes placed against the take of a capture that waits "
                "in the queue: one arriving in the take clock T is used by that capture, one "
                "arriving in T+1, when the engine reads its weight, is used from the next")
    rng = np.random.default_rng(1807)
    c = 0
    port = 1
    beam = 3
    weights = [q14(0.9 * np.exp(0.1j)), q14(0.6 * np.exp(-0.8j)), q14(1.1 * np.exp(0.5j))]
    used = [weights[0], weights[1], weights[1], weights[2]]
    wins, measured = queued_captures(gen, case, name, rng, weights[0], used)
    address = adapt.weight_address(c, beam, port)
    take_after_last = QUALITY_LAST_TO_DONE + 1

    gen.wait_complete(case, wins[0])
    gen.measuring_checks(case, 0, wins[0])
    case.op(f"wrat qlast {take_after_last} {address:05X} {adapt.iq_word(weights[1]):08X}",
            "arrives in T of the queued capture, which uses it")
    case.op(f"evat take {take_after_last}", "the queued capture is taken in R+1")
    gen.check_results(case, 0, measured[0], "first capture, first weight")
    case.wr(regmap.CAP_RELEASE, 1, "slot 0 for the third capture")
    case.op(f"wrat qlast {take_after_last + 1} {address:05X} {adapt.iq_word(weights[2]):08X}",
            "arrives in T+1 of the queued capture, beside the engine's weight read")
    case.op(f"evat take {take_after_last}")
    case.rd(address, adapt.iq_word(weights[2]), comment="stored")
    gen.check_results(case, 1, measured[1], "second capture, weight written in its take clock")
    case.wr(regmap.CAP_RELEASE, 2, "slot 1 for the fourth capture")
    gen.wait_complete(case, wins[2])
    gen.check_results(case, 0, measured[2], "third capture, weight of its take")
    gen.wait_complete(case, wins[3])
    gen.check_results(case, 1, measured[3], "fourth capture, the last weight")
    case.op(f"drain {c}")
    gen.capture_counts(case, 4)
    gen.save(case, {"triggers": [w.t for w in wins],
                    "nmse_db": [adapt_ctrl.nmse_db(m.quality.nmse) for m in measured]})


# Firmware releases checked in the take clock of a queued capture and in the clock before it

def adapt_release_take(gen):
    name = "adapt_release_take"
    case = Case(name, gen.build, "firmware releases of a queued capture's slot: one checked in "
                "the take clock T has no effect, because the engine takes the slot in that clock, "
                "so the capture is measured from its own buffers and its slot stays for "
                "firmware; one checked in T-1 releases the slot before the take, so that capture "
                "is never measured and the next one reuses the slot")
    rng = np.random.default_rng(1808)
    c = 0
    weight = q14(0.9 * np.exp(0.1j))
    wins, measured = queued_captures(gen, case, name, rng, weight, [weight] * 4)
    take_after_last = QUALITY_LAST_TO_DONE + 1

    # second capture queued in slot 1, its release checked in T
    gen.wait_complete(case, wins[0])
    gen.measuring_checks(case, 0, wins[0])
    case.op(f"wrat qlast {take_after_last - 1} {regmap.CAP_RELEASE:05X} 00000002",
            "release of the queued slot 1 arriving in R, checked in T, the engine's take clock")
    case.op(f"evat take {take_after_last}", "the queued capture is taken in R+1")
    gen.check_results(case, 0, measured[0], "first capture")
    case.wr(regmap.CAP_RELEASE, 1, "slot 0 for the third capture")
    gen.measuring_checks(case, 1, wins[1])

    # third capture queued in slot 0, its release checked in T-1
    gen.wait_complete(case, wins[2])
    case.op(f"wrat qlast {take_after_last - 2} {regmap.CAP_RELEASE:05X} 00000001",
            "release of the queued slot 0 arriving in R-1, checked in T-1, before the take")
    case.op(f"evat quality {QUALITY_LAST_TO_DONE}", "R of the second capture")
    gen.check_results(case, 1, measured[1], "second capture, from its own buffers")
    gen.slot_status(case, 1, CAPTURE_STATE_COMPLETE, 0, False, "left for firmware")
    gen.slot_status(case, 0, CAPTURE_STATE_IDLE, 0, False, "released before the take")
    case.rd(adapt.ADAPT_STATUS, 0, 0x1, "nothing taken after the second capture")
    gen.check_results(case, 0, measured[0], "slot 0 still holds the first capture's results")

    # fourth capture in the freed slot 0
    gen.wait_complete(case, wins[3])
    gen.check_results(case, 0, measured[3], "fourth capture, in the slot freed in T-1")
    case.op(f"drain {c}")
    gen.capture_counts(case, 4)
    case.wr(regmap.CAP_RELEASE, 3, "both slots")
    gen.slot_status(case, 0, CAPTURE_STATE_IDLE, 0, False)
    gen.slot_status(case, 1, CAPTURE_STATE_IDLE, 0, False)
    gen.save(case, {"triggers": [w.t for w in wins],
                    "nmse_db": [adapt_ctrl.nmse_db(m.quality.nmse) for m in measured]})


# REMAP while the Reserve of an opening capture waits at the store port

def loop_busy_held_reserve(gen):
    name = "loop_busy_held_reserve"
    beam = 1
    other = 5
    sc = gen.loop_scenario(name, "the Reserve of a capture that opens an iteration held at the "
                           "store port, so the beam is still IDLE but its job holds a capture: "
                           "a REMAP of the beam is refused, and a REMAP of an idle beam to the "
                           "lowest spare is taken, so the Reserve then takes the slot that the "
                           "REMAP freed and the set goes on trial there", 1803,
                           gen.loop_config(), [beam], 34000)
    sc.begin()
    case, c, control = sc.case, sc.c, sc.control
    spare = gen.loop_spare(0)
    last = gen.build.slots - 1
    remap = regmap.beam_reg(c, regmap.REMAP)

    # the REMAP executes before the Reserve that the model runs in the part below
    store = control.stores[c]
    assert control.remap(c, other, spare), (name, "REMAP refused")
    found = (store.map[other], store.state[other])
    assert found == (spare, adapt_ctrl.SLOT_FREE), (name, found)
    case.op(f"hold {c} reserve 40", "the store port holds the next Reserve")
    during = [
        f"waithold {c}",
        f"wrerr {remap:05X} {remap_word(beam, last):08X}  # the job holds a capture of the beam",
        f"rd {regmap.beam_reg(c, regmap.TRIAL + 4 * beam):05X} {TRIAL_BUSY:08X} "
        f"{TRIAL_ON | TRIAL_BUSY:08X}  # busy, not on trial",
        f"rd {adapt_ctrl.beam_state_address(c, beam):05X} 00000000 00000003  # still IDLE",
        f"rd {adapt_ctrl.LOOP_STATUS:05X} {adapt_ctrl.LOOP_STATUS_JOB:08X} "
        f"{adapt_ctrl.LOOP_STATUS_JOB | adapt_ctrl.LOOP_STATUS_OPEN:08X}  # job, no iteration",
        f"wr {remap:05X} {remap_word(other, spare):08X}  # an idle beam is not busy",
        f"holding {c} 1",
    ]
    (win, measurement, outcome), = sc.part([dict(beam=beam, during=during)])
    found = (outcome.kind, outcome.target)
    assert found == (adapt_ctrl.ON_TRIAL, other), (name, found)
    case.op(f"held {c} 1")
    sc.wait_beam(beam, "on trial in the slot that the REMAP freed")
    sc.results(0, measurement, "the capture that opened the iteration")
    sc.check([beam, other], "beam 1 on trial in slot 5, beam 5 in the first spare")
    sc.readback(outcome.target, "trial")
    sc.finish()


# Window slot traffic on the chain's slot RAM while the compiler reads and writes it

def loop_compile_window_traffic(gen):
    name = "loop_compile_window_traffic"
    beam = 1
    sc = gen.loop_scenario(name, "slot window writes to the FREE spare and reads of the beam's "
                           "source slot, back to back from the compile start on, while the "
                           "compiler reads the source and writes the TARGET slot: every read "
                           "returns the source words and the compiled set matches the model bit "
                           "for bit", 1812, gen.loop_config(), [beam], 34000)
    sc.begin()
    case, c, control = sc.case, sc.c, sc.control
    store = control.stores[c]
    source = adapt_ctrl.window_words(store.contents[store.map[beam]])
    free = gen.loop_spare(1)
    rng = np.random.default_rng(1812)
    during = []
    written = {}
    for k in range(240):
        entry, branch = int(rng.integers(64)), int(rng.integers(8))
        address = regmap.slot_address(c, free, entry, branch)
        word = int(rng.integers(1 << 32))
        written[address] = word
        if k == 0:
            during.append(f"wrat compile 2 {address:05X} {word:08X}  # from the compile start")
        else:
            during.append(f"wr {address:05X} {word:08X}")
        entry, branch = int(rng.integers(64)), int(rng.integers(8))
        during.append(f"rd {regmap.slot_address(c, store.map[beam], entry, branch):05X} "
                      f"{source[entry * 8 + branch]:08X} FFFFFFFF")
    (_, measurement, outcome), = sc.part([dict(beam=beam, during=during)])
    assert outcome.kind == adapt_ctrl.ON_TRIAL and outcome.target == gen.loop_spare(0)
    sc.wait_beam(beam, "on trial")
    for address, word in written.items():
        case.rd(address, word, comment="the spare keeps the window's last write")
    sc.check([beam], "on trial after the traffic")
    sc.readback(outcome.target, "compiled")
    sc.finish()


# A REMAP to the predecessor that an acceptance freed, before the Reserve behind it

def loop_accept_remap_held(gen):
    name = "loop_accept_remap_held"
    beam = 1
    other = 5
    sc = gen.loop_scenario(name, "a trial accepted by its capture, and the Reserve behind the "
                           "Accept held at the store port while a REMAP maps an idle beam to "
                           "the freed predecessor: the Reserve takes the slot that REMAP freed, "
                           "and the next set is compiled there", 1815,
                           gen.loop_config(tolerance=0x1000), [beam], 48000)
    sc.begin()
    case, c, control = sc.case, sc.c, sc.control
    store = control.stores[c]
    remap = regmap.beam_reg(c, regmap.REMAP)
    (_, _, outcome), = sc.part([dict(beam=beam)])
    assert outcome.kind == adapt_ctrl.ON_TRIAL
    sc.wait_beam(beam, "first set on trial")
    predecessor = store.predecessor[beam]

    # the model takes the REMAP between the Accept and the Reserve of the job
    accept = store.accept

    def accept_then_remap(trial_beam):
        accept(trial_beam)
        assert store.remap_allowed(other, predecessor, busy=False)
        store.remap(other, predecessor)
        store.accept = accept
    store.accept = accept_then_remap

    case.op(f"hold {c} reserve 40", "the store port holds the Reserve behind the Accept")
    valid = 1 << (4 + sc.port)
    during = [f"waithold {c}",
              f"rd {regmap.beam_reg(c, regmap.SLOT_STATE + 4 * predecessor):05X} "
              f"{SLOT_STATE_FREE:08X} 00000007  # freed by the Accept",
              f"wr {remap:05X} {remap_word(other, predecessor):08X}  # beam 5 takes the freed "
              "predecessor",
              f"rd {adapt_ctrl.beam_state_address(c, beam):05X} {valid:08X} {valid | 3:08X}  "
              "# IDLE until the Reserve's answer, which clears the valid bits",
              f"holding {c} 1"]
    (_, _, outcome), = sc.part([dict(beam=beam, during=during)])
    assert outcome.kind == adapt_ctrl.ACCEPTED and outcome.target == other, outcome
    case.op(f"held {c} 1")
    sc.wait_counter("ACCEPT_COUNT", "accepted by judgment")
    sc.wait_beam(beam, "collecting once the held Reserve is answered")
    sc.check([beam, other], "beam 1 collecting on slot 5, beam 5 in the old predecessor")
    (_, _, outcome), = sc.part([dict(beam=beam)])
    assert outcome.kind == adapt_ctrl.ON_TRIAL and outcome.target == other, outcome
    sc.wait_beam(beam, "second set on trial in slot 5")
    sc.check([beam, other], "on trial again")
    sc.readback(outcome.target, "second")
    sc.finish()


# Both trial timers of a chain expiring on one clock

def loop_trials_timeout_together(gen):
    name = "loop_trials_timeout_together"
    a, b = 1, 2
    sc = gen.loop_scenario(name, "two beams on trial in both spares, never scheduled again, and "
                           "a LOOP_TRIAL_TIMEOUT below both counts, so both timers expire on one "
                           "clock: both trials roll back, in beam order, and both spares serve "
                           "again", 1810, gen.loop_config(), [a, b], 62000)
    sc.begin()
    case, c, control = sc.case, sc.c, sc.control
    first, second = gen.loop_spare(0), gen.loop_spare(1)
    (_, _, outcome), = sc.part([dict(beam=a)])
    assert outcome.kind == adapt_ctrl.ON_TRIAL and outcome.target == first
    sc.wait_beam(a, "first spare")
    (_, _, outcome), = sc.part([dict(beam=b)])
    assert outcome.kind == adapt_ctrl.ON_TRIAL and outcome.target == second
    sc.wait_beam(b, "second spare")
    sc.check([a, b], "both spares on trial")
    case.wr(adapt_ctrl.LOOP_TRIAL_TIMEOUT, 256, "below the clocks both trials have waited")
    control.trial_timeout(c, a)
    control.trial_timeout(c, b)
    count = control.counts["TRIAL_TIMEOUT_COUNT"]
    assert count == 2, (name, count, control.beam_state(c, a), control.beam_state(c, b))
    gen.loop_assert_dropped(name, control, c, a, first)
    gen.loop_assert_dropped(name, control, c, b, second)
    sc.wait_counter("TRIAL_TIMEOUT_COUNT", "both trials time out")
    case.op(f"poll {adapt_ctrl.beam_state_address(c, b):05X} 00000000 00000003",
            "the second rollback done")
    sc.check([a, b], "both rolled back by their timers")
    case.wr(adapt_ctrl.LOOP_TRIAL_TIMEOUT, adapt_ctrl.TIMEOUT_RESET)
    (_, measurement, outcome), = sc.part([dict(beam=b)])
    assert outcome.kind == adapt_ctrl.ON_TRIAL and outcome.target == first
    sc.wait_beam(b, "the next iteration takes the lowest spare")
    sc.check([a, b], "on trial again")
    sc.readback(outcome.target, "after_timeouts")
    sc.finish()


# Loop disable with a beam on trial and no job, and a capture while the loop is off

def loop_off_trial(gen):
    name = "loop_off_trial"
    beam = 1
    sc = gen.loop_scenario(name, "LOOP_CTRL.ENABLE cleared with a beam on trial and no job: the "
                           "cleanup rolls the trial back and counts nothing; a capture with the "
                           "loop off is measured only and stays for firmware; with the loop on "
                           "again the next capture opens an iteration in the lowest spare", 1811,
                           gen.loop_config(), [beam], 48000)
    sc.begin()
    case, c, control = sc.case, sc.c, sc.control
    (_, _, outcome), = sc.part([dict(beam=beam)])
    assert outcome.kind == adapt_ctrl.ON_TRIAL, (name, outcome.kind)
    trial = outcome.target
    sc.wait_beam(beam, "on trial")
    case.wr(adapt_ctrl.LOOP_CTRL, 0, "loop off with the trial and no job")
    control.abort()
    gen.loop_assert_dropped(name, control, c, beam, trial)
    gen.loop_wait_cleanup(case)
    sc.check([beam], "rolled back by the cleanup, nothing counted")

    control.config.loop_enable = False
    (_, kept, outcome), = sc.part([dict(beam=beam)])
    assert outcome.kind == adapt_ctrl.NOT_ADAPTED, outcome.kind
    case.op(f"poll {adapt.result_reg(0, adapt.RES_STATUS):05X} {adapt.RES_VALID:08X} "
            f"{adapt.RES_VALID:08X}", "measured only")
    sc.results(0, kept, "capture with the loop off")
    gen.slot_status(case, 0, CAPTURE_STATE_COMPLETE, 0, False, "left for firmware")
    sc.check([beam], "nothing opened while the loop is off")
    case.wr(regmap.CAP_RELEASE, 1, "firmware release")
    gen.slot_status(case, 0, CAPTURE_STATE_IDLE, 0, False)

    control.config.loop_enable = True
    case.wr(adapt_ctrl.LOOP_CTRL, adapt_ctrl.LOOP_CTRL_ENABLE, "loop on again")
    (_, measurement, outcome), = sc.part([dict(beam=beam)])
    assert outcome.kind == adapt_ctrl.ON_TRIAL and outcome.target == gen.loop_spare(0)
    sc.wait_beam(beam, "on trial again in the first spare")
    sc.check([beam], "second set on trial")
    sc.readback(outcome.target, "after_loop_off")
    sc.finish()


# LOOP_MARGIN written against the trial decision, in R-1 and in R

def loop_margin_clock(gen):
    name = "loop_margin_clock"
    beam = 1
    cfg = gen.loop_config(tolerance=0x1000)
    sc = gen.loop_scenario(name, "LOOP_MARGIN written so that it arrives in R, the clock whose "
                           "value the trial decision takes, is not used and the better set is "
                           "accepted; written to arrive in R-1 it is used and the next set rolls "
                           "back", 1814, cfg, [beam], 62000)
    sc.begin()
    case, c, control = sc.case, sc.c, sc.control

    def flip(during, offset, used):
        """A before_job hook that writes the margin that would turn the acceptance of the trial
        capture into a rollback, offset clocks after its last beat into the quality monitor."""
        def hook(measurement):
            _, record = control.record_of(c, beam)
            assert record is not None and record.counted == 0
            total = measurement.quality.nmse - control.reference[(c, beam, sc.port)][0]
            assert total < 0, f"{name}: the set is not better ({total})"
            value = 1 - total
            if used:
                control.config.margin = value
            during.append(f"wrat qlast {offset} {adapt_ctrl.LOOP_MARGIN:05X} {value:08X}  "
                          f"# margin {value} against the sum {total}")
            during.append(f"evat quality {QUALITY_LAST_TO_DONE}")
            sc.meta.setdefault("margins", []).append((total, value, used))
        return hook

    (_, _, outcome), = sc.part([dict(beam=beam)])
    assert outcome.kind == adapt_ctrl.ON_TRIAL
    sc.wait_beam(beam, "first set on trial")
    late = []
    (_, _, outcome), = sc.part([dict(beam=beam, during=late,
                                     before_job=flip(late, QUALITY_LAST_TO_DONE, False))])
    assert outcome.kind == adapt_ctrl.ACCEPTED, outcome.kind
    sc.wait_counter("ACCEPT_COUNT", "accepted with the margin of clock R")
    case.wr(adapt_ctrl.LOOP_MARGIN, 0, "margin 0 again")
    sc.check([beam], "accepted, the next iteration open")

    (_, _, outcome), = sc.part([dict(beam=beam)])
    assert outcome.kind == adapt_ctrl.ON_TRIAL
    sc.wait_beam(beam, "second set on trial")
    early = []
    (_, _, outcome), = sc.part([dict(beam=beam, during=early,
                                     before_job=flip(early, QUALITY_LAST_TO_DONE - 1, True))])
    assert outcome.kind == adapt_ctrl.ROLLED_BACK, outcome.kind
    sc.wait_counter("ROLLBACK_COUNT", "rolled back by the margin written in R-1")
    sc.check([beam], "rolled back")
    sc.finish()


# FORCE between the captures of a two-capture trial

def loop_force_counted(gen):
    name = "loop_force_counted"
    beam = 1
    cfg = gen.loop_config(trial_captures=2, tolerance=0x1000)
    sc = gen.loop_scenario(name, "FORCE accept and FORCE rollback of two-capture trials that "
                           "have counted one capture: each frees the record with its count and "
                           "sums, and the next trial counts its own capture from zero", 1813,
                           cfg, [beam], 90000)
    sc.begin()
    case, c, control = sc.case, sc.c, sc.control
    store = control.stores[c]
    force = regmap.beam_reg(c, regmap.FORCE)

    (_, _, outcome), = sc.part([dict(beam=beam)])
    assert outcome.kind == adapt_ctrl.ON_TRIAL, (name, outcome.kind)
    trial, predecessor = outcome.target, store.predecessor[beam]
    sc.wait_beam(beam, "first set on trial")
    (_, _, outcome), = sc.part([dict(beam=beam)])
    assert outcome.kind == adapt_ctrl.COUNTED, (name, outcome.kind)
    sc.wait_counted(beam, "one capture counted")
    sc.check([beam], "one of two trial captures counted")
    case.wr(force, beam | TRIAL_ON, "FORCE accept between the captures")
    assert control.force(c, beam, True), (name, "FORCE accept refused")
    found = (control.beam_state(c, beam), store.on_trial(beam), control.record_of(c, beam),
             store.map[beam], store.state[predecessor])
    assert found == (adapt_ctrl.IDLE, False, (None, None), trial, adapt_ctrl.SLOT_FREE), \
        (name, found)
    sc.check([beam], "accepted by firmware, record cleared")

    (_, _, outcome), = sc.part([dict(beam=beam)])
    assert outcome.kind == adapt_ctrl.ON_TRIAL, (name, outcome.kind)
    trial = outcome.target
    sc.wait_beam(beam, "second set on trial")
    (_, _, outcome), = sc.part([dict(beam=beam)])
    assert outcome.kind == adapt_ctrl.COUNTED, (name, outcome.kind)
    sc.wait_counted(beam, "one capture counted from zero")
    sc.check([beam], "the new record holds this capture only")
    case.wr(force, beam, "FORCE rollback between the captures")
    assert control.force(c, beam, False), (name, "FORCE rollback refused")
    gen.loop_assert_dropped(name, control, c, beam, trial)
    assert control.record_of(c, beam) == (None, None), (name, "trial record left")
    sc.check([beam], "rolled back by firmware, record cleared")
    case.op(f"wrerr {force:05X} {beam | TRIAL_ON:08X}", "no trial left")
    sc.finish()


# FORCE while the Rollback of an expired trial waits at the store port

def loop_force_held_rollback(gen):
    name = "loop_force_held_rollback"
    beam = 1
    sc = gen.loop_scenario(name, "a trial timer that expires while the beam is never scheduled "
                           "again, its Rollback held at the store port: with no job in flight "
                           "but an op in flight, FORCE accept and FORCE rollback of the beam "
                           "are refused, and the Rollback then executes as the timer's", 1804,
                           gen.loop_config(), [beam], 20000)
    sc.begin()
    case, c, control = sc.case, sc.c, sc.control
    force = regmap.beam_reg(c, regmap.FORCE)
    (win, measurement, outcome), = sc.part([dict(beam=beam)])
    assert outcome.kind == adapt_ctrl.ON_TRIAL, (name, outcome.kind)
    trial = outcome.target
    predecessor = control.stores[c].predecessor[beam]
    sc.wait_beam(beam, "on trial, never scheduled again")
    case.op(f"hold {c} rollback 40", "the store port holds the timer's Rollback")
    case.wr(adapt_ctrl.LOOP_TRIAL_TIMEOUT, 256, "below the clocks the trial has waited")
    case.op(f"waithold {c}")
    case.op(f"wrerr {force:05X} {beam | TRIAL_ON:08X}", "FORCE accept with an op in flight")
    case.op(f"wrerr {force:05X} {beam:08X}", "FORCE rollback with an op in flight")
    case.rd(regmap.beam_reg(c, regmap.TRIAL + 4 * beam), predecessor | TRIAL_ON,
            0x11F, "still on trial")
    case.op(f"holding {c} 1")
    control.trial_timeout(c, beam)
    count = control.counts["TRIAL_TIMEOUT_COUNT"]
    assert count == 1, (name, count, control.beam_state(c, beam))
    gen.loop_assert_dropped(name, control, c, beam, trial)
    assert control.stores[c].map[beam] == predecessor, (name, control.stores[c].map[beam])
    case.op(f"poll {adapt_ctrl.beam_state_address(c, beam):05X} 00000000 00000003",
            "rolled back once the Rollback is released")
    case.op(f"held {c} 1")
    sc.check([beam], "trial rolled back by its timer, not by FORCE")
    case.op(f"wrerr {force:05X} {beam | TRIAL_ON:08X}", "nothing left on trial")
    sc.finish(feed_rest=False)


# The control follows only the REMAP and FORCE writes that the store accepts

def loop_refused_tracking(gen):
    name = "loop_refused_tracking"
    beam = 1
    sc = gen.loop_scenario(name, "REMAP and FORCE writes of an IDLE beam that the store refuses "
                           "(mapped or missing slot, a beam id past the build, an unaligned "
                           "address, no trial) leave the control's generation alone, so the "
                           "beam's next capture is used; after a FORCE rollback the next capture "
                           "is used too", 1806, gen.loop_config(), [beam], 48000)
    sc.begin()
    case, c, control = sc.case, sc.c, sc.control
    remap = regmap.beam_reg(c, regmap.REMAP)
    force = regmap.beam_reg(c, regmap.FORCE)
    spare = gen.loop_spare(0)
    beams = gen.build.beams
    refused = [
        (remap, remap_word(beam, 2), "to a MAPPED slot"),
        (remap, remap_word(beam, 31), "to a slot past the build"),
        (remap, remap_word(beam + beams, spare), "a beam id past the build"),
        (remap + 1, remap_word(beam, spare), "unaligned"),
        (force, beam, "FORCE rollback without a trial"),
        (force, (beam + beams) | TRIAL_ON, "FORCE of a beam id past the build"),
    ]
    for address, word, comment in refused:
        case.op(f"wrerr {address:05X} {word:08X}", comment)
    case.rd(regmap.beam_reg(c, regmap.MAP + 4 * beam), beam, 0xFF1F, "slot and generation kept")
    slot_state(case, c, spare, SLOT_STATE_FREE)
    (win, measurement, outcome), = sc.part([dict(beam=beam)])
    assert outcome.kind == adapt_ctrl.ON_TRIAL, (name, outcome.kind)
    sc.wait_beam(beam, "the capture after the refused writes is used")
    sc.check([beam], "first set on trial")

    case.wr(force, beam, "FORCE rollback, generation 2")
    assert control.force(c, beam, False), (name, "FORCE rollback refused")
    gen.loop_assert_dropped(name, control, c, beam, outcome.target)
    assert control.record_of(c, beam) == (None, None), (name, "trial record left")
    case.op(f"wrerr {force:05X} {beam | TRIAL_ON:08X}", "no trial left")
    sc.check([beam], "rolled back by firmware")
    (win, measurement, outcome), = sc.part([dict(beam=beam)])
    assert outcome.kind == adapt_ctrl.ON_TRIAL, (name, outcome.kind)
    sc.wait_beam(beam, "the capture after the FORCE rollback is used")
    sc.check([beam], "second set on trial")
    sc.readback(outcome.target, "second")
    sc.finish()


# Capture requests that the control declines while an iteration is open or solving

class DecliningScenario(gen_cases.LoopScenario):
    """A loop scenario whose dwells may carry a capture request that the control declines, so
    it takes no capture slot and has no job."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.declined = 0

    def reject(self, win, fault):
        if fault == "declined":
            self.declined += 1
        else:
            super().reject(win, fault)


def loop_request_decline(gen):
    name = "loop_request_decline"
    c = gen.capture_chain(2)
    beam, other, outsider = 1, 2, 4
    spacer = gen_cases.LOOP_SPACER
    cfg = gen.loop_config(captures=2, adapt_enable={(c, beam), (c, other), (c, spacer)})
    sc = DecliningScenario(gen, name, "capture requests while beam 1's iteration is open: one "
                           "of adapting beam 2 is declined at the request and one of beam 4, "
                           "which does not adapt, is served and measured only; while beam 1 "
                           "is SOLVING its own request and beam 2's are declined", 1809, cfg,
                           [beam, other, outsider], 125000, 1)
    sc.begin()
    case, control = sc.case, sc.control
    jobs = sc.part([dict(beam=beam), dict(beam=other, fault="declined"), dict(beam=outsider)])
    assert [o.kind for _, _, o in jobs] == [adapt_ctrl.COLLECTED, adapt_ctrl.NOT_ADAPTED], jobs
    (_, kept, _) = jobs[1]
    case.op(f"poll {adapt.result_reg(1, adapt.RES_STATUS):05X} {adapt.RES_VALID:08X} "
            f"{adapt.RES_VALID:08X}", "beam 4 measured after beam 1's job")
    sc.results(1, kept, "beam 4, measured only")
    gen.slot_status(case, 1, CAPTURE_STATE_COMPLETE, 0, False, "left for firmware")
    case.rd(regmap.CAP_DECLINE_COUNT, 1, comment="beam 2 declined at its request")
    case.wr(regmap.CAP_RELEASE, 2, "firmware releases beam 4's capture")
    sc.check([beam, other, outsider], "iteration of beam 1 open with one capture")

    # beam 1 joins, and its next request comes after its decision, when it is SOLVING
    jobs = sc.part([dict(beam=beam, gap=44000), dict(beam=beam, fault="declined", gap=4000),
                    dict(beam=other, fault="declined")])
    assert [o.kind for _, _, o in jobs] == [adapt_ctrl.ON_TRIAL], jobs
    assert sc.position < 2 * len(sc.x[0]), "every request of the part lies inside the feed"
    sc.wait_beam(beam, "on trial")
    case.rd(regmap.CAP_DECLINE_COUNT, sc.declined, comment="three requests declined")
    case.rd(regmap.CAP_COMPLETE_COUNT, 3, comment="beam 1 twice and beam 4")
    case.rd(regmap.IRQ_STATUS, 1 << regmap.IRQ_CAP_DECLINE, 1 << regmap.IRQ_CAP_DECLINE,
            "CAP_DECLINE set")
    sc.check([beam, other, outsider], "beam 1 on trial, no capture discarded or declined at "
             "dequeue")
    sc.readback(jobs[0][2].target, "trial")
    sc.finish()


# The busy bits of a capture slot that the control's job still holds after the measurement

def loop_solve_busy(gen):
    name = "loop_solve_busy"
    beam = 1
    sc = gen.loop_scenario(name, "the slot of a capture that completes its iteration, read while "
                           "the solver runs: the control's job still holds the slot, so "
                           "CAP_SLOT_STATUS and RES_STATUS both show it busy next to its valid "
                           "results, and both busy bits clear once the job has released it", 1820,
                           gen.loop_config(), [beam], 34000)
    sc.begin()
    case, c = sc.case, sc.c
    (_, measurement, outcome), = sc.part([dict(beam=beam)])
    assert outcome.kind == adapt_ctrl.ON_TRIAL, outcome.kind
    gen.loop_wait_state(case, c, beam, adapt_ctrl.SOLVING, 0, "solving")
    case.rd(regmap.cap_slot_status(0), CAPTURE_STATE_COMPLETE | CAP_SLOT_BUSY, SLOT_STATUS_MASK,
            "complete and held by the job")
    case.rd(adapt.result_reg(0, adapt.RES_STATUS), adapt.RES_VALID | adapt.RES_BUSY,
            adapt.RES_VALID | adapt.RES_BUSY, "valid and busy while the job holds the slot")
    sc.wait_beam(beam, "on trial")
    case.rd(adapt.result_reg(0, adapt.RES_STATUS), adapt.RES_VALID,
            adapt.RES_VALID | adapt.RES_BUSY, "valid and no longer busy")
    sc.results(0, measurement, "the capture that completed the iteration")
    sc.check([beam], "on trial")
    sc.finish()


CASES = {"cfr_pulse_gate": cfr_pulse_gate,
         "commit_streaming": commit_streaming,
         "beam_start_wrap": beam_start_wrap,
         "window_align": window_align,
         "remap_preload": remap_preload,
         "adapt_release_edge": adapt_release_edge,
         "adapt_weight_take": adapt_weight_take,
         "adapt_release_take": adapt_release_take,
         "loop_busy_held_reserve": loop_busy_held_reserve,
         "loop_compile_window_traffic": loop_compile_window_traffic,
         "loop_accept_remap_held": loop_accept_remap_held,
         "loop_trials_timeout_together": loop_trials_timeout_together,
         "loop_off_trial": loop_off_trial,
         "loop_force_counted": loop_force_counted,
         "loop_margin_clock": loop_margin_clock,
         "loop_force_held_rollback": loop_force_held_rollback,
         "loop_refused_tracking": loop_refused_tracking,
         "loop_request_decline": loop_request_decline,
         "loop_solve_busy": loop_solve_busy}


def main():
    return gen_cases.run_cases(__doc__, CASES)


if __name__ == "__main__":
    sys.exit(main())
