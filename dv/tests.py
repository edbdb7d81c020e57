"""Test table of the project, read by dv/run_tests.py.

Each entry names a test, the build it needs and the command that runs it, both run from the
repository root. Tests that give the same build command share one build, which runs once before
any test. A test passes when its command exits with 0 and prints no error line. Known failures
are listed in the known-issues table of doc/known_issues.rst.
"""

from dataclasses import dataclass, replace
from pathlib import Path


@dataclass(frozen=True)
class Test:
    name: str
    run: str
    build: str = ""
    timeout: int = 900
    suite: str = "ci"


PRIMITIVES = "build/unit_primitives/Vtb"
RANDOM_INIT = "+verilator+rand+reset+2"

TESTS = [
    Test(
        "unit_fifo",
        f"{PRIMITIVES} +unit=fifo +verilator+seed+1 {RANDOM_INIT}",
        build="make -s unit-primitives",
    ),
    Test(
        "unit_fifo_seed2",
        f"{PRIMITIVES} +unit=fifo +verilator+seed+2 {RANDOM_INIT}",
        build="make -s unit-primitives",
    ),
    Test(
        "unit_ram",
        f"{PRIMITIVES} +unit=ram +verilator+seed+1 {RANDOM_INIT}",
        build="make -s unit-primitives",
    ),
    Test(
        "unit_skid",
        f"{PRIMITIVES} +unit=skid +verilator+seed+1 {RANDOM_INIT}",
        build="make -s unit-primitives",
    ),
]

# Reference model: self-tests, case generation and the measured targets.  A top-level test of
# build B uses TOP_BUILD[B], which compiles the testbench and generates build/cases/B, so every
# test of that build shares one build step.
TOP_BUILD = {
    build: f"make -s sim SIM_BUILD={build} && python3 dv/model/gen_cases.py --build {build}"
    for build in ("large", "small")
}
TOP_SIM = {build: f"build/sim_{build}/Vlbg_tb" for build in ("large", "small")}


def metrics_run(build):
    out = f"build/metrics/{build}"
    sims = " ; ".join(
        f"{TOP_SIM[build]} +case=build/cases/{build}/{case} +outdir={out} +seed=1"
        for case in ("hb_tones", "cfr_ofdm"))
    return (f"mkdir -p {out} && rm -f {out}/out_*.hex && {{ {sims} ; }} ; "
            f"python3 dv/model/metrics.py --no-model --build {build} --dump-dir build/metrics")


TESTS += [
    Test("model_selftest", "python3 dv/model/test_model.py"),
    Test("model_cases", "python3 dv/model/gen_cases.py --out build/model/cases_check"),
    Test("metrics_model", "python3 dv/model/metrics.py --no-cases"),
    Test("metrics_large", metrics_run("large"), build=TOP_BUILD["large"], timeout=1800),
    Test("metrics_small", metrics_run("small"), build=TOP_BUILD["small"], timeout=1800),
]

# Testbench plant against the Python plant on the same DAC stream, with a capture of its
# observation read back through APB and one rejected for clipping
TESTS += [
    Test(f"plant_check_{build}",
         f"python3 dv/model/plant_check.py --build {build} --sim {TOP_SIM[build]}"
         f" --out build/plant_check/{build}",
         build=TOP_BUILD[build])
    for build in ("large", "small")
]

# GMP actuator: bit-exact unit runs against dv/unit/gmp/gmp_model.py and the accuracy target
TESTS += [
    Test(
        "unit_gmp",
        "python3 dv/unit/gmp/run_gmp.py --build large --seed 1",
        build="make -s unit-gmp",
    ),
    Test(
        "unit_gmp_seed2",
        "python3 dv/unit/gmp/run_gmp.py --build large --seed 2",
        build="make -s unit-gmp",
    ),
    Test(
        "unit_gmp_small",
        "python3 dv/unit/gmp/run_gmp.py --build small --seed 3",
        build="make -s unit-gmp-small",
    ),
    Test("gmp_error", "python3 dv/unit/gmp/gmp_error.py"),
]

# Arithmetic primitives and the half-band interpolator against dv/unit/recip/prim_model.py and
# dv/unit/hb/hb_model.py, and the measured accuracy and filter figures
RANDOM_SEED1 = f"+verilator+seed+1 {RANDOM_INIT}"
TESTS += [
    Test(
        "unit_recip",
        "python3 dv/unit/recip/prim_model.py --out build/unit_recip/cases --count 20000 --seed 1"
        f" && build/unit_recip/Vtb +cases=build/unit_recip/cases +count=20000 +seed=7 {RANDOM_SEED1}",
        build="make -s unit-recip",
    ),
    Test("recip_accuracy",
         "python3 rtl/common/gen_recip_seed.py --check && python3 dv/unit/recip/prim_model.py --accuracy"),
    Test(
        "unit_hb",
        "python3 dv/unit/hb/hb_model.py --out build/unit_hb/cases --seed 3"
        f" && build/unit_hb/Vtb +cases=build/unit_hb/cases {RANDOM_SEED1}",
        build="make -s unit-hb",
    ),
    Test(
        "unit_hb_small",
        "python3 dv/unit/hb/hb_model.py --out build/unit_hb_small/cases --seed 4 --small"
        f" && build/unit_hb_small/Vtb +cases=build/unit_hb_small/cases {RANDOM_SEED1}",
        build="make -s unit-hb-small",
    ),
    Test("hb_coeffs", "python3 rtl/hb/gen_hb_coeffs.py --check"),
]

# Peak-cancellation CFR: bit-exact unit runs against dv/unit/cfr/cfr_ref.py, with gaps, enable
# and threshold changes, clears in mid-stream, CPG exhaustion and a complex pulse
CFR_UNIT = "python3 dv/unit/cfr/run_cfr.py"
TESTS += [
    Test(
        "unit_cfr",
        f"{CFR_UNIT} --build large --seed 1 --samples 12000 --gap 30 --change 400 --complex-pulse",
        build="make -s unit-cfr",
    ),
    Test(
        "unit_cfr_clear",
        f"{CFR_UNIT} --build large --seed 2 --samples 8000 --gap 50 --clear-at 4000 --bursts 80",
        build="make -s unit-cfr",
    ),
    Test(
        "unit_cfr_small",
        f"{CFR_UNIT} --build small --seed 3 --samples 8000 --gap 20 --change 400 --clear-at 3000 "
        "--complex-pulse",
        build="make -s unit-cfr-small",
    ),
    Test(
        "unit_cfr_measure",
        f"{CFR_UNIT} --build large --seed 11 --samples 200000 --gap 0 --bursts 0 --rms 5000 "
        "--papr 7.5 --measure",
        build="make -s unit-cfr",
    ),
]


# Top-level testbench: every generated case of dv/model/gen_cases.py and every hand-written
# script of dv/tests/cases/ in both builds, from random initial state on fixed seeds, and a few
# of them again on a second initial state and stimulus seed
def _generated_cases():
    import ast
    source = (Path(__file__).resolve().parent / "model" / "gen_cases.py").read_text()
    for node in ast.parse(source).body:
        if isinstance(node, ast.Assign) and any(
                isinstance(t, ast.Name) and t.id == "CASES" for t in node.targets):
            return list(ast.literal_eval(node.value))
    raise RuntimeError("dv/model/gen_cases.py has no CASES list")


def _top_run(build, name, case, seed, init_seed):
    out = f"build/tests/out/{name}"
    return (f"mkdir -p {out} && {TOP_SIM[build]} +case={case} +seed={seed} +outdir={out} "
            f"+verilator+seed+{init_seed} {RANDOM_INIT}")


TOP_GENERATED = _generated_cases()
TOP_SCRIPTS = sorted(p.stem for p in (Path(__file__).resolve().parent / "tests" / "cases").glob(
    "*.txt"))
# The large build runs the switch-commit sweep only on the commit clock and one clock either side,
# and leaves the low-pass tones, whose filter is the same in both builds, to the small build
TOP_SMALL_ONLY = [f"loop_switch_commit_{side}{k}" for side in "mp" for k in (2, 3, 4)]
TOP_SMALL_ONLY += ["adapt_lowpass_tones"]
TOP_SECOND_INIT = ["regs_reset", "hb_passthrough", "gmp_random", "reset_traffic", "reenable",
                   "loop_iteration", "loop_spares", "loop_disable_compile", "loop_solve_abort_reset",
                   "loop_compile_abort_reset"]

for _build in ("large", "small"):
    for _case in TOP_GENERATED:
        if _build == "large" and _case in TOP_SMALL_ONLY:
            continue
        TESTS.append(
            Test(f"top_{_build}_{_case}",
                 _top_run(_build, f"top_{_build}_{_case}", f"build/cases/{_build}/{_case}", 1, 1),
                 build=TOP_BUILD[_build]))
        if _case in TOP_SECOND_INIT:
            TESTS.append(
                Test(f"top_{_build}_{_case}_init2",
                     _top_run(_build, f"top_{_build}_{_case}_init2",
                              f"build/cases/{_build}/{_case}", 2, 2),
                     build=TOP_BUILD[_build]))
    for _script in TOP_SCRIPTS:
        TESTS.append(
            Test(f"top_{_build}_{_script}",
                 _top_run(_build, f"top_{_build}_{_script}", f"dv/tests/cases/{_script}.txt", 1, 1),
                 build=TOP_BUILD[_build]))
    TESTS.append(
        Test(f"top_{_build}_regs_reset_values_init2",
             _top_run(_build, f"top_{_build}_regs_reset_values_init2",
                      "dv/tests/cases/regs_reset_values.txt", 2, 3),
             build=TOP_BUILD[_build]))

# A MapTrial and compile writes that the testbench makes the beam store refuse, kills that meet
# a control op at the store port, a trial decision, a beat waiting at the accumulator or a
# saturated solver start, the order and clocks of a cleanup's ops, and FORCEs that meet a
# timer's or a cleanup's Rollback, from their own case generators
REFUSAL_CASES = ["loop_maptrial_refused", "loop_compile_refused",
                 "loop_compile_refused_saturation"]
KILL_CASES = ["loop_kill_open_abort", "loop_kill_reopen_disable", "loop_kill_maptrial_loop_off",
              "loop_kill_drop_abort", "loop_kill_open_held", "loop_kill_maptrial_held",
              "loop_kill_timeout_held", "loop_kill_accept_decision", "loop_kill_rollback_decision",
              "loop_kill_accum_abort", "loop_kill_accum_loop_off", "loop_kill_accum_disable"]
SATURATION_KILL_CASES = ["loop_kill_solve_start_saturated", "loop_kill_solve_saturated"]
CLEANUP_CASES = ["loop_cleanup_trial_first_measure", "loop_cleanup_trial_first_compile",
                 "loop_cleanup_free_first_idle", "loop_cleanup_first_op",
                 "loop_cleanup_first_op_disable"]
FORCE_CASES = ["loop_force_timer_m1", "loop_force_timer", "loop_force_timer_p1",
               "loop_force_timer_p2", "loop_force_cleanup_m1", "loop_force_cleanup",
               "loop_force_cleanup_p1", "loop_force_cleanup_p2"]
# Refused accesses and requests that meet on one slot, register or job, from their own
# case generator
ERROR_CASES = ["cfr_pulse_gate", "window_align", "commit_streaming", "beam_start_wrap",
               "remap_preload", "adapt_release_edge", "adapt_weight_take",
               "adapt_release_take",
               "loop_busy_held_reserve", "loop_accept_remap_held", "loop_compile_window_traffic",
               "loop_trials_timeout_together", "loop_off_trial", "loop_force_counted",
               "loop_margin_clock", "loop_force_held_rollback", "loop_refused_tracking",
               "loop_request_decline", "loop_solve_busy"]
# Writes placed on the take clock of a queued capture, timers expiring there, and a CFR
# threshold commit while samples flow
COLLISION_CASES = ["adapt_measure_take_m1", "adapt_measure_take", "adapt_measure_take_p1",
                   "loop_off_take_m1", "loop_off_take", "loop_off_take_p1", "loop_on_take_m1",
                   "loop_on_take",
                   "loop_force_take",
                   "loop_force_take_rollback", "loop_force_take_m1", "loop_force_take_p1",
                   "loop_iter_timeout_take", "loop_trial_timeout_take", "cfr_threshold_commit"]
for _generator, _cases in (("gen_refusal_case.py", REFUSAL_CASES),
                           ("gen_kill_cases.py", KILL_CASES),
                           ("gen_saturation_kill_cases.py", SATURATION_KILL_CASES),
                           ("gen_cleanup_cases.py", CLEANUP_CASES),
                           ("gen_force_cases.py", FORCE_CASES),
                           ("gen_error_cases.py", ERROR_CASES),
                           ("gen_collision_cases.py", COLLISION_CASES)):
    for _case in _cases:
        TESTS.append(
            Test(f"top_small_{_case}",
                 f"python3 dv/model/{_generator} --build small --case {_case} && "
                 + _top_run("small", f"top_small_{_case}", f"build/cases/small/{_case}", 1, 1),
                 build=TOP_BUILD["small"]))

# Register bank against the register table, and the package, header and table kept in step
REGS_UNIT = {"large": "build/unit_regs/Vtb", "small": "build/unit_regs_small/Vtb"}
TESTS += [
    Test("unit_regs", f"{REGS_UNIT['large']} +seed=1 +verilator+seed+1 {RANDOM_INIT}",
         build="make -s unit-regs"),
    Test("unit_regs_seed2", f"{REGS_UNIT['large']} +seed=2 +verilator+seed+2 {RANDOM_INIT}",
         build="make -s unit-regs"),
    Test("unit_regs_small", f"{REGS_UNIT['small']} +seed=3 +verilator+seed+3 {RANDOM_INIT}",
         build="make -s unit-regs-small"),
    Test("regs_header", "python3 dv/unit/regs/check_header.py"),
]

# Beam store and switcher together, against the testbench's own model of the switcher section
BEAM_UNIT = {"large": "build/unit_beam/Vtb", "small": "build/unit_beam_small/Vtb"}
TESTS += [
    Test("unit_beam", f"{BEAM_UNIT['large']} +seed=1 +clocks=400000 +verilator+seed+1 {RANDOM_INIT}",
         build="make -s unit-beam"),
    Test("unit_beam_seed2",
         f"{BEAM_UNIT['large']} +seed=2 +clocks=400000 +verilator+seed+2 {RANDOM_INIT}",
         build="make -s unit-beam"),
    Test("unit_beam_small",
         f"{BEAM_UNIT['small']} +seed=1 +clocks=400000 +verilator+seed+1 {RANDOM_INIT}",
         build="make -s unit-beam-small"),
]

# Capture engine against the testbench's own model of the capture section
CAPTURE_UNIT = {"large": "build/unit_capture/Vtb", "small": "build/unit_capture_small/Vtb"}
TESTS += [
    Test("unit_capture", f"{CAPTURE_UNIT['large']} +seed=1 +verilator+seed+1 {RANDOM_INIT}",
         build="make -s unit-capture"),
    Test("unit_capture_small", f"{CAPTURE_UNIT['small']} +seed=2 +verilator+seed+2 {RANDOM_INIT}",
         build="make -s unit-capture-small"),
    Test("unit_capture_double_reject",
         f"{CAPTURE_UNIT['large']} +seed=3 +double_reject +verilator+seed+3 {RANDOM_INIT}",
         build="make -s unit-capture"),
    Test("unit_capture_small_double_reject",
         f"{CAPTURE_UNIT['small']} +seed=4 +double_reject +verilator+seed+4 {RANDOM_INIT}",
         build="make -s unit-capture-small"),
]

# Binary32 FMA against softfloatpy, and the quality monitor against its directed model
TESTS += [
    Test("unit_fma",
         "python3 dv/unit/fma/gen_fma_vectors.py --out build/unit_fma/vectors_1.hex --seed 1"
         f" && build/unit_fma/Vtb +vectors=build/unit_fma/vectors_1.hex +seed=1 {RANDOM_SEED1}",
         build="make -s unit-fma"),
    Test("unit_fma_seed2",
         "python3 dv/unit/fma/gen_fma_vectors.py --out build/unit_fma/vectors_2.hex --seed 2"
         " --count 400000"
         " && build/unit_fma/Vtb +vectors=build/unit_fma/vectors_2.hex +seed=2 +gap=50"
         f" +verilator+seed+2 {RANDOM_INIT}",
         build="make -s unit-fma"),
    Test("unit_quality",
         "python3 dv/unit/quality/quality_model.py --out build/unit_quality/cases --seed 1"
         f" && build/unit_quality/Vtb +cases=build/unit_quality/cases +seed=1 {RANDOM_SEED1}",
         build="make -s unit-quality"),
    Test("unit_quality_seed2",
         "python3 dv/unit/quality/quality_model.py --out build/unit_quality/cases2 --seed 2"
         " && build/unit_quality/Vtb +cases=build/unit_quality/cases2 +seed=2"
         f" +verilator+seed+2 {RANDOM_INIT}",
         build="make -s unit-quality"),
    Test("quality_filter", "python3 rtl/adapt/gen_quality_filter.py --check"),
]

# Normal-equation accumulator, solver and LUT compiler against dv/model/lbg_model/accum.py,
# solver.py and compiler.py bit for bit, and the solver's accuracy against SciPy
TESTS += [
    Test("unit_accum", "python3 dv/unit/accum/run_accum.py --seed 1", build="make -s unit-accum"),
    Test("unit_accum_seed2", "python3 dv/unit/accum/run_accum.py --seed 2 --short",
         build="make -s unit-accum"),
    Test("unit_accum_small",
         "python3 dv/unit/accum/run_accum.py --seed 3 --short --binary build/unit_accum_small/Vtb",
         build="make -s unit-accum-small"),
    Test("unit_solver", "python3 dv/unit/solver/run_solver.py --seed 1", build="make -s unit-solver"),
    Test("unit_solver_seed2",
         "python3 dv/unit/solver/run_solver.py --seed 2 --out build/unit_solver_run2",
         build="make -s unit-solver"),
    Test("solver_seed", "python3 rtl/adapt/gen_solver_seed.py --check"),
    Test("unit_compiler", "python3 dv/unit/compiler/run_compiler.py --build large --seed 1",
         build="make -s unit-compiler"),
    Test("unit_compiler_seed2", "python3 dv/unit/compiler/run_compiler.py --build large --seed 2",
         build="make -s unit-compiler"),
    Test("unit_compiler_small", "python3 dv/unit/compiler/run_compiler.py --build small --seed 3",
         build="make -s unit-compiler-small"),
    Test("solver_accuracy",
         "python3 dv/model/solver_accuracy.py --per-condition 3 --seed 1"
         " --rtl build/unit_solver/Vtb --out build/solver_accuracy",
         build="make -s unit-solver"),
]

# Time and gain alignment against injected delays and gains, and the Farrow table's error
TESTS += [
    Test("unit_align", "python3 dv/unit/align/run_align.py --build large --seed 1",
         build="make -s unit-align"),
    Test("unit_align_seed2", "python3 dv/unit/align/run_align.py --build large --seed 2",
         build="make -s unit-align"),
    Test("unit_align_small", "python3 dv/unit/align/run_align.py --build small --seed 3",
         build="make -s unit-align-small"),
    Test("farrow_coeffs", "python3 rtl/adapt/gen_farrow_coeffs.py --check"),
]

# Error low-pass of the observation model: the committed table and its measured response
TESTS += [
    Test("error_lowpass_coeffs", "python3 rtl/adapt/gen_error_lowpass.py --check"),
]

# Capture reader and equalizer of the adaptation engine against the testbench's own
# model of the engine section
TESTS += [
    Test("unit_adapt_reader",
         f"build/unit_adapt_reader/Vtb +seed=1 +verilator+seed+1 {RANDOM_INIT}",
         build="make -s unit-adapt_reader"),
    Test("unit_adapt_reader_seed2",
         f"build/unit_adapt_reader/Vtb +seed=2 +verilator+seed+2 {RANDOM_INIT}",
         build="make -s unit-adapt_reader"),
    Test("unit_adapt_reader_small",
         f"build/unit_adapt_reader_small/Vtb +seed=1 +verilator+seed+1 {RANDOM_INIT}",
         build="make -s unit-adapt_reader-small"),
]

# Error stage of the observation model against the formulas of its specification, with
# backpressure, resets and the low-pass response on tones
TESTS += [
    Test("unit_obs_model", "python3 dv/unit/obs_model/run_obs_model.py --seed 1",
         build="make -s unit-obs_model"),
    Test("unit_obs_model_seed2", "python3 dv/unit/obs_model/run_obs_model.py --seed 2",
         build="make -s unit-obs_model"),
]

# Closed loop on the testbench plant in miniature: firmware calibration of one beam, then one
# iteration of one capture run by the design, its trial decision against the reference model
TESTS += [
    Test(f"closed_loop_smoke_{build}",
         f"python3 dv/model/closed_loop_tb.py --smoke --build {build} --count 1024"
         f" --sim {TOP_SIM[build]} --out build/closed_loop_smoke",
         build=TOP_BUILD[build], timeout=1800)
    for build in ("large", "small")
]

# The large build's closed-loop smoke run and its longest loop cases, each of which has a twin
# in the small build, run in make test-long instead of make test, so that CI on two cores stays
# within its time
LONG_TESTS = ["closed_loop_smoke_large"] + [
    f"top_large_loop_{case}" for case in (
        "trial_one_port", "spares", "spares_init2", "margin_four", "margin_one",
        "compile_abort_reset", "compile_abort_reset_init2", "trial_counted_timeout",
        "remap_timeouts", "reload_noref", "queued", "port_figures", "busy_refusals",
        "nonfinite", "force", "edge_lags", "trial_port", "timeout_lowered", "trial_timer",
        "iteration_traffic", "rejects", "low_power_pivot", "compile_saturation", "obs_watchdog",
        "stale", "rollback", "held_compile", "distortion_free")]
_missing = set(LONG_TESTS) - {t.name for t in TESTS}
if _missing:
    raise RuntimeError(f"LONG_TESTS names no test: {', '.join(sorted(_missing))}")
TESTS = [replace(t, suite="long") if t.name in LONG_TESTS else t for t in TESTS]
