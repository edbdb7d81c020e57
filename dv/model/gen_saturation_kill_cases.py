#!/usr/bin/env python3
"""Generates the top-level cases of an abort against the solver start of an iteration whose
accumulator saturated."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import gen_cases  # noqa: E402
from gen_kill_cases import (ABORT, BEAM, assert_cleaned, next_iteration, released,  # noqa: E402
                            status, timed)
from lbg_model import adapt_ctrl  # noqa: E402

# A shift of 2 on order 1 clips every transmit component beyond 8,191, which the OFDM input of
# the loop cases passes many times in a capture, so the accumulator's clipped flag is set
SATURATING_SHIFTS = 0x22112

# A used capture decides in R' = R_a + 2 and the solver starts in R'+1. An abort that reaches
# the window K clocks after the accumulator's done pulse kills the job from Y = R_a + K + 1.
KILL_AT_SOLVER_START = 2
KILL_AFTER_SOLVER_START = 3
SOLVER_START_AFTER_ACCUM = 3


def saturation_kill(gen, name, description, offset):
    cfg = gen.loop_config(accum_shift=SATURATING_SHIFTS)
    spare = gen.loop_spare(0)
    sc = gen.loop_scenario(name, description, 1470, cfg, [BEAM], 34000)
    sc.begin()
    case, c, control = sc.case, sc.c, sc.control
    assert control.solve_status == 0, (name, control.solve_status)

    # the decision that completes the iteration, and the abort against its solver start
    at_start = offset == KILL_AT_SOLVER_START
    comment = ("abort in the decision clock, so the kill starts in the solver start clock"
               if at_start else "abort in the solver start clock, so the kill starts a clock "
               "later")
    kill = [timed("accum", offset, adapt_ctrl.LOOP_CTRL, ABORT, comment)]
    if not at_start:
        kill.append(f"evat solve {SOLVER_START_AFTER_ACCUM}  # solver started in R'+1")
    dwell = dict(beam=BEAM, during=kill)
    if at_start:
        dwell["kill"] = adapt_ctrl.KILL_SOLVE_START
    else:
        dwell["interrupted"] = True
    (win, measurement, outcome), = sc.part([dwell])
    found = (outcome.kind, outcome.target)
    assert found == (adapt_ctrl.INTERRUPTED, spare), (name, found)
    if at_start:
        assert control.iteration.acc.clipped, (name, "the accumulator did not clip")
        assert control.counts["SATURATION_COUNT"] == 0, (name, control.counts)
    else:
        assert control.counts["SATURATION_COUNT"] == 1, (name, control.counts)
        assert adapt_ctrl.IRQ_LOOP_SATURATION in control.irq, (name, control.irq)
    control.abort()
    gen.loop_assert_dropped(name, control, c, BEAM, spare)
    assert_cleaned(sc, (BEAM,))
    gen.loop_wait_cleanup(case, latches=True)
    released(gen, sc, 0, measurement, "the capture of the killed iteration")
    sc.check([BEAM], "solve aborted, the spare FREE, the beam IDLE on its set"
             + (", the saturation not counted" if at_start else ", the saturation counted"))
    status(case, control, "no job, iteration, cleanup or latch")

    # the next iteration saturates too, and its count and flag come with its solver start
    outcome = next_iteration(sc, "after_kill")
    assert outcome.target == spare, (name, outcome.target)
    sc.meta["saturation_count"] = control.counts["SATURATION_COUNT"]
    sc.finish()


def loop_kill_solve_start_saturated(gen):
    saturation_kill(gen, "loop_kill_solve_start_saturated", "abort written in the decision "
                    "clock of a capture that completes an iteration whose accumulator clipped, "
                    "so the job is killed in the solver start clock and the saturation is not "
                    "counted, then the next iteration goes on trial", KILL_AT_SOLVER_START)


def loop_kill_solve_saturated(gen):
    saturation_kill(gen, "loop_kill_solve_saturated", "abort written in the solver start clock "
                    "of an iteration whose accumulator clipped, so the saturation is counted "
                    "before the kill, then the next iteration goes on trial",
                    KILL_AFTER_SOLVER_START)


CASES = {"loop_kill_solve_start_saturated": loop_kill_solve_start_saturated,
         "loop_kill_solve_saturated": loop_kill_solve_saturated}


def main():
    return gen_cases.run_cases(__doc__, CASES)


if __name__ == "__main__":
    sys.exit(main())
