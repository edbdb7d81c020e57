#!/usr/bin/env python3
"""Runs the tests of dv/tests.py and prints one line per test and a closing count."""

import argparse
import concurrent.futures
import fnmatch
import os
import re
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv"))

from tests import TESTS  # noqa: E402

LOG_DIR = ROOT / "build" / "tests"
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


def run(command, log_path, timeout):
    start = time.monotonic()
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
        )
        try:
            returncode = process.wait(timeout=timeout)
            status = f"exit {returncode}" if returncode else ""
        except subprocess.TimeoutExpired:
            # The command runs in its own session, so its whole group goes
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            status = f"timed out after {timeout} s"
    if not status and ERROR_LINE.search(Path(log_path).read_text(errors="replace")):
        status = "error reported"
    return status, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("-k", "--select", action="append", default=[],
                        help="run only tests whose name matches this pattern")
    parser.add_argument("--list", action="store_true", help="list the tests and stop")
    args = parser.parse_args()

    names = [test.name for test in TESTS]
    duplicates = {name for name in names if names.count(name) > 1}
    if duplicates:
        sys.exit(f"duplicate test names: {', '.join(sorted(duplicates))}")

    tests = [t for t in TESTS
             if not args.select or any(fnmatch.fnmatch(t.name, p) for p in args.select)]
    if args.list:
        for test in tests:
            print(test.name)
        return 0

    known = read_known_issues()
    for name in sorted(set(known) - set(names)):
        print(f"note: {name} is listed in {KNOWN_ISSUES.name} but is not a test")
    LOG_DIR.mkdir(parents=True, exist_ok=True)

    # Builds first, each once
    builds = sorted({t.build for t in tests if t.build})
    build_status = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(run, b, LOG_DIR / f"build_{i}.log", 3600): (i, b)
                   for i, b in enumerate(builds)}
        for future in concurrent.futures.as_completed(futures):
            i, command = futures[future]
            status, seconds = future.result()
            build_status[command] = status
            if status:
                print(f"BUILD FAIL  {command} ({status}, see build/tests/build_{i}.log)")
            else:
                print(f"built       {command} ({seconds:.0f} s)")
    sys.stdout.flush()

    def run_test(test):
        log = LOG_DIR / f"{test.name}.log"
        if test.build and build_status[test.build]:
            log.write_text(f"build failed: {test.build}\n")
            return test, "build failed", 0.0
        status, seconds = run(test.run, log, test.timeout)
        return test, status, seconds

    passed = failed = known_failing = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for test, status, seconds in pool.map(run_test, tests):
            log = f"build/tests/{test.name}.log"
            if not status:
                passed += 1
                note = f" (listed as known failing: {known[test.name]})" if test.name in known else ""
                print(f"PASS        {test.name} ({seconds:.1f} s){note}")
            elif test.name in known:
                known_failing += 1
                print(f"KNOWN FAIL  {test.name} ({status}, see {log}): {known[test.name]}")
            else:
                failed += 1
                print(f"FAIL        {test.name} ({status}, see {log})")
            sys.stdout.flush()

    if known_failing:
        print(f"{known_failing} known failing, not counted")
    summary = f"{passed} passed, {failed} failed"
    (LOG_DIR / "summary.txt").write_text(summary + "\n")
    print(summary)
    return 1 if failed or passed == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
