#!/usr/bin/env python3
"""Runs the tests of dv/tests.py and prints one line per test and a closing count."""

import argparse
import concurrent.futures
import fnmatch
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv"))

from tests import TESTS  # noqa: E402

LOG_DIR = ROOT / "build" / "tests"
RESULTS = LOG_DIR / "results.txt"
COVERAGE_DATA = ROOT / "build" / "cov_data"
KNOWN_ISSUES = ROOT / "doc" / "known_issues.rst"

# Simulators that report an error but still exit with 0 (Icarus $error) are caught here
ERROR_LINE = re.compile(r"^(%Error|%Fatal|ERROR:|FATAL:)", re.MULTILINE)


def read_known_issues():
    """Failing tests listed in the known-issues table, with their reasons."""
    known = {}
    rows = []
    for line in KNOWN_ISSUES.read_text().splitlines():
        row = re.match(r"^\s*\* - (.*)$", line)
        cell = re.match(r"^\s+- (.*)$", line)
        if row:
            rows.append([row.group(1).strip()])
        elif cell and rows:
            rows[-1].append(cell.group(1).strip())
        elif rows and line.strip() and len(rows[-1]) > 0 and line.startswith("       "):
            rows[-1][-1] += " " + line.strip()
    for cells in rows:
        if len(cells) >= 3 and cells[1] == "failing test":
            known[cells[0].strip("`")] = cells[2]
    return known


def read_results():
    """Outcome, wall seconds and CPU seconds of every test in its last run, by name."""
    results = {}
    if RESULTS.exists():
        for line in RESULTS.read_text().splitlines():
            fields = line.split()
            if len(fields) == 4:
                results[fields[1]] = (fields[0], float(fields[2]), float(fields[3]))
    return results


def run(command, log_path, timeout, env=None):
    """Status ("" on success), wall seconds and CPU seconds of the command and its children."""
    start = time.monotonic()
    expired = threading.Event()

    def expire(process):
        # The command runs in its own session, so its whole group goes
        expired.set()
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    with open(log_path, "w") as log:
        log.write(f"$ {command}\n")
        log.flush()
        process = subprocess.Popen(
            command,
            shell=True,
            cwd=ROOT,
            stdout=log,
            stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL,
            start_new_session=True,
            env=env,
        )
        timer = threading.Timer(timeout, expire, (process,))
        timer.start()
        _, code, usage = os.wait4(process.pid, 0)
        timer.cancel()
        process.returncode = os.waitstatus_to_exitcode(code)
    if expired.is_set():
        status = f"timed out after {timeout} s"
    else:
        status = f"exit {process.returncode}" if process.returncode else ""
    if not status and ERROR_LINE.search(Path(log_path).read_text(errors="replace")):
        status = "error reported"
    return status, time.monotonic() - start, usage.ru_utime + usage.ru_stime


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("-k", "--select", action="append", default=[],
                        help="run only tests whose name matches this pattern")
    parser.add_argument("--suite", choices=("ci", "long", "all"), default=None,
                        help="tests of this suite of dv/tests.py (default: ci, or all with -k)")
    parser.add_argument("--list", action="store_true", help="list the tests and stop")
    args = parser.parse_args()
    suite = args.suite or ("all" if args.select else "ci")
    start = time.monotonic()

    names = [test.name for test in TESTS]
    duplicates = {name for name in names if names.count(name) > 1}
    if duplicates:
        sys.exit(f"duplicate test names: {', '.join(sorted(duplicates))}")

    tests = [t for t in TESTS
             if (suite == "all" or t.suite == suite)
             and (not args.select or any(fnmatch.fnmatch(t.name, p) for p in args.select))]
    full_run = not args.select and suite == "ci"
    if args.list:
        for test in tests:
            print(test.name)
        return 0

    known = read_known_issues()
    for name in sorted(set(known) - set(names)):
        print(f"note: {name} is listed in {KNOWN_ISSUES.name} but is not a test")
    LOG_DIR.mkdir(parents=True, exist_ok=True)

    # A run of the whole CI suite starts the results and the coverage data afresh, any other
    # run replaces its own
    previous = read_results()
    results = {} if full_run else dict(previous)
    last_seconds = {name: seconds for name, (_, seconds, _) in previous.items()}
    if full_run:
        shutil.rmtree(COVERAGE_DATA, ignore_errors=True)
    for test in tests:
        results.pop(test.name, None)
        shutil.rmtree(COVERAGE_DATA / test.name, ignore_errors=True)
    COVERAGE_DATA.mkdir(parents=True, exist_ok=True)

    # Builds go first, each once, and the tests of a build are queued when it is done, longest
    # first by their last run, or by their time-out before any run, so that the run does not
    # end on one long test
    def longest_first(group):
        return sorted(group, key=lambda t: (-last_seconds.get(t.name, 0.0), -t.timeout))

    builds = sorted({t.build for t in tests if t.build})
    waiting = {b: longest_first(t for t in tests if t.build == b) for b in builds}
    unbuilt = longest_first(t for t in tests if not t.build)
    build_status = {}
    counts = {"passed": 0, "failed": 0, "known": 0}
    lock = threading.Lock()
    totals = {"build end": 0.0, "cpu": 0.0}

    def run_build(index, command):
        status, seconds, cpu = run(command, LOG_DIR / f"build_{index}.log", 3600)
        with lock:
            build_status[command] = status
            totals["build end"] = max(totals["build end"], time.monotonic() - start)
            totals["cpu"] += cpu
            if status:
                print(f"BUILD FAIL  {command} ({status}, see build/tests/build_{index}.log)")
            else:
                print(f"built       {command} ({seconds:.0f} s, {cpu:.0f} s CPU)")
            sys.stdout.flush()
        return [pool.submit(run_test, t) for t in waiting[command]]

    def run_test(test):
        log = LOG_DIR / f"{test.name}.log"
        if test.build and build_status[test.build]:
            log.write_text(f"build failed: {test.build}\n")
            status, seconds, cpu = "build failed", 0.0, 0.0
        else:
            env = dict(os.environ, LBG_COV_DIR=str(COVERAGE_DATA / test.name))
            status, seconds, cpu = run(test.run, log, test.timeout, env)
        shown = f"build/tests/{test.name}.log"
        times = f"{seconds:.1f} s, {cpu:.1f} s CPU"
        with lock:
            totals["cpu"] += cpu
            if not status:
                counts["passed"] += 1
                outcome = "PASS"
                note = (f" (listed as known failing: {known[test.name]})"
                        if test.name in known else "")
                print(f"PASS        {test.name} ({times}){note}")
            elif test.name in known:
                counts["known"] += 1
                outcome = "KNOWN"
                print(f"KNOWN FAIL  {test.name} ({status}, {times}, see {shown}): "
                      f"{known[test.name]}")
            else:
                counts["failed"] += 1
                outcome = "FAIL"
                print(f"FAIL        {test.name} ({status}, {times}, see {shown})")
            results[test.name] = (outcome, seconds, cpu)
            sys.stdout.flush()
        return []

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        pending = [pool.submit(run_build, i, b) for i, b in enumerate(builds)]
        pending += [pool.submit(run_test, t) for t in unbuilt]
        while pending:
            pending = [more for future in pending for more in future.result()]

    order = {name: i for i, name in enumerate(names)}
    RESULTS.write_text("".join(f"{outcome} {name} {seconds:.1f} {cpu:.1f}\n"
                               for name, (outcome, seconds, cpu)
                               in sorted(results.items(), key=lambda item: order.get(item[0], 0))
                               if name in order))
    if counts["known"]:
        print(f"{counts['known']} known failing, not counted")
    print(f"builds done after {totals['build end']:.0f} s, all done after "
          f"{time.monotonic() - start:.0f} s on {args.jobs} jobs, {totals['cpu']:.0f} s CPU")
    summary = f"{counts['passed']} passed, {counts['failed']} failed"
    (LOG_DIR / "summary.txt").write_text(summary + "\n")
    print(summary)
    return 1 if counts["failed"] or counts["passed"] == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
