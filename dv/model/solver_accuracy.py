#!/usr/bin/env python3
"""Solver accuracy against SciPy's float64 solution of the same regularized system.

The coefficients measured are the unit testbench's (--rtl), which must match the model bit for
bit, or the model's alone.
"""

import argparse
import math
import os
import sys

import numpy as np
import scipy.linalg

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from lbg_model import accum, fp32, solver  # noqa: E402

N = accum.NUM_BASIS
CONDITIONS = [1.0, 1e1, 1e2, 1e3, 1e4, 1e5, 1e6]
TARGET_DB = -70.0
# Largest matrix component, leaving room below the 48-bit limit
FULL_SCALE = 2.0 ** 46


def random_unitary(rng, n):
    z = rng.normal(size=(n, n)) + 1j * rng.normal(size=(n, n))
    q, r = np.linalg.qr(z)
    return q * (np.diag(r) / np.abs(np.diag(r)))


def make_system(rng, condition, scale_bits=None, rhs="mixed", shifts=None):
    """Accumulator contents, configuration and the float64 system of one test case.

    The eigenvalues of A are log-spread with the regularization lam chosen so that
    (lam_max + lam) / (lam_min + lam) equals the condition. A is then rounded to integers,
    so the condition of the rounded, regularized system is measured again afterwards.
    """
    n = N
    q = random_unitary(rng, n)
    lam_rel = 1.0 / (4.0 * condition)
    low = (1.0 + lam_rel) / condition - lam_rel
    eig = np.exp(rng.uniform(math.log(low), 0.0, n))
    eig[0], eig[1] = 1.0, low
    a = (q * eig) @ q.conj().T
    top = FULL_SCALE if scale_bits is None else 2.0 ** scale_bits
    scale = top / np.max(np.abs(a))
    a_int = np.round(a.real * scale) + 1j * np.round(a.imag * scale)
    a_int = np.triu(a_int, 1) + np.triu(a_int, 1).conj().T + np.diag(np.round(np.diag(a_int).real))
    lam = fp32.from_double(lam_rel * scale)
    lam_value = fp32.to_double(lam)
    a_reg = a_int + lam_value * np.eye(n)

    # right-hand side: b = A_reg x for a random x, or a random b, rounded and kept in range
    kind = rhs if rhs != "mixed" else rng.choice(["solution", "random"])
    if kind == "solution":
        x = rng.normal(size=n) + 1j * rng.normal(size=n)
        b = a_reg @ x
    else:
        b = rng.normal(size=n) + 1j * rng.normal(size=n)
    b = b * (top / np.max(np.abs(b)))
    b = np.round(b.real) + 1j * np.round(b.imag)
    re, im = accum.entries_from_system(a_int, b)
    cfg = solver.SolveConfig(regularization=lam, step_size=fp32.ONE,
                             pivot_threshold=fp32.from_double(lam_value * 1e-3),
                             refine_steps=2, shifts=list(shifts or [0] * N))
    return {"re": re, "im": im, "cfg": cfg, "a_reg": a_reg, "b": b,
            "condition": float(np.linalg.cond(a_reg)), "target_condition": condition,
            "rhs": kind}


def reference(system):
    """SciPy float64 coefficients after the column scales and step size."""
    x = scipy.linalg.solve(system["a_reg"], system["b"], assume_a="her")
    cfg = system["cfg"]
    scale = fp32.to_double(cfg.step_size) * np.array([2.0 ** s for s in cfg.shifts])
    return x * scale


def coef_values(coef):
    return np.array([fp32.to_double(re) + 1j * fp32.to_double(im) for re, im in coef])


def error_db(coef, ref):
    values = coef_values(coef)
    if not np.all(np.isfinite(values)):
        return math.inf
    err = np.linalg.norm(values - ref) / np.linalg.norm(ref)
    return 20.0 * math.log10(err) if err > 0 else -math.inf


def sweep_systems(seed, per_condition, conditions):
    rng = np.random.default_rng(seed)
    systems = []
    for condition in conditions:
        for m in range(per_condition):
            # one matrix per condition sits far below full scale, so its low parts are zero
            bits = 30 if m == per_condition - 1 and per_condition > 2 else None
            systems.append(make_system(rng, condition, scale_bits=bits))
    return systems


def step_errors(system, result, ref):
    """Error after the first solve and after each refinement step, before scaling."""
    scale = np.array([2.0 ** s for s in system["cfg"].shifts])
    out = []
    for xr, xi in result.x_steps:
        values = coef_values(list(zip(xr, xi))) * scale
        err = np.linalg.norm(values - ref) / np.linalg.norm(ref)
        out.append(20.0 * math.log10(err) if err > 0 else -math.inf)
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--per-condition", type=int, default=3)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--rtl", default=None,
                        help="solver testbench binary; its coefficients are the ones measured")
    parser.add_argument("--out", default=None, help="work folder for the testbench run")
    parser.add_argument("--steps", action="store_true", help="also print the error per step")
    parser.add_argument("--separate", action="store_true",
                        help="one testbench run per matrix instead of one run for all")
    args = parser.parse_args()

    systems = sweep_systems(args.seed, args.per_condition, CONDITIONS)
    results = [solver.solve(s["re"], s["im"], s["cfg"]) for s in systems]
    measured = [r.coef for r in results]
    source = "model"
    failures = 0

    if args.rtl:
        sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "unit",
                                        "solver"))
        import run_solver  # noqa: E402
        work = os.path.abspath(args.out or os.path.join("build", "solver_accuracy"))
        cases = [run_solver.Case(n, s["re"], s["im"], s["cfg"],
                                 name=f"cond {s['target_condition']:g}")
                 for n, s in enumerate(systems)]
        if args.separate:
            runs, errors = [], []
            for case in cases:
                run, error = run_solver.simulate(args.rtl, [case], work, seed=args.seed,
                                                 trace=False)
                runs += run
                errors += error
        else:
            runs, errors = run_solver.simulate(args.rtl, cases, work, seed=args.seed, trace=False)
        if errors:
            for e in errors[:10]:
                print(f"ERROR: {e}")
            print("FAIL solver_accuracy: the testbench run did not complete")
            return 1
        for case, run, result in zip(cases, runs, results):
            problems = run_solver.compare(case, run, result, trace=False)
            for p in problems[:5]:
                print(f"ERROR: case {case.ident}: {p}")
            failures += bool(problems)
        measured = [run["coef"] for run in runs]
        source = "RTL"

    print(f"solver accuracy ({source}, refine_steps 2, {args.per_condition} matrices per "
          f"condition, seed {args.seed}), target {TARGET_DB:.0f} dB")
    print(f"{'condition':>10} {'measured cond':>14} {'worst error dB':>15} {'pass':>5}")
    for condition in CONDITIONS:
        rows = [(s, r, m) for s, r, m in zip(systems, results, measured)
                if s["target_condition"] == condition]
        errs = [error_db(m, reference(s)) for s, _, m in rows]
        worst = max(errs)
        cond_max = max(s["condition"] for s, _, _ in rows)
        ok = worst <= TARGET_DB and not any(r.pivot_fail for _, r, _ in rows)
        failures += not ok
        print(f"{condition:>10.0e} {cond_max:>14.3e} {worst:>15.1f} {'yes' if ok else 'NO':>5}")
        if args.steps:
            for s, r, _ in rows:
                per_step = ", ".join(f"{e:.1f}" for e in step_errors(s, r, reference(s)))
                print(f"{'':>10} steps {per_step} ({s['rhs']} right-hand side)")
    if failures:
        print(f"FAIL solver_accuracy: {failures} conditions or cases miss")
        return 1
    print("PASS solver_accuracy")
    return 0


if __name__ == "__main__":
    sys.exit(main())
