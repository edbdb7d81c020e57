#!/usr/bin/env python3
"""Solver unit test: systems from the sweep and the accumulator model, a run of tb_solver, and a
bit-exact compare of every coefficient and every FMA operation with the solver model, then
programs of dependent operations on the issue unit alone (issue_cases.py)."""

import argparse
import collections
import os
import subprocess
import sys

import numpy as np

REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(REPO, "dv", "model"))

from lbg_model import accum, fp32, solver  # noqa: E402

import issue_cases  # noqa: E402

# FMA latency of the FMA section, and the clocks from start to done of a solve that the solver
# section states, a base and a count per refinement step
FMA_LATENCY = 13
SOLVE_CLOCKS_BASE = 59533
SOLVE_CLOCKS_PER_REFINE = 58126
MASK48 = (1 << 48) - 1


class Case:
    def __init__(self, ident, re, im, cfg, name="", abort_at=-1, reset_at=-1, restart_at=-1,
                 junk=True, trace=False, gap=3, expect_nonfinite=False, in_flight=False):
        self.ident = ident
        self.re = list(re)
        self.im = list(im)
        self.cfg = cfg
        self.name = name
        self.abort_at = abort_at
        self.reset_at = reset_at
        self.restart_at = restart_at
        self.junk = junk
        self.trace = trace
        self.gap = gap
        self.expect_nonfinite = expect_nonfinite
        self.in_flight = in_flight

    def write(self, f):
        shifts = sum(s << (4 * c) for c, s in enumerate(self.cfg.shifts))
        f.write(f"case {self.ident} {self.cfg.regularization:08x} {self.cfg.step_size:08x} "
                f"{self.cfg.pivot_threshold:08x} {self.cfg.refine_steps} {self.abort_at} "
                f"{self.reset_at} {self.restart_at} {int(self.junk)} {int(self.trace)} "
                f"{self.gap} {shifts:040x}\n")
        for re, im in zip(self.re, self.im):
            f.write(f"{re & MASK48:012x} {im & MASK48:012x}\n")


def parse_log(path):
    runs = []
    current = None
    with open(path) as f:
        for line in f:
            fields = line.split()
            kind = fields[0]
            if kind == "C":
                current = {"id": int(fields[1]), "start": int(fields[2]), "done": None,
                           "abort": None, "aborted": None, "reset": None, "restart": None,
                           "coef": [None] * solver.N, "trace": [], "counts": None, "early": None,
                           "in_flight": None, "first_reads": None}
                runs.append(current)
            elif kind == "F":
                current["trace"].append(tuple(int(v, 16) for v in fields[1:4]))
            elif kind == "D":
                current["done"] = (int(fields[1]), int(fields[2]), int(fields[3]))
            elif kind == "B":
                current["abort"] = int(fields[1])
                current["in_flight"] = int(fields[2])
            elif kind == "E":
                current["aborted"] = int(fields[1])
            elif kind == "Z":
                current["reset"] = int(fields[1])
                current["in_flight"] = int(fields[2])
            elif kind == "X":
                current["restart"] = int(fields[1])
            elif kind == "P":
                current["early"] = int(fields[1])
            elif kind == "H":
                current["first_reads"] = tuple(int(v) for v in fields[1:5])
            elif kind == "N":
                current["counts"] = tuple(int(v) for v in fields[1:6])
            elif kind == "K":
                current["coef"][int(fields[1])] = (int(fields[2], 16), int(fields[3], 16))
    return runs


def simulate(binary, cases, work, seed=1, trace=True):
    """Run tb_solver over the cases, returns (runs, errors)."""
    os.makedirs(work, exist_ok=True)
    case_path = os.path.join(work, f"cases_{seed}.txt")
    log_path = os.path.join(work, f"out_{seed}.txt")
    with open(case_path, "w") as f:
        for case in cases:
            case.write(f)
    binary = os.path.abspath(binary)
    if not os.path.exists(binary):
        return [], [f"no testbench binary {binary}"]
    run = subprocess.run([binary, f"+cases={case_path}", f"+out={log_path}",
                          f"+verilator+seed+{seed}", "+verilator+rand+reset+2"],
                         cwd=work, capture_output=True, text=True, timeout=1800)
    sys.stdout.write(run.stdout[-3000:])
    errors = [line for line in (run.stdout + run.stderr).splitlines()
              if line.startswith(("%Error", "%Fatal", "ERROR:"))]
    if run.returncode != 0:
        errors.append(f"simulation exited with {run.returncode}")
        sys.stdout.write(run.stderr[-3000:])
    runs = parse_log(log_path) if os.path.exists(log_path) else []
    if len(runs) != len(cases):
        errors.append(f"{len(runs)} solves logged, {len(cases)} run")
    return runs, errors


def first_missing(expected, seen):
    """First operation of the program (in program order) that the design did not issue."""
    counter = collections.Counter(seen)
    for n, op in enumerate(expected):
        if counter[op] > 0:
            counter[op] -= 1
        else:
            return n, op
    return None


def compare(case, run, result, trace=True):
    problems = []
    zero = [(0, 0)] * solver.N
    issues, results, reads, last_issue, latency = run["counts"] or (None,) * 5
    if None in run["coef"]:
        return ["coefficients not logged, the run stopped early"]
    if case.in_flight and not run["in_flight"]:
        problems.append("no FMA result in flight at the abort or reset")
    if run["reset"] is not None:
        if run["done"] is not None:
            problems.append("done after a reset")
        if run["coef"] != zero:
            problems.append("coefficients not +0 after a reset")
        return problems
    if run["abort"] is not None and run["done"] is None:
        if run["aborted"] is None:
            problems.append("busy never fell after the abort")
        if last_issue is not None and last_issue >= run["abort"] + 2:
            problems.append(f"FMA issue in clock {last_issue}, abort in clock {run['abort']}")
        if run["coef"] != zero:
            problems.append("coefficients not +0 after an abort")
        return problems
    if run["done"] is None:
        return ["no done pulse"]
    if run["abort"] is not None and run["start"] < run["abort"] < run["done"][0]:
        # busy is high from the clock after the start until the done clock
        return [f"done in clock {run['done'][0]} after an abort in clock {run['abort']}"]
    if None in run["coef"]:
        return ["coefficients not logged, the run stopped early"]
    if latency is not None and latency != FMA_LATENCY and issues:
        problems.append(f"FMA result {latency} clocks after its issue, the FMA section states "
                        f"{FMA_LATENCY}")
    pivot_fail = bool(run["done"][1])
    if pivot_fail != result.pivot_fail:
        problems.append(f"pivot_fail {int(pivot_fail)}, model {int(result.pivot_fail)} "
                        f"(model fails at column {result.fail_column})")
    nonfinite = bool(run["done"][2])
    if nonfinite != result.nonfinite:
        problems.append(f"nonfinite {int(nonfinite)}, model {int(result.nonfinite)}")
    if issues != result.operations:
        problems.append(f"{issues} FMA operations issued, model {result.operations}")
    if results != issues:
        problems.append(f"{results} FMA results for {issues} issues")
    done_clock = run["done"][0]
    if run["early"] is not None and run["early"] < done_clock:
        problems.append(f"coefficients leave +0 in clock {run['early']}, "
                        f"{done_clock - run['early']} clocks before done")
    if not result.pivot_fail:
        clocks = done_clock - run["start"]
        want = SOLVE_CLOCKS_BASE + SOLVE_CLOCKS_PER_REFINE * case.cfg.refine_steps
        if clocks != want:
            problems.append(f"{clocks} clocks from start to done, the solver section states "
                            f"{want} for {case.cfg.refine_steps} refinement steps")
        # every solve reads a result through port X, through port Y and as the destination
        # of a later operation in the first clock after its write
        first = run["first_reads"]
        if first is None:
            problems.append("no count of the reads that follow their write")
        elif min(first[0], first[1], first[3]) == 0:
            problems.append(f"reads in the clock after their write: port X {first[0]}, "
                            f"port Y {first[1]}, destination {first[3]}, expected some of each")
    bad = [c for c in range(solver.N) if run["coef"][c] != result.coef[c]]
    if bad:
        c = bad[0]
        seen, want = run["coef"][c], result.coef[c]
        problems.append(f"{len(bad)} coefficients differ, column {c}: "
                        f"{seen[0]:08x} {seen[1]:08x}, model {want[0]:08x} {want[1]:08x}")
    if trace and result.trace is not None and run["trace"]:
        expected = [op[:3] for op in result.trace]
        missing = first_missing(expected, run["trace"])
        if missing is not None:
            n, op = missing
            problems.append(f"operation {n} of the program, fma({op[0]:08x}, {op[1]:08x}, "
                            f"{op[2]:08x}), was never issued")
        extra = collections.Counter(run["trace"]) - collections.Counter(expected)
        if extra:
            op = next(iter(extra))
            problems.append(f"{sum(extra.values())} operations not in the program, e.g. "
                            f"fma({op[0]:08x}, {op[1]:08x}, {op[2]:08x})")
    return problems


def low_power_entries(rng, samples=1024, amplitude=40):
    """Accumulator contents of one capture of a low-power symbol."""
    model = accum.Accumulator()
    x_delay = [0, 1, 2, 3, 0, 0, 1, 2]
    mag_delay = [0, 1, 2, 3, 1, 2, 0, 0]
    for n in range(7 + samples):
        x = tuple(int(v) for v in rng.integers(-amplitude, amplitude + 1, 2))
        e = tuple(int(v) for v in rng.integers(-3, 4, 2))
        model.beat(x, e, n < 7, x_delay, mag_delay, [0] * 5)
    return [int(v) for v in model.acc_re], [int(v) for v in model.acc_im]


def signal_entries(rng, samples=2048, rms=3000.0):
    """Accumulator contents of a clipped Gaussian signal and a mild cubic error, with the
    column shifts picked from the peak as the accumulator section describes."""
    model = accum.Accumulator()
    x = rng.normal(0.0, rms, (samples + 7, 2))
    magnitude = np.hypot(x[:, 0], x[:, 1])
    peak = 4.0 * rms
    x = np.where(magnitude[:, None] > peak, x * (peak / np.maximum(magnitude, 1.0))[:, None], x)
    x = np.rint(x).astype(np.int64)
    peak = max(1.0, float(np.max(np.hypot(x[:, 0], x[:, 1]))))
    shifts = [min(15, int(np.floor(p * np.log2(32767.0 / peak)))) for p in range(1, 6)]
    x_delay = [0, 1, 2, 3, 0, 0, 1, 2]
    mag_delay = [0, 1, 2, 3, 1, 2, 0, 0]
    for n in range(samples + 7):
        xi, xq = int(x[n, 0]), int(x[n, 1])
        power = (xi * xi + xq * xq) / 2.0 ** 30
        e = (int(round(-0.05 * xi * power + rng.normal(0, 2))),
             int(round(-0.05 * xq * power + 0.02 * xi * power + rng.normal(0, 2))))
        model.beat((xi, xq), e, n < 7, x_delay, mag_delay, shifts)
    return [int(v) for v in model.acc_re], [int(v) for v in model.acc_im], model.shifts()


def build_cases(seed):
    import solver_accuracy
    rng = np.random.default_rng(seed)
    cases = []

    def add(re, im, cfg, name, **kwargs):
        cases.append(Case(len(cases), re, im, cfg, name=name, **kwargs))

    # sweep matrices, with every FMA operation compared
    for condition, trace in ((1e3, True), (1e6, True), (1e1, False), (1e5, False)):
        system = solver_accuracy.make_system(rng, condition)
        add(system["re"], system["im"], system["cfg"], f"sweep cond {condition:g}", trace=trace)

    # step size and column shifts, refine_steps 0 and 3
    system = solver_accuracy.make_system(rng, 1e2)
    cfg = system["cfg"]
    shifts = [int(v) for v in rng.integers(0, 16, solver.N)]
    for refine, step in ((0, 0x3F400000), (3, 0xBE99999A)):
        c = solver.SolveConfig(cfg.regularization, step, cfg.pivot_threshold, refine, shifts)
        add(system["re"], system["im"], c, f"refine {refine}, step {step:08x}", trace=refine == 3)

    # a realistic system from the accumulator model
    re, im, shifts = signal_entries(rng)
    diag = max(re[accum.matrix_entry(j, j)] for j in range(solver.N))
    lam = fp32.from_double(diag * 1e-6)
    add(re, im, solver.SolveConfig(lam, 0x3F000000, fp32.from_double(diag * 1e-9), 2, shifts),
        "clipped Gaussian through the accumulator model", trace=True)

    # near-singular matrices from a low-power symbol: the pivot check fails
    re, im = low_power_entries(rng)
    add(re, im, solver.SolveConfig(0, fp32.ONE, 0, 2, [0] * solver.N),
        "low-power symbol, no regularization", trace=True)
    add(re, im, solver.SolveConfig(fp32.ONE, fp32.ONE, fp32.from_double(1000.0), 2,
                                   [0] * solver.N), "low-power symbol, pivot under threshold")
    # directed pivot failures in column 0
    add(re, im, solver.SolveConfig(fp32.ONE, fp32.ONE, fp32.DEFAULT_NAN, 2, [0] * solver.N),
        "NaN threshold")
    negative = list(re)
    negative[0] = -abs(negative[0]) - 5
    add(negative, im, solver.SolveConfig(0, fp32.ONE, 0, 2, [0] * solver.N), "negative pivot")
    # aborts around the failing pivot check, which ends this solve about 545 clocks after its
    # start: the abort wins also after the failure was found, so no done follows any of them
    for abort_at in (520, 528, 532, 536, 540):
        add(negative, im, solver.SolveConfig(0, fp32.ONE, 0, 2, [0] * solver.N),
            f"negative pivot, abort at {abort_at}", abort_at=abort_at)

    # abort, reset and a start while busy, each followed by a clean solve
    system = solver_accuracy.make_system(rng, 1e4)
    add(system["re"], system["im"], system["cfg"], "abort", abort_at=int(rng.integers(100, 90000)))
    add(system["re"], system["im"], system["cfg"], "after the abort")
    add(system["re"], system["im"], system["cfg"], "reset", reset_at=int(rng.integers(100, 90000)))
    add(system["re"], system["im"], system["cfg"], "after the reset", gap=0)
    add(system["re"], system["im"], system["cfg"], "start while busy",
        restart_at=int(rng.integers(2, 50000)))
    add(system["re"], system["im"], system["cfg"], "abort in the first busy clock", abort_at=1)
    # about 60 clocks before the end of a solve of 2 refinement steps
    add(system["re"], system["im"], system["cfg"], "abort near the end",
        abort_at=SOLVE_CLOCKS_BASE + 2 * SOLVE_CLOCKS_PER_REFINE - 60)
    add(system["re"], system["im"], system["cfg"], "after the late abort", gap=0)

    # a step size near the binary32 maximum overflows the coefficients of the scaled columns
    system = solver_accuracy.make_system(rng, 1e1)
    cfg = system["cfg"]
    shifts = [int(v) for v in rng.integers(0, 16, solver.N)]
    huge = solver.SolveConfig(cfg.regularization, 0x7F7FFFFF, cfg.pivot_threshold,
                              cfg.refine_steps, shifts)
    add(system["re"], system["im"], huge, "step 7f7fffff, non-finite", expect_nonfinite=True)

    # dependent reads in the first clock the scoreboard allows, with every operation traced,
    # on the refinement count no other case runs
    system = solver_accuracy.make_system(rng, 1e5)
    cfg = system["cfg"]
    one_step = solver.SolveConfig(cfg.regularization, cfg.step_size, cfg.pivot_threshold, 1,
                                  cfg.shifts)
    add(system["re"], system["im"], one_step, "dependent reads, refine 1", trace=True)

    # abort and reset with FMA results in flight, anywhere in the solve
    add(system["re"], system["im"], cfg, "abort with results in flight",
        abort_at=int(rng.integers(2, SOLVE_CLOCKS_BASE + 2 * SOLVE_CLOCKS_PER_REFINE - 100)),
        in_flight=True)
    add(system["re"], system["im"], cfg, "after the abort in flight", gap=0)
    add(system["re"], system["im"], cfg, "reset with results in flight",
        reset_at=int(rng.integers(2, SOLVE_CLOCKS_BASE + 2 * SOLVE_CLOCKS_PER_REFINE - 100)),
        in_flight=True)
    add(system["re"], system["im"], cfg, "after the reset in flight", gap=0)
    return cases


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--binary", default=os.path.join(REPO, "build", "unit_solver", "Vtb"))
    parser.add_argument("--out", default=os.path.join(REPO, "build", "unit_solver_run"))
    parser.add_argument("--cases", default=None,
                        help="comma-separated case numbers to run, in the order given")
    args = parser.parse_args()

    cases = build_cases(args.seed)
    if args.cases:
        cases = [cases[int(n)] for n in args.cases.split(",")]
    results = [solver.solve(c.re, c.im, c.cfg, trace=c.trace) for c in cases]
    runs, errors = simulate(args.binary, cases, os.path.abspath(args.out), args.seed)
    failures = 0
    for e in errors[:20]:
        print(f"ERROR: {e}" if not e.startswith(("%", "ERROR")) else e)
    for case, run, result in zip(cases, runs, results):
        problems = compare(case, run, result, trace=case.trace)
        if case.expect_nonfinite and (not result.nonfinite or result.pivot_fail):
            problems.append(f"model gives nonfinite {int(result.nonfinite)} and pivot_fail "
                            f"{int(result.pivot_fail)} for a case built to overflow")
        status = ("pivot fail at column %d" % result.fail_column if result.pivot_fail else
                  f"{result.operations} operations" + (", non-finite" if result.nonfinite else ""))
        if run["first_reads"] is not None and not result.pivot_fail:
            x, y, swapped, dest = run["first_reads"]
            status += (f", reads after their write: X {x}, Y {y}, swapped {swapped}, "
                       f"destination {dest}")
        if run["in_flight"] is not None:
            status += f", {run['in_flight']} FMA results in flight at the abort or reset"
        print(f"solve {case.ident} ({case.name}): {status}, "
              f"{'mismatch' if problems else 'match'}")
        for p in problems[:6]:
            print(f"  {p}")
        failures += bool(problems)

    # the issue unit alone, on programs of its own
    if not args.cases:
        lines, issue_failures = issue_cases.run_programs(
            os.path.abspath(args.binary), os.path.abspath(args.out), args.seed,
            np.random.default_rng(args.seed + 1000))
        print("\n".join(lines))
        failures += issue_failures
    if errors or failures:
        print(f"FAIL solver: {failures} solves or programs differ, {len(errors)} run errors")
        return 1
    print(f"PASS solver: {len(cases)} solves" + ("" if args.cases else ", issue programs"))
    return 0


if __name__ == "__main__":
    sys.exit(main())
