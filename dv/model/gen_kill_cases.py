#!/usr/bin/env python3
"""Generates the top-level cases of an abort, a loop disable or a chain disable that meets a
control op before or after its hand-over to the store port, the clock of a trial decision, or a
beat that waits at the accumulator."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import gen_cases  # noqa: E402
from gen_cases import enable_and_commit  # noqa: E402
from lbg_model import accum, adapt, adapt_ctrl, capture, fixed, job_timing, regmap  # noqa: E402
from lbg_model.params import CAPTURE_STATE_IDLE  # noqa: E402

# Clocks the store port holds an op, many more than a kill's write and a read after it, and
# well under the 64 clocks that the bound checkers give an expired timer or a cleanup
HOLD_CLOCKS = 40

# Kill timing from the adaptation control section. A write whose setup cycle is K-1 clocks
# after an event reaches the adaptation window K clocks after it (Q), so the kill of an abort
# or a loop disable starts in Y = Q+1, and a CHAIN_ENABLE write completes in W = K+1 clocks
# after it, so the kill of a chain disable starts in Y = W+1.
#
# The next take follows the release of a job's capture by one clock (T = E+2), and the
# Reserve of a capture that opens an iteration is decided in T+1 and handed over in T+2, so an
# abort that arrives in T+1 drops it.
OPEN_AFTER_RELEASE = 2
# A trial decision in R' = R+2 sends Accept, which is answered in R'+5 = R+7. The Reserve behind
# it is decided in that answer clock, as the Free after a refused MapTrial is decided in the
# MapTrial's answer clock, and handed over in R+8, so a disable that completes in R+7 drops it.
# A kill from R+7 on would meet the Accept's answer instead.
REOPEN_AFTER_QUALITY = 6
ACCEPT_ANSWER_AFTER_QUALITY = 7
# A compile started in s is done in d = s + 5,146 (w = 5), where MapTrial is decided and then
# handed over in d+1, so a loop disable that arrives in d drops it.
COMPILE_CLOCKS = 5146
# A used capture decides in R' = R_a + 2, where a low-power drop decides its Free, handed over
# in R'+1, so an abort that arrives in R' drops it.
DROP_AFTER_ACCUM = 2
# The trial decision of a trial capture is in R' = R+2, and a kill written there drops the
# Accept or Rollback, which would be handed over in R'+1. The quality monitor's done pulse R
# comes 25 clocks after the capture's last beat into it, so a kill written in R'-1 is placed
# against that beat and starts in R', where the capture is not judged.
DECISION_AFTER_QUALITY = 2
QUALITY_LAST_TO_DONE = 25
# A control op decided in x is handed over in x+1 and reaches the store in x+3 when no other
# request holds the port, never sooner. The cleanup of an abort or a loop disable that arrives
# in Q decides its ops from Q+1, so they reach the store from Q+4, while an op that the job
# decided in Q and that escaped the kill would reach it in Q+3.
OP_ARRIVAL = 3
# A FORCE whose setup cycle is S reaches the beam store of an enabled chain in S+1, executes in
# S+2 and completes in S+4 (register section)
FORCE_ARRIVAL = 1
FORCE_COMPLETION = 2

# The accumulator takes the first history beat of a capture in D+27 and processed sample i in
# D + 216 + 27i (adaptation control section), so sample i is taken 189 + 27i clocks after the
# first beat. The kill starts 14 clocks after the take of the middle sample, where ready is
# low and the next beat waits on the port.
HISTORY_TO_SAMPLE = job_timing.HISTORY_BEATS * job_timing.ACCUM_SAMPLE_CLOCKS
KILL_SAMPLE = adapt.PROC_MIN // 2
KILL_AFTER_TAKE = 14
# Clocks the chain stays disabled, as the engine sees its enable
DISABLE_CLOCKS = 30
# A cleanup op decided in x reaches the store in x+3, and the Free of the iteration that a
# killed measurement belongs to is decided in Y+1
FREE_AFTER_KILL = 1 + OP_ARRIVAL

BEAM = 1
OTHER = 2
ABORT = adapt_ctrl.LOOP_CTRL_ENABLE | adapt_ctrl.LOOP_CTRL_ABORT
LATCH = 1 << adapt_ctrl.LOOP_STATUS_LATCH_SHIFT


def loop_ctrl_line(value, comment):
    return f"wr {adapt_ctrl.LOOP_CTRL:05X} {value:08X}  # {comment}"


def timed(event, offset, address, value, comment):
    return f"wrat {event} {offset} {address:05X} {value:08X}  # {comment}"


def force_clocks(c, force, executes):
    """The check that a FORCE that executes in the given clock after the timed pulse reached the
    store one clock before and completed two clocks after it."""
    return (f"winat {c} {force:05X} {executes - FORCE_ARRIVAL} {executes + FORCE_COMPLETION}"
            "  # FORCE at the store in S+1, executed in S+2, complete in S+4")


def hold(case, c, op, comment):
    case.op(f"hold {c} {op} {HOLD_CLOCKS}", comment)


def held_kill(c, write):
    """Waits until the store port holds the op, kills and checks that the hold still lasts."""
    return [f"waithold {c}", write, f"holding {c} 1"]


def ops_seen(case, c, counts):
    for op, count in counts.items():
        case.op(f"opsseen {c} {op} {count}", f"{op} requests at the store since the mark")


def cleanup_ops_after(case, c, op, offset, comment):
    """Every op of that kind since the mark came from the cleanup of a kill that arrived offset
    clocks after the timed write's event."""
    case.op(f"opsafter {c} {op} {offset + 1 + OP_ARRIVAL}", comment)


def status(case, control, comment, **fields):
    case.rd(adapt_ctrl.LOOP_STATUS, control.loop_status(**fields), adapt_ctrl.LOOP_STATUS_MASK,
            comment)


def no_measurement(gen, case, slot):
    case.rd(adapt.result_reg(slot, adapt.RES_STATUS), 0, adapt.RES_VALID,
            "released without a measurement")
    gen.slot_status(case, slot, CAPTURE_STATE_IDLE, 0, False, "released by the control")


def released(gen, sc, slot, measurement, comment):
    sc.results(slot, measurement, comment)
    gen.slot_status(sc.case, slot, CAPTURE_STATE_IDLE, 0, False, "released by the control")


def assert_cleaned(sc, beams):
    """The model's cleanup has cleared the reference valid bits and the trial records of the
    chain, which is what an abort or a disable leaves when it has no iteration or trial to
    drop."""
    control, c = sc.control, sc.c
    for beam in beams:
        assert control.valid_bits(c, beam) == 0, (sc.name, beam, control.valid_bits(c, beam))
    assert control.records[c] == [None] * len(control.records[c]), (sc.name, control.records[c])


def next_iteration(sc, label, beams=(BEAM,)):
    """A capture of the beam opens an iteration that goes on trial."""
    (win, measurement, outcome), = sc.part([dict(beam=BEAM)])
    assert outcome.kind == adapt_ctrl.ON_TRIAL, (sc.name, outcome.kind)
    sc.wait_beam(BEAM, "the next iteration goes on trial")
    sc.results(0, measurement, "the capture of the next iteration")
    sc.check(list(beams), "on trial after the kill")
    sc.readback(outcome.target, label)
    return outcome


def after_disable(gen, sc, seed, cfg, beams=(BEAM,)):
    """The scenario that goes on once the chain is enabled again, from sample 0."""
    enable_and_commit(sc.case, [sc.c])
    after = gen.loop_scenario(f"{sc.name}_after", "", seed, cfg, list(beams), 20000, after=sc)
    after.begin()
    return after


def first_trial(sc, beam, spare):
    (win, measurement, outcome), = sc.part([dict(beam=beam)])
    found = (outcome.kind, outcome.target)
    assert found == (adapt_ctrl.ON_TRIAL, spare), (sc.name, found)
    sc.wait_beam(beam, "on trial")
    return outcome


# Ops cut off before their hand-over

def loop_kill_open_abort(gen):
    name = "loop_kill_open_abort"
    cfg = gen.loop_config(trial_captures=2)
    sc = gen.loop_scenario(name, "abort that arrives the clock after the take of a capture that "
                           "opens an iteration, queued behind the counted trial capture of "
                           "another beam, so its Reserve is dropped and it is released without "
                           "a measurement, the other trial is rolled back by the cleanup, then "
                           "the next iteration goes on trial", 1460, cfg, [BEAM, OTHER], 48000)
    sc.begin()
    case, c, control = sc.case, sc.c, sc.control
    spare = gen.loop_spare(0)
    first_trial(sc, OTHER, spare)
    case.op(f"opsmark {c}")
    kill = [timed("release", OPEN_AFTER_RELEASE, adapt_ctrl.LOOP_CTRL, ABORT,
                  "abort the clock after the take"),
            "evat take 1  # the capture was taken the clock after the release"]
    jobs = sc.part([dict(beam=OTHER, gap=1000),
                    dict(beam=BEAM, kill=adapt_ctrl.KILL_OPEN, during=kill)])
    kinds = [o.kind for _, _, o in jobs]
    assert kinds == [adapt_ctrl.COUNTED, adapt_ctrl.INTERRUPTED], (name, kinds)
    assert control.iteration is None, (name, "the dropped Reserve opened an iteration")
    control.abort()
    gen.loop_assert_dropped(name, control, c, OTHER, spare)
    assert control.stores[c].map[OTHER] == OTHER, (name, control.stores[c].map[OTHER])
    assert_cleaned(sc, (BEAM, OTHER))
    gen.loop_wait_cleanup(case, latches=True)
    ops_seen(case, c, {"reserve": 0, "rollback": 1})
    case.rd(adapt_ctrl.LOOP_CTRL, adapt_ctrl.LOOP_CTRL_ENABLE, comment="abort reads 0")
    released(gen, sc, 0, jobs[0][1], "the counted trial capture")
    no_measurement(gen, case, 1)
    sc.check([BEAM, OTHER], "Reserve dropped, the other trial rolled back, nothing counted")
    status(case, control, "no job, iteration, cleanup or latch")
    next_iteration(sc, "after_kill", (BEAM, OTHER))
    sc.finish()


def loop_kill_reopen_disable(gen):
    name = "loop_kill_reopen_disable"
    cfg = gen.loop_config(tolerance=0x1000)
    sc = gen.loop_scenario(name, "chain disable that starts in the clock the Reserve after an "
                           "accepted trial would be handed over, so the trial stays accepted "
                           "with no iteration open, then after the enable the next iteration "
                           "goes on trial", 1461, cfg, [BEAM], 34000)
    sc.begin()
    case, c, control = sc.case, sc.c, sc.control
    store = control.stores[c]
    spare = gen.loop_spare(0)
    first_trial(sc, BEAM, spare)
    case.op(f"opsmark {c}")
    kill = [timed("quality", REOPEN_AFTER_QUALITY, regmap.CHAIN_ENABLE, 0,
                  "disable as the Reserve would be handed over"),
            f"evat answer {ACCEPT_ANSWER_AFTER_QUALITY}  # Accept answered in R+7"]
    (win, measurement, outcome), = sc.part([dict(beam=BEAM, kill=adapt_ctrl.KILL_REOPEN,
                                                 during=kill)])
    found = (outcome.kind, outcome.opened)
    assert found == (adapt_ctrl.ACCEPTED, False), (name, found)
    control.disable(c)
    assert control.beam_state(c, BEAM) == adapt_ctrl.IDLE, (name, control.beam_state(c, BEAM))
    assert control.iteration is None, (name, "iteration open")
    assert_cleaned(sc, (BEAM,))
    sc.finish(feed_rest=False, save=False)
    gen.loop_wait_cleanup(case, latches=True)
    ops_seen(case, c, {"accept": 1, "reserve": 0, "free": 0})
    found = (store.map[BEAM], store.state[BEAM])
    assert found == (spare, adapt_ctrl.SLOT_FREE), (name, found)
    released(gen, sc, 0, measurement, "the accepted trial capture")
    sc.check([BEAM], "accepted, the Reserve dropped, the predecessor FREE")
    status(case, control, "no job, iteration or latch")
    after = after_disable(gen, sc, 1462, cfg)
    outcome = next_iteration(after, "after_kill")
    assert outcome.target == BEAM and outcome.source == spare
    after.finish()


def loop_kill_maptrial_loop_off(gen):
    name = "loop_kill_maptrial_loop_off"
    cfg = gen.loop_config()
    spare = gen.loop_spare(0)
    sc = gen.loop_scenario(name, "loop disable that arrives in the compiler's done clock, so the "
                           "MapTrial is dropped and the cleanup frees the TARGET slot with the "
                           "compiled words, then the next iteration goes on trial", 1463, cfg,
                           [BEAM], 34000)
    sc.begin()
    case, c, control = sc.case, sc.c, sc.control
    store = control.stores[c]
    map_before = store.map_word(BEAM)
    case.op(f"opsmark {c}")
    kill = [timed("compile", COMPILE_CLOCKS, adapt_ctrl.LOOP_CTRL, 0,
                  "loop off in the compiler's done clock"),
            f"evat compiledone {COMPILE_CLOCKS}  # the compile's length"]
    (win, measurement, outcome), = sc.part([dict(beam=BEAM, kill=adapt_ctrl.KILL_MAP_TRIAL,
                                                 during=kill)])
    found = (outcome.kind, outcome.target, outcome.saturated)
    assert found == (adapt_ctrl.INTERRUPTED, spare, 0), (name, found)
    assert store.state[spare] == adapt_ctrl.SLOT_TARGET, (name, store.state[spare])
    control.abort()
    gen.loop_assert_dropped(name, control, c, BEAM, spare)
    gen.loop_wait_cleanup(case, latches=True)
    ops_seen(case, c, {"reserve": 1, "maptrial": 0, "free": 1})
    assert store.map_word(BEAM) == map_before, (name, store.map_word(BEAM))
    released(gen, sc, 0, measurement, "the capture of the killed iteration")
    sc.check([BEAM], "MapTrial dropped, TARGET freed, beam IDLE on its set, nothing committed")
    status(case, control, "no job, iteration, cleanup or latch")
    sc.readback(spare, "compiled_unmapped")
    case.wr(adapt_ctrl.LOOP_CTRL, adapt_ctrl.LOOP_CTRL_ENABLE, "loop on again")
    outcome = next_iteration(sc, "after_kill")
    assert outcome.target == spare
    sc.finish()


def loop_kill_drop_abort(gen):
    name = "loop_kill_drop_abort"
    cfg = gen.loop_config(floor=0x7FFF)
    spare = gen.loop_spare(0)
    sc = gen.loop_scenario(name, "abort that arrives in the decision clock of a low-power capture "
                           "that opened an iteration, so the Free of the drop is dropped and the "
                           "cleanup frees the spare once, then the next iteration goes on trial",
                           1468, cfg, [BEAM], 34000)
    sc.begin()
    case, c, control = sc.case, sc.c, sc.control
    case.op(f"opsmark {c}")
    kill = [timed("accum", DROP_AFTER_ACCUM, adapt_ctrl.LOOP_CTRL, ABORT,
                  "abort in the decision clock")]
    (win, measurement, outcome), = sc.part([dict(beam=BEAM, kill=adapt_ctrl.KILL_DROP,
                                                 during=kill)])
    assert outcome.kind == adapt_ctrl.LOW_POWER, (name, outcome.kind)
    state = control.stores[c].state[spare]
    assert state == adapt_ctrl.SLOT_TARGET, (name, "the drop freed the spare", state)
    control.abort()
    gen.loop_assert_dropped(name, control, c, BEAM, spare)
    gen.loop_wait_cleanup(case, latches=True)
    ops_seen(case, c, {"reserve": 1, "free": 1})
    cleanup_ops_after(case, c, "free", DROP_AFTER_ACCUM, "the Free is the cleanup's, the drop's "
                      "would reach the store a clock sooner")
    released(gen, sc, 0, measurement, "the low-power capture")
    sc.check([BEAM], "the drop's Free left to the cleanup, the spare FREE, low power counted")
    status(case, control, "no job, iteration, cleanup or latch")
    case.wr(adapt_ctrl.LOOP_ENERGY_FLOOR, adapt_ctrl.FLOOR_RESET, "no floor")
    control.config.floor = -0x8000
    next_iteration(sc, "after_kill")
    sc.finish()


# Ops handed over before the kill and answered after it

def loop_kill_open_held(gen):
    name = "loop_kill_open_held"
    sc = gen.loop_scenario(name, "loop disable while the Reserve of a capture that opens an "
                           "iteration waits at the store port after its hand-over, so the "
                           "Reserve executes and the cleanup frees the spare, nothing is "
                           "measured or counted, then the next iteration goes on trial", 1469,
                           gen.loop_config(), [BEAM], 34000)
    sc.begin()
    case, c, control = sc.case, sc.c, sc.control
    hold(case, c, "reserve", "the store port holds the next Reserve")
    case.op(f"opsmark {c}")
    kill = held_kill(c, loop_ctrl_line(0, "loop off while the Reserve waits"))
    (win, measurement, outcome), = sc.part([dict(beam=BEAM, kill=adapt_ctrl.KILL_OPEN_ANSWERED,
                                                 during=kill)])
    found = (outcome.kind, outcome.target)
    assert found == (adapt_ctrl.INTERRUPTED, gen.loop_spare(0)), (name, found)
    control.abort()
    gen.loop_assert_dropped(name, control, c, BEAM, gen.loop_spare(0))
    gen.loop_wait_cleanup(case, latches=True)
    case.op(f"held {c} 1")
    ops_seen(case, c, {"reserve": 1, "free": 1})
    no_measurement(gen, case, 0)
    sc.check([BEAM], "the Reserve answered after the kill, its spare freed by the cleanup")
    status(case, control, "no job, iteration, cleanup or latch")
    case.wr(adapt_ctrl.LOOP_CTRL, adapt_ctrl.LOOP_CTRL_ENABLE, "loop on again")
    next_iteration(sc, "after_kill")
    sc.finish()


def loop_kill_maptrial_held(gen):
    name = "loop_kill_maptrial_held"
    cfg = gen.loop_config()
    spare = gen.loop_spare(0)
    sc = gen.loop_scenario(name, "chain disable while the MapTrial of a compiled set waits at the "
                           "store port after its hand-over, so the set goes on trial uncounted "
                           "and the cleanup rolls it back, then after the enable the next "
                           "iteration goes on trial", 1463, cfg, [BEAM], 20000)
    sc.begin()
    case, c, control = sc.case, sc.c, sc.control
    store = control.stores[c]
    slot_before = store.map[BEAM]
    hold(case, c, "maptrial", "the store port holds the MapTrial")
    case.op(f"opsmark {c}")
    (win, measurement, outcome), = sc.part([dict(beam=BEAM,
                                                 kill=adapt_ctrl.KILL_MAP_TRIAL_ANSWERED)])
    found = (outcome.kind, outcome.target, store.on_trial(BEAM))
    assert found == (adapt_ctrl.INTERRUPTED, spare, True), (name, found)
    sc.finish(feed_rest=False, save=False)
    for line in held_kill(c, f"wr {regmap.CHAIN_ENABLE:05X} 00000000  # disable while the "
                          "MapTrial waits"):
        case.op(line)
    control.disable(c)
    gen.loop_assert_dropped(name, control, c, BEAM, spare)
    assert_cleaned(sc, (BEAM,))
    case.rd(adapt_ctrl.LOOP_STATUS, LATCH << c, LATCH << c,
            "the latch holds while the MapTrial waits")
    case.op(f"holding {c} 1")
    gen.loop_wait_cleanup(case, latches=True)
    case.op(f"held {c} 1")
    ops_seen(case, c, {"maptrial": 1, "rollback": 1, "free": 0})
    found = (store.map[BEAM], store.generation[BEAM])
    assert found == (slot_before, 2), (name, found)
    released(gen, sc, 0, measurement, "the capture of the killed iteration")
    sc.check([BEAM], "MapTrial answered after the kill, rolled back by the cleanup, uncounted")
    status(case, control, "no job, iteration or latch")
    sc.readback(spare, "compiled_rolled_back")
    after = after_disable(gen, sc, 1464, cfg)
    outcome = next_iteration(after, "after_kill")
    assert outcome.target == spare
    after.finish()


def loop_kill_timeout_held(gen):
    name = "loop_kill_timeout_held"
    cfg = gen.loop_config(captures=2)
    spare = gen.loop_spare(0)
    sc = gen.loop_scenario(name, "loop disable while the Free of an iteration that its timer "
                           "dropped waits at the store port, so the Free executes and is "
                           "counted, the spare ends FREE, then the next iteration goes on trial",
                           1465, cfg, [BEAM], 34000)
    sc.begin()
    case, c, control = sc.case, sc.c, sc.control
    (win, measurement, outcome), = sc.part([dict(beam=BEAM)])
    found = (outcome.kind, outcome.target)
    assert found == (adapt_ctrl.COLLECTED, spare), (name, found)
    case.op(f"poll {adapt_ctrl.LOOP_STATUS:05X} {control.loop_status():08X} "
            f"{adapt_ctrl.LOOP_STATUS_MASK:08X}", "iteration open with one capture, no job")
    sc.results(0, measurement, "the first capture of the iteration")
    case.wait(1000)
    case.op(f"opsmark {c}")
    hold(case, c, "free", "the store port holds the next Free")
    case.wr(adapt_ctrl.LOOP_ITER_TIMEOUT, 256, "below the clocks already waited")
    control.iteration_timeout()
    count = control.counts["ITER_TIMEOUT_COUNT"]
    assert count == 1, (name, count, control.beam_state(c, BEAM))
    gen.loop_assert_dropped(name, control, c, BEAM, spare)
    for line in held_kill(c, loop_ctrl_line(0, "loop off while the Free waits")):
        case.op(line)
    control.abort()
    assert_cleaned(sc, (BEAM,))
    gen.loop_wait_cleanup(case, latches=True)
    case.op(f"held {c} 1")
    ops_seen(case, c, {"free": 1, "rollback": 0})
    sc.check([BEAM], "iteration dropped by its timer, the spare FREE")
    status(case, control, "no job, iteration, cleanup or latch")
    case.wr(adapt_ctrl.LOOP_ITER_TIMEOUT, adapt_ctrl.TIMEOUT_RESET)
    case.wr(adapt_ctrl.LOOP_CAPTURES, 1)
    control.config.captures = 1
    case.wr(adapt_ctrl.LOOP_CTRL, adapt_ctrl.LOOP_CTRL_ENABLE, "loop on again")
    next_iteration(sc, "after_kill")
    sc.finish()


# Kills in the clock of a trial decision

def decision_kill(gen, sc, cfg, write, accepted, timing, offset):
    """One iteration on trial and a kill placed against the decision of its only trial
    capture, offset clocks after the event of the timed write, checked after the cleanup."""
    case, c, control = sc.case, sc.c, sc.control
    store = control.stores[c]
    spare = gen.loop_spare(0)
    slot_before = store.map[BEAM]
    first_trial(sc, BEAM, spare)
    sc.check([BEAM], "on trial")

    # the decision that the kill cuts off
    record = control.records[c][0]
    reference = control.reference[(c, BEAM, sc.port)]
    case.op(f"opsmark {c}")
    (win, measurement, outcome), = sc.part([dict(beam=BEAM, kill=adapt_ctrl.KILL_DECISION,
                                                 during=timing)])
    found = (outcome.kind, store.on_trial(BEAM))
    assert found == (adapt_ctrl.INTERRUPTED, True), (sc.name, found)
    quality = measurement.quality
    sums = (quality.nmse - reference[0], quality.acp - reference[1])
    decision = adapt_ctrl.accepts(*sums, record.captures, cfg.margin, cfg.tolerance)
    assert decision == accepted, (sc.name, decision, sums)
    sc.meta.setdefault("decisions", []).append((accepted, sums))
    control.abort()
    gen.loop_assert_dropped(sc.name, control, c, BEAM, spare)
    assert store.map[BEAM] == slot_before, (sc.name, store.map[BEAM])
    assert_cleaned(sc, (BEAM,))
    gen.loop_wait_cleanup(case, latches=True)
    ops_seen(case, c, {"accept": 0, "rollback": 1, "reserve": 0})
    cleanup_ops_after(case, c, "rollback", offset, "no Rollback before the cleanup could send it")
    released(gen, sc, 0, measurement, "the trial capture")
    sc.check([BEAM], "the trial not judged or its op dropped, nothing counted, the trial "
             "rolled back by the cleanup")
    status(case, control, "no job, iteration, cleanup or latch")


def decision_case(gen, name, description, seed, cfg, write, accepted):
    """A kill written in the decision clock R' of a trial capture, which drops the decided op,
    then one written the clock before, so the job is killed in R' and does not judge the
    capture, then the next iteration."""
    sc = gen.loop_scenario(name, description, seed, cfg, [BEAM], 76000)
    sc.begin()
    comment = "written in the decision clock, so the decided op is dropped"
    decision_kill(gen, sc, cfg, write, accepted,
                  [timed("quality", DECISION_AFTER_QUALITY, adapt_ctrl.LOOP_CTRL, write,
                         comment)], DECISION_AFTER_QUALITY)
    if not write & adapt_ctrl.LOOP_CTRL_ENABLE:
        sc.case.wr(adapt_ctrl.LOOP_CTRL, adapt_ctrl.LOOP_CTRL_ENABLE, "loop on again")
    comment = "written the clock before the decision clock, so the trial is not judged"
    early = QUALITY_LAST_TO_DONE + DECISION_AFTER_QUALITY - 1
    decision_kill(gen, sc, cfg, write, accepted,
                  [timed("qlast", early, adapt_ctrl.LOOP_CTRL, write, comment),
                   f"evat quality {QUALITY_LAST_TO_DONE}  # quality done 25 clocks after the "
                   "last beat"], early)
    if not write & adapt_ctrl.LOOP_CTRL_ENABLE:
        sc.case.wr(adapt_ctrl.LOOP_CTRL, adapt_ctrl.LOOP_CTRL_ENABLE, "loop on again")
    next_iteration(sc, "after_kill")
    sc.finish()


def loop_kill_accept_decision(gen):
    decision_case(gen, "loop_kill_accept_decision", "aborts against the decision of a trial "
                  "that would be accepted, in the decision clock, which drops the Accept, and "
                  "the clock before, which leaves the trial unjudged; nothing is counted and "
                  "the cleanup rolls each trial back, then the next iteration goes on trial",
                  1466, gen.loop_config(tolerance=0x1000), ABORT, True)


def loop_kill_rollback_decision(gen):
    decision_case(gen, "loop_kill_rollback_decision", "loop disables against the decision of a "
                  "trial that would be rolled back, in the decision clock, which drops the "
                  "Rollback, and the clock before, which leaves the trial unjudged; nothing is "
                  "counted and the cleanup rolls each trial back, then the next iteration goes "
                  "on trial", 1467, gen.loop_config(margin=0x2000), 0, False)


# Kills while the error stream enters the accumulator

def accumulated_k_max(gen, sc, win, samples):
    """The highest LUT index of the first processed samples of the window, which the
    accumulator holds before a kill."""
    stream, _ = gen.loop_run(*sc.x, sc.commands, sc.phases)
    x_i, x_q = fixed.unpack_iq(capture.buffer_words(*stream.x, win.t))
    first = adapt.PROC_REF_START
    return max(accum.lut_index(int(x_i[n]), int(x_q[n])) for n in range(first, first + samples))


def accumulation_kill(gen, name, description, seed, write):
    """A capture that opens an iteration and a kill while its processed samples enter the
    accumulator: write is the LOOP_CTRL value of an abort or a loop disable, or None for a
    chain disable of DISABLE_CLOCKS clocks. The accumulator is cleared, the measurement
    completes unused, the cleanup frees the spare and the next iteration goes on trial."""
    cfg = gen.loop_config()
    assert cfg.count > KILL_SAMPLE + 1, (name, cfg.count)
    spare = gen.loop_spare(0)
    sc = gen.loop_scenario(name, description, seed, cfg, [BEAM], 34000)
    sc.begin()
    case, c, control = sc.case, sc.c, sc.control
    latch = 1 << (adapt_ctrl.LOOP_STATUS_LATCH_SHIFT + c)
    take = HISTORY_TO_SAMPLE + job_timing.ACCUM_SAMPLE_CLOCKS * KILL_SAMPLE
    taken = (f"evat xe {take}  # processed sample {KILL_SAMPLE} taken {take} clocks after the "
             "first history beat")

    # the kill, placed against the first history beat of the capture
    case.op(f"opsmark {c}")
    if write is None:
        offset = take + KILL_AFTER_TAKE - 2
        enabled = offset + 2 + DISABLE_CLOCKS
        kill = [timed("xe", offset, regmap.CHAIN_ENABLE, 0, "disable while the next beat waits "
                      f"on the port, {KILL_AFTER_TAKE} clocks after a take"),
                taken,
                f"wrfrom {enabled - 2} {regmap.CHAIN_ENABLE:05X} {1 << c:08X}  # enable again, "
                f"seen {DISABLE_CLOCKS} clocks after the disable",
                "wait 2",
                f"evat enable {enabled}  # the engine saw the enable {DISABLE_CLOCKS} clocks "
                "after the disable",
                f"rd {adapt_ctrl.LOOP_STATUS:05X} {1 | latch:08X} {1 | latch:08X}  # the killed "
                "job measures, the latch holds after the enable"]
        arrival = offset + 2 + FREE_AFTER_KILL
    else:
        offset = take + KILL_AFTER_TAKE - 1
        kill = [timed("xe", offset, adapt_ctrl.LOOP_CTRL, write, "kill while the next beat "
                      f"waits on the port, {KILL_AFTER_TAKE} clocks after a take"),
                taken,
                f"rd {adapt_ctrl.LOOP_STATUS:05X} 00001001 00001001  # the killed job measures, "
                "the cleanup runs"]
        arrival = offset + 1 + FREE_AFTER_KILL
    (win, measurement, outcome), = sc.part([dict(beam=BEAM, kill=adapt_ctrl.KILL_MEASUREMENT,
                                                 during=kill)])
    found = (outcome.kind, outcome.target, outcome.opened)
    assert found == (adapt_ctrl.INTERRUPTED, spare, True), (name, found)
    k_max = accumulated_k_max(gen, sc, win, KILL_SAMPLE + 1)
    assert k_max > 0, (name, "nothing for the clear to remove", k_max)
    sc.meta["k_max_before_kill"] = k_max

    # cleanup
    if write is None:
        control.disable(c)
        sc.finish(feed_rest=False, save=False)
    else:
        control.abort()
    gen.loop_assert_dropped(name, control, c, BEAM, spare)
    assert_cleaned(sc, (BEAM,))
    gen.loop_wait_cleanup(case, latches=True)
    ops_seen(case, c, {"reserve": 1, "free": 1, "rollback": 0})
    case.op(f"opsat {c} free {arrival}", "the cleanup's Free, decided the clock after the kill")
    case.rd(adapt.ACCUM_STATUS, 0, 0x3F, f"k_max {k_max} of the samples taken before the kill "
            "cleared")
    released(gen, sc, 0, measurement, "the measurement completes with its results")
    sc.check([BEAM], "the iteration dropped, the spare FREE, the beam IDLE on its set, nothing "
             "counted")
    status(case, control, "no job, iteration, cleanup or latch")

    # the next iteration
    if write is None:
        after = after_disable(gen, sc, seed + 100, cfg)
        outcome = next_iteration(after, "after_kill")
        assert outcome.target == spare, (name, outcome.target)
        after.finish()
        return
    if not write & adapt_ctrl.LOOP_CTRL_ENABLE:
        case.wr(adapt_ctrl.LOOP_CTRL, adapt_ctrl.LOOP_CTRL_ENABLE, "loop on again")
    else:
        case.rd(adapt_ctrl.LOOP_CTRL, adapt_ctrl.LOOP_CTRL_ENABLE, comment="abort reads 0")
    outcome = next_iteration(sc, "after_kill")
    assert outcome.target == spare, (name, outcome.target)
    sc.finish()


def loop_kill_accum_abort(gen):
    accumulation_kill(gen, "loop_kill_accum_abort", "abort while the processed samples of a "
                      "capture that opened an iteration enter the accumulator, with a beat "
                      "waiting on the port, so the accumulator is cleared, the measurement "
                      "completes unused and the cleanup frees the spare, then the next "
                      "iteration goes on trial", 1471, ABORT)


def loop_kill_accum_loop_off(gen):
    accumulation_kill(gen, "loop_kill_accum_loop_off", "loop disable while the processed "
                      "samples of a capture that opened an iteration enter the accumulator, "
                      "with a beat waiting on the port, so the accumulator is cleared, the "
                      "measurement completes unused and the cleanup frees the spare, then the "
                      "next iteration goes on trial", 1472, 0)


def loop_kill_accum_disable(gen):
    accumulation_kill(gen, "loop_kill_accum_disable", "chain disable of 30 clocks while the "
                      "processed samples of a capture that opened an iteration enter the "
                      "accumulator, with a beat waiting on the port, so the accumulator is "
                      "cleared, the measurement completes unused and the latched cleanup frees "
                      "the spare, then after the enable the next iteration goes on trial",
                      1473, None)


CASES = {"loop_kill_open_abort": loop_kill_open_abort,
         "loop_kill_reopen_disable": loop_kill_reopen_disable,
         "loop_kill_maptrial_loop_off": loop_kill_maptrial_loop_off,
         "loop_kill_drop_abort": loop_kill_drop_abort,
         "loop_kill_open_held": loop_kill_open_held,
         "loop_kill_maptrial_held": loop_kill_maptrial_held,
         "loop_kill_timeout_held": loop_kill_timeout_held,
         "loop_kill_accept_decision": loop_kill_accept_decision,
         "loop_kill_rollback_decision": loop_kill_rollback_decision,
         "loop_kill_accum_abort": loop_kill_accum_abort,
         "loop_kill_accum_loop_off": loop_kill_accum_loop_off,
         "loop_kill_accum_disable": loop_kill_accum_disable}


def main():
    return gen_cases.run_cases(__doc__, CASES)


if __name__ == "__main__":
    sys.exit(main())
