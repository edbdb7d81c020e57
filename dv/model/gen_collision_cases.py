#!/usr/bin/env python3
"""Generates the top-level cases of a register write placed on the take clock of a queued
capture: MEASURE cleared, the loop enable cleared or set, a FORCE of the beam on trial, and a
timer that expires on that clock."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import gen_cases  # noqa: E402
import gen_kill_cases as kill  # noqa: E402
from gen_cases import LOOP_SPACER, PLAY_DELAY  # noqa: E402
from lbg_model import adapt, adapt_ctrl, chain, hb, regmap, stimulus  # noqa: E402
from lbg_model.beam import Command  # noqa: E402
from lbg_model.casefile import Case, counter_checks  # noqa: E402
from lbg_model.gmp import identity_lut  # noqa: E402
from lbg_model.params import (CAPTURE_SAMPLES, CAPTURE_STATE_COMPLETE,  # noqa: E402
                              CAPTURE_STATE_IDLE)

# The quality monitor's done pulse R comes 25 clocks after the capture's last beat into it, and
# an idle engine takes the queue head in R+1. A timed write at offset k reaches the adaptation
# window k clocks after the event, so offsets 25, 26 and 27 from the last beat give T-1, T and
# T+1 of the queued capture.
QUALITY_LAST_TO_DONE = 25
TAKE = QUALITY_LAST_TO_DONE + 1

# A chain window request reaches the beam store in S+1 and a FORCE with setup S executes in S+2
# and completes in S+4. The setup of a timed write is k-1 clocks after its event, so the FORCE
# executes in k+1.
FORCE_AFTER_OFFSET = 1

# A FORCE that the store refuses answers with pslverr, which a timed write does not take. So it
# follows a timed write of an adaptation register that changes nothing, answered in the clock
# after its arrival k and complete in k+2. The testbench starts the next setup 3 clocks after
# that, so the FORCE executes in k+7.
AFTER_ANCHOR = 7
TRIAL_ON = 1 << 8

# A timer op decided in x with no op in flight is answered in x+5, and the head can be taken
# from x+6.
TIMER_ANSWER = 5
TIMER_TAKE = 6

# Clocks waited after a timed write, so the timer op has been answered and the head taken
SETTLE = 20

# A timeout below every count that the timer has reached
LOW_TIMEOUT = 256

# The beam that the loop adapts, and one whose captures are measured only
BEAM = 1
MEASURED = 4

SIDES = {-1: "_m1", 0: "", 1: "_p1"}


def clock(side):
    return f"T{side:+d}" if side else "T"


# MEASURE cleared against the take of a queued capture, loop off

def measure_case(gen, side, seed):
    name = f"adapt_measure_take{SIDES[side]}"
    taken = side >= 0
    outcome_text = ("so the queued capture is still taken and measured" if taken else
                    "so the queued capture waits in the queue until MEASURE is set again")
    case = Case(name, gen.build, f"ADAPT_CTRL.MEASURE cleared by a write arriving in "
                f"{clock(side)} of a capture queued behind a measurement, {outcome_text}")
    rng = np.random.default_rng(seed)
    c = 0
    port = 1
    beam = 3
    settle = 256
    delay = PLAY_DELAY + 3
    count = adapt.PROC_MIN
    weight = gen_cases.q14(0.9 * np.exp(0.1j))

    # the second capture completes while the first is measured (about 13,200 clocks)
    starts = [1001, 1001 + settle + CAPTURE_SAMPLES + 200]
    wins = [gen.window(c, beam, start, settle, delay) for start in starts]
    luts = {beam: stimulus.pa_inverse_lut(rng)}
    lags = (30.3, 31.7)
    gains = (0.7 * np.exp(0.4j), 0.65 * np.exp(-0.6j))
    plants = []
    for lag, gain in zip(lags, gains):
        def plant(u, shift, lag=lag, gain=gain):
            return gen.plant_observation(u, lag, shift, gain, 0.07, -58.0, None, rng)
        plants.append(plant)
    gen.adapt_begin(case, c, settle, delay, luts, {(beam, port): weight}, None, count)
    stream = gen.adapt_stream(case, c, name, wins, plants, luts, rng, port)
    measured = [gen.expected_measurement(win, stream, adapt.Settings(count=count, weight=weight))
                for win in wins]
    for m in measured:
        assert not m.edge and not m.alignment.no_peak

    gen.wait_complete(case, wins[0])
    gen.measuring_checks(case, 0, wins[0])
    offset = TAKE + side
    case.op(f"wrat qlast {offset} {adapt.ADAPT_CTRL:05X} 00000000",
            f"MEASURE cleared in {clock(side)} of the queued capture")
    case.op(f"evat quality {QUALITY_LAST_TO_DONE}", "R is 25 clocks after the last beat")
    if taken:
        case.op(f"evat take {TAKE}", "the queued capture is taken in R+1")
    gen.check_results(case, 0, measured[0], "first capture")
    gen.wait_complete(case, wins[1])
    if not taken:
        case.wait(2000)
        case.rd(adapt.result_reg(1, adapt.RES_STATUS), 0, adapt.RES_VALID | adapt.RES_BUSY,
                "not taken")
        case.rd(adapt.ADAPT_STATUS, 0, 1, "engine idle")
        gen.slot_status(case, 1, CAPTURE_STATE_COMPLETE, 0, True, "waits in the queue")
        case.rd(regmap.CAP_QUEUE, 0x32, 0x33, "slot 1 queued at the head")
        case.wr(adapt.ADAPT_CTRL, adapt.ADAPT_CTRL_MEASURE, "measure again")
    gen.check_results(case, 1, measured[1], "queued capture, settings of its take")
    gen.slot_status(case, 1, CAPTURE_STATE_COMPLETE, 0, False, "left for firmware")
    case.rd(adapt.ADAPT_CTRL, int(not taken), comment="MEASURE as last written")
    case.op(f"drain {c}")
    case.rd(regmap.CAP_QUEUE, 0, comment="nothing queued")
    gen.capture_counts(case, 2)
    gen.save(case, {"triggers": [w.t for w in wins], "side": side,
                    "nmse_db": [adapt_ctrl.nmse_db(m.quality.nmse) for m in measured]})


def adapt_measure_take_m1(gen):
    measure_case(gen, -1, 1901)


def adapt_measure_take(gen):
    measure_case(gen, 0, 1902)


def adapt_measure_take_p1(gen):
    measure_case(gen, 1, 1903)


# Loop scenarios whose capture of BEAM waits behind a measured-only capture

def behind_measured(gen, name, description, seed, cfg_fields, total):
    c = gen.capture_chain(2)
    cfg = gen.loop_config(adapt_enable={(c, BEAM), (c, LOOP_SPACER)}, **cfg_fields)
    sc = gen.loop_scenario(name, description, seed, cfg, [BEAM, MEASURED], total)
    sc.begin()
    return sc


def queued_part(sc, during, before_job=None, kill_point=None):
    """A measured-only capture of MEASURED and a capture of BEAM that completes while it is
    measured, so the idle engine would take it in R+1. Returns both outcomes."""
    dwell = dict(beam=BEAM, during=during)
    if before_job is not None:
        dwell["before_job"] = before_job
    if kill_point is not None:
        dwell["kill"] = kill_point
    jobs = sc.part([dict(beam=MEASURED, gap=1000), dwell])
    assert jobs[0][2].kind == adapt_ctrl.NOT_ADAPTED, jobs[0][2].kind
    return jobs


def measured_only(gen, sc, slot, measurement, comment):
    sc.results(slot, measurement, comment)
    gen.slot_status(sc.case, slot, CAPTURE_STATE_COMPLETE, 0, False, "left for firmware")


def firmware_release(gen, case, slot):
    case.wr(regmap.CAP_RELEASE, 1 << slot, "firmware release")
    gen.slot_status(case, slot, CAPTURE_STATE_IDLE, 0, False)


# LOOP_CTRL.ENABLE cleared against the take of a capture that would open an iteration

def loop_off_case(gen, side, seed):
    name = f"loop_off_take{SIDES[side]}"
    if side < 1:
        outcome_text = ("the loop is off when the capture is classified, so it is measured only "
                        "and stays for firmware")
    else:
        outcome_text = ("the capture is classified with the loop on and its Reserve is dropped, "
                        "so it is released without a measurement and nothing is counted")
    sc = behind_measured(gen, name, f"LOOP_CTRL.ENABLE cleared by a write arriving in "
                         f"{clock(side)} of a capture that would open an iteration, queued "
                         f"behind a measured-only capture: {outcome_text}", seed, {}, 30000)
    case, c, control = sc.case, sc.c, sc.control
    during = [kill.timed("qlast", TAKE + side, adapt_ctrl.LOOP_CTRL, 0,
                         f"loop off in {clock(side)}"),
              f"evat quality {QUALITY_LAST_TO_DONE}  # R of the measured-only capture"]
    if side >= 0:
        during.append(f"evat take {TAKE}  # taken in R+1")

    def loop_off(measurement):
        control.config.loop_enable = False

    case.op(f"opsmark {c}")
    if side < 1:
        jobs = queued_part(sc, during, before_job=loop_off)
        assert jobs[1][2].kind == adapt_ctrl.NOT_ADAPTED, jobs[1][2].kind
    else:
        jobs = queued_part(sc, during, kill_point=adapt_ctrl.KILL_OPEN)
        assert jobs[1][2].kind == adapt_ctrl.INTERRUPTED, jobs[1][2].kind
        control.abort()
        control.config.loop_enable = False
    gen.loop_wait_cleanup(case, latches=True)
    kill.ops_seen(case, c, {"reserve": 0, "free": 0})
    measured_only(gen, sc, 0, jobs[0][1], "the measured-only capture")
    if side < 1:
        case.op(f"poll {adapt.result_reg(1, adapt.RES_STATUS):05X} {adapt.RES_VALID:08X} "
                f"{adapt.RES_VALID:08X}", "measured with the loop off")
        measured_only(gen, sc, 1, jobs[1][1], "the queued capture, measured only")
    else:
        kill.no_measurement(gen, case, 1)
    case.rd(adapt_ctrl.LOOP_CTRL, 0, comment="loop off")
    sc.check([BEAM, MEASURED], "nothing opened, nothing counted")
    kill.status(case, control, "no job, iteration, cleanup or latch")
    firmware_release(gen, case, 0)
    if side < 1:
        firmware_release(gen, case, 1)
    sc.finish()


def loop_off_take_m1(gen):
    loop_off_case(gen, -1, 1911)


def loop_off_take(gen):
    loop_off_case(gen, 0, 1912)


def loop_off_take_p1(gen):
    loop_off_case(gen, 1, 1913)


# LOOP_CTRL.ENABLE set against the take of a queued capture

def loop_on_case(gen, side, seed):
    name = f"loop_on_take{SIDES[side]}"
    c = gen.capture_chain(2)
    cfg = gen.loop_config(adapt_enable={(c, BEAM), (c, LOOP_SPACER)}, loop_enable=False)
    if side < 0:
        outcome_text = ("the loop is on in T and T+1, so the capture opens an iteration as a "
                        "loop job: LOOP_STATUS shows it, and an abort during its measurement "
                        "kills it and clears the accumulator")
    else:
        outcome_text = ("the loop is still off in the take clock, so the capture is measured "
                        "only and stays for firmware, although the loop is on from T+1")
    sc = gen.loop_scenario(name, f"LOOP_CTRL.ENABLE set by a write arriving in {clock(side)} of "
                           f"a capture queued behind a measured-only capture: {outcome_text}",
                           seed, cfg, [BEAM, MEASURED], 30000)
    sc.begin(enable=False)
    case, control = sc.case, sc.control
    during = [kill.timed("qlast", TAKE + side, adapt_ctrl.LOOP_CTRL, adapt_ctrl.LOOP_CTRL_ENABLE,
                         f"loop on in {clock(side)}"),
              f"evat quality {QUALITY_LAST_TO_DONE}  # R of the measured-only capture",
              f"evat take {TAKE}  # taken in R+1"]
    if side < 0:
        during += [f"poll {adapt_ctrl.LOOP_STATUS:05X} 00000003 00000003  # job in flight, "
                   "iteration open",
                   kill.loop_ctrl_line(adapt_ctrl.LOOP_CTRL_ENABLE | adapt_ctrl.LOOP_CTRL_ABORT,
                                       "abort during the measurement")]

        def loop_on(measurement):
            control.config.loop_enable = True

        jobs = queued_part(sc, during, before_job=loop_on,
                           kill_point=adapt_ctrl.KILL_MEASUREMENT)
        assert jobs[1][2].kind == adapt_ctrl.INTERRUPTED, jobs[1][2].kind
        control.abort()
        gen.loop_wait_cleanup(case, latches=True)
        measured_only(gen, sc, 0, jobs[0][1], "the measured-only capture")
        kill.released(gen, sc, 1, jobs[1][1], "the aborted measurement completes")
        sc.check([BEAM, MEASURED], "nothing used, spare freed")
        kill.status(case, control, "no job, iteration, cleanup or latch")
        case.rd(adapt.ACCUM_STATUS, 0, 0x3F, "accumulator cleared by the abort")
        firmware_release(gen, case, 0)
    else:
        jobs = queued_part(sc, during)
        assert jobs[1][2].kind == adapt_ctrl.NOT_ADAPTED, jobs[1][2].kind
        control.config.loop_enable = True
        case.op(f"poll {adapt.result_reg(1, adapt.RES_STATUS):05X} {adapt.RES_VALID:08X} "
                f"{adapt.RES_VALID:08X}", "measured with the loop off in the take clock")
        measured_only(gen, sc, 0, jobs[0][1], "the measured-only capture")
        measured_only(gen, sc, 1, jobs[1][1], "the queued capture, measured only")
        case.rd(adapt_ctrl.LOOP_CTRL, adapt_ctrl.LOOP_CTRL_ENABLE, comment="loop on")
        sc.check([BEAM, MEASURED], "nothing opened, nothing counted")
        kill.status(case, control, "no job, iteration, cleanup or latch")
        firmware_release(gen, case, 0)
        firmware_release(gen, case, 1)
    sc.finish()


def loop_on_take_m1(gen):
    loop_on_case(gen, -1, 1915)


def loop_on_take(gen):
    loop_on_case(gen, 0, 1914)


# FORCE of a beam on trial executed in the take clock of its trial capture

def force_take_case(gen, accept, seed):
    name = "loop_force_take" + ("" if accept else "_rollback")
    kind = "accept" if accept else "rollback"
    sc = behind_measured(gen, name, f"FORCE {kind} of a beam on trial executed in the take clock "
                         "T of its trial capture, queued behind a measured-only capture: the "
                         "control classifies the capture as a trial capture before it follows "
                         "the FORCE, so the capture is measured and discarded at its decision",
                         seed, {}, 48000)
    case, c, control = sc.case, sc.c, sc.control
    store = control.stores[c]
    spare = gen.loop_spare(0)
    slot_before = store.map[BEAM]
    (_, _, outcome), = sc.part([dict(beam=BEAM)])
    assert outcome.kind == adapt_ctrl.ON_TRIAL and outcome.target == spare, outcome.kind
    sc.wait_beam(BEAM, "on trial")
    sc.check([BEAM], "on trial")

    force = regmap.beam_reg(c, regmap.FORCE)
    word = BEAM | (TRIAL_ON if accept else 0)
    during = [kill.timed("qlast", TAKE - FORCE_AFTER_OFFSET, force, word,
                         f"FORCE {kind} executed in T"),
              kill.force_clocks(c, force, TAKE),
              f"evat quality {QUALITY_LAST_TO_DONE}  # R of the measured-only capture",
              f"evat take {TAKE}  # the trial capture taken in R+1"]

    def forced(measurement):
        control.force_at_take(c, BEAM, accept)

    case.op(f"opsmark {c}")
    jobs = queued_part(sc, during, before_job=forced)
    assert jobs[1][2].kind == adapt_ctrl.STALE_AT_DECISION, jobs[1][2].kind
    assert store.map[BEAM] == (spare if accept else slot_before)
    sc.wait_counter("DISCARD_COUNT", "discarded at its decision")
    gen.loop_wait_cleanup(case)
    kill.ops_seen(case, c, {"accept": 0, "rollback": 0, "reserve": 0, "free": 0})
    measured_only(gen, sc, 0, jobs[0][1], "the measured-only capture")
    kill.released(gen, sc, 1, jobs[1][1], "the trial capture, measured and discarded")
    sc.check([BEAM, MEASURED], f"IDLE after the FORCE {kind}, the trial capture discarded")
    kill.status(case, control, "no job, iteration, cleanup or latch")
    firmware_release(gen, case, 0)
    sc.finish()


def loop_force_take(gen):
    force_take_case(gen, True, 1921)


def loop_force_take_rollback(gen):
    force_take_case(gen, False, 1922)


def force_beside_take_case(gen, side, seed):
    name = f"loop_force_take{SIDES[side]}"
    if side < 0:
        outcome_text = ("the control follows it in T, so the capture is classified against the "
                        "accepted set and opens the beam's next iteration, which goes on trial")
    else:
        outcome_text = ("the FORCE is refused because adapt_store_job_idle is low from T+1, and "
                        "the trial capture is judged")
    sc = behind_measured(gen, name, f"FORCE accept of a beam on trial executed in {clock(side)} "
                         "of its trial capture, queued behind a measured-only capture: "
                         f"{outcome_text}", seed, dict(tolerance=0x1000), 48000)
    case, c, control = sc.case, sc.c, sc.control
    spare = gen.loop_spare(0)
    (_, _, outcome), = sc.part([dict(beam=BEAM)])
    assert outcome.kind == adapt_ctrl.ON_TRIAL and outcome.target == spare, outcome.kind
    sc.wait_beam(BEAM, "on trial")
    sc.check([BEAM], "on trial")

    force = regmap.beam_reg(c, regmap.FORCE)
    word = BEAM | TRIAL_ON
    if side < 0:
        during = [kill.timed("qlast", TAKE + side - FORCE_AFTER_OFFSET, force, word,
                             "FORCE accept executed in T-1")]
    else:
        margin = adapt_ctrl.q88(control.config.margin)
        during = [kill.timed("qlast", TAKE + side - AFTER_ANCHOR, adapt_ctrl.LOOP_MARGIN, margin,
                             "the margin it holds, to place the FORCE after it"),
                  f"wrerr {force:05X} {word:08X}  # FORCE accept executed in T+1, refused"]
    during += [kill.force_clocks(c, force, TAKE + side),
               f"evat quality {QUALITY_LAST_TO_DONE}  # R of the measured-only capture",
               f"evat take {TAKE}  # the trial capture taken in R+1"]

    def forced(measurement):
        assert control.force(c, BEAM, True)

    case.op(f"opsmark {c}")
    if side < 0:
        jobs = queued_part(sc, during, before_job=forced)
        assert jobs[1][2].kind == adapt_ctrl.ON_TRIAL and jobs[1][2].opened, jobs[1][2].kind
        sc.wait_beam(BEAM, "the next set on trial")
        kill.ops_seen(case, c, {"accept": 0, "rollback": 0, "reserve": 1, "maptrial": 1})
        sc.readback(jobs[1][2].target, "trial")
    else:
        jobs = queued_part(sc, during)
        assert jobs[1][2].judged, jobs[1][2].kind
        sc.wait_counter("ACCEPT_COUNT" if jobs[1][2].accepted else "ROLLBACK_COUNT",
                        "judged by its trial capture")
        sc.wait_beam(BEAM, "after the judgment")
        judged = {"accept": int(jobs[1][2].accepted), "rollback": int(not jobs[1][2].accepted)}
        kill.ops_seen(case, c, judged)
    case.op(f"poll {adapt_ctrl.LOOP_STATUS:05X} {control.loop_status():08X} "
            f"{adapt_ctrl.LOOP_STATUS_MASK:08X}", "no job, and the iteration an acceptance opens")
    measured_only(gen, sc, 0, jobs[0][1], "the measured-only capture")
    kill.released(gen, sc, 1, jobs[1][1], "the trial capture")
    sc.check([BEAM, MEASURED], "after the FORCE and the trial capture")
    firmware_release(gen, case, 0)
    sc.meta["outcome"] = jobs[1][2].kind
    sc.finish()


def loop_force_take_m1(gen):
    force_beside_take_case(gen, -1, 1923)


def loop_force_take_p1(gen):
    force_beside_take_case(gen, 1, 1924)


# A timer that expires in the clock in which the idle engine would take the queue head

def loop_iter_timeout_take(gen):
    name = "loop_iter_timeout_take"
    sc = behind_measured(gen, name, "iteration timer expiring in the clock T in which the engine "
                         "would take a capture of the beam from the queue head: the Free is "
                         "handled first, the capture is taken once it is answered and opens a "
                         "new iteration in the freed spare", 1931, dict(captures=2), 48000)
    case, c, control = sc.case, sc.c, sc.control
    spare = gen.loop_spare(0)
    (_, first, outcome), = sc.part([dict(beam=BEAM)])
    assert outcome.kind == adapt_ctrl.COLLECTED and outcome.target == spare, outcome.kind
    case.op(f"poll {adapt_ctrl.LOOP_STATUS:05X} {control.loop_status():08X} "
            f"{adapt_ctrl.LOOP_STATUS_MASK:08X}", "iteration open with one capture, no job")
    sc.check([BEAM], "iteration open")

    # the write arrives in R, so the timer, far past the new value, expires in R+1
    during = [kill.timed("qlast", QUALITY_LAST_TO_DONE, adapt_ctrl.LOOP_ITER_TIMEOUT,
                         LOW_TIMEOUT, "below the count, arriving in T-1"),
              f"evat quality {QUALITY_LAST_TO_DONE}  # R of the measured-only capture",
              f"wait {SETTLE}",
              f"evat answer {TAKE + TIMER_ANSWER}  # the timer's Free answered in T+5",
              f"evat take {TAKE + TIMER_TAKE}  # the head taken in T+6",
              f"wr {adapt_ctrl.LOOP_ITER_TIMEOUT:05X} {adapt_ctrl.TIMEOUT_RESET:08X}  "
              "# before the new iteration's job ends"]

    def expired(measurement):
        control.iteration_timeout()

    case.op(f"opsmark {c}")
    jobs = queued_part(sc, during, before_job=expired)
    assert jobs[1][2].kind == adapt_ctrl.COLLECTED and jobs[1][2].target == spare, jobs[1][2]
    sc.wait_counter("ITER_TIMEOUT_COUNT", "the iteration dropped by its timer")
    case.op(f"poll {adapt_ctrl.LOOP_STATUS:05X} {control.loop_status():08X} "
            f"{adapt_ctrl.LOOP_STATUS_MASK:08X}", "new iteration open with one capture")
    kill.ops_seen(case, c, {"free": 1, "reserve": 1})
    measured_only(gen, sc, 0, jobs[0][1], "the measured-only capture")
    kill.released(gen, sc, 1, jobs[1][1], "the capture of the new iteration")
    sc.check([BEAM, MEASURED], "the new iteration open in the freed spare")
    firmware_release(gen, case, 0)
    sc.finish()


def loop_trial_timeout_take(gen):
    name = "loop_trial_timeout_take"
    sc = behind_measured(gen, name, "trial timer expiring in the clock T in which the engine "
                         "would take a trial capture of the beam from the queue head: the "
                         "Rollback is handled first, and the capture, taken once it is answered, "
                         "is discarded for its generation", 1932, {}, 48000)
    case, c, control = sc.case, sc.c, sc.control
    spare = gen.loop_spare(0)
    (_, _, outcome), = sc.part([dict(beam=BEAM)])
    assert outcome.kind == adapt_ctrl.ON_TRIAL and outcome.target == spare, outcome.kind
    sc.wait_beam(BEAM, "on trial")
    sc.check([BEAM], "on trial")

    during = [kill.timed("qlast", QUALITY_LAST_TO_DONE, adapt_ctrl.LOOP_TRIAL_TIMEOUT,
                         LOW_TIMEOUT, "below the count, arriving in T-1"),
              f"evat quality {QUALITY_LAST_TO_DONE}  # R of the measured-only capture",
              f"wait {SETTLE}",
              f"evat answer {TAKE + TIMER_ANSWER}  # the timer's Rollback answered in T+5",
              f"evat take {TAKE + TIMER_TAKE}  # the head taken in T+6",
              f"wr {adapt_ctrl.LOOP_TRIAL_TIMEOUT:05X} {adapt_ctrl.TIMEOUT_RESET:08X}"]

    def expired(measurement):
        control.trial_timeout(c, BEAM)

    case.op(f"opsmark {c}")
    jobs = queued_part(sc, during, before_job=expired)
    assert jobs[1][2].kind == adapt_ctrl.STALE, jobs[1][2].kind
    sc.wait_counter("DISCARD_COUNT", "the trial capture discarded")
    gen.loop_wait_cleanup(case)
    kill.ops_seen(case, c, {"rollback": 1, "accept": 0, "reserve": 0})
    measured_only(gen, sc, 0, jobs[0][1], "the measured-only capture")
    kill.no_measurement(gen, case, 1)
    sc.check([BEAM, MEASURED], "rolled back by its timer, the trial capture discarded")
    kill.status(case, control, "no job, iteration, cleanup or latch")
    firmware_release(gen, case, 0)
    sc.finish()


# CFR thresholds committed while samples flow

# The testbench has no timed write against the transmit stream, so we place the COMMIT by
# waitin K and a SAMPLE_LO read just before it. The read's setup S is 2 or 3 clocks after the
# acceptance clock a of input beat K-1 (the testbench sees the acceptance on the falling edge
# after it and starts the transfer on that edge or the next). A beat accepted in a' reaches the
# actuator input in a'+89 and its second sample in a'+90, so the read returns sample 2K-88 or
# 2K-87, which the case checks. The COMMIT's setup follows 4 clocks after the read's, it
# completes in S+6 and the active copies change at the end of that clock. Stage 0 takes its
# threshold when a beat enters lbg_cfr, 78 clocks before the actuator input, so its first
# sample with the new threshold is the sample read plus 84, and stage 1, 39 clocks behind,
# switches 39 samples earlier.
COMMIT_INPUTS = 1000
READ_SAMPLE = 2 * COMMIT_INPUTS - 88
READ_TO_FIRST_NEW = 84
FIRST_NEW = (READ_SAMPLE + READ_TO_FIRST_NEW, READ_SAMPLE + READ_TO_FIRST_NEW + 1)
STAGE_LATENCY = 39
STAGE_DELAY = 67
TEST_LAG = 3
PROBE_MARGIN = 2
CFR_OLD = (0x7FFF, 12000)
CFR_NEW = (12000, 0x7FFF)


def thresholds(first_new, count, stage_offset=STAGE_LATENCY):
    """Per stage input beat, the old threshold before the commit's first new beat and the new
    one from it on."""
    beats = np.arange(count)
    return tuple(np.where(beats < first_new - shift, old, new)
                 for shift, old, new in ((0, CFR_OLD[0], CFR_NEW[0]),
                                         (stage_offset, CFR_OLD[1], CFR_NEW[1])))


def cfr_threshold_commit(gen):
    name = "cfr_threshold_commit"
    case = Case(name, gen.build, "CFR thresholds committed while samples flow, stage 0 from "
                "0x7FFF to 12000 and stage 1 from 12000 to 0x7FFF: isolated peaks two samples "
                "either side of the first new sample of each stage are cut or kept by the "
                "threshold of their test beat")
    if gen.build.lanes != 1:
        raise ValueError(f"{name} is written for the small build, one lane")
    rng = np.random.default_rng(1941)
    count = 1600
    pulse = stimulus.cfr_pulse(gen_cases.CFR_OCCUPIED_EDGE)
    coeffs = gen.hb_coeffs

    # isolated bumps over low noise, each placed so that its group (DPD sample) lands where
    # a probe is wanted; the stage 1 probes enter stage 0 STAGE_DELAY samples earlier
    lo, hi = FIRST_NEW
    wanted = [600, 1100, lo - STAGE_LATENCY - TEST_LAG - PROBE_MARGIN - STAGE_DELAY,
              hi - STAGE_LATENCY - TEST_LAG + PROBE_MARGIN - STAGE_DELAY,
              lo - TEST_LAG - PROBE_MARGIN, hi - TEST_LAG + PROBE_MARGIN, 2600, 2900]
    x = rng.normal(scale=200.0, size=count) + 1j * rng.normal(scale=200.0, size=count)
    times = np.arange(count)
    peaks = []
    def bump(centre, scale=20000.0, phase=0.0):
        return scale * np.exp(1j * phase) * np.exp(-0.5 * ((times - centre) / 1.2) ** 2)

    probe = bump(400)
    h_i, h_q = hb.interpolate(np.round(probe.real).astype(np.int64),
                              np.round(probe.imag).astype(np.int64), coeffs)
    hb_delay = int(np.argmax(np.abs(np.array(h_i) + 1j * np.array(h_q)))) - 2 * 400
    for k, group in enumerate(wanted):
        centre = (group - hb_delay) / 2
        x += bump(centre, phase=0.7 + 1.3 * k)
        peaks.append(float(centre))
    x_i = np.clip(np.round(x.real), -32767, 32767).astype(np.int64)
    x_q = np.clip(np.round(x.imag), -32767, 32767).astype(np.int64)

    commands = [Command(1, 0)]
    luts = {0: identity_lut()}

    def run(first_new, stage_offset=STAGE_LATENCY):
        return chain.run(x_i, x_q, gen.config(pulse=pulse, cfr_enable=(True, True),
                                              cfr_threshold=thresholds(first_new, 2 * count,
                                                                       stage_offset),
                                              luts=luts, commands=commands))

    # both first new samples that the read allows give the same output, and a first new sample
    # a few samples either side, or a stage 1 that switches with stage 0, gives another
    result = run(lo)
    other = run(hi)
    assert np.array_equal(other.y[0], result.y[0]) and np.array_equal(other.y[1], result.y[1])

    def differs(first_new, offset=STAGE_LATENCY):
        other = run(first_new, offset)
        return not (np.array_equal(other.y[0], result.y[0])
                    and np.array_equal(other.y[1], result.y[1]))

    earlier = next(k for k in range(1, 20) if differs(lo - k))
    later = next(k for k in range(1, 20) if differs(hi + k))
    assert earlier <= 2 * PROBE_MARGIN and later <= 2 * PROBE_MARGIN, (earlier, later)
    assert differs(lo, 0) and differs(lo, STAGE_LATENCY - 2 * PROBE_MARGIN)
    assert differs(lo, STAGE_LATENCY + 2 * PROBE_MARGIN)
    stage_peaks = [sorted(int(centre) for _, centre, _, _, _ in p) for p in result.cfr_peaks]
    assert len(stage_peaks[0]) >= 2 and len(stage_peaks[1]) >= 3, stage_peaks

    c = 0
    case.load_lut(c, 0, identity_lut())
    case.load_pulse(c, pulse)
    case.wr(regmap.chain_reg(c, regmap.CFR_THRESH0), CFR_OLD[0])
    case.wr(regmap.chain_reg(c, regmap.CFR_THRESH1), CFR_OLD[1])
    case.wr(regmap.chain_reg(c, regmap.CFR_CTRL), 3)
    gen_cases.enable_and_commit(case, [c])
    case.beams(c, "commit", commands)
    case.wait(gen_cases.PRELOAD_WAIT)
    case.wr(regmap.chain_reg(c, regmap.CFR_THRESH0), CFR_NEW[0], "shadow only")
    case.wr(regmap.chain_reg(c, regmap.CFR_THRESH1), CFR_NEW[1], "shadow only")
    case.rd(regmap.chain_reg(c, regmap.CFR_THRESH0), CFR_NEW[0], comment="the shadow")
    case.expect(c, "commit", chain.dac_beats(*result.y, gen.build.lanes))
    case.tx(c, "commit", x_i, x_q)
    case.op(f"waitin {c} {COMMIT_INPUTS}")
    case.rd(regmap.chain_reg(c, regmap.SAMPLE_LO), READ_SAMPLE, 0xFFFFFFFE,
            f"sample {READ_SAMPLE} or {READ_SAMPLE + 1} at the actuator input")
    case.wr(regmap.COMMIT, 1 << c, f"new thresholds from stage 0 sample {lo} or {hi}")
    case.op(f"drain {c}")
    counter_checks(case, c, result)
    gen.save(case, {"first_new": list(FIRST_NEW), "bumps": peaks, "peaks": stage_peaks,
                    "resolution": [earlier, later]})


CASES = {"adapt_measure_take_m1": adapt_measure_take_m1,
         "adapt_measure_take": adapt_measure_take,
         "adapt_measure_take_p1": adapt_measure_take_p1,
         "loop_off_take_m1": loop_off_take_m1,
         "loop_off_take": loop_off_take,
         "loop_off_take_p1": loop_off_take_p1,
         "loop_on_take_m1": loop_on_take_m1,
         "loop_on_take": loop_on_take,
         "loop_force_take": loop_force_take,
         "loop_force_take_rollback": loop_force_take_rollback,
         "loop_force_take_m1": loop_force_take_m1,
         "loop_force_take_p1": loop_force_take_p1,
         "loop_iter_timeout_take": loop_iter_timeout_take,
         "loop_trial_timeout_take": loop_trial_timeout_take,
         "cfr_threshold_commit": cfr_threshold_commit}


def main():
    return gen_cases.run_cases(__doc__, CASES)


if __name__ == "__main__":
    sys.exit(main())
