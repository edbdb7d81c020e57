#!/usr/bin/env python3
"""Generates the top-level cases of the order and the clocks of a cleanup's ops."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import gen_cases  # noqa: E402
from gen_cases import enable_and_commit  # noqa: E402
from gen_kill_cases import (ABORT, BEAM, OP_ARRIVAL, first_trial,  # noqa: E402
                            next_iteration, released, status, timed)
from lbg_model import adapt_ctrl, regmap  # noqa: E402

# Cleanup timing from the adaptation control section. An abort that reaches the adaptation
# window in Q kills from Y = Q+1. An op decided in x reaches the store in x+3 and is answered in
# x+5, and the next op of the cleanup is decided in x+6.
KILL_AFTER_WRITE = 1
ANSWER_AFTER_DECISION = 5
NEXT_AFTER_ANSWER = 1
# With no job in flight the first op is decided in Y. A job killed outside its compile holds
# back the Free of its iteration to Y+1, and a job killed in its compile holds it back to the
# clock after the first one in which compiler_adapt_busy is low, Y+4 at the earliest.
HELD_OUTSIDE_COMPILE = 1
HELD_IN_COMPILE = 4

# The abort of a measurement goes this many clocks after the take, well inside the alignment
MEASURE_KILL_AFTER_TAKE = 2000
# The abort of a compile goes against the compiler's schedule. Entry k of a compile started in S
# issues its FMA rounds from S + 4 + 80k (RoundClocks = 16), and its Read and the Write of entry
# k-1 go out in the first 30 or so clocks of that span. The abort is placed so that Y falls 50
# clocks into the span of entry 30, where the compiler sends nothing, so the Rollback that the
# cleanup decides in Y meets no compiler request at the store port.
COMPILE_KILL_ENTRY = 30
COMPILE_KILL_INTO_ENTRY = 50
COMPILE_KILL_AFTER_START = 4 + 80 * COMPILE_KILL_ENTRY + COMPILE_KILL_INTO_ENTRY - KILL_AFTER_WRITE
# A CHAIN_ENABLE write placed against an event completes one clock later than a window write
# (W = Q+1), and its kill starts in W+1. The disable of a measurement goes after the part's last
# DAC beat, which a disabled chain would not send, and still well inside the alignment.
DISABLE_AFTER_WRITE = 2
DISABLE_KILL_AFTER_TAKE = 8000
# The abort with no job in flight goes this many clocks after the release of the last job's
# capture slot, with no capture queued behind it
IDLE_KILL_AFTER_RELEASE = 200

TRIAL_BEAM = BEAM
ITERATION_BEAM = 2


def arrivals(offset):
    """Arrival and answer clocks, after the timed write's event, of two cleanup ops in a row,
    the first decided in Y of a write that arrived offset clocks after the event."""
    first = offset + KILL_AFTER_WRITE
    second = first + ANSWER_AFTER_DECISION + NEXT_AFTER_ANSWER
    return (first + OP_ARRIVAL, first + ANSWER_AFTER_DECISION, second + OP_ARRIVAL,
            second + ANSWER_AFTER_DECISION)


def clear_loop_irqs(gen, case, control):
    case.wr(regmap.IRQ_STATUS, gen.LOOP_IRQS, "clear the loop interrupt bits")
    control.irq.clear()


def trial_and_iteration(gen, sc, captures=1):
    """The trial beam on trial on the first spare, then the loop interrupt bits cleared and the
    captures of each iteration set to captures. Returns the two spares."""
    case, control = sc.case, sc.control
    trial_spare, iteration_spare = gen.loop_spare(0), gen.loop_spare(1)
    first_trial(sc, TRIAL_BEAM, trial_spare)
    sc.check([TRIAL_BEAM, ITERATION_BEAM], "the trial beam on trial")
    clear_loop_irqs(gen, case, control)
    if captures != control.config.captures:
        case.wr(adapt_ctrl.LOOP_CAPTURES, captures, "captures per iteration")
        control.config.captures = captures
    return trial_spare, iteration_spare


def end_state(gen, sc, slots, comment):
    """Both beams IDLE on their old sets, both spares FREE, nothing counted, no interrupt bit
    and no job, iteration or cleanup left."""
    control, c = sc.control, sc.c
    store = control.stores[c]
    for beam, slot in slots.items():
        assert store.map[beam] == slot and control.beam_state(c, beam) == adapt_ctrl.IDLE
    for spare in (gen.loop_spare(0), gen.loop_spare(1)):
        assert store.state[spare] == adapt_ctrl.SLOT_FREE, spare
    assert not control.irq
    sc.check([TRIAL_BEAM, ITERATION_BEAM], comment)
    status(sc.case, control, "no job, iteration or cleanup")


def trial_first(gen, name, description, seed, in_compile):
    """A trial on one spare and the iteration of another beam open on the other spare with its
    capture measured or compiled, then an abort. The killed job holds back the Free of its
    iteration, so the cleanup's Rollback of the trial goes first."""
    sc = gen.loop_scenario(name, description, seed, gen.loop_config(),
                           [TRIAL_BEAM, ITERATION_BEAM], 62000)
    sc.begin()
    case, c, control = sc.case, sc.c, sc.control
    store = control.stores[c]
    slots = {beam: store.map[beam] for beam in (TRIAL_BEAM, ITERATION_BEAM)}
    _, iteration_spare = trial_and_iteration(gen, sc)

    case.op(f"opsmark {c}")
    if in_compile:
        offset = COMPILE_KILL_AFTER_START
        kill = [timed("compile", offset, adapt_ctrl.LOOP_CTRL, ABORT,
                      f"abort 50 clocks into entry {COMPILE_KILL_ENTRY} of the compile")]
        dwell = dict(beam=ITERATION_BEAM, interrupted=True, during=kill)
    else:
        offset = MEASURE_KILL_AFTER_TAKE
        kill = [timed("take", offset, adapt_ctrl.LOOP_CTRL, ABORT,
                      "abort while the capture is measured")]
        dwell = dict(beam=ITERATION_BEAM, kill=adapt_ctrl.KILL_MEASUREMENT, during=kill)
    (win, measurement, outcome), = sc.part([dwell])
    assert outcome.kind == adapt_ctrl.INTERRUPTED and outcome.target == iteration_spare
    control.abort()
    gen.loop_wait_cleanup(case)

    # the Rollback in Y, and the Free once the job has let it go and the Rollback is answered
    rollback_at, rollback_answer, free_at, free_answer = arrivals(offset)
    case.op(f"opsseen {c} reserve 1", "the Reserve of the killed iteration")
    case.op(f"opsorder {c} rollback free", "the Rollback of the trial ahead of the held Free")
    case.op(f"opsat {c} rollback {rollback_at}", "Rollback decided in Y, at the store in Y+3")
    case.op(f"evat answer {rollback_answer}  # Rollback answered in Y+5")
    if in_compile:
        # The compiler still waits for the FMA results in flight when the Rollback is answered
        # in Y+5, so the Free is decided in the clock after the compiler's first idle clock,
        # which the testbench sees as the compileidle event
        held = offset + KILL_AFTER_WRITE + HELD_IN_COMPILE + OP_ARRIVAL
        case.op(f"opsfrom {c} free compileidle {1 + OP_ARRIVAL}", "Free decided in the clock "
                "after the compiler's first idle clock")
        case.op(f"opsafter {c} free {max(held, free_at)}", "and not before Y+4 or the clock "
                "after the Rollback's answer")
    else:
        case.op(f"opsat {c} free {free_at}", "Free decided in the Rollback's answer clock + 1")
        case.op(f"evat answer {free_answer}  # Free answered 5 clocks after its decision")
    released(gen, sc, 0, measurement, "the killed capture, measured in full")
    end_state(gen, sc, slots, "both beams IDLE on their old sets, both spares FREE, nothing "
              "counted")
    next_iteration(sc, "after_cleanup", (TRIAL_BEAM, ITERATION_BEAM))
    sc.finish()


def loop_cleanup_trial_first_measure(gen):
    trial_first(gen, "loop_cleanup_trial_first_measure", "abort while the capture that opened "
                "one beam's iteration on one spare is measured, with another beam on trial on "
                "the other spare, so the cleanup rolls the trial back first and frees the "
                "iteration's TARGET slot after it, then the next iteration goes on trial", 1480,
                False)


def loop_cleanup_trial_first_compile(gen):
    trial_first(gen, "loop_cleanup_trial_first_compile", "abort while one beam's iteration is "
                "compiled into one spare, with another beam on trial on the other spare, so the "
                "cleanup rolls the trial back first and frees the TARGET slot once the compiler "
                "is idle, then the next iteration goes on trial", 1481, True)


def loop_cleanup_free_first_idle(gen):
    name = "loop_cleanup_free_first_idle"
    sc = gen.loop_scenario(name, "abort with no job in flight, one beam on trial on one spare and "
                           "another beam's iteration open with one of its two captures on the "
                           "other spare, so the cleanup frees the TARGET slot first and rolls "
                           "the trial back after it, then the next iteration goes on trial",
                           1482, gen.loop_config(), [TRIAL_BEAM, ITERATION_BEAM], 62000)
    sc.begin()
    case, c, control = sc.case, sc.c, sc.control
    store = control.stores[c]
    slots = {beam: store.map[beam] for beam in (TRIAL_BEAM, ITERATION_BEAM)}
    _, iteration_spare = trial_and_iteration(gen, sc, captures=2)

    case.op(f"opsmark {c}")
    offset = IDLE_KILL_AFTER_RELEASE
    kill = [timed("release", offset, adapt_ctrl.LOOP_CTRL, ABORT,
                  "abort with no job in flight")]
    (win, measurement, outcome), = sc.part([dict(beam=ITERATION_BEAM, during=kill)])
    assert outcome.kind == adapt_ctrl.COLLECTED and outcome.target == iteration_spare
    control.abort()
    gen.loop_wait_cleanup(case)

    free_at, free_answer, rollback_at, rollback_answer = arrivals(offset)
    case.op(f"opsseen {c} reserve 1", "the Reserve of the open iteration")
    case.op(f"opsorder {c} free rollback", "the Free of the iteration ahead of the Rollback")
    case.op(f"opsat {c} free {free_at}", "Free decided in Y, at the store in Y+3")
    case.op(f"evat answer {free_answer}  # Free answered in Y+5")
    case.op(f"opsat {c} rollback {rollback_at}", "Rollback decided in the Free's answer clock "
            "+ 1")
    case.op(f"evat answer {rollback_answer}  # Rollback answered 5 clocks after its decision")
    released(gen, sc, 0, measurement, "the capture of the open iteration")
    end_state(gen, sc, slots, "both beams IDLE on their old sets, both spares FREE, nothing "
              "counted")
    case.wr(adapt_ctrl.LOOP_CAPTURES, 1, "one capture per iteration")
    control.config.captures = 1
    next_iteration(sc, "after_cleanup", (TRIAL_BEAM, ITERATION_BEAM))
    sc.finish()


def loop_cleanup_first_op(gen):
    name = "loop_cleanup_first_op"
    cfg = gen.loop_config(captures=2)
    sc = gen.loop_scenario(name, "aborts of an open iteration of two captures, first with no job "
                           "in flight, whose Free is decided in Y, then while its second "
                           "capture is measured, whose Free the job holds back to Y+1, then "
                           "the next iteration goes on trial", 1483, cfg, [BEAM], 76000)
    sc.begin()
    case, c, control = sc.case, sc.c, sc.control
    spare = gen.loop_spare(0)

    # no job in flight
    case.op(f"opsmark {c}")
    offset = IDLE_KILL_AFTER_RELEASE
    kill = [timed("release", offset, adapt_ctrl.LOOP_CTRL, ABORT,
                  "abort with no job in flight")]
    (win, measurement, outcome), = sc.part([dict(beam=BEAM, during=kill)])
    assert outcome.kind == adapt_ctrl.COLLECTED and outcome.target == spare
    control.abort()
    gen.loop_wait_cleanup(case)
    free_at = offset + KILL_AFTER_WRITE + OP_ARRIVAL
    case.op(f"opsseen {c} reserve 1")
    case.op(f"opsat {c} free {free_at}", "no job: Free decided in Y, at the store in Y+3")
    case.op(f"evat answer {free_at + 2}  # answered in Y+5")
    released(gen, sc, 0, measurement, "the first capture of the iteration")
    sc.check([BEAM], "the iteration freed, nothing counted")
    status(case, control, "no job, iteration or cleanup")

    # a job killed outside its compile
    (win, measurement, outcome), = sc.part([dict(beam=BEAM)])
    assert outcome.kind == adapt_ctrl.COLLECTED and outcome.target == spare
    case.op(f"poll {adapt_ctrl.LOOP_STATUS:05X} {control.loop_status():08X} "
            f"{adapt_ctrl.LOOP_STATUS_MASK:08X}", "iteration open with one capture, no job")
    case.op(f"opsmark {c}")
    offset = MEASURE_KILL_AFTER_TAKE
    kill = [timed("take", offset, adapt_ctrl.LOOP_CTRL, ABORT,
                  "abort while the second capture is measured")]
    (win, measurement, outcome), = sc.part([dict(beam=BEAM, kill=adapt_ctrl.KILL_MEASUREMENT,
                                                 during=kill)])
    assert outcome.kind == adapt_ctrl.INTERRUPTED and outcome.target == spare
    control.abort()
    gen.loop_wait_cleanup(case)
    free_at = offset + KILL_AFTER_WRITE + HELD_OUTSIDE_COMPILE + OP_ARRIVAL
    case.op(f"opsseen {c} reserve 0", "the capture joined the open iteration")
    case.op(f"opsat {c} free {free_at}", "job killed outside its compile: Free decided in Y+1, "
            "at the store in Y+4")
    case.op(f"evat answer {free_at + 2}  # answered in Y+6")
    released(gen, sc, 0, measurement, "the killed capture, measured in full")
    sc.check([BEAM], "the iteration freed, nothing counted")
    status(case, control, "no job, iteration or cleanup")

    case.wr(adapt_ctrl.LOOP_CAPTURES, 1, "one capture per iteration")
    control.config.captures = 1
    next_iteration(sc, "after_cleanup", (BEAM,))
    sc.finish()


def enabled_again(gen, sc, seed, total):
    """The scenario that goes on from sample 0 once the chain is enabled again."""
    enable_and_commit(sc.case, [sc.c])
    after = gen.loop_scenario(f"{sc.name}_after", "", seed, sc.cfg, [BEAM], total, after=sc)
    after.begin()
    return after


def disable_line(event, offset, comment):
    return timed(event, offset, regmap.CHAIN_ENABLE, 0, comment)


def loop_cleanup_first_op_disable(gen):
    name = "loop_cleanup_first_op_disable"
    cfg = gen.loop_config(captures=2)
    sc = gen.loop_scenario(name, "chain disables of an open iteration of two captures, first "
                           "with no job in flight, whose Free is decided in W+1, then while "
                           "its second capture is measured, whose Free is decided in W+2, then "
                           "after the enable the next iteration goes on trial", 1484, cfg, [BEAM],
                           20000)
    sc.begin()
    case, c, control = sc.case, sc.c, sc.control
    spare = gen.loop_spare(0)

    # no job in flight
    case.op(f"opsmark {c}")
    offset = IDLE_KILL_AFTER_RELEASE
    (win, measurement, outcome), = sc.part([dict(beam=BEAM, during=[disable_line(
        "release", offset, "disable with no job in flight")])])
    assert outcome.kind == adapt_ctrl.COLLECTED and outcome.target == spare
    control.disable(c)
    sc.finish(feed_rest=False, save=False)
    gen.loop_wait_cleanup(case, latches=True)
    free_at = offset + DISABLE_AFTER_WRITE + OP_ARRIVAL
    case.op(f"opsseen {c} reserve 1")
    case.op(f"opsat {c} free {free_at}", "no job: Free decided in W+1, at the store in W+4")
    case.op(f"evat answer {free_at + 2}  # answered in W+6")
    released(gen, sc, 0, measurement, "the first capture of the iteration")
    sc.check([BEAM], "the iteration freed, nothing counted")
    status(case, control, "no job, iteration or latch")

    # a job of the chain's open iteration killed in its measurement
    after = enabled_again(gen, sc, 1485, 34000)
    (win, measurement, outcome), = after.part([dict(beam=BEAM)])
    assert outcome.kind == adapt_ctrl.COLLECTED and outcome.target == spare
    case.op(f"poll {adapt_ctrl.LOOP_STATUS:05X} {control.loop_status():08X} "
            f"{adapt_ctrl.LOOP_STATUS_MASK:08X}", "iteration open with one capture, no job")
    case.op(f"opsmark {c}")
    offset = DISABLE_KILL_AFTER_TAKE
    (win, measurement, outcome), = after.part([dict(
        beam=BEAM, kill=adapt_ctrl.KILL_MEASUREMENT,
        during=[disable_line("take", offset, "disable while the second capture is measured")])])
    assert outcome.kind == adapt_ctrl.INTERRUPTED and outcome.target == spare
    control.disable(c)
    after.finish(feed_rest=False, save=False)
    gen.loop_wait_cleanup(case, latches=True)
    free_at = offset + DISABLE_AFTER_WRITE + HELD_OUTSIDE_COMPILE + OP_ARRIVAL
    case.op(f"opsseen {c} reserve 0", "the capture joined the open iteration")
    case.op(f"opsat {c} free {free_at}", "job killed in its measurement: Free decided in W+2, "
            "at the store in W+5")
    case.op(f"evat answer {free_at + 2}  # answered in W+7")
    released(gen, after, 0, measurement, "the killed capture, measured in full")
    after.check([BEAM], "the iteration freed, nothing counted")
    status(case, control, "no job, iteration or latch")

    last = enabled_again(gen, after, 1486, 20000)
    case.wr(adapt_ctrl.LOOP_CAPTURES, 1, "one capture per iteration")
    control.config.captures = 1
    next_iteration(last, "after_cleanup", (BEAM,))
    last.finish()


CASES = {"loop_cleanup_trial_first_measure": loop_cleanup_trial_first_measure,
         "loop_cleanup_trial_first_compile": loop_cleanup_trial_first_compile,
         "loop_cleanup_free_first_idle": loop_cleanup_free_first_idle,
         "loop_cleanup_first_op": loop_cleanup_first_op,
         "loop_cleanup_first_op_disable": loop_cleanup_first_op_disable}


def main():
    return gen_cases.run_cases(__doc__, CASES)


if __name__ == "__main__":
    sys.exit(main())
