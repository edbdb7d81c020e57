#!/usr/bin/env python3
"""Generates the top-level cases of a firmware FORCE of a beam on trial that meets the Rollback of
its expired trial timer or of an abort's cleanup."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import gen_cases  # noqa: E402
import gen_cleanup_cases as cleanup  # noqa: E402
import gen_kill_cases as kill  # noqa: E402
from lbg_model import adapt_ctrl, regmap  # noqa: E402

BEAM = kill.BEAM
TRIAL_TIMEOUT = 100

# Timer timing from the adaptation control section. The MapTrial is decided in the compiler's
# done clock d and answered in d+5, and its job ends in d+6, where it still holds the beam's
# capture. So the trial timer counts from d+7, expires in x = d+7+TRIAL_TIMEOUT, where its
# Rollback is decided with no op in flight, and the Rollback is answered in x+5.
MAPTRIAL_ANSWER = 5
EXPIRY = MAPTRIAL_ANSWER + 2 + TRIAL_TIMEOUT
ROLLBACK_ANSWER = EXPIRY + 5

# A FORCE whose setup cycle is S reaches the beam store of an enabled chain in S+1, executes in
# S+2 and completes in S+4 (register section). A timed write at offset k has its setup k-1
# clocks after the event, so its FORCE executes k+1 clocks after it.
FORCE_AFTER_OFFSET = 1

# A FORCE that the store refuses answers with pslverr, which a timed write does not take. So it
# follows a timed write of an adaptation register that changes nothing: that write completes 3
# clocks after its setup, the testbench starts the next setup 3 clocks after the completion, and
# the FORCE then executes k+7 clocks after the event.
AFTER_ANCHOR = 7

# Clocks waited after the FORCE, so the Rollback has been answered when its clock is checked
SETTLE = 20

SIDES = {-1: "m1", 0: "", 1: "p1", 2: "p2"}


def clock(side):
    return f"x{side:+d}" if side else "x"


def placement(control, c, force, word, side):
    """The script lines that make the store execute the FORCE in x + side, and the checks of the
    clocks that the placement relies on."""
    executes = EXPIRY + side
    if side <= 1:
        lines = [kill.timed("compiledone", executes - FORCE_AFTER_OFFSET, force, word,
                            f"FORCE executed in {clock(side)}, accepted")]
    else:
        margin = adapt_ctrl.q88(control.config.margin)
        lines = [kill.timed("compiledone", executes - AFTER_ANCHOR, adapt_ctrl.LOOP_MARGIN,
                            margin, "the margin it holds, to place the FORCE after it"),
                 f"wrerr {force:05X} {word:08X}  # FORCE executed in {clock(side)}, refused"]
    return lines + [kill.force_clocks(c, force, executes),
                    f"evat answer {MAPTRIAL_ANSWER}  # MapTrial answered in d+5",
                    f"wait {SETTLE}",
                    f"evat answer {ROLLBACK_ANSWER}  # timer Rollback answered in x+5"]


def force_case(gen, side, accept, seed):
    name = "loop_force_timer" + (f"_{SIDES[side]}" if SIDES[side] else "")
    kind = "accept" if accept else "rollback"
    if side <= 1:
        outcome_text = ("so the FORCE is accepted, the timer's Rollback is refused and "
                        "nothing is counted")
    else:
        outcome_text = ("so the FORCE is refused with pslverr and the timer's Rollback counts a "
                        "trial timeout")
    sc = gen.loop_scenario(name, f"FORCE {kind} of a beam on trial executed in {clock(side)}, "
                           "where x is the expiry clock of its trial timer, "
                           f"{outcome_text}, then the next iteration goes on trial", seed,
                           gen.loop_config(), [BEAM], 34000)
    sc.begin()
    case, c, control = sc.case, sc.c, sc.control
    store = control.stores[c]
    spare = gen.loop_spare(0)
    slot_before = store.map[BEAM]
    case.wr(adapt_ctrl.LOOP_TRIAL_TIMEOUT, TRIAL_TIMEOUT, "trial time in clocks")

    force = regmap.beam_reg(c, regmap.FORCE)
    word = BEAM | (int(accept) << 8)
    case.op(f"opsmark {c}")
    (win, measurement, outcome), = sc.part([dict(beam=BEAM, during=placement(control, c, force,
                                                                            word, side))])
    found = (outcome.kind, outcome.target)
    assert found == (adapt_ctrl.ON_TRIAL, spare), (name, found)

    # the store executes the FORCE before the timer's Rollback from x+2 on
    counts = dict(control.counts)
    if side <= 1:
        assert control.force(c, BEAM, accept), (name, "FORCE refused")
        control.trial_timeout(c, BEAM)
        assert control.counts == counts, (name, "the refused Rollback counts nothing",
                                          control.counts)
    else:
        control.trial_timeout(c, BEAM)
        timeouts = control.counts["TRIAL_TIMEOUT_COUNT"] - counts["TRIAL_TIMEOUT_COUNT"]
        assert timeouts == 1, (name, timeouts, control.beam_state(c, BEAM))
        assert not control.force(c, BEAM, accept), (name, "FORCE taken after the Rollback")
    found = (control.beam_state(c, BEAM), store.on_trial(BEAM), control.record_of(c, BEAM))
    assert found == (adapt_ctrl.IDLE, False, (None, None)), (name, found)
    slot, freed = (spare, slot_before) if accept and side <= 1 else (slot_before, spare)
    found = (store.map[BEAM], store.state[slot], store.state[freed])
    assert found == (slot, adapt_ctrl.SLOT_MAPPED, adapt_ctrl.SLOT_FREE), (name, found)
    sc.meta["force"] = dict(side=side, accept=accept, accepted=side <= 1)

    sc.wait_beam(BEAM, "IDLE")
    kill.ops_seen(case, c, {"reserve": 1, "maptrial": 1, "rollback": 1, "accept": 0,
                            "free": 0})
    kill.released(gen, sc, 0, measurement, "the capture of the iteration")
    sc.check([BEAM], "after the FORCE and the timer's Rollback")
    kill.status(case, control, "no job, iteration, cleanup or latch")
    case.wr(adapt_ctrl.LOOP_TRIAL_TIMEOUT, adapt_ctrl.TIMEOUT_RESET)
    kill.next_iteration(sc, "after_force")
    sc.finish()


def loop_force_timer_m1(gen):
    force_case(gen, -1, True, 1480)


def loop_force_timer(gen):
    force_case(gen, 0, False, 1481)


def loop_force_timer_p1(gen):
    force_case(gen, 1, True, 1482)


def loop_force_timer_p2(gen):
    force_case(gen, 2, True, 1483)


# FORCE beside the Rollback of an abort's cleanup
#
# An abort that reaches the adaptation window in Q, with no job in flight, an iteration open and
# a beam on trial, decides the Free of the iteration's TARGET slot in Q+1, which is answered in
# Q+6, and the Rollback of the trial in x = Q+7 (adaptation control section). For a cleanup op
# decided in d and answered in a the control holds adapt_store_job_idle low from d+2 to a+1, so
# the flag is low from Q+3 to Q+7 and again from Q+9, and only a FORCE in x+1 is accepted.
CLEANUP_LOW_AFTER_DECISION = 2
CLEANUP_LOW_AFTER_ANSWER = 1

# The abort is a write placed against the release of the last job's capture, with no job in
# flight after it. It completes 2 clocks after its arrival Q, the testbench's transfer idles one
# clock after that, and a write from the same pulse can then start its setup, so the earliest
# FORCE after the abort has its setup in Q+4 and executes in Q+6 = x-1.
CLEANUP_ABORT_AFTER_RELEASE = cleanup.IDLE_KILL_AFTER_RELEASE
ABORT_TO_NEXT_SETUP = 4
SETUP_TO_EXECUTION = 2


def cleanup_flag_low(decided, answered):
    return range(decided + CLEANUP_LOW_AFTER_DECISION, answered + CLEANUP_LOW_AFTER_ANSWER + 1)


def force_cleanup_case(gen, side, accept, seed):
    name = "loop_force_cleanup" + (f"_{SIDES[side]}" if SIDES[side] else "")
    kind = "accept" if accept else "rollback"
    abort_at = CLEANUP_ABORT_AFTER_RELEASE
    free_at, free_answer, rollback_at, rollback_answer = cleanup.arrivals(abort_at)
    free_decided = free_at - kill.OP_ARRIVAL
    rollback_decided = rollback_at - kill.OP_ARRIVAL
    assert rollback_decided == abort_at + 7, rollback_decided
    executes = rollback_decided + side
    assert executes - SETUP_TO_EXECUTION >= abort_at + ABORT_TO_NEXT_SETUP, (name, "unreachable")
    accepted = (executes not in cleanup_flag_low(free_decided, free_answer)
                and executes not in cleanup_flag_low(rollback_decided, rollback_answer))
    assert accepted == (side == 1), (name, accepted)
    if accepted:
        outcome_text = ("so the FORCE is accepted, the cleanup's Rollback is refused and the beam "
                        "stays IDLE as the FORCE left it")
    else:
        outcome_text = ("so the FORCE is refused with pslverr because adapt_store_job_idle is "
                        "low, and the cleanup rolls the trial back")
    sc = gen.loop_scenario(name, f"FORCE {kind} of a beam on trial executed in {clock(side)}, "
                           "where x is the clock in which an abort's cleanup decides the "
                           "trial's Rollback right after the answer of the Free of another "
                           f"beam's open iteration, {outcome_text}, then the next iteration goes "
                           "on trial", seed, gen.loop_config(),
                           [cleanup.TRIAL_BEAM, cleanup.ITERATION_BEAM], 62000)
    sc.begin()
    case, c, control = sc.case, sc.c, sc.control
    store = control.stores[c]
    beam = cleanup.TRIAL_BEAM
    slots = {b: store.map[b] for b in (beam, cleanup.ITERATION_BEAM)}
    trial_spare, iteration_spare = cleanup.trial_and_iteration(gen, sc, captures=2)

    force = regmap.beam_reg(c, regmap.FORCE)
    word = beam | (int(accept) << 8)
    write = "wrfrom" if accepted else "wrfromerr"
    arrival = executes - kill.FORCE_ARRIVAL
    during = ["pulse release  # the release of the capture that opened the iteration",
              f"wrfrom {abort_at} {adapt_ctrl.LOOP_CTRL:05X} {kill.ABORT:08X}  # abort in Q, "
              "no job in flight",
              f"{write} {arrival} {force:05X} {word:08X}  # FORCE executed in {clock(side)}, "
              f"{'accepted' if accepted else 'refused'}",
              kill.force_clocks(c, force, executes)]
    case.op(f"opsmark {c}")
    (win, measurement, outcome), = sc.part([dict(beam=cleanup.ITERATION_BEAM, during=during)])
    found = (outcome.kind, outcome.target)
    assert found == (adapt_ctrl.COLLECTED, iteration_spare), (name, found)

    # The FORCE changes only the trial beam's slots and the cleanup's Free only the TARGET slot,
    # so the model may take an accepted FORCE ahead of the abort, whose Rollback then finds no
    # trial. A refused FORCE changes nothing, and after the cleanup the model refuses it too.
    counts = dict(control.counts)
    if accepted:
        assert control.force(c, beam, accept), (name, "FORCE refused")
        control.abort()
    else:
        control.abort()
        assert not control.force(c, beam, accept), (name, "FORCE taken after the cleanup")
    assert control.counts == counts, (name, "the cleanup counts nothing", control.counts)
    assert not control.irq, (name, control.irq)
    found = (control.beam_state(c, beam), store.on_trial(beam), control.record_of(c, beam))
    assert found == (adapt_ctrl.IDLE, False, (None, None)), (name, found)
    slot, freed = (trial_spare, slots[beam]) if accepted and accept else (slots[beam], trial_spare)
    found = (store.map[beam], store.state[slot], store.state[freed], store.state[iteration_spare],
             store.map[cleanup.ITERATION_BEAM])
    assert found == (slot, adapt_ctrl.SLOT_MAPPED, adapt_ctrl.SLOT_FREE, adapt_ctrl.SLOT_FREE,
                     slots[cleanup.ITERATION_BEAM]), (name, found)
    sc.meta["force"] = dict(side=side, accept=accept, accepted=accepted)

    gen.loop_wait_cleanup(case)
    case.op(f"opsseen {c} reserve 1", "the Reserve of the open iteration")
    case.op(f"opsorder {c} free rollback", "the Free of the iteration ahead of the Rollback")
    case.op(f"opsat {c} free {free_at}", "Free decided in Q+1, at the store in Q+4")
    case.op(f"evat answer {free_answer}  # Free answered in Q+6")
    case.op(f"opsat {c} rollback {rollback_at}", "Rollback decided in x = Q+7, at the store in "
            "x+3, also when the FORCE has taken the trial")
    case.op(f"evat answer {rollback_answer}  # Rollback answered in x+5")
    kill.ops_seen(case, c, {"accept": 0, "maptrial": 0})
    kill.released(gen, sc, 0, measurement, "the capture of the open iteration")
    sc.check([beam, cleanup.ITERATION_BEAM], "after the FORCE and the cleanup")
    kill.status(case, control, "no job, iteration or cleanup")
    case.wr(adapt_ctrl.LOOP_CAPTURES, 1, "one capture per iteration")
    control.config.captures = 1
    kill.next_iteration(sc, "after_force", (beam, cleanup.ITERATION_BEAM))
    sc.finish()


def loop_force_cleanup_m1(gen):
    force_cleanup_case(gen, -1, True, 1490)


def loop_force_cleanup(gen):
    force_cleanup_case(gen, 0, False, 1491)


def loop_force_cleanup_p1(gen):
    force_cleanup_case(gen, 1, True, 1492)


def loop_force_cleanup_p2(gen):
    force_cleanup_case(gen, 2, True, 1493)


CASES = {"loop_force_timer_m1": loop_force_timer_m1,
         "loop_force_timer": loop_force_timer,
         "loop_force_timer_p1": loop_force_timer_p1,
         "loop_force_timer_p2": loop_force_timer_p2,
         "loop_force_cleanup_m1": loop_force_cleanup_m1,
         "loop_force_cleanup": loop_force_cleanup,
         "loop_force_cleanup_p1": loop_force_cleanup_p1,
         "loop_force_cleanup_p2": loop_force_cleanup_p2}


def main():
    return gen_cases.run_cases(__doc__, CASES)


if __name__ == "__main__":
    sys.exit(main())
