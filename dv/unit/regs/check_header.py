#!/usr/bin/env python3
"""Check the C register header against the RTL packages and the specification."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]

LOCALPARAM = re.compile(r"^\s*localparam\s+[^=;]*?\b(\w+)\s*=\s*([^;]+);", re.M)
ENUM = re.compile(r"typedef\s+enum\s+logic\s*\[[^\]]*\]\s*\{([^}]*)\}\s*(\w+)\s*;", re.S)
DEFINE = re.compile(r"^[ \t]*#define[ \t]+(LBG_\w+)(\(?)[ \t]*(.*?)[ \t]*$", re.M)
SV_LITERAL = re.compile(r"^(?:\d+)?'([hdbo])([0-9a-fA-F_]+)$")
C_LITERAL = re.compile(r"^\(?\s*(0[xX][0-9a-fA-F]+|\d+)[uU]?\s*\)?$")
C_SUFFIX = re.compile(r"\b(0[xX][0-9a-fA-F]+|\d+)[uUlL]+\b")
BASES = {"h": 16, "d": 10, "b": 2, "o": 8}

SPECS = ("registers", "beam", "cfr", "capture", "adapt", "job_flow")
CC_FLAGS = ["-std=c99", "-Wall", "-Wextra", "-Werror"]

# Header names of the spec fields whose description is not a usable name. A pair names a
# header field and the bit of it that the spec field is.
FIELD_NAMES = {
    ("BUILD", "BEAMS_PER_CHAIN"): "BUILD_BEAMS",
    ("BUILD", "SLOTS_PER_CHAIN"): "BUILD_SLOTS",
    ("CFR_CTRL", "ENABLES_CFR_STAGE_0"): ("CFR_CTRL_ENABLE", 0),
    ("CFR_CTRL", "ENABLES_CFR_STAGE_1"): ("CFR_CTRL_ENABLE", 1),
    ("CFR_THRESH0", "MAGNITUDE_THRESHOLD_OF_STAGE_0"): "CFR_THRESH_VALUE",
    ("CFR_THRESH1", "MAGNITUDE_THRESHOLD_OF_STAGE_1"): "CFR_THRESH_VALUE",
    ("DPD_CTRL", "BYPASSES_THE_ACTUATOR"): "DPD_CTRL_BYPASS",
    ("GMP_X_DELAY", "HOLD_THE_DATA_DELAY_D_OF_BRANCH_B"): "GMP_DELAY",
    ("GMP_MAG_DELAY", "HOLD_THE_MAGNITUDE_DELAY_E_OF_BRANCH_B"): "GMP_DELAY",
    ("CAP_SETTLE", "CAPTURE_SETTLING_OFFSET_IN_SAMPLES"): "CAP_SETTLE_VALUE",
    ("CAP_DELAY", "COARSE_LOOP_DELAY_IN_CLOCKS"): "CAP_DELAY_VALUE",
    ("STATUS", "AN_ACTIVE_HALF_EXISTS"): "STATUS_ACTIVE_VALID",
    ("STATUS", "COMMAND_QUEUE_LEVEL"): "STATUS_QUEUE_LEVEL",
    ("SAMPLE_HI", "UPPER_BITS_LATCHED_BY_THE_LAST_SAMPLE_LO_READ"): "SAMPLE_HI_VALUE",
    ("SLOT_STATE", "STATE"): "SLOT_STATE_CODE",
    ("FORCE", "SET_FOR_ACCEPT_AND_CLEAR_FOR_ROLLBACK"): "FORCE_ACCEPT",
    ("TRIAL", "PREDECESSOR_SLOT"): "TRIAL_PREDECESSOR",
    ("TRIAL", "ON_TRIAL"): "TRIAL_ACTIVE",
    ("TRIAL", "BUSY_IN_THE_ADAPTATION_ENGINE"): "TRIAL_BUSY",
    ("CAP_COUNTER_CLEAR", "CLEARS_EVERY_CAPTURE_COUNTER"): "CAP_COUNTER_CLEAR_ALL",
    ("CAP_QUEUE", "SLOT_S_QUEUED"): "CAP_QUEUE_QUEUED",
    ("CAP_SLOT_STATUS", "CODE_OF_THE_LAST_REJECTION_OF_THE_SLOT"): "CAP_SLOT_STATUS_REJECT",
    ("CAP_SLOT_TRIGGER_HI", "BITS_47_32_OF_T"): "CAP_SLOT_TRIGGER_HI_VALUE",
    ("ADAPT_COUNT", "PROCESSED_SAMPLES_N"): "ADAPT_COUNT_VALUE",
    ("SOLVE_REFINE", "REFINEMENT_STEPS"): "SOLVE_REFINE_STEPS",
    ("ACCUM_SHIFT", "COLUMN_SHIFT_OF_ORDER_P_1"): "ACCUM_SHIFT_ORDER",
    ("ACCUM_SHIFT", "AUTOMATIC_SHIFT"): "ACCUM_SHIFT_AUTO",
    ("RES_GAIN_I", "REAL_MANTISSA_OF_G"): "RES_GAIN_I_VALUE",
    ("RES_GAIN_Q", "IMAGINARY_MANTISSA_OF_G"): "RES_GAIN_Q_VALUE",
    ("RES_GAIN_EXP", "EXPONENT_OF_G"): "RES_GAIN_EXP_VALUE",
    ("RES_NMSE", "MAIN_LOBE_NMSE"): "RES_NMSE_VALUE",
    ("RES_ACP", "ADJACENT_CHANNEL_POWER"): "RES_ACP_VALUE",
    ("RES_ENERGY", "REFERENCE_ENERGY"): "RES_ENERGY_VALUE",
    ("ACCUM_STATUS", "K_MAX"): "ACCUM_STATUS_K_MAX",
    ("TRIAL_NMSE_SUM", "S_N_OF_TRIAL_RECORD_T_OF_CHAIN_C"): "TRIAL_NMSE_SUM_VALUE",
    ("TRIAL_ACP_SUM", "S_A_OF_THE_SAME_RECORD"): "TRIAL_ACP_SUM_VALUE",
    ("BEAM_STATE", "TRIAL_CAPTURES_COUNTED"): "BEAM_STATE_TRIAL_JUDGED",
    ("BEAM_STATE", "TRIAL_RECORD_T"): "BEAM_STATE_TRIAL_RECORD",
    ("BEAM_REF", "ACP_OF_THE_REFERENCE_OF_PORT_P"): "BEAM_REF_ACP",
}

# Header names of the second index of a register address, as in LBG_BEAM_REF_PORT_STRIDE
INNER_INDEX = {"p": "PORT"}

# Prefix of the value macros listed in a field description, as in "(0 IDLE, 1 ARMED)"
VALUE_PREFIX = {"CAP_SLOT_STATUS_STATE": "CAP_STATE"}

# Fields that carry an id of lbg_pkg, so their width is that of the id
FIELD_WIDTH = {
    "MAP_SLOT": "SlotIdWidth",
    "MAP_GENERATION": "GenWidth",
    "REMAP_BEAM": "BeamIdWidth",
    "REMAP_SLOT": "SlotIdWidth",
    "FORCE_BEAM": "BeamIdWidth",
    "TRIAL_PREDECESSOR": "SlotIdWidth",
    "STATUS_ACTIVE_BEAM": "BeamIdWidth",
    "STATUS_ACTIVE_SLOT": "SlotIdWidth",
    "CAP_QUEUE_QUEUED": "CaptureSlots",
    "CAP_SLOT_RECORD_CHAIN": "ChainIdWidth",
    "CAP_SLOT_RECORD_PORT": "PortWidth",
    "CAP_SLOT_RECORD_BEAM": "BeamIdWidth",
    "CAP_SLOT_RECORD_BEAM_SLOT": "SlotIdWidth",
    "CAP_SLOT_RECORD_GENERATION": "GenWidth",
}

# Header address of the first register of a block, by the base the spec gives its offsets from
BLOCK_MACRO = {
    "0": "(LBG_GLOBAL_BASE + {})",
    "0x01000 + c*0x1000": "LBG_CHAIN_REG({c}, {})",
    "0x01400 + c*0x1000": "LBG_BEAM_REG({c}, {})",
    "0x00400": "LBG_CAP_REG({})",
    "0x08000": "LBG_ADAPT_REG({})",
}

# Address map rows, by their content, as header base and size
ADDRESS_MAP = {
    "global registers": ("LBG_GLOBAL_BASE", "LBG_GLOBAL_SIZE"),
    "capture registers": ("LBG_CAP_REG(0)", "LBG_CAPTURE_REG_SIZE"),
    "chain c configuration and status registers": ("LBG_CHAIN_REG({c}, 0)",
                                                   "LBG_CHAIN_REG_SIZE"),
    "chain c beam table, slot states and commands": ("LBG_BEAM_WIN({c})", "LBG_BEAM_WIN_SIZE"),
    "chain c CFR pulse": ("LBG_PULSE_WIN({c})", "LBG_PULSE_WIN_SIZE"),
    "chain c coefficient slots": ("LBG_SLOT_WIN({c}, 0)", "LBG_SLOT_SIZE"),
    "capture buffers": ("LBG_CAPTURE_BUF_BASE", "LBG_CAPTURE_BUF_SIZE"),
    "adaptation engine registers and windows": ("LBG_ADAPT_BASE", "LBG_ADAPT_SIZE"),
}

# Field widths of the adaptation results, by the lbg_adapt_pkg constant they carry
ADAPT_FIELD_WIDTH = {
    "RES_ALIGN_FRAC": "FracWidth",
    "RES_GAIN_I_VALUE": "GainMantWidth",
    "RES_GAIN_Q_VALUE": "GainMantWidth",
    "RES_GAIN_EXP_VALUE": "GainExpWidth",
    "RES_NMSE_VALUE": "LogWidth",
    "RES_ACP_VALUE": "LogWidth",
    "RES_ENERGY_VALUE": "LogWidth",
}

CHAINS = (0, 1, 3)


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


def read_build_package(path):
    """Constants of lbg_pkg in the large build, evaluated in order."""
    text = re.sub(r"`ifdef\s+LBG_SMALL.*?`else(.*?)`endif", r"\1", path.read_text(), flags=re.S)
    params = {}
    for name, value in LOCALPARAM.findall(text):
        expression = re.sub(r"(\w+)\s*\?\s*(\w+)\s*:\s*(\w+)", r"(\2 if \1 else \3)", value)
        expression = re.sub(r"\d*'[bdh]([0-9a-fA-F_]+)",
                            lambda m: str(sv_value(m.group(0))), expression)
        try:
            params[name] = eval(expression, {"__builtins__": {}}, params)  # noqa: S307
        except (NameError, SyntaxError, TypeError):
            continue
    return params


def read_enums(path):
    enums = {}
    for body, name in ENUM.findall(path.read_text()):
        members = {}
        for member, value in re.findall(r"(\w+)\s*=\s*([^,\s]+)", body):
            members[member] = sv_value(value)
        enums[name] = members
    return enums


def read_header(path):
    defines = {}
    functions = set()
    for name, paren, value in DEFINE.findall(path.read_text()):
        if paren:
            functions.add(name)
            continue
        if not value:
            continue
        match = C_LITERAL.match(value)
        if not match:
            raise SystemExit(f"{path}: cannot read the value of {name}: {value}")
        defines[name] = int(match.group(1), 0)
    return defines, functions


def read_rst(path):
    """Every list-table as (caption, rows, text before it) and the prose as paragraphs."""
    tables = []
    paragraphs = []
    rows = None
    prose = []
    current = []
    for line in path.read_text().splitlines():
        stripped = line.strip()
        if stripped.startswith(".. list-table::"):
            rows = []
            tables.append((stripped[len(".. list-table::"):].strip(), rows, " ".join(prose)))
            prose = []
            continue
        if rows is not None:
            if stripped.startswith("* - "):
                rows.append([stripped[4:]])
                continue
            if stripped.startswith("- ") and rows:
                rows[-1].append(stripped[2:])
                continue
            if not stripped or stripped.startswith(":"):
                continue
            if line.startswith("       ") and rows:
                rows[-1][-1] += " " + stripped
                continue
            rows = None
        if stripped:
            current.append(stripped)
            prose.append(stripped)
        elif current:
            paragraphs.append(" ".join(current))
            current = []
    if current:
        paragraphs.append(" ".join(current))
    return tables, paragraphs


def plain(cell):
    return cell.replace("``", "").strip()


def literal(cell):
    try:
        return int(plain(cell), 0)
    except ValueError:
        return None


def split_fields(text):
    """Split a Fields cell at the commas outside parentheses."""
    parts = []
    depth = 0
    start = 0
    for index, char in enumerate(text):
        depth += char == "("
        depth -= char == ")"
        if char == "," and depth == 0:
            parts.append(text[start:index].strip())
            start = index + 1
    parts.append(text[start:].strip())
    return [part for part in parts if part]


def parse_field(text):
    """Bits and name of one field description, or None when it names no bit range.

    Returns (hi, lo, stride, name, values) with stride 0 for a field that does not repeat.
    """
    text = plain(text)
    values = {}
    for group in re.findall(r"\(([^)]*)\)", text):
        pairs = [re.fullmatch(r"(\d+) ([A-Z][A-Z_]*)", item.strip())
                 for item in group.split(",")]
        if all(pairs):
            values.update({pair.group(2): int(pair.group(1)) for pair in pairs})
    name_text = re.sub(r"\s*\([^)]*\)", "", text)
    strided = re.fullmatch(r"bits (\d+)([a-z])\+(\d+):\1\2(?:\+(\d+))? (.+)", name_text)
    if strided:
        stride, hi, lo = int(strided.group(1)), int(strided.group(3)), int(strided.group(4) or 0)
        return hi, lo, stride, strided.group(5), values
    ranged = re.fullmatch(r"(?:bits? )?(\d+)(?::(\d+))? (.+)", name_text)
    if ranged:
        hi = int(ranged.group(1))
        lo = int(ranged.group(2)) if ranged.group(2) else hi
        return hi, lo, 0, ranged.group(3), values
    trailing = re.fullmatch(r"(.+) in (\d+)(?::(\d+))?", name_text)
    if trailing:
        hi = int(trailing.group(2))
        lo = int(trailing.group(3)) if trailing.group(3) else hi
        return hi, lo, 0, trailing.group(1), values
    return None


def macro_name(text):
    return re.sub(r"[^A-Z0-9]+", "_", text.upper()).strip("_")


def parse_offset(cell):
    """Offset cell as (base, stride, index name, inner), stride 0 for a single register.

    inner is the (stride, index name) of a second index, as in ``0xC00 + 16*i + 4*p``, or None.
    """
    text = plain(cell)
    term = r"\s*\+\s*(0x[0-9A-Fa-f]+|\d+)\*(\w+)"
    match = re.fullmatch(rf"(0x[0-9A-Fa-f]+)(?:{term})?(?:{term})?", text)
    if not match:
        return None
    base = int(match.group(1), 0)
    inner = (int(match.group(4), 0), match.group(5)) if match.group(4) else None
    if match.group(2):
        return base, int(match.group(2), 0), match.group(3), inner
    return base, 0, None, None


class Checker:
    def __init__(self, defines, functions, build):
        self.defines = defines
        self.functions = functions
        self.build = build
        self.failures = []
        self.checks = 0
        self.explained = set()
        self.evaluations = []

    def fail(self, message):
        self.failures.append(message)

    def expect(self, what, seen, expected):
        self.checks += 1
        if seen != expected:
            self.fail(f"{what}: {fmt(seen)} against {fmt(expected)}")

    def macro(self, what, name, expected):
        self.explained.add(name)
        if name not in self.defines:
            self.checks += 1
            self.fail(f"{what}: {name} is missing from the header")
            return
        self.expect(f"{what} ({name})", self.defines[name], expected)

    def evaluate(self, what, expression, expected):
        """Compare a header expression, expanded by the C preprocessor, with a spec value."""
        for name in re.findall(r"\b(LBG_\w+)\(", expression):
            self.explained.add(name)
            if name not in self.functions:
                self.checks += 1
                self.fail(f"{what}: {name} is missing from the header")
                return
        self.evaluations.append((what, expression, expected))

    def field(self, what, name, hi, lo):
        mask = ((1 << (hi - lo + 1)) - 1) << lo
        self.macro(what, f"LBG_{name}_SHIFT", lo)
        self.macro(what, f"LBG_{name}_MASK", mask)

    def stride(self, what, name, expected):
        """A stride macro of the register, or of the group its name starts with."""
        words = name.split("_")
        for count in range(len(words), 0, -1):
            macro = "LBG_" + "_".join(words[:count]) + "_STRIDE"
            if macro in self.defines:
                self.macro(what, macro, expected)
                return
        self.macro(what, f"LBG_{name}_STRIDE", expected)


def fmt(value):
    if isinstance(value, int) and not isinstance(value, bool) and value > 31:
        return f"0x{value:X}"
    return str(value)


def eval_spec(expression, **names):
    return eval(plain(expression), {"__builtins__": {}}, names)  # noqa: S307


def index_range(name, build, text):
    """Index values of a repeated register, from the build or from its description."""
    listed = re.search(rf"(\d+) to (\d+) for {name}\b", plain(text))
    listed = listed or re.search(r"\((\d+) to (\d+)", plain(text))
    if listed:
        return range(int(listed.group(1)), int(listed.group(2)) + 1)
    sizes = {"beam": "NumBeams", "slot": "NumSlots", "s": "CaptureSlots"}
    if name in sizes and sizes[name] in build:
        return range(build[sizes[name]])
    return None


def check_register_table(check, spec, rows, before):
    """One Offset/Name table: offsets, strides, addresses, resets and fields."""
    heading = [plain(cell) for cell in rows[0]]
    column = {name: index for index, name in enumerate(heading)}
    bases = re.findall(r"Offsets are from ``([^`]+)``", before)
    base_text = bases[-1] if bases else "0"
    if base_text not in BLOCK_MACRO:
        check.fail(f"{spec}: no header macro for registers at offsets from {base_text}")
        return 0
    block = BLOCK_MACRO[base_text]
    used = {}
    count = 0
    for row in rows[1:]:
        if len(row) != len(heading):
            check.fail(f"{spec}: row {row[:2]} has {len(row)} cells for {len(heading)} columns")
            continue
        name = plain(row[column["Name"]])
        offset = parse_offset(row[column["Offset"]])
        if offset is None:
            check.fail(f"{spec}: cannot read the offset of {name}: {row[column['Offset']]}")
            continue
        base, stride, index, inner = offset
        count += 1
        what = f"{spec} {name}"
        check.macro(f"{what} offset", f"LBG_{name}_OFFSET", base)

        # Addresses, every index the build has
        indices = [None]
        if stride:
            check.stride(f"{what} stride", name, stride)
            indices = index_range(index, check.build, row[column["Fields"]])
            if indices is None:
                check.fail(f"{what}: no range known for index {index}")
                continue
        inner_indices = [None]
        if inner:
            inner_stride, inner_index = inner
            check.macro(f"{what} stride of {inner_index}",
                        f"LBG_{name}_{INNER_INDEX.get(inner_index, inner_index.upper())}_STRIDE",
                        inner_stride)
            inner_indices = index_range(inner_index, check.build, row[column["Fields"]])
            if inner_indices is None:
                check.fail(f"{what}: no range known for index {inner_index}")
                continue
        chains = CHAINS if "c" in base_text else (0,)
        for c, i, k in ((c, i, k) for c in chains for i in indices for k in inner_indices):
            expected = eval_spec(base_text, c=c) + base + (stride * i if stride else 0)
            if k is not None:
                expected += inner_stride * k
            if stride:
                args = f"{c}, {i}" if "c" in base_text else f"{i}"
                if k is not None:
                    args += f", {k}"
                header = f"LBG_{name}_REG({args})"
            else:
                header = block.format(f"LBG_{name}_OFFSET", c=c)
            check.evaluate(f"{what} address", header, expected)
            if c == 0:
                where = expected - eval_spec(base_text, c=0)
                if where in used:
                    check.fail(f"{what}: offset 0x{where:03X} is also {used[where]}")
                used[where] = name if i is None else (
                    f"{name}[{i}]" if k is None else f"{name}[{i}][{k}]")

        # Reset
        if "Reset" in column:
            value = literal(row[column["Reset"]])
            if value is not None:
                check.macro(f"{what} reset", f"LBG_{name}_RESET", value)

        # Fields, where a whole-word field makes the rest of the cell its description
        bits_used = {}
        for text in split_fields(row[column["Fields"]]):
            parsed = parse_field(text)
            if parsed is None:
                continue
            hi, lo, repeat, field_text, values = parsed
            if not 0 <= lo <= hi <= 31:
                check.fail(f"{what}: field '{text}' has bits {hi}:{lo}")
                continue
            if hi - lo == 31:
                break
            for bit in range(lo, hi + 1):
                if bit in bits_used:
                    check.fail(f"{what}: bit {bit} is in '{bits_used[bit]}' and in '{text}'")
                bits_used[bit] = text
            default = macro_name(field_text)
            target = FIELD_NAMES.get((name, default), f"{name}_{default}")
            if isinstance(target, tuple):
                field, bit = target
                shift = check.defines.get(f"LBG_{field}_SHIFT")
                mask = check.defines.get(f"LBG_{field}_MASK")
                check.explained.update({f"LBG_{field}_SHIFT", f"LBG_{field}_MASK"})
                check.expect(f"{what} field '{text}' as bit {bit} of LBG_{field}",
                             None if shift is None else shift + bit, lo)
                check.expect(f"{what} field '{text}' inside LBG_{field}_MASK",
                             bool(mask is not None and hi == lo and mask >> lo & 1), True)
                continue
            check.field(f"{what} field '{text}'", target, hi, lo)
            if repeat:
                check.macro(f"{what} field '{text}' stride", f"LBG_{target}_STRIDE", repeat)
            if target in FIELD_WIDTH:
                width = check.build.get(FIELD_WIDTH[target])
                check.expect(f"{what} field '{text}' width against {FIELD_WIDTH[target]}",
                             hi - lo + 1, width)
            prefix = VALUE_PREFIX.get(target, target)
            for value_name, value in values.items():
                check.macro(f"{what} field '{text}' value {value_name}",
                            f"LBG_{prefix}_{value_name}", value)
                check.expect(f"{what} value {value_name} fits bits {hi}:{lo}",
                             value < (1 << (hi - lo + 1)), True)
    return count


def check_code_table(check, spec, rows, prefix, field, package_enum, package_prefix):
    """A code table against the header values, the field that holds them and the package."""
    heading = [plain(cell) for cell in rows[0]]
    name_column = 1 if heading[0] == "Code" else 0
    code_column = 1 - name_column
    codes = {}
    for row in rows[1:]:
        name = macro_name(plain(row[name_column]))
        value = literal(row[code_column])
        codes[name] = value
        check.macro(f"{spec} code {name}", f"LBG_{prefix}_{name}", value)
    mask = check.defines.get(f"LBG_{field}_MASK", 0) >> check.defines.get(f"LBG_{field}_SHIFT", 0)
    check.expect(f"{spec} codes fit LBG_{field}", max(codes.values()) <= mask, True)
    members = {member: value for member, value in package_enum.items()
               if member.startswith(package_prefix)}
    for member, value in members.items():
        words = snake(member[len(package_prefix):]).split("_")
        matches = [name for name in list(codes) + ["NONE"]
                   if len(name.split("_")) == len(words)
                   and all(full.startswith(short) for short, full in zip(words, name.split("_")))]
        if not matches:
            check.fail(f"{spec}: package code {member} = {value} has no row in the spec table")
            continue
        expected = 0 if matches[0] == "NONE" else codes[matches[0]]
        check.expect(f"{spec} code {matches[0]} in the package ({member})", value, expected)
        if matches[0] == "NONE":
            check.macro(f"{spec} code NONE", f"LBG_{prefix}_NONE", value)
    return codes


def paragraph(check, spec, paragraphs, pattern):
    for text in paragraphs:
        match = re.search(pattern, text.replace("``", "`"))
        if match:
            return match
    check.fail(f"{spec}: no sentence matches {pattern}")
    return None


def check_iq(check, spec, match):
    check.field(f"{spec} I", "IQ_I", int(match.group("ihi")), int(match.group("ilo")))
    check.field(f"{spec} Q", "IQ_Q", int(match.group("qhi")), int(match.group("qlo")))


IQ = r"I in bits (?P<ihi>\d+):(?P<ilo>\d+) and Q in bits (?P<qhi>\d+):(?P<qlo>\d+)"


def check_windows(check, docs):
    build = check.build
    capture_pkg = docs["capture_pkg"]

    # Slot window
    _, paragraphs = docs["beam"]
    match = paragraph(check, "beam", paragraphs,
                      r"The slot window is at `(?P<base>[^`]+)`\. Address bits "
                      r"(?P<shi>\d+):(?P<slo>\d+) give the slot, (?P<ehi>\d+):(?P<elo>\d+) the "
                      r"entry and (?P<bhi>\d+):(?P<blo>\d+) the branch")
    if match:
        fields = {part: (int(match.group(part[0] + "hi")), int(match.group(part[0] + "lo")))
                  for part in ("slot", "entry", "branch")}
        for part, (hi, lo) in fields.items():
            check.field(f"beam slot window {part}", f"SLOT_ADDR_{part.upper()}", hi, lo)
        check.macro("beam slot window base", "LBG_SLOT_WIN_BASE", eval_spec(match["base"], c=0))
        check.macro("beam slot window stride", "LBG_SLOT_WIN_STRIDE",
                    eval_spec(match["base"], c=1) - eval_spec(match["base"], c=0))
        check.macro("beam slot size", "LBG_SLOT_SIZE", 1 << fields["slot"][1])
        width = {part: hi - lo + 1 for part, (hi, lo) in fields.items()}
        check.expect("beam slot window entries against LutEntries", 1 << width["entry"],
                     build.get("LutEntries"))
        check.expect("beam slot window branches against NumBranches", 1 << width["branch"],
                     build.get("NumBranches"))
        check.expect("beam slot window holds NumSlots", build.get("NumSlots", 99)
                     <= 1 << width["slot"], True)
        for c in CHAINS:
            for slot, entry, branch in ((0, 0, 0), (1, 2, 3), (build["NumSlots"] - 1, 63, 7)):
                expected = (eval_spec(match["base"], c=c) + (slot << fields["slot"][1])
                            + (entry << fields["entry"][1]) + (branch << fields["branch"][1]))
                check.evaluate("beam slot window address",
                               f"LBG_SLOT_WORD({c}, {slot}, {entry}, {branch})", expected)

    # Pulse window
    _, paragraphs = docs["cfr"]
    match = paragraph(check, "cfr", paragraphs,
                      r"Tap t of chain c is at APB byte address `(?P<address>[^`]+)` for "
                      r"t = 0\.\.(?P<last>\d+), with " + IQ + r"\. Address bits "
                      r"(?P<hi>\d+):(?P<lo>\d+) select the tap")
    if match:
        check_iq(check, "cfr pulse window", match)
        hi, lo = int(match["hi"]), int(match["lo"])
        check.field("cfr pulse window tap", "PULSE_ADDR_TAP", hi, lo)
        addresses = int(match["last"]) + 1
        check.expect("cfr pulse taps addressed against the tap field", addresses,
                     1 << (hi - lo + 1))
        check.macro("cfr pulse window size", "LBG_PULSE_WIN_SIZE",
                    eval_spec(match["address"], c=0, t=addresses)
                    - eval_spec(match["address"], c=0, t=0))
        check.expect("cfr pulse tap stride against the tap field",
                     eval_spec(match["address"], c=0, t=1) - eval_spec(match["address"], c=0, t=0),
                     1 << lo)
        for c in CHAINS:
            for tap in (0, 1, 63, addresses - 1):
                check.evaluate("cfr pulse tap address", f"LBG_PULSE_TAP({c}, {tap})",
                               eval_spec(match["address"], c=c, t=tap))
    match = paragraph(check, "cfr", paragraphs, r"pulse p\[t\], t = 0\.\.(?P<last>\d+)")
    if match:
        check.macro("cfr pulse taps", "LBG_PULSE_TAPS", int(match["last"]) + 1)
        check.expect("cfr pulse taps against PulseTaps", int(match["last"]) + 1,
                     build.get("PulseTaps"))

    # Capture buffers
    _, paragraphs = docs["capture"]
    match = paragraph(check, "capture", paragraphs,
                      r"Buffer b \((?P<values>[^)]*)\) of slot s holds sample i at "
                      r"`(?P<address>[^`]+)`, " + IQ)
    samples = paragraph(check, "capture", paragraphs,
                        r"buffer of (?P<count>[\d,]+) samples")
    if match and samples:
        check_iq(check, "capture buffer", match)
        count = int(samples["count"].replace(",", ""))
        check.macro("capture buffer samples", "LBG_CAPTURE_SAMPLES", count)
        check.expect("capture buffer samples against CaptureSamples", count,
                     build.get("CaptureSamples"))
        for item in match["values"].split(","):
            value, name = item.split()
            check.macro(f"capture buffer {name}", f"LBG_CAPTURE_BUF_{macro_name(name)}",
                        int(value))

        def address(s=0, b=0, i=0):
            return eval_spec(match["address"], s=s, b=b, i=i)

        check.macro("capture buffer base", "LBG_CAPTURE_BUF_BASE", address())
        check.macro("capture buffer slot stride", "LBG_CAPTURE_BUF_SLOT_STRIDE",
                    address(s=1) - address())
        check.macro("capture buffer stride", "LBG_CAPTURE_BUF_STRIDE", address(b=1) - address())
        check.macro("capture sample stride", "LBG_CAPTURE_SAMPLE_STRIDE", address(i=1) - address())
        check.expect("capture buffer holds its samples", address(i=count) <= address(b=1), True)
        check.macro("capture buffer size", "LBG_CAPTURE_BUF_SIZE",
                    address(s=build.get("CaptureSlots", 0)) - address())
        for s, b, i in ((0, 0, 0), (0, 1, 5), (1, 0, 8191), (1, 1, 100), (1, 2, 8191)):
            check.evaluate("capture sample address", f"LBG_CAPTURE_SAMPLE({s}, {b}, {i})",
                           address(s, b, i))

    # Capture package constants
    check.macro("capture watchdog reset in the package", "LBG_CAP_WATCHDOG_RESET",
                capture_pkg.get("WatchdogReset"))
    states = docs["capture_enums"].get("lbg_capture_state_e", {})
    if not states:
        check.fail("capture package: no lbg_capture_state_e")
    for member, value in states.items():
        check.macro(f"capture package state {member}", "LBG_CAP_STATE_" + snake(member[3:]),
                    value)


def check_adapt_windows(check, docs):
    """Equalizer, weight and channel-filter windows and the result widths of the engine."""
    build = check.build
    adapt_pkg = docs["adapt_pkg"]
    _, paragraphs = docs["adapt"]

    check.macro("adapt range base in the package", "LBG_ADAPT_BASE", adapt_pkg.get("AdaptWinBase"))
    check.macro("adapt range size in the package", "LBG_ADAPT_SIZE", adapt_pkg.get("AdaptWinSize"))

    match = paragraph(check, "adapt", paragraphs,
                      r"Tap k of the equalizer of chain c and port p is at `(?P<address>[^`]+)` "
                      r"for k = 0\.\.(?P<last>\d+), with " + IQ)
    if match:
        check_iq(check, "adapt equalizer window", match)
        taps = int(match["last"]) + 1
        check.macro("adapt equalizer taps", "LBG_EQ_TAPS", taps)
        check.expect("adapt equalizer taps against EqTaps", taps, adapt_pkg.get("EqTaps"))
        for c in CHAINS:
            for port, tap in ((0, 0), (1, 2), (3, taps - 1)):
                check.evaluate("adapt equalizer tap address", f"LBG_EQ_TAP({c}, {port}, {tap})",
                               eval_spec(match["address"], c=c, p=port, k=tap))

    match = paragraph(check, "adapt", paragraphs,
                      r"The weight of chain c, beam b and port p is at `(?P<address>[^`]+)`, "
                      r"with " + IQ)
    if match:
        check_iq(check, "adapt weight window", match)
        for c in CHAINS:
            for beam, port in ((0, 0), (3, 1), (build.get("NumBeams", 16) - 1, 3)):
                check.evaluate("adapt weight address", f"LBG_WEIGHT({c}, {beam}, {port})",
                               eval_spec(match["address"], c=c, b=beam, p=port))

    match = paragraph(check, "adapt", paragraphs,
                      r"Coefficient k of the channel filter is at `(?P<address>[^`]+)` for "
                      r"k = 0\.\.(?P<last>\d+), in bits (?P<hi>\d+):(?P<lo>\d+)")
    if match:
        coefs = int(match["last"]) + 1
        hi, lo = int(match["hi"]), int(match["lo"])
        check.macro("adapt filter coefficients", "LBG_QFILT_COEFS", coefs)
        check.expect("adapt filter coefficients against QualityTaps", coefs,
                     adapt_pkg.get("QualityTaps"))
        check.field("adapt filter coefficient", "QFILT_VALUE", hi, lo)
        check.expect("adapt filter coefficient width against QualityCoefWidth", hi - lo + 1,
                     adapt_pkg.get("QualityCoefWidth"))
        for k in (0, 1, coefs - 1):
            check.evaluate("adapt filter address", f"LBG_QFILT_COEF({k})",
                           eval_spec(match["address"], k=k))

    # Result fields carry the widths of the package's formats
    for field, constant in ADAPT_FIELD_WIDTH.items():
        mask = check.defines.get(f"LBG_{field}_MASK", 0) >> check.defines.get(f"LBG_{field}_SHIFT", 0)
        check.expect(f"adapt field {field} width against {constant}", mask.bit_length(),
                     adapt_pkg.get(constant))

    # Column shift of order p+1 repeats every stride
    stride = check.defines.get("LBG_ACCUM_SHIFT_ORDER_STRIDE", 0)
    for order, shift in ((0, 3), (4, 15)):
        check.evaluate("adapt column shift field", f"LBG_ACCUM_SHIFT_ORDER({order}, {shift})",
                       shift << (order * stride))


def check_address_map(check, tables):
    for _, rows, _ in tables:
        if not rows or [plain(cell) for cell in rows[0]][:2] != ["Range", "Content"]:
            continue
        seen = set()
        for row in rows[1:]:
            content = plain(row[1])
            seen.add(content)
            if content not in ADDRESS_MAP:
                check.fail(f"interface address map: no header macro for '{content}'")
                continue
            base_macro, size_macro = ADDRESS_MAP[content]
            text = plain(row[0])
            span = re.fullmatch(r"(0x[0-9A-Fa-f]+)-(0x[0-9A-Fa-f]+)", text)
            repeated = re.fullmatch(r"(.+?), (?:NumSlots\*)?(0x[0-9A-Fa-f]+) bytes", text)
            if span:
                first, last = int(span.group(1), 0), int(span.group(2), 0)
                check.evaluate(f"interface address map '{content}' base", base_macro, first)
                check.macro(f"interface address map '{content}' size", size_macro,
                            last - first + 1)
            elif repeated:
                for c in CHAINS:
                    check.evaluate(f"interface address map '{content}' base",
                                   base_macro.format(c=c), eval_spec(repeated.group(1), c=c))
                check.macro(f"interface address map '{content}' size", size_macro,
                            int(repeated.group(2), 0))
            else:
                check.fail(f"interface address map: cannot read the range {text}")
        for content in sorted(set(ADDRESS_MAP) - seen):
            check.fail(f"interface address map: no row for '{content}'")
        return
    check.fail("interface address map: no Range/Content table")


def compile_header(check, header, build_dir):
    """Compile the header, then expand every address macro and compare the results."""
    build_dir.mkdir(parents=True, exist_ok=True)
    source = build_dir / "include_header.c"
    lines = ['#include "lbg_regs.h"', "", "const unsigned long lbg_header_values[] = {"]
    lines += [f"    {expression}, /* check {index} */"
              for index, (_, expression, _) in enumerate(check.evaluations)]
    lines += ["    0u", "};", ""]
    source.write_text("\n".join(lines))
    include = f"-I{header.parent}"
    for flags in (["-fsyntax-only"], ["-E", "-P", "-C"]):
        try:
            result = subprocess.run(["cc", *CC_FLAGS, *flags, include, str(source)],
                                    capture_output=True, text=True, check=False)
        except OSError as error:
            check.fail(f"cc {' '.join(flags)}: cannot run: {error}")
            return
        check.checks += 1
        if result.returncode != 0:
            check.fail(f"cc {' '.join(CC_FLAGS + flags)} {source}: exit {result.returncode}\n"
                       + result.stderr.strip())
            return
    expanded = {}
    for line in result.stdout.splitlines():
        match = re.fullmatch(r"\s*(.*), /\* check (\d+) \*/", line)
        if match:
            expanded[int(match.group(2))] = match.group(1)
    for index, (what, expression, expected) in enumerate(check.evaluations):
        if index not in expanded:
            check.fail(f"{what}: {expression} not found after preprocessing")
            continue
        text = C_SUFFIX.sub(r"\1", expanded[index])
        try:
            value = eval(text, {"__builtins__": {}}, {})  # noqa: S307
        except (NameError, SyntaxError, TypeError) as error:
            check.fail(f"{what}: {expression} expands to {expanded[index]}: {error}")
            continue
        check.expect(f"{what} {expression}", value, expected)


def check_register_spec(check, params, tables):
    """The bank's own tables against the package."""
    registers = 0
    for _, rows, _ in tables:
        if not rows:
            continue
        heading = [plain(cell) for cell in rows[0]]
        if heading[:2] == ["Offset", "Name"]:
            for row in rows[1:]:
                offset, name, _, reset = (plain(cell) for cell in row[:4])
                registers += 1
                check.expect(f"{name} offset in the package", params.get(camel(name) + "Offset"),
                             literal(offset))
                value = literal(reset)
                if value is not None:
                    check.expect(f"{name} reset in the package",
                                 params.get(camel(name) + "Reset"), value)
        elif heading[:2] == ["Bit", "Name"]:
            for row in rows[1:]:
                bit, name = (plain(cell) for cell in row[:2])
                chained = re.fullmatch(r"(\d+)c\+(\d+)", bit)
                lsb = params.get("Irq" + camel(name) + "Lsb")
                check.explained.update({f"LBG_IRQ_{name}_SHIFT", f"LBG_IRQ_{name}_MASK"})
                if chained:
                    for c in range(check.build.get("NumChains", 1)):
                        check.evaluate(f"IRQ bit {name} of chain {c}",
                                       f"LBG_IRQ_CHAIN({c}, LBG_IRQ_{name}_MASK)",
                                       1 << (int(chained.group(1)) * c + int(chained.group(2))))
                    check.expect("IrqChainStride", params.get("IrqChainStride"),
                                 int(chained.group(1)))
                    check.macro(f"IRQ bit {name} chain stride", "LBG_IRQ_CHAIN_STRIDE",
                                int(chained.group(1)))
                    check.expect(f"IRQ bit {name}", lsb, int(chained.group(2)))
                    check.macro(f"IRQ bit {name}", f"LBG_IRQ_{name}_SHIFT", int(chained.group(2)))
                else:
                    check.expect(f"IRQ bit {name}", lsb, int(bit))
                    check.macro(f"IRQ bit {name}", f"LBG_IRQ_{name}_SHIFT", int(bit))
    return registers


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--package", type=Path, default=ROOT / "rtl/regs/lbg_reg_pkg.sv")
    parser.add_argument("--capture-package", type=Path,
                        default=ROOT / "rtl/capture/lbg_capture_pkg.sv")
    parser.add_argument("--build-package", type=Path, default=ROOT / "rtl/common/lbg_pkg.sv")
    parser.add_argument("--adapt-package", type=Path,
                        default=ROOT / "rtl/adapt/lbg_adapt_pkg.sv")
    parser.add_argument("--header", type=Path, default=ROOT / "sw/include/lbg_regs.h")
    parser.add_argument("--spec-dir", type=Path, default=ROOT / "doc/spec")
    parser.add_argument("--interface", type=Path, default=ROOT / "doc/interface.rst")
    parser.add_argument("--build-dir", type=Path, default=ROOT / "build/header")
    args = parser.parse_args()

    for path in (args.package, args.capture_package, args.build_package, args.adapt_package,
                 args.header,
                 args.interface, *(args.spec_dir / f"{spec}.rst" for spec in SPECS)):
        if not path.is_file():
            print(f"MISMATCH {path}: missing")
            print("check_header: 0 registers, 0 checks, 1 mismatches")
            return 1

    params = read_package(args.package)
    defines, functions = read_header(args.header)
    build = read_build_package(args.build_package)
    capture_text = args.capture_package.read_text()
    capture_pkg = {name: sv_value(value) for name, value in LOCALPARAM.findall(capture_text)}
    docs = {spec: read_rst(args.spec_dir / f"{spec}.rst") for spec in SPECS}
    docs["capture_pkg"] = capture_pkg
    docs["capture_enums"] = read_enums(args.capture_package)
    adapt_text = args.adapt_package.read_text()
    docs["adapt_pkg"] = {name: sv_value(value) for name, value in LOCALPARAM.findall(adapt_text)}
    check = Checker(defines, functions, build)

    # Register package against the header
    for name, value in params.items():
        if name.endswith("Width") and name[:-5] + "Lsb" in params:
            continue
        if name.endswith("Lsb") and name[:-3] + "Width" in params:
            field = snake(name[:-3])
            width = params[name[:-3] + "Width"]
            mask = ((1 << width) - 1) << value
            check.macro(f"package {name}", f"LBG_{field}_SHIFT", value)
            check.macro(f"package {name}", f"LBG_{field}_MASK", mask)
            continue
        check.macro(f"package {name}", "LBG_" + snake(name), value)

    # Register tables of the specification
    registers = check_register_spec(check, params, docs["registers"][0])
    spec_registers = 0
    for spec in ("registers", "beam", "capture", "adapt", "job_flow"):
        found = 0
        for _, rows, before in docs[spec][0]:
            if rows and [plain(cell) for cell in rows[0]][:2] == ["Offset", "Name"]:
                found += check_register_table(check, spec, rows, before)
        if found == 0:
            check.fail(f"{spec}: no register table found")
        spec_registers += found
    if registers == 0:
        check.fail("registers: no register table found for the package")

    # Code tables
    for _, rows, _ in docs["beam"][0]:
        if rows and [plain(cell) for cell in rows[0]][:2] == ["State", "Code"]:
            check_code_table(check, "beam slot state", rows, "SLOT", "SLOT_STATE_CODE", {}, "")
            break
    else:
        check.fail("beam: no State/Code table")
    for _, rows, _ in docs["capture"][0]:
        if rows and [plain(cell) for cell in rows[0]][:2] == ["Code", "Reason"]:
            reasons = docs["capture_enums"].get("lbg_reject_reason_e", {})
            if not reasons:
                check.fail("capture package: no lbg_reject_reason_e")
            codes = check_code_table(check, "capture reject", rows, "CAP_REJECT",
                                     "CAP_SLOT_STATUS_REJECT", reasons, "Reject")
            check.expect("capture reject codes against NumRejectReasons", len(codes),
                         capture_pkg.get("NumRejectReasons"))
            check.expect("capture reject codes are 1 to N", sorted(codes.values()),
                         list(range(1, len(codes) + 1)))
            break
    else:
        check.fail("capture: no Code/Reason table")

    # Reset taps of the actuator delays, against the reset values of the table
    match = paragraph(check, "registers", docs["registers"][1],
                      r"The reset taps of `GMP_X_DELAY` and `GMP_MAG_DELAY` give (?P<text>.*)")
    if match:
        taps = [(int(d), int(e)) for d, e in re.findall(r"\((\d),(\d)\)", match["text"])]
        check.expect("registers reset taps listed", len(taps), check.build.get("NumBranches"))
        resets = {}
        for _, rows, _ in docs["registers"][0]:
            for row in rows[1:]:
                if len(row) > 3:
                    resets[plain(row[1])] = literal(row[3])
        for register, part in (("GMP_X_DELAY", 0), ("GMP_MAG_DELAY", 1)):
            expression = " | ".join(f"LBG_GMP_DELAY({branch}, {tap[part]})"
                                    for branch, tap in enumerate(taps))
            check.evaluate(f"registers {register} reset from its taps", f"({expression})",
                           resets.get(register))

    # Window layouts and the address map
    check_windows(check, docs)
    check_adapt_windows(check, docs)
    check_address_map(check, read_rst(args.interface)[0])

    # Every header macro comes from a package or a spec table
    for name in sorted((set(defines) | functions) - check.explained):
        if name in ("LBG_REGS_H",):
            continue
        check.fail(f"{name}: in the header but in no package or spec table")

    compile_header(check, args.header, args.build_dir)

    for failure in check.failures:
        print("MISMATCH", failure)
    print(f"check_header: {spec_registers} registers, {check.checks} checks, "
          f"{len(check.failures)} mismatches")
    return 1 if check.failures else 0


if __name__ == "__main__":
    sys.exit(main())
