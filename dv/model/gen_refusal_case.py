#!/usr/bin/env python3
"""Generates the top-level case of a MapTrial that the beam store refuses."""

import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import gen_cases  # noqa: E402
from lbg_model import adapt_ctrl, hb  # noqa: E402
from lbg_model.params import BUILDS, CAPTURE_STATE_IDLE  # noqa: E402

CASE = "loop_maptrial_refused"


def map_trial_refused(control, chain, outcome):
    """The control model after a job whose MapTrial the store refused. The job has run as one
    interrupted after its compile, so the beam is IDLE on its old set and the control has freed
    the TARGET slot, which keeps the compiled words, and REFUSED_COUNT has advanced with no
    interrupt bit set."""
    assert outcome.kind == adapt_ctrl.INTERRUPTED and outcome.words is not None, outcome.kind
    assert not outcome.saturated
    control.stores[chain].contents[outcome.target] = outcome.words
    control.count("REFUSED_COUNT")


def loop_maptrial_refused(gen):
    a = 1
    cfg = gen.loop_config()
    spare = gen.loop_spare(0)
    sc = gen.loop_scenario(CASE, "the beam store refuses the MapTrial of a compiled set, the "
                           "TARGET slot is freed and the beam stays on its set, then the next "
                           "iteration goes on trial", 1450, cfg, [a], 34000)
    case, c, control = sc.case, sc.c, sc.control
    store = control.stores[c]
    sc.begin()
    map_before = store.map_word(a)
    case.op(f"refuse {c} maptrial 1", "the store refuses the next MapTrial")
    (win, measurement, outcome), = sc.part([dict(beam=a, interrupted=True)])
    assert outcome.target == spare
    map_trial_refused(control, c, outcome)
    gen.loop_wait_cleanup(case)
    case.op(f"refused {c} 1", "one MapTrial refused by force")
    assert store.map_word(a) == map_before and store.state[spare] == adapt_ctrl.SLOT_FREE
    assert control.beam_state(c, a) == adapt_ctrl.IDLE and not store.on_trial(a)
    sc.results(0, measurement, "the capture of the refused iteration")
    gen.slot_status(case, 0, CAPTURE_STATE_IDLE, 0, False, "released by the control")
    sc.check([a], "MapTrial refused: TARGET freed, beam IDLE on its set, nothing committed")
    sc.readback(spare, "compiled_unmapped")
    (win, measurement, outcome), = sc.part([dict(beam=a)])
    assert outcome.kind == adapt_ctrl.ON_TRIAL and outcome.target == spare
    sc.wait_beam(a, "the next iteration goes on trial")
    case.op(f"refused {c} 1", "no further refusal")
    sc.check([a], "on trial after the refusal")
    sc.readback(spare, "on_trial")
    sc.finish()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=str(gen_cases.DEFAULT_ROOT), help="root of build/cases")
    parser.add_argument("--build", choices=sorted(BUILDS), action="append")
    args = parser.parse_args()

    coeffs = hb.coefficients_from_spec()
    for build_name in args.build or sorted(BUILDS):
        generator = gen_cases.Generator(build_name, args.out, coeffs)
        loop_maptrial_refused(generator)
        for folder in generator.written:
            print(f"wrote {folder}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
