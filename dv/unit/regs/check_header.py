#!/usr/bin/env python3
"""Compare the register package, the C header and the register table of the specification."""

import argparse
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]

LOCALPARAM = re.compile(r"^\s*localparam\s+[^=;]*?\b(\w+)\s*=\s*([^;]+);", re.M)
DEFINE = re.compile(r"^[ \t]*#define[ \t]+(LBG_\w+)(\(?)[ \t]*(.*?)[ \t]*$", re.M)
SV_LITERAL = re.compile(r"^(?:\d+)?'([hdbo])([0-9a-fA-F_]+)$")
C_LITERAL = re.compile(r"^\(?\s*(0[xX][0-9a-fA-F]+|\d+)[uU]?\s*\)?$")
BASES = {"h": 16, "d": 10, "b": 2, "o": 8}


def sv_value(text):
    text = text.strip()
    match = SV_LITERAL.match(text)
    if match:
        return int(match.group(2).replace("_", ""), BASES[match.group(1)])
    if re.fullmatch(r"\d+", text):
        return int(text)
    return None


def snake(name):
    return re.sub(r"(?<=[a-z0-9])(?=[A-Z])|(?<=[A-Z])(?=[A-Z][a-z])", "_", name).upper()


def camel(name):
    return "".join(part.capitalize() for part in name.split("_"))


def read_package(path):
    params = {}
    for name, value in LOCALPARAM.findall(path.read_text()):
        number = sv_value(value)
        if number is None:
            raise SystemExit(f"{path}: cannot read the value of {name}: {value}")
        params[name] = number
    return params


def read_header(path):
    defines = {}
    for name, paren, value in DEFINE.findall(path.read_text()):
        if paren or not value:
            continue
        match = C_LITERAL.match(value)
        if not match:
            raise SystemExit(f"{path}: cannot read the value of {name}: {value}")
        defines[name] = int(match.group(1), 0)
    return defines


def read_tables(path):
    """Rows of every list-table, each as a list of cell strings."""
    tables = []
    rows = None
    for line in path.read_text().splitlines():
        if line.strip().startswith(".. list-table::"):
            rows = []
            tables.append(rows)
            continue
        if rows is None:
            continue
        stripped = line.strip()
        if stripped.startswith("* - "):
            rows.append([stripped[4:]])
        elif stripped.startswith("- ") and rows:
            rows[-1].append(stripped[2:])
        elif stripped and rows and not stripped.startswith(":"):
            if line.startswith("       "):
                rows[-1][-1] += " " + stripped
            else:
                rows = None
    return tables


def literal(cell):
    cell = cell.strip().strip("`")
    try:
        return int(cell, 0)
    except ValueError:
        return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--package", type=Path, default=ROOT / "rtl/regs/lbg_reg_pkg.sv")
    parser.add_argument("--header", type=Path, default=ROOT / "sw/include/lbg_regs.h")
    parser.add_argument("--spec", type=Path, default=ROOT / "doc/spec/registers.rst")
    args = parser.parse_args()

    params = read_package(args.package)
    defines = read_header(args.header)
    failures = []
    checks = 0

    def expect(what, seen, expected):
        nonlocal checks
        checks += 1
        if seen != expected:
            failures.append(f"{what}: {seen} against {expected}")

    # Package against header
    explained = set()
    for name, value in params.items():
        if name.endswith("Width") and name[:-5] + "Lsb" in params:
            continue
        if name.endswith("Lsb") and name[:-3] + "Width" in params:
            field = snake(name[:-3])
            width = params[name[:-3] + "Width"]
            mask = ((1 << width) - 1) << value
            for suffix, number in (("_SHIFT", value), ("_MASK", mask)):
                macro = "LBG_" + field + suffix
                explained.add(macro)
                expect(f"{macro} (from {name})", defines.get(macro), number)
            continue
        macro = "LBG_" + snake(name)
        explained.add(macro)
        expect(f"{macro} (from {name})", defines.get(macro), value)
    for macro in sorted(set(defines) - explained):
        failures.append(f"{macro}: in the header but not in the package")

    # Specification tables against both
    registers = 0
    for rows in read_tables(args.spec):
        if not rows:
            continue
        heading = [cell.strip() for cell in rows[0]]
        if heading[:2] == ["Offset", "Name"]:
            for row in rows[1:]:
                offset, name, _, reset = (cell.strip() for cell in row[:4])
                name = name.strip("`")
                registers += 1
                expect(f"{name} offset in the header", defines.get(f"LBG_{name}_OFFSET"),
                       literal(offset))
                expect(f"{name} offset in the package", params.get(camel(name) + "Offset"),
                       literal(offset))
                value = literal(reset)
                if value is not None:
                    expect(f"{name} reset in the header", defines.get(f"LBG_{name}_RESET"),
                           value)
                    expect(f"{name} reset in the package", params.get(camel(name) + "Reset"),
                           value)
        elif heading[:2] == ["Bit", "Name"]:
            for row in rows[1:]:
                bit, name = (cell.strip().strip("`") for cell in row[:2])
                chained = re.fullmatch(r"(\d+)c\+(\d+)", bit)
                lsb = params.get("Irq" + camel(name) + "Lsb")
                if chained:
                    expect("IrqChainStride", params.get("IrqChainStride"),
                           int(chained.group(1)))
                    expect(f"IRQ bit {name}", lsb, int(chained.group(2)))
                else:
                    expect(f"IRQ bit {name}", lsb, int(bit))
    if registers == 0:
        failures.append(f"{args.spec}: no register table found")

    for failure in failures:
        print("MISMATCH", failure)
    print(f"check_header: {registers} registers, {checks} checks, {len(failures)} mismatches")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
