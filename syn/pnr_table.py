#!/usr/bin/env python3
"""Layout results table from the lbg_sta_summary.txt of each run folder."""

import argparse
import pathlib
import re
import sys

SUMMARY = "reports/asap7/lbg/base/lbg_sta_summary.txt"
CHECKS = [("WC", "setup"), ("WC", "hold"), ("BC", "setup"), ("BC", "hold")]

DESIGN = re.compile(r"design (\S+) stage (\S+)$")
CELLS = re.compile(r"cells (\d+) \(macros (\d+)\), area ([\d.]+) um2$")
TIMING = re.compile(r"(WC|BC) (setup|hold): worst slack (-?[\d.]+) ps, "
                    r"total negative slack (-?[\d.]+) ps, (\d+) failing endpoints$")
NO_PATH = re.compile(r"(WC|BC) (setup|hold): no constrained path$")
PATH = re.compile(r"\s+-?[\d.]+ ps\s+depth\s+\d+\s+\S+ -> \S+$")
OPEN = re.compile(r"detailed route: (\d+) unrouted nets$")
DRC = re.compile(r"detailed route: (\d+) DRC violations$")
NO_DRC = re.compile(r"detailed route: no DRC report$")
PARAMS = re.compile(r"export VERILOG_TOP_PARAMS = (.*)$")
LOGS = "logs/asap7/lbg/base"
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\.", re.M)


def parse(run):
    """Figures of one run, or an exception naming the run and the line it could not read."""
    summary = run / SUMMARY
    if not summary.is_file():
        raise ValueError(f"{run}: no {SUMMARY}")
    result = {"timing": {}, "open": None, "drc": None, "params": ""}
    for number, line in enumerate(summary.read_text().splitlines(), 1):
        if match := DESIGN.match(line):
            result["unit"], result["stage"] = match.groups()
        elif match := CELLS.match(line):
            result["cells"], result["macros"] = int(match[1]), int(match[2])
        elif match := TIMING.match(line):
            result["timing"][(match[1], match[2])] = (float(match[3]), int(match[5]))
        elif match := NO_PATH.match(line):
            result["timing"][(match[1], match[2])] = None
        elif match := OPEN.match(line):
            result["open"] = int(match[1])
        elif match := DRC.match(line):
            result["drc"] = int(match[1])
        elif NO_DRC.match(line):
            result["drc"] = "no report"
        elif not PATH.match(line):
            raise ValueError(f"{summary}:{number}: unparsed line: {line}")
    for key in ("unit", "cells"):
        if key not in result:
            raise ValueError(f"{summary}: no {key} line")
    sources = run / "sources.mk"
    if sources.is_file():
        for line in sources.read_text().splitlines():
            if match := PARAMS.match(line):
                result["params"] = match[1].strip()
    result["minutes"] = flow_minutes(run)
    return result


def flow_minutes(run):
    """Wall time of the flow steps, added up from the step logs, or None without them."""
    seconds = 0.0
    steps = 0
    for log in sorted((run / LOGS).glob("*.log")):
        for hours, minutes, secs in ELAPSED.findall(log.read_text(errors="replace")):
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
            steps += 1
    return seconds / 60 if steps else None


def duration(minutes):
    if minutes is None:
        return "not recorded"
    hours, rest = divmod(round(minutes), 60)
    return f"{hours} h {rest} min" if hours else f"{rest} min"


def status(result):
    """passed, failed, or incomplete when a check is missing from the summary."""
    missing = [f"{c} {k}" for c, k in CHECKS if (c, k) not in result["timing"]]
    if result["stage"] != "6_final":
        missing.append("routing")
    if result["open"] is None:
        missing.append("unrouted nets")
    if not isinstance(result["drc"], int):
        missing.append("DRC report")
    failing = any(t is not None and (t[0] < 0 or t[1] > 0) for t in result["timing"].values())
    failing |= bool(result["open"]) or (isinstance(result["drc"], int) and result["drc"] > 0)
    if failing:
        return "failed"
    if missing:
        return "incomplete (no " + ", ".join(missing) + ")"
    return "passed"


def slack(result, corner, kind):
    if (corner, kind) not in result["timing"]:
        return "not checked"
    figure = result["timing"][(corner, kind)]
    if figure is None:
        return "no path"
    return f"{figure[0]:+,.1f}"


def row(result):
    unit = result["unit"]
    cells = f"{result['cells']:,}"
    if result["macros"]:
        cells += f" and {result['macros']} macro" + ("s" if result["macros"] > 1 else "")
    if result["params"]:
        unit += " (" + ", ".join(
            " = ".join(pair) for pair in zip(*[iter(result["params"].split())] * 2)) + ")"
    violations = [str(result["drc"]) if result["drc"] is not None else "not checked"]
    if result["open"]:
        violations.append(f"{result['open']} unrouted")
    return [f"``make pnr-{result['unit']}``", f"``{unit}``", cells] + [
        slack(result, c, k) for c, k in CHECKS] + [
        ", ".join(violations), duration(result["minutes"]), status(result)]


HEADER = ["Target", "Unit", "Cells", "WC setup (ps)", "WC hold (ps)", "BC setup (ps)",
          "BC hold (ps)", "Route violations", "Flow time", "Status"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("runs", nargs="+", type=pathlib.Path, help="layout run folders")
    parser.add_argument("--format", choices=("rst", "md"), default="rst")
    args = parser.parse_args()

    rows, errors = [], []
    for run in args.runs:
        try:
            rows.append(row(parse(run)))
        except ValueError as error:
            errors.append(str(error))

    if args.format == "rst":
        print(".. list-table:: Layout, routed and extracted\n   :header-rows: 1\n")
        for cells in [HEADER] + rows:
            print("\n".join(("   * - " if i == 0 else "     - ") + c for i, c in enumerate(cells)))
    else:
        print("| " + " | ".join(HEADER) + " |")
        print("|" + " --- |" * len(HEADER))
        for cells in rows:
            print("| " + " | ".join(c.replace("``", "`") for c in cells) + " |")

    for error in errors:
        print(f"pnr_table: {error}", file=sys.stderr)
    if errors or any(r[-1] != "passed" for r in rows):
        sys.exit(1)


if __name__ == "__main__":
    main()
