"""Operation programs for lbg_solver_issue alone, their expected results on the SoftFloat FMA,
and the checks of a run: every result in program order, every FMA operand, the diagonal
flops, and reads of a result in the first clock the scoreboard allows, for each kind of
register operand."""

import os
import subprocess
import sys
from dataclasses import dataclass, field

REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(REPO, "dv", "model"))

from lbg_model import fp32, solver  # noqa: E402

# Operand sources, destinations and registers of the solver package
SRC_X, SRC_Y, SRC_RAM, SRC_ACCUM, SRC_ONE, SRC_MZ, SRC_LAMBDA, SRC_STEP, SRC_SEED, SRC_POW2, \
    SRC_MAX, SRC_MIN = range(12)
DEST_VREG, DEST_RAM_RE, DEST_RAM_IM, DEST_COEF_RE, DEST_COEF_IM = range(5)
NUM_VREGS = 13
VREG_DH, VREG_DL = 4, 5
N = solver.N
MAG = 0x7FFFFFFF
# Lanes in every bank of the vector RAM (eight lanes a macro)
LANES = (0, 7, 8, 21, 30, 39)


@dataclass
class Port:
    used: int = 0
    vreg: int = 0
    alt: int = 0
    swap: int = 0
    lane: int = 0

    def text(self):
        return f"{self.used} {self.vreg} {self.alt} {self.swap} {self.lane}"


@dataclass
class Op:
    a: tuple = (SRC_ONE, 0)
    b: tuple = (SRC_ONE, 0)
    c: tuple = (SRC_MZ, 0)
    x: Port = field(default_factory=Port)
    y: Port = field(default_factory=Port)
    dest: int = DEST_VREG
    dest_vreg: int = 0
    dest_lane: int = 0
    ram_addr: int = 0
    swap_write: int = 0
    ram_data: int = 0
    accum_data: int = 0
    gap: int = 0

    def text(self):
        return (f"op {self.gap} {self.a[0]} {self.a[1]} {self.b[0]} {self.b[1]} {self.c[0]} "
                f"{self.c[1]} {self.x.text()} {self.y.text()} {self.dest} {self.dest_vreg} "
                f"{self.dest_lane} {self.ram_addr} {self.swap_write} {self.ram_data:08x} "
                f"{self.accum_data:08x}")


@dataclass
class Program:
    ident: int
    name: str
    ops: list
    lam: int
    step: int
    threshold: int
    shifts: list
    flush_at: int = -1

    def write(self, f):
        shifts = sum(s << (4 * c) for c, s in enumerate(self.shifts))
        f.write(f"case {self.ident} {self.lam:08x} {self.step:08x} {self.threshold:08x} "
                f"{self.flush_at} {shifts:040x}\n")
        f.write(f"ops {len(self.ops)}\n")
        for op in self.ops:
            f.write(op.text() + "\n")


def random_value(rng):
    """A binary32 of moderate exponent and random sign and fraction, now and then a special."""
    kind = rng.integers(0, 20)
    if kind == 0:
        return int(rng.choice([fp32.POS_ZERO, fp32.NEG_ZERO, fp32.ONE, fp32.POS_INF,
                               fp32.DEFAULT_NAN]))
    exponent = int(rng.integers(100, 155))
    return (int(rng.integers(0, 2)) << 31) | (exponent << 23) | int(rng.integers(0, 1 << 23))


class Builder:
    """Builds a program whose every register read finds its word written earlier in it, and
    whose every read of a swap flag also reads the result of that flag's Max/Min operation,
    as the solver's own program does."""

    def __init__(self, rng):
        self.rng = rng
        self.ops = []
        self.written = set()

    def pick(self, seq):
        return seq[int(self.rng.integers(0, len(seq)))]

    def word(self):
        return self.pick(sorted(self.written))

    def add(self, op, gap=None):
        op.gap = int(self.rng.integers(0, 3)) if gap is None and self.rng.random() < 0.1 else \
            (gap or 0)
        op.ram_data = random_value(self.rng)
        op.accum_data = random_value(self.rng)
        op.ram_addr = int(self.rng.integers(0, solver.N * (solver.N - 1) // 2))
        self.ops.append(op)
        if op.dest == DEST_VREG:
            self.written.add((op.dest_vreg, op.dest_lane))
        return op

    def load(self, vreg, lane):
        self.add(Op(a=(SRC_ACCUM, 0), dest_vreg=vreg, dest_lane=lane))

    def operand(self, with_x, with_y):
        sources = [SRC_RAM, SRC_ACCUM, SRC_ONE, SRC_MZ, SRC_LAMBDA, SRC_STEP, SRC_POW2]
        if with_x:
            sources += [SRC_X, SRC_X, SRC_SEED]
        if with_y:
            sources += [SRC_Y, SRC_Y]
        return (self.pick(sources), int(self.rng.integers(0, 2)))

    def random_op(self, x_word=None, y_word=None, dest_word=None):
        x_word = x_word or (self.word() if self.rng.random() < 0.8 else None)
        y_word = y_word or (self.word() if self.rng.random() < 0.6 else None)
        op = Op()
        if x_word:
            op.x = Port(1, x_word[0], x_word[0], 0, x_word[1])
        if y_word:
            op.y = Port(1, y_word[0], y_word[0], 0, y_word[1])
        op.a = self.operand(bool(x_word), bool(y_word))
        op.b = self.operand(bool(x_word), bool(y_word))
        op.c = self.operand(bool(x_word), bool(y_word))
        if x_word and y_word and self.rng.random() < 0.2:
            op.a, op.c = (SRC_MAX, 0), (SRC_MIN, int(self.rng.integers(0, 2)))
        if dest_word is None and self.rng.random() < 0.1:
            op.dest = int(self.rng.integers(1, 5))
            op.dest_lane = self.pick(LANES)
        else:
            dest_word = dest_word or (int(self.rng.integers(0, NUM_VREGS)), self.pick(LANES))
            op.dest_vreg, op.dest_lane = dest_word
        return self.add(op)

    def chain(self):
        """A result read by the next operation through X, Y or as its destination."""
        first = self.random_op()
        if first.dest != DEST_VREG:
            return
        target = (first.dest_vreg, first.dest_lane)
        kind = int(self.rng.integers(0, 3))
        if kind == 0:
            self.random_op(x_word=target)
        elif kind == 1:
            self.random_op(y_word=target)
        else:
            self.random_op(dest_word=target)

    def swap_block(self):
        """A Max/Min operation, a write of one of the words its flag selects between, and a
        reader of that selection which also reads the Max/Min result."""
        lane = self.pick(LANES)
        first, second = self.rng.choice(NUM_VREGS, 2, replace=False)
        first, second = int(first), int(second)
        for vreg in (first, second):
            if (vreg, lane) not in self.written:
                self.load(vreg, lane)
        result = int(self.rng.integers(0, NUM_VREGS))
        maxmin = Op(a=(SRC_MAX, 0), c=(SRC_MIN, 0), x=Port(1, first, first, 0, lane),
                    y=Port(1, second, second, 0, lane), dest_vreg=result, dest_lane=lane,
                    swap_write=1)
        self.add(maxmin, gap=0)
        # the word the flag selects is rewritten right before the read, so the read waits on it
        rewritten = self.pick([first, second])
        if rewritten != result:
            self.add(Op(a=(SRC_ACCUM, 0), dest_vreg=rewritten, dest_lane=lane), gap=0)
        swapped = Port(1, first, second, 1, lane)
        plain = Port(1, result, result, 0, lane)
        reader = Op(a=(SRC_X, int(self.rng.integers(0, 2))), b=(SRC_ONE, 0),
                    c=(SRC_Y, int(self.rng.integers(0, 2))),
                    dest_vreg=int(self.rng.integers(0, NUM_VREGS)), dest_lane=lane)
        if self.rng.random() < 0.5:
            reader.x, reader.y = swapped, plain
        else:
            reader.x, reader.y = plain, swapped
        self.add(reader, gap=0)

    def build(self, length):
        for vreg in range(NUM_VREGS):
            for lane in LANES:
                if self.rng.random() < 0.5:
                    self.load(vreg, lane)
        self.load(0, LANES[0])
        while len(self.ops) < length:
            choice = self.rng.random()
            if choice < 0.4:
                self.chain()
            elif choice < 0.7:
                self.swap_block()
            else:
                self.random_op()
        return self.ops


def build_programs(rng, count=4, length=600):
    programs = []
    for n in range(count):
        ops = Builder(rng).build(length)
        shifts = [int(v) for v in rng.integers(0, 16, N)]
        flush_at = -1
        if n == count - 1:
            flush_at = int(rng.integers(length // 4, length // 2))
        programs.append(Program(n, "flush with results in flight" if flush_at >= 0 else
                                "dependent reads", ops, random_value(rng), random_value(rng),
                                random_value(rng), shifts, flush_at))
    return programs


def seed_of(x):
    """Reciprocal seed of the solver section, on the 8-bit exponent field as the hardware
    forms it."""
    exponent = (x >> 23) & 0xFF
    index = (x >> 15) & 0xFF
    return (((253 - exponent) & 0xFF) << 23) | ((solver.SEED_TABLE[index] - 512) << 14)


def expected(program):
    """Operands, result and the words read of every operation, in program order."""
    regs = {}
    swap = [0] * N
    out = []
    for op in program.ops:
        def port_word(port):
            if not port.used:
                return None
            vreg = port.alt if (port.swap and swap[port.lane]) else port.vreg
            return vreg, port.lane

        x_word, y_word = port_word(op.x), port_word(op.y)
        x = regs[x_word] if x_word else 0
        y = regs[y_word] if y_word else 0
        larger = (y & MAG) > (x & MAG)
        values = {SRC_X: x, SRC_Y: y, SRC_RAM: op.ram_data, SRC_ACCUM: op.accum_data,
                  SRC_ONE: fp32.ONE, SRC_MZ: fp32.NEG_ZERO, SRC_LAMBDA: program.lam,
                  SRC_STEP: program.step, SRC_SEED: seed_of(x),
                  SRC_POW2: (127 + program.shifts[op.dest_lane]) << 23,
                  SRC_MAX: y if larger else x, SRC_MIN: x if larger else y}
        a, b, c = ((values[src] ^ (fp32.SIGN if negate else 0)) & fp32.MASK
                   for src, negate in (op.a, op.b, op.c))
        result = fp32.fma(a, b, c)
        if op.swap_write:
            swap[op.dest_lane] = int(larger)
        dest_word = (op.dest_vreg, op.dest_lane) if op.dest == DEST_VREG else None
        if dest_word:
            regs[dest_word] = result
        out.append({"operands": (a, b, c), "result": result, "x": x_word, "y": y_word,
                    "x_swap": bool(op.x.used and op.x.swap),
                    "y_swap": bool(op.y.used and op.y.swap), "dest": dest_word})
    return out, regs


def parse(path):
    runs = []
    current = None
    with open(path) as f:
        for line in f:
            fields = line.split()
            kind = fields[0]
            if kind == "C":
                current = {"id": int(fields[1]), "start": int(fields[2]), "pops": [], "fma": [],
                           "wb": [], "flush": None, "diag": {}, "end": None}
                runs.append(current)
            elif kind == "P":
                current["pops"].append(int(fields[1]))
            elif kind == "F":
                current["fma"].append((int(fields[1]),) + tuple(int(v, 16) for v in fields[2:5]))
            elif kind == "W":
                current["wb"].append((int(fields[1]), int(fields[2]), int(fields[3]),
                                      int(fields[4]), int(fields[5], 16)))
            elif kind == "Q":
                current["flush"] = int(fields[1])
            elif kind == "G":
                current["diag"][int(fields[1])] = (int(fields[2], 16), int(fields[3], 16))
            elif kind == "E":
                current["end"] = (int(fields[1]), int(fields[2]))
    return runs


def check(program, run, totals):
    """Problems of one run; adds its first-clock reads to totals."""
    want, regs = expected(program)
    problems = []
    if run["end"] is None:
        return ["the program did not end"]
    popped = len(run["pops"])
    issued = len(run["fma"])
    if program.flush_at < 0 and popped != len(program.ops):
        problems.append(f"{popped} of {len(program.ops)} operations left the queue")
    if len(run["wb"]) != issued:
        problems.append(f"{len(run['wb'])} write-backs for {issued} FMA requests")
    if issued > popped:
        problems.append(f"{issued} FMA requests for {popped} pops")
    for n, (req, wb) in enumerate(zip(run["fma"], run["wb"])):
        op, exp = program.ops[n], want[n]
        if req[1:] != exp["operands"]:
            problems.append(f"operation {n}: fma({req[1]:08x}, {req[2]:08x}, {req[3]:08x}), "
                            f"expected fma({exp['operands'][0]:08x}, {exp['operands'][1]:08x}, "
                            f"{exp['operands'][2]:08x})")
            break
        lane = op.dest_lane
        if (wb[1], wb[2], wb[4]) != (op.dest, lane, exp["result"]) or \
                (op.dest != DEST_VREG and wb[3] != op.ram_addr):
            problems.append(f"operation {n}: write-back {wb[1:]}, expected dest {op.dest} lane "
                            f"{lane} address {op.ram_addr} result {exp['result']:08x}")
            break
    if program.flush_at >= 0:
        flush = run["flush"]
        if flush is None:
            problems.append("no flush logged")
        else:
            late = [req[0] for req in run["fma"] if req[0] > flush]
            if late:
                problems.append(f"FMA request in clock {late[0]}, flush from clock {flush}")
            in_flight = sum(1 for req in run["fma"] if flush - 13 < req[0] <= flush)
            if in_flight == 0:
                problems.append("no FMA result in flight at the flush")
    else:
        for lane in LANES:
            for vreg, index in ((VREG_DH, 0), (VREG_DL, 1)):
                if (vreg, lane) in regs and run["diag"].get(lane, (None, None))[index] != \
                        regs[(vreg, lane)]:
                    problems.append(f"diagonal flop of register {vreg} lane {lane} reads "
                                    f"{run['diag'].get(lane)}, expected {regs[(vreg, lane)]:08x}")

    # every register read after the write of its word, and the reads in the first clock
    written_at = {}
    wb_clock = [wb[0] for wb in run["wb"]]
    for n, pop in enumerate(run["pops"]):
        exp = want[n]
        reads = [("x_swapped" if exp["x_swap"] else "x", exp["x"]),
                 ("y_swapped" if exp["y_swap"] else "y", exp["y"]),
                 ("destination", exp["dest"])]
        for kind, word in reads:
            if word is None or word not in written_at:
                continue
            producer = written_at[word]
            if producer >= len(wb_clock):
                problems.append(f"operation {n} left in clock {pop} before operation {producer} "
                                f"wrote its {kind} word")
                continue
            if pop <= wb_clock[producer]:
                problems.append(f"operation {n} left in clock {pop}, its {kind} word was written "
                                f"in clock {wb_clock[producer]}")
            elif pop == wb_clock[producer] + 1:
                totals[kind] = totals.get(kind, 0) + 1
        if exp["dest"] is not None:
            written_at[exp["dest"]] = n
    return problems


def run_programs(binary, work, seed, rng):
    """Runs the issue bench of tb_solver and returns (lines to print, failures)."""
    programs = build_programs(rng)
    case_path = os.path.join(work, f"issue_cases_{seed}.txt")
    log_path = os.path.join(work, f"issue_out_{seed}.txt")
    with open(case_path, "w") as f:
        for program in programs:
            program.write(f)
    if not os.path.exists(binary):
        return [f"ERROR: no testbench binary {binary}"], 1
    done = subprocess.run([binary, f"+issue_cases={case_path}", f"+issue_out={log_path}",
                           f"+verilator+seed+{seed}", "+verilator+rand+reset+2"],
                          cwd=work, capture_output=True, text=True, timeout=600)
    lines = [line for line in (done.stdout + done.stderr).splitlines()
             if line.startswith(("%Error", "%Fatal", "ERROR:"))]
    failures = len(lines)
    if done.returncode != 0:
        lines.append(f"ERROR: issue bench exited with {done.returncode}")
        failures += 1
    runs = parse(log_path) if os.path.exists(log_path) else []
    if len(runs) != len(programs):
        lines.append(f"ERROR: {len(runs)} issue programs logged, {len(programs)} run")
        failures += 1
    totals = {}
    for program, run in zip(programs, runs):
        problems = check(program, run, totals)
        lines.append(f"issue program {program.ident} ({program.name}, {len(program.ops)} "
                     f"operations): {'mismatch' if problems else 'match'}")
        lines += [f"  {p}" for p in problems[:6]]
        failures += bool(problems)
    kinds = ("x", "y", "x_swapped", "y_swapped", "destination")
    lines.append("issue reads in the first clock after their write: " +
                 ", ".join(f"{k} {totals.get(k, 0)}" for k in kinds))
    missing = [k for k in kinds if not totals.get(k)]
    if missing:
        lines.append(f"  no read in the first clock for {', '.join(missing)}")
        failures += 1
    return lines, failures
