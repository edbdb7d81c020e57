#!/usr/bin/env python3
"""Generates the top-level cases of a MapTrial and compile writes that the beam store refuses."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import gen_cases  # noqa: E402
from lbg_model import adapt_ctrl, stimulus  # noqa: E402
from lbg_model.params import CAPTURE_STATE_IDLE  # noqa: E402

# The compile write refused, past the hold index of these captures, so the slot keeps compiled
# entries on both sides of h and old ones above the refused write
REFUSED_ENTRY = 40
# The compile write refused in a saturating compile, below its hold index and above the first
# entries that saturate, so the compiler has counted saturated components when it stops
SATURATED_REFUSED_ENTRY = 28


def refused_iteration(gen, sc, refusal, label, saturated=False):
    """One iteration whose op the store refuses, checked against the control model. saturated
    says whether the compile has written saturated components before the refusal."""
    a = 1
    case, c, control = sc.case, sc.c, sc.control
    store = control.stores[c]
    spare = gen.loop_spare(0)
    map_before = store.map_word(a)
    (win, measurement, outcome), = sc.part([dict(beam=a)])
    found = (outcome.kind, outcome.target, bool(outcome.saturated))
    assert found == (adapt_ctrl.REFUSED, spare, saturated), (sc.name, found)
    found = (control.counts["REFUSED_COUNT"], sc.c in control.refusals)
    assert found == (1, False), (sc.name, "REFUSED_COUNT, refusal pending", found)
    gen.loop_wait_cleanup(case)
    case.op(f"refused {c} 1", f"one {refusal} refused by force")
    gen.loop_assert_dropped(sc.name, control, c, a, spare)
    assert store.map_word(a) == map_before, (sc.name, store.map_word(a))
    case.rd(adapt_ctrl.LOOP_STATUS, control.loop_status(), adapt_ctrl.LOOP_STATUS_MASK,
            "no job, no iteration, no cleanup, no latch")
    sc.results(0, measurement, "the capture of the refused iteration")
    gen.slot_status(case, 0, CAPTURE_STATE_IDLE, 0, False, "released by the control")
    sc.check([a], f"{refusal} refused: TARGET freed, beam IDLE on its set, nothing committed")
    sc.readback(spare, label)
    return outcome


def next_iteration(gen, sc):
    a = 1
    case, c, control = sc.case, sc.c, sc.control
    spare = gen.loop_spare(0)
    (win, measurement, outcome), = sc.part([dict(beam=a)])
    found = (outcome.kind, outcome.target, control.counts["REFUSED_COUNT"])
    assert found == (adapt_ctrl.ON_TRIAL, spare, 1), (sc.name, found)
    sc.wait_beam(a, "the next iteration goes on trial")
    case.op(f"refused {c} 1", "no further refusal")
    sc.check([a], "on trial after the refusal")
    sc.readback(spare, "on_trial")


def loop_maptrial_refused(gen):
    name = "loop_maptrial_refused"
    sc = gen.loop_scenario(name, "the beam store refuses the MapTrial of a compiled set, the "
                           "TARGET slot is freed and the beam stays on its set, then the next "
                           "iteration goes on trial", 1450, gen.loop_config(), [1], 34000)
    sc.begin()
    sc.control.refuse(sc.c, adapt_ctrl.REFUSE_MAP_TRIAL)
    sc.case.op(f"refuse {sc.c} maptrial 1", "the store refuses the next MapTrial")
    refused_iteration(gen, sc, "MapTrial", "compiled_unmapped")
    next_iteration(gen, sc)
    sc.finish()


def loop_compile_refused(gen):
    name = "loop_compile_refused"
    spare = gen.loop_spare(0)
    sc = gen.loop_scenario(name, f"the beam store refuses the compile write of entry "
                           f"{REFUSED_ENTRY}, the compile stops, the TARGET slot is freed with "
                           "the entries written before it and the beam stays on its set, then "
                           "the next iteration goes on trial", 1452, gen.loop_config(), [1],
                           34000)
    case, c, control = sc.case, sc.c, sc.control

    # known old words in the spare, so the entries the compile never wrote can be read back
    old = stimulus.pa_inverse_lut(sc.rng)
    control.load(c, spare, old)
    sc.begin(before=lambda case: case.load_lut(c, spare, old))
    control.refuse(c, adapt_ctrl.REFUSE_WRITE, REFUSED_ENTRY)
    case.op(f"refuse {c} write 1 {REFUSED_ENTRY}",
            f"the store refuses the compile write of entry {REFUSED_ENTRY}")
    outcome = refused_iteration(gen, sc, "compile write", "partly_compiled")
    kept = adapt_ctrl.lut_words(old)
    assert outcome.words[REFUSED_ENTRY:] == kept[REFUSED_ENTRY:]
    assert outcome.words[REFUSED_ENTRY - 1] != kept[REFUSED_ENTRY - 1]
    assert outcome.k_max + 1 < REFUSED_ENTRY, outcome.k_max
    sc.meta["refused_entry"] = REFUSED_ENTRY
    sc.meta["k_max"] = outcome.k_max
    next_iteration(gen, sc)
    sc.finish()


def loop_compile_refused_saturation(gen):
    name = "loop_compile_refused_saturation"
    spare = gen.loop_spare(0)
    cfg = gen.loop_config(step=gen_cases.LOOP_SATURATING_STEP)
    sc = gen.loop_scenario(name, f"a compile that saturates is stopped by a refused write of "
                           f"entry {SATURATED_REFUSED_ENTRY} after it has written saturated "
                           "entries, the control neither counts nor flags that saturation, then "
                           "the next iteration's saturating compile is counted and goes on trial",
                           1453, cfg, [1], 34000)
    case, c, control = sc.case, sc.c, sc.control
    old = stimulus.pa_inverse_lut(sc.rng)
    control.load(c, spare, old)
    sc.begin(before=lambda case: case.load_lut(c, spare, old))
    control.refuse(c, adapt_ctrl.REFUSE_WRITE, SATURATED_REFUSED_ENTRY)
    case.op(f"refuse {c} write 1 {SATURATED_REFUSED_ENTRY}",
            f"the store refuses the compile write of entry {SATURATED_REFUSED_ENTRY}")
    outcome = refused_iteration(gen, sc, "saturating compile write", "partly_compiled", True)
    assert outcome.k_max + 1 >= SATURATED_REFUSED_ENTRY, outcome.k_max
    assert control.counts["SATURATION_COUNT"] == 0 and not control.irq
    kept = adapt_ctrl.lut_words(old)
    assert outcome.words[SATURATED_REFUSED_ENTRY:] == kept[SATURATED_REFUSED_ENTRY:]
    sc.meta["refused_entry"] = SATURATED_REFUSED_ENTRY
    sc.meta["k_max"] = outcome.k_max
    sc.meta["saturated_written"] = outcome.saturated
    next_iteration(gen, sc)
    assert control.counts["SATURATION_COUNT"] == 1
    assert control.irq == {adapt_ctrl.IRQ_LOOP_SATURATION, adapt_ctrl.IRQ_LOOP_TRIAL}
    sc.finish()


CASES = {"loop_maptrial_refused": loop_maptrial_refused,
         "loop_compile_refused": loop_compile_refused,
         "loop_compile_refused_saturation": loop_compile_refused_saturation}


def main():
    return gen_cases.run_cases(__doc__, CASES)


if __name__ == "__main__":
    sys.exit(main())
