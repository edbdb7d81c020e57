#!/usr/bin/env python3
"""Lean simulation models of the ASAP7 standard cells, made from the PDK's own Verilog models."""

# The PDK's models carry a specify block, a notifier register and gates that only compute the
# timing-check conditions, and every cell instance is a module scope of its own, which in
# Icarus puts a netlist of two million cells past our machine's memory. We keep the function
# part of each model and nothing else:
#
# - each combinational output becomes a UDP whose table is the PDK's gate network evaluated
#   over every input of 0, 1 and x, so its result, unknown values included, is the PDK's,
# - each state element keeps the PDK's own UDP table, with the inverters on its inputs folded
#   into the table columns and the notifier column, which never changes, dropped.
#
# The models are written as cell modules (for the check against the PDK's models) and inlined
# into a copy of the netlist, where each cell instance becomes its UDP instances. Both go to
# build/ and are never committed. The flops start at x, as the PDK's do.

import argparse
import itertools
import re
import sys
from pathlib import Path

MODULE = re.compile(r"^module\s+(\w+)\s*\(([^)]*)\)\s*;(.*?)^endmodule", re.MULTILINE | re.DOTALL)
PRIMITIVE = re.compile(r"^primitive\s+(\w+)\s*\(([^)]*)\)\s*;(.*?)table(.*?)endtable",
                       re.MULTILINE | re.DOTALL)
DECLARATION = re.compile(r"^\s*(input|output)\s+([^;]*);", re.MULTILINE)
INSTANCE = re.compile(r"^\s*(\w+)\s*\(([^;]*)\)\s*;", re.MULTILINE)
TABLE_ENTRY = re.compile(r"\([01xX?bB]{2}\)|[01xX?bBrRfFpPnN*:-]")
CONSTANTS = {"1'b0": "0", "1'b1": "1"}

# Inverting a UDP input relabels its column
INVERT_LEVEL = str.maketrans("01rRfFpPnN", "10fFrRnNpP")


def invert_entry(entry):
    return entry.translate(INVERT_LEVEL)


def gate_value(kind, values):
    """Ternary result of one of the PDK's gate primitives (an input z reads as x)."""
    if kind == "not":
        return {"0": "1", "1": "0"}.get(values[0], "x")
    if kind == "buf":
        return values[0] if values[0] in "01" else "x"
    dominant = "0" if kind == "and" else "1"
    if dominant in values:
        return dominant
    return "x" if "x" in values else ("1" if kind == "and" else "0")


class Udp:
    """A table of the PDK, or one made here, as rows of entries."""

    def __init__(self, name, inputs, rows, sequential):
        self.name = name
        self.inputs = inputs
        self.rows = rows
        self.sequential = sequential

    def text(self):
        ports = ", ".join(["q"] + self.inputs)
        lines = [f"primitive {self.name} ({ports});", "  output q;"]
        if self.sequential:
            lines.append("  reg q;")
        lines.append(f"  input {', '.join(self.inputs)};")
        lines.append("  table")
        lines += ["    " + " ".join(row) + ";" for row in self.rows]
        lines += ["  endtable", "endprimitive"]
        return "\n".join(lines)


def read_udp(match):
    inputs = [port.strip() for port in match.group(2).split(",")][1:]
    rows = []
    for line in match.group(4).splitlines():
        line = line.split("//", 1)[0].strip().rstrip(";")
        if line:
            rows.append(TABLE_ENTRY.findall(line))
    return Udp(match.group(1), inputs, rows, "reg" in match.group(3))


class Cell:
    """One cell: its ports, the gates of its function section and its state elements."""

    def __init__(self, name, ports, body, udps):
        self.name = name
        self.ports = [port.strip() for port in ports.split(",")]
        self.inputs = []
        self.outputs = []
        for direction, names in DECLARATION.findall(body):
            target = self.inputs if direction == "input" else self.outputs
            target.extend(net.strip() for net in names.split(","))
        if "// Function" not in body or "// Timing" not in body:
            raise ValueError(f"{name}: no function or timing section")
        function = body.split("// Function", 1)[1].split("// Timing", 1)[0]
        self.drivers = {}
        self.states = []
        for kind, terminals in INSTANCE.findall(function):
            nets = [self.rename(net.strip()) for net in terminals.split(",")]
            if kind in ("and", "or", "not", "buf"):
                self.drivers[nets[0]] = (kind, nets[1:])
            elif kind in udps:
                self.states.append((udps[kind], nets))
            else:
                raise ValueError(f"{name}: unexpected instance {kind}")
        self.state_nets = [nets[0] for _, nets in self.states]

    def rename(self, net):
        """The timing checks' delayed copies of the inputs are the inputs themselves."""
        if net.startswith("delayed_") and net[len("delayed_"):] in self.inputs:
            return net[len("delayed_"):]
        return net

    def is_leaf(self, net):
        return net in self.inputs or net in self.state_nets or net in CONSTANTS

    def support(self, net):
        """The ports and state nets that a net's gate network reads, in port order."""
        if self.is_leaf(net):
            return [net]
        found = []
        for operand in self.drivers[net][1]:
            found += [leaf for leaf in self.support(operand) if leaf not in found]
        return found

    def value(self, net, values):
        if net in CONSTANTS:
            return CONSTANTS[net]
        if self.is_leaf(net):
            return values[net]
        kind, operands = self.drivers[net]
        return gate_value(kind, [self.value(operand, values) for operand in operands])

    def combinational_udp(self, net, name):
        """A UDP of a net's gate network, a row for each most general input with a known result."""
        leaves = [leaf for leaf in self.support(net) if leaf not in CONSTANTS]
        known = {}
        for vector in itertools.product("01x", repeat=len(leaves)):
            result = self.value(net, dict(zip(leaves, vector)))
            if result != "x":
                known[vector] = result
        rows = []
        for vector, result in known.items():
            wider = (vector[:i] + ("x",) + vector[i + 1:]
                     for i in range(len(vector)) if vector[i] != "x")
            if not any(candidate in known for candidate in wider):
                rows.append([entry.replace("x", "?") for entry in vector] + [":", result])
        return Udp(name, leaves, rows, False), leaves

    def plan(self):
        """The UDPs of the lean model and their terminals, in terms of ports and inner nets."""
        udps = []
        instances = []
        inner = []

        # State elements, an output buffer of one is dropped and the state drives the port
        direct = {}
        for output in self.outputs:
            kind, operands = self.drivers.get(output, (None, [None]))
            if kind == "buf" and operands[0] in self.state_nets:
                direct[operands[0]] = output
        for udp, nets in self.states:
            target = direct.get(nets[0], nets[0])
            inputs = []
            columns = []
            for column, net in enumerate(nets[1:]):
                if net == "notifier":
                    continue
                kind, operands = self.drivers.get(net, (None, [None]))
                if kind == "not" and self.is_leaf(operands[0]) and operands[0] not in CONSTANTS:
                    inputs.append(operands[0])
                    columns.append((column, True))
                elif self.is_leaf(net) and net not in CONSTANTS:
                    inputs.append(direct.get(net, net))
                    columns.append((column, False))
                else:
                    derived = f"{net}_lean"
                    if derived not in inner:
                        instances.append(self.driver(udps, net, derived, direct))
                        inner.append(derived)
                    inputs.append(derived)
                    columns.append((column, False))
            name = udp.name + "_" + "".join("n" if inverted else "p" for _, inverted in columns)
            notifier = [column for column, net in enumerate(nets[1:]) if net == "notifier"]
            rows = []
            for row in udp.rows:
                if any(row[column] != "?" for column in notifier):
                    continue
                entries = [invert_entry(row[column]) if inverted else row[column]
                           for column, inverted in columns]
                rows.append(entries + row[len(nets) - 1:])
            udps.append(Udp(name, [f"i{index}" for index in range(len(columns))], rows, True))
            instances.append((name, target, inputs))
            if target not in self.outputs:
                inner.append(target)

        # Combinational outputs
        for output in self.outputs:
            if output in direct.values():
                continue
            instances.append(self.driver(udps, output, output, direct))
        return udps, instances, inner

    def driver(self, udps, net, target, direct):
        """The instance that drives a net of the gate network, a UDP or a tie-off buffer."""
        if not self.support(net) or self.support(net)[0] in CONSTANTS:
            return ("buf", target, [self.support(net)[0]])
        table, leaves = self.combinational_udp(net, f"{self.name}__{net}")
        udps.append(table)
        return (table.name, target, [direct.get(leaf, leaf) for leaf in leaves])


def read_library(paths):
    """Cells of the PDK's Verilog model files, each once."""
    texts = [Path(path).read_text() for path in paths]
    udps = {}
    for text in texts:
        for match in PRIMITIVE.finditer(text):
            udps.setdefault(match.group(1), read_udp(match))
    cells = {}
    for text in texts:
        for match in MODULE.finditer(text):
            if match.group(1) not in cells:
                cells[match.group(1)] = Cell(match.group(1), match.group(2), match.group(3), udps)
    return cells


def write_models(cells, names, suffix):
    """The lean cells as modules, with their UDPs."""
    primitives = {}
    modules = []
    for name in sorted(names):
        cell = cells[name]
        udps, instances, inner = cell.plan()
        for udp in udps:
            primitives.setdefault(udp.name, udp.text())
        lines = [f"module {name}{suffix} ({', '.join(cell.ports)});",
                 f"  output {', '.join(cell.outputs)};"]
        if cell.inputs:
            lines.append(f"  input {', '.join(cell.inputs)};")
        if inner:
            lines.append(f"  wire {', '.join(inner)};")
        for index, (udp, output, inputs) in enumerate(instances):
            lines.append(f"  {udp} u{index} ({', '.join([output] + inputs)});")
        lines.append("endmodule")
        modules.append("\n".join(lines))
    return list(primitives.values()), modules


def write_check(cells, names, suffix):
    """A testbench that drives each lean cell and the PDK's own model alike and compares them.

    A combinational cell gets every input vector of 0, 1, x and z. A cell with state gets
    random single-input changes, with x and z among the values, from its unknown start."""
    lines = ["`timescale 1ns/10ps", "module lean_cells_check;", "  int unsigned errors = 0;",
             "  function automatic logic pick(int unsigned code);",
             "    return code == 0 ? 1'b0 : code == 1 ? 1'b1 : code == 2 ? 1'bx : 1'bz;",
             "  endfunction"]
    body = []
    for index, name in enumerate(sorted(names)):
        cell = cells[name]
        width = max(len(cell.inputs), 1)
        count = len(cell.outputs)
        lines.append(f"  logic [{width - 1}:0] in{index} = '0;")
        lines.append(f"  wire [{count - 1}:0] pdk{index}, lean{index};")
        for model, suffix_here, out in ((name, "", f"pdk{index}"), (name, suffix, f"lean{index}")):
            ports = [f".{port}({out}[{bit}])" for bit, port in enumerate(cell.outputs)]
            ports += [f".{port}(in{index}[{bit}])" for bit, port in enumerate(cell.inputs)]
            lines.append(f"  {model}{suffix_here} u_{out} ({', '.join(ports)});")
        compare = (f"      if (pdk{index} !== lean{index}) begin errors++; "
                   f"if (errors <= 20) $display(\"FAIL {name} in %b pdk %b lean %b\", "
                   f"in{index}, pdk{index}, lean{index}); end")
        if cell.states:
            body += ["    repeat (20000) begin",
                     f"      in{index}[$urandom % {width}] = pick($urandom % 16 < 12 "
                     "? $urandom % 2 : 2 + $urandom % 2);",
                     "      #1;", compare, "    end"]
        elif cell.inputs:
            body += [f"    for (int v = 0; v < {4 ** width}; v++) begin",
                     f"      for (int b = 0; b < {width}; b++) "
                     f"in{index}[b] = pick((v >> (2 * b)) % 4);",
                     "      #1;", compare, "    end"]
        else:
            body += ["    #1;", compare]
    lines += ["  initial begin", "    #1;"] + body
    lines += [f"    if (errors == 0) $display(\"PASS {len(names)} cells match the PDK's models\");",
              "    else $display(\"FAIL %0d mismatches\", errors);", "    $finish;", "  end",
              "endmodule"]
    return "\n".join(lines) + "\n"


CELL_INSTANCE = re.compile(r"^(\s*)(\w+_ASAP7_75t_R)\s+(\\\S+ |\w+)\s*\((.*?)\);\n",
                           re.MULTILINE | re.DOTALL)
CONNECTION = re.compile(r"\.(\w+)\s*\(\s*(.*?)\s*\)\s*(?:,|$)", re.DOTALL)


def inline_netlist(cells, text):
    """The netlist with each cell instance replaced by the UDP instances of its lean model."""
    plans = {}

    def replace(match):
        indent, name, instance, body = match.groups()
        if name not in cells:
            sys.exit(f"lean_cells: no PDK model for {name}")
        if name not in plans:
            plans[name] = cells[name].plan()
        _, instances, inner = plans[name]
        base = instance.strip().lstrip("\\")
        # An escaped name ends at white space
        connections = {port: net + " " if net.startswith("\\") else net
                       for port, net in CONNECTION.findall(body)}
        nets = {}
        lines = []
        for net in inner:
            nets[net] = f"\\{base}.{net} "
            lines.append(f"{indent}wire {nets[net]};")
        for output in cells[name].outputs:
            nets[output] = connections.get(output) or f"\\{base}.{output} "
            if not connections.get(output):
                lines.append(f"{indent}wire {nets[output]};")
        for port in cells[name].inputs:
            nets[port] = connections.get(port) or "1'bz"
        for index, (udp, output, inputs) in enumerate(instances):
            terminals = ", ".join(nets.get(net, net) for net in [output] + inputs)
            lines.append(f"{indent}{udp} \\{base}.u{index} ({terminals});")
        return "\n".join(lines) + "\n"

    return CELL_INSTANCE.sub(replace, text), plans


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("models", nargs="+", help="the PDK's Verilog cell models")
    parser.add_argument("--cells", help="write every cell as a lean module to this file")
    parser.add_argument("--suffix", default="", help="appended to the lean module names")
    parser.add_argument("--check", help="write the testbench that compares them with the PDK's")
    parser.add_argument("--netlist", help="netlist to inline the lean cells into")
    parser.add_argument("--out", help="inlined netlist to write, with the UDPs it uses")
    args = parser.parse_args()
    if bool(args.netlist) != bool(args.out):
        parser.error("--netlist and --out go together")

    cells = read_library(args.models)
    header = ["// Generated by dv/netlist/lean_cells.py from the PDK's cell models, do not edit",
              "`timescale 1ns/10ps"]
    if args.cells:
        primitives, modules = write_models(cells, cells, args.suffix)
        Path(args.cells).parent.mkdir(parents=True, exist_ok=True)
        Path(args.cells).write_text("\n\n".join(header + primitives + modules) + "\n")
        print(f"lean_cells: {len(modules)} cells, {len(primitives)} UDPs in {args.cells}")
    if args.check:
        Path(args.check).write_text(write_check(cells, cells, args.suffix))
    if args.netlist:
        text, plans = inline_netlist(cells, Path(args.netlist).read_text())
        primitives = {udp.name: udp.text() for plan in plans.values() for udp in plan[0]}
        Path(args.out).parent.mkdir(parents=True, exist_ok=True)
        Path(args.out).write_text("\n\n".join(header + list(primitives.values()) + [text]))
        print(f"lean_cells: {len(plans)} cell types, {len(primitives)} UDPs, in {args.out}")


if __name__ == "__main__":
    main()
