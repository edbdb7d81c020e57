#!/usr/bin/env python3
"""Line and branch coverage of rtl/ and the test plan's cover points, merged from the data that
the tests of dv/tests.py wrote on coverage builds in their last run."""

import argparse
import fnmatch
import os
import re
import shutil
import subprocess
import sys
import time
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TARGET = 90.0
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.txt"
TEST_PLAN = ROOT / "doc" / "test_plan.rst"
PLAN_SECTION = "Cover points"
PLAN_PREFIX = "cov_"

# make test builds the large build's top-level testbench without coverage, because its coverage
# build alone takes several minutes. The large build's own units are still covered by their
# unit testbenches, and make coverage-large builds it with coverage as well.
LARGE_TOP_BUILD = "SIM_BUILD=large"


def log(message):
    print(message, flush=True)


def parse_point(line):
    match = re.match(r"^C '(.*)' (\d+)$", line)
    if not match:
        return None
    fields = {}
    for item in match.group(1).split("\x01"):
        if item:
            key, _, value = item.partition("\x02")
            fields[key] = value
    return fields, int(match.group(2))


def fields_key(fields):
    """Block of the source, merged over instances and parameter sets."""
    return tuple(fields.get(k, "") for k in ("f", "l", "n", "o", "S"))


def read_exclusions(path):
    """Entries are `file[:first[-last]] reason`, one a line, and every entry needs a reason."""
    entries = []
    errors = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        match = re.match(r"^(\S+?)(?::(\d+)(?:-(\d+))?)?\s+(\S.*)$", text)
        if not match:
            errors.append(f"{path.name}:{number}: no reason given")
            continue
        first = int(match.group(2)) if match.group(2) else 0
        last = int(match.group(3) or first) if match.group(2) else 10**9
        entries.append({"file": match.group(1), "first": first, "last": last,
                        "reason": match.group(4), "line": number, "used": 0})
    return entries, errors


def read_plan(path):
    """Cover points of the test plan's table, each with the tests that the plan says hit it."""
    lines = path.read_text().splitlines()
    start = next((i for i, text in enumerate(lines[:-1])
                  if text.strip() == PLAN_SECTION and set(lines[i + 1].strip()) == {"-"}), None)
    if start is None:
        return {}, [f"{path.name}: no section {PLAN_SECTION!r}"]
    plan = {}
    errors = []
    name = None
    cells = 0
    for text in lines[start + 2:]:
        if re.match(r"^[=~^-]{4,}$", text.strip()):
            break
        row = re.match(r"^\s*\* - (.*)$", text)
        cell = re.match(r"^\s+- (.*)$", text)
        if row:
            found = re.fullmatch(rf"``({PLAN_PREFIX}\w+)``", row.group(1).strip())
            name = found.group(1) if found else None
            cells = 1
            if name in plan:
                errors.append(f"{path.name}: cover point {name} listed twice")
            elif name:
                plan[name] = []
        elif cell and name:
            cells += 1
            if cells == 3:
                plan[name] = re.findall(r"``([\w*]+)``", cell.group(1))
        elif name and cells == 3 and text.startswith("       "):
            plan[name] += re.findall(r"``([\w*]+)``", text)
    if not plan:
        errors.append(f"{path.name}: the {PLAN_SECTION!r} table names no {PLAN_PREFIX}* point")
    return plan, errors


def cover_counts(data_root, names):
    """Count of every labelled cover point in each test's data, merged over instances."""
    counts = defaultdict(lambda: defaultdict(int))
    for folder in (data_root / name for name in names):
        for data in folder.glob("*.dat"):
            for line in data.read_text(errors="replace").splitlines():
                if "v_user" not in line:
                    continue
                parsed = parse_point(line)
                if parsed and parsed[0].get("page", "").startswith("v_user"):
                    counts[parsed[0].get("o", "")][folder.name] += parsed[1]
    return counts


def check_plan(plan, counts, ran, names):
    """Report lines of the cover points, and the errors: a point with no hit, a labelled point
    missing from the plan, a test named in the plan that does not exist and tests named for a
    point that ran and did not hit it."""
    report = ["", f"cover points of the test plan ({len(plan)})"]
    errors = []
    for name, named in plan.items():
        hits = counts.get(name, {})
        total = sum(hits.values())
        by_test = sorted((t for t, c in hits.items() if c), key=lambda t: -hits[t])
        shown = ", ".join(f"{t} {hits[t]}" for t in by_test[:3])
        shown += f" and {len(by_test) - 3} more" if len(by_test) > 3 else ""
        report.append(f"  {name:34} {total:>9}  {shown}")
        if name not in counts:
            errors.append(f"cover point {name} is in no coverage data (no such label)")
        elif not total:
            errors.append(f"cover point {name} has no hit")
        matched = [t for t in ran if any(fnmatch.fnmatch(t, pattern) for pattern in named)]
        for pattern in named:
            if not any(fnmatch.fnmatch(t, pattern) for t in names):
                errors.append(f"cover point {name}: the test plan names {pattern}, no such test")
        if not named:
            errors.append(f"cover point {name}: the test plan names no test")
        elif matched and not any(hits.get(t, 0) for t in matched):
            errors.append(f"cover point {name}: {', '.join(named)} ran without a hit")
    for name in sorted(set(counts) - set(plan)):
        if name.startswith(PLAN_PREFIX):
            errors.append(f"cover point {name} is missing from the test plan")
    return report, errors


def summarize(merged, exclusions):
    """Points of rtl/ merged over instances and builds, by file and kind."""
    points = defaultdict(int)
    cover_points = defaultdict(int)
    lines = defaultdict(list)
    block_counts = defaultdict(int)
    unparsed = 0
    for line in merged.read_text(errors="replace").splitlines():
        if not line.startswith("C "):
            continue
        parsed = parse_point(line)
        if parsed is None:
            unparsed += 1
            continue
        fields, count = parsed
        source = os.path.normpath(fields.get("f", ""))
        if fields.get("page", "").startswith("v_user"):
            cover_points[(source, fields.get("l", ""), fields.get("o", ""))] += count
        if not source.startswith("rtl/"):
            continue
        kind = fields.get("page", "").split("/")[0].removeprefix("v_") or fields.get("t", "")
        if kind == "line":
            # A line point stands for a block, so each of its source lines is counted
            for span in (fields.get("S") or fields.get("l", "0")).split(","):
                first, _, last = span.partition("-")
                for number in range(int(first), int(last or first) + 1):
                    points[(source, number, "", kind, "", "")] += 0
                    lines[(source, number)].append(fields_key(fields))
            block_counts[fields_key(fields)] += count
            continue
        key = (source, int(fields.get("l", 0)), fields.get("n", ""), kind, fields.get("o", ""))
        points[key] += count

    # A source line is hit only when every block it belongs to ran
    for (source, number), blocks in lines.items():
        points[(source, number, "", "line", "", "")] = min(block_counts[b] for b in blocks)

    files = defaultdict(lambda: defaultdict(lambda: [0, 0]))
    missed = defaultdict(list)
    excluded = 0
    for (source, line, _column, kind, comment, *_), count in points.items():
        rule = next((e for e in exclusions
                     if e["file"] == source and e["first"] <= line <= e["last"]), None)
        if rule:
            rule["used"] += 1
            excluded += 1
            continue
        files[source][kind][1] += 1
        if count:
            files[source][kind][0] += 1
        else:
            missed[source].append((line, kind, comment))
    return files, missed, excluded, unparsed, cover_points


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def collect(args):
    """The tests whose coverage data make test wrote, and the problems of that data: a test that
    did not run, failed or left no data file."""
    sys.path.insert(0, str(ROOT / "dv"))
    from run_tests import COVERAGE_DATA, read_known_issues, read_results  # noqa: E402
    from tests import TESTS  # noqa: E402

    skip = args.skip or []
    suites = ("ci", "long") if args.large else ("ci",)
    tests = [t for t in TESTS if t.build and t.suite in suites
             and (args.large or LARGE_TOP_BUILD not in t.build)
             and (not args.select or any(fnmatch.fnmatch(t.name, p) for p in args.select))
             and not any(fnmatch.fnmatch(t.name, p) for p in skip)]
    left_out = [t.name for t in TESTS if t not in tests]
    if not tests:
        sys.exit("coverage: FAIL, no test selected")

    known = read_known_issues()
    results = read_results()
    problems = []
    data = []
    for test in tests:
        outcome = results.get(test.name, ("",))[0]
        files = sorted((COVERAGE_DATA / test.name).glob("*.dat"))
        data += files
        if not outcome:
            problems.append(f"{test.name}: not run by make test")
        elif outcome == "KNOWN" and test.name in known:
            continue
        elif outcome != "PASS":
            problems.append(f"{test.name}: failed in make test")
        elif not files:
            problems.append(f"{test.name}: no coverage data in {COVERAGE_DATA / test.name}")
    log(f"coverage: {len(data)} data files of {len(tests)} tests")
    return COVERAGE_DATA, tests, left_out, problems, data, [t.name for t in TESTS]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="build/cov", help="folder of the merged data and report")
    parser.add_argument("-k", "--select", action="append", default=[],
                        help="take only tests whose name matches this pattern")
    parser.add_argument("--skip", action="append", default=None,
                        help="leave out tests matching this pattern")
    parser.add_argument("--large", action="store_true",
                        help="also take the tests on the large build's top-level testbench")
    args = parser.parse_args()
    start = time.monotonic()

    work = (ROOT / args.out).resolve()
    work.mkdir(parents=True, exist_ok=True)
    data_root, tests, left_out, problems, data, all_names = collect(args)

    # Merge and annotate
    if not data:
        sys.exit("coverage: FAIL, no coverage data written")
    merged = work / "coverage.dat"
    merged.unlink(missing_ok=True)
    step = subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(d) for d in data],
                          cwd=ROOT, capture_output=True, text=True)
    if step.returncode or not merged.exists():
        sys.exit(f"coverage: FAIL, verilator_coverage --write: {step.stderr.strip()}")
    annotate = work / "annotated"
    shutil.rmtree(annotate, ignore_errors=True)
    step = subprocess.run(["verilator_coverage", "--annotate", str(annotate), "--annotate-min", "1",
                           str(merged)], cwd=ROOT, capture_output=True, text=True)
    if step.returncode:
        sys.exit(f"coverage: FAIL, verilator_coverage --annotate: {step.stderr.strip()}")

    # Figures of rtl/ only
    exclusions, errors = read_exclusions(EXCLUSIONS)
    files, missed, excluded, unparsed, cover_points = summarize(merged, exclusions)
    errors += [f"{EXCLUSIONS.name}:{e['line']}: matches no coverage point"
               for e in exclusions if not e["used"]]
    if unparsed:
        errors.append(f"{unparsed} unparsed lines in {merged}")
    if not files:
        errors.append("no rtl/ coverage point in the merged data")

    rows = []
    totals = defaultdict(lambda: [0, 0])
    for source in sorted(files):
        kinds = files[source]
        for kind, (hit, total) in kinds.items():
            totals[kind][0] += hit
            totals[kind][1] += total
        line_hit, line_total = kinds.get("line", [0, 0])
        branch_hit, branch_total = kinds.get("branch", [0, 0])
        rows.append((source, line_hit, line_total, branch_hit, branch_total))

    report = [f"{'file':56} {'line':>15} {'branch':>15}"]
    for source, lh, lt, bh, bt in rows:
        report.append(f"{source:56} {percent(lh, lt):6.1f}% {lh:>4}/{lt:<4}"
                      f" {percent(bh, bt):6.1f}% {bh:>4}/{bt:<4}")
    line_figure = percent(*totals["line"])
    branch_figure = percent(*totals["branch"])
    report.append(f"{'total rtl/':56} {line_figure:6.1f}% {totals['line'][0]:>4}/"
                  f"{totals['line'][1]:<4} {branch_figure:6.1f}% {totals['branch'][0]:>4}/"
                  f"{totals['branch'][1]:<4}")
    report.append(f"{excluded} points excluded by {EXCLUSIONS.relative_to(ROOT)}")

    # Cover points sit in the bound checkers, outside the line and branch figures. The test
    # plan's table is the list they are checked against.
    plan, plan_errors = read_plan(TEST_PLAN)
    errors += plan_errors
    ran = [t.name for t in tests if any((data_root / t.name).glob("*.dat"))]
    plan_report, plan_errors = check_plan(plan, cover_counts(data_root, ran), ran, all_names)
    errors += plan_errors
    report += plan_report
    # Covers of the checkers that the plan does not track are reported only
    others = {k: c for k, c in cover_points.items() if k[2] not in plan}
    unhit = sorted(f"{f}:{l}" for (f, l, _), c in others.items() if not c)
    report.append(f"  other checker covers: {len(others) - len(unhit)} of {len(others)} hit"
                  + (f", not hit: {', '.join(unhit)}" if unhit else ""))
    report.append("")
    report.append("least covered (line and branch points missed, worst first)")
    worst = sorted(rows, key=lambda r: (r[1] + r[3]) / max(1, r[2] + r[4]))[:10]
    for source, lh, lt, bh, bt in worst:
        lines = sorted({m[0] for m in missed[source]})
        shown = ", ".join(str(n) for n in lines[:20]) + (" ..." if len(lines) > 20 else "")
        report.append(f"  {source}: line {percent(lh, lt):.1f}%, branch {percent(bh, bt):.1f}%,"
                      f" missed at lines {shown}")
    report.append("")
    report.append(f"tests run: {len(tests)}; left out: {', '.join(left_out) or 'none'}")
    report.append(f"annotated sources in {annotate}")
    (work / "coverage_report.txt").write_text("\n".join(report) + "\n")
    log("\n".join(report))

    for problem in problems:
        errors.append(f"test {problem}")
    if line_figure < TARGET:
        errors.append(f"line coverage {line_figure:.1f}% is under {TARGET:.0f}%")
    if branch_figure < TARGET:
        errors.append(f"branch coverage {branch_figure:.1f}% is under {TARGET:.0f}%")
    minutes = (time.monotonic() - start) / 60
    if errors:
        for error in errors:
            log(f"coverage: FAIL, {error}")
        log(f"coverage: FAIL after {minutes:.1f} min")
        return 1
    log(f"coverage: line {line_figure:.1f}%, branch {branch_figure:.1f}%, at least {TARGET:.0f}%"
        f" each, {minutes:.1f} min")
    return 0


if __name__ == "__main__":
    sys.exit(main())
