#!/usr/bin/env python3
"""LUT compiler unit test: model cases, a run of tb_compiler and a bit-exact compare."""

import argparse
import os
import random
import subprocess
import sys

REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(REPO, "dv", "model"))

from lbg_model import compiler, fp32  # noqa: E402

# Figures of the FMA and compiler sections
FMA_LATENCY = 13
ROUND_CLOCKS = compiler.round_clocks(FMA_LATENCY)
STORE_READ = 1
STORE_WRITE = 2
NUM_BASIS = 40
ENTRIES = compiler.LUT_ENTRIES
TOP_ENTRY = ENTRIES - 1


def hold_entry(k_max):
    """Entry whose update the compile holds above it."""
    return min(k_max + 1, TOP_ENTRY)


def f32(value):
    return fp32.from_double(float(value))


def random_coef(rng, kind):
    """40 (re, im) binary32 patterns."""
    coef = []
    for index in range(NUM_BASIS):
        order = index % 5 + 1
        parts = []
        for _ in range(2):
            if kind == "small":
                value = rng.gauss(0.0, 0.02 / order)
            elif kind == "large":
                value = rng.gauss(0.0, 3.0 * order)
            elif kind == "steps":
                value = 0.0
            else:
                value = rng.gauss(0.0, 1e-3)
            parts.append(f32(value))
        coef.append(parts)
    if kind == "steps":
        # a zero crossing of a steep linear term between two entries saturates both neighbours
        for b in range(8):
            k0 = rng.randrange(2, 62)
            slope = rng.choice([-1.0, 1.0]) * rng.uniform(200.0, 6400.0)
            coef[5 * b][0] = f32(-slope * (k0 + 0.5) / 64.0)
            coef[5 * b + 1][0] = f32(slope)
            coef[5 * b][1] = f32(rng.uniform(-3.0, 3.0))
            coef[5 * b + 4][1] = f32(rng.choice([-1.0, 1.0]) * rng.uniform(1.0, 8.0))
    if kind == "special":
        bits = [0x7FC00000, 0xFF800001, 0x7F800000, 0xFF800000, 0x00000001, 0x80000003,
                0x7F7FFFFF, 0x38000000, 0xB8000000, 0x80000000]
        for b in range(8):
            for comp in range(2):
                coef[5 * b + rng.randrange(5)][comp] = rng.choice(bits)
        # exactly half an LSB: F = B - 0.5 at every entry of branch 0, I
        for p in range(5):
            coef[p][0] = 0
        coef[0][0] = 0x38000000
        # F = B + 0.5 at every entry of branch 1, Q
        for p in range(5):
            coef[5 + p][1] = 0
        coef[5][1] = 0xB8000000
    return coef


def random_slot(rng, kind):
    words = []
    for k in range(ENTRIES):
        word = []
        for b in range(8):
            if kind == "steps":
                hi = 32767 if (k + b) % 2 == 0 else -32768
                word.append((hi if rng.random() < 0.8 else rng.randrange(-32768, 32768),
                             -1 - hi if rng.random() < 0.8 else rng.randrange(-32768, 32768)))
            elif kind == "edge":
                word.append((rng.choice([-32768, 32767, -32767, 0, 1, -1]),
                             rng.choice([-32768, 32767, 16384, -16384])))
            else:
                word.append((rng.randrange(-32768, 32768), rng.randrange(-32768, 32768)))
        words.append(word)
    return words


class Case:
    def __init__(self, ident, rng, num_slots, num_chains, coef_kind, slot_kind, extra_max=0,
                 refuse=-1, abort_at=-1, restart_at=-1, reset_at=-1, k_max=TOP_ENTRY):
        self.ident = ident
        self.chain = rng.randrange(num_chains)
        self.source = rng.randrange(num_slots)
        self.target = rng.choice([s for s in range(num_slots) if s != self.source])
        self.extra_max = extra_max
        self.refuse = refuse
        self.abort_at = abort_at
        self.restart_at = restart_at
        self.reset_at = reset_at
        self.k_max = k_max
        self.hold = hold_entry(k_max)
        self.coef = random_coef(rng, coef_kind)
        self.slots = [random_slot(rng, "random") for _ in range(num_slots)]
        self.slots[self.source] = random_slot(rng, slot_kind)
        self.kind = f"{coef_kind}/{slot_kind}"
        self.expected, self.sat_count = compiler.compile_slot(self.slots[self.source], self.coef,
                                                              k_max=k_max)

    def write(self, f):
        f.write(f"case {self.ident} {self.chain} {self.source} {self.target} {self.extra_max} "
                f"{self.refuse} {self.abort_at} {self.restart_at} {self.reset_at} {self.k_max}\n")
        for re, im in self.coef:
            f.write(f"{re:08x} {im:08x}\n")
        for words in self.slots:
            for word in words:
                f.write(f"{compiler.pack_word(word):064x}\n")


def build_cases(rng, build):
    num_slots = 18 if build == "large" else 10
    num_chains = 4 if build == "large" else 1
    cases = []

    def add(*args, **kwargs):
        cases.append(Case(len(cases), rng, num_slots, num_chains, *args, **kwargs))

    add("small", "random")
    add("large", "random", extra_max=9)
    add("steps", "random", extra_max=3)
    add("small", "steps", extra_max=6)
    add("special", "edge", extra_max=2)
    add("tiny", "edge", extra_max=12)
    add("small", "random", extra_max=4, refuse=rng.randrange(40, 110))
    add("small", "random", extra_max=4, refuse=0)
    add("small", "random", extra_max=5, refuse=127)
    add("large", "random", extra_max=4, abort_at=rng.randrange(200, 4000))
    add("small", "random", extra_max=0, restart_at=rng.randrange(10, 3000))
    add("small", "random", extra_max=3, reset_at=rng.randrange(100, 4000))
    add("large", "steps", extra_max=0)
    add("small", "random", extra_max=2, abort_at=0)
    add("small", "edge", extra_max=80)
    # held above the data: a low top index, the top entry and the clamp of k_max = 63
    add("large", "random", extra_max=3, k_max=rng.randrange(8, 24))
    add("steps", "edge", extra_max=0, k_max=rng.randrange(24, 40))
    add("small", "random", extra_max=0, k_max=0)
    add("large", "random", extra_max=2, k_max=62)
    add("large", "random", extra_max=0, k_max=TOP_ENTRY)
    # refused while saturating, so the count after the error is not 0
    add("large", "random", extra_max=2, refuse=rng.randrange(60, 100))
    # an abort in the clock of the last write's answer, and one in the done clock, where busy
    # is already low and the abort is ignored; abort_at counts from the clock after the start
    last_answer = compiler.done_clock(0, FMA_LATENCY) - 1
    add("small", "random", extra_max=0, abort_at=last_answer - 1)
    add("small", "random", extra_max=0, abort_at=last_answer)
    # the last write refused, so the compile stops in the clock after its answer, and an abort
    # in that clock, while busy is still high
    add("small", "random", extra_max=0, refuse=127, abort_at=last_answer)
    return cases


def parse_log(path):
    runs = []
    current = None
    with open(path) as f:
        for line in f:
            fields = line.split()
            kind = fields[0]
            if kind == "C":
                current = {"id": int(fields[1]), "start": int(fields[2]), "fma": [], "rsp": [],
                           "store": [], "answers": [], "done": None, "end": None, "busy": [],
                           "abort": None, "restart": None, "reset": None, "mem": {}}
                runs.append(current)
            elif current is None:
                continue
            elif kind == "F":
                current["fma"].append((int(fields[1]), int(fields[2], 16), int(fields[3], 16),
                                       int(fields[4], 16), int(fields[5], 16)))
            elif kind == "Q":
                current["rsp"].append((int(fields[1]), int(fields[2], 16), int(fields[3], 16)))
            elif kind == "S":
                current["store"].append((int(fields[1]), int(fields[2]), int(fields[3]),
                                         int(fields[4]), int(fields[5]), int(fields[6], 16)))
            elif kind == "A":
                current["answers"].append((int(fields[1]), int(fields[2])))
            elif kind == "D":
                current["done"] = tuple(int(v) for v in fields[1:6])
            elif kind == "E":
                current["end"] = (int(fields[1]), int(fields[2]))
            elif kind == "U":
                current["busy"].append((int(fields[1]), int(fields[2])))
            elif kind == "B":
                current["abort"] = int(fields[1])
            elif kind == "X":
                current["restart"] = int(fields[1])
            elif kind == "Z":
                current["reset"] = int(fields[1])
            elif kind == "M":
                current["mem"][(int(fields[1]), int(fields[2]))] = int(fields[3], 16)
    return runs


def expected_ops(case):
    """(tag, a, b, c, result) of every FMA request in issue order."""
    ops = []
    per_entry = []
    for k in range(ENTRIES):
        _, _, by_chain = compiler.compile_entry(case.slots[case.source][k], case.coef, k,
                                                hold=case.hold)
        per_entry.append(by_chain)
    for k in range(ENTRIES):
        for step in range(compiler.STEPS):
            for chain in range(compiler.CHAINS):
                a, b, c, result = per_entry[k][chain][step]
                ops.append((compiler.tag(step, chain), a, b, c, result))
    return ops


def check_case(case, run):
    errors = []
    start = run["start"]
    stop = None  # clock from which no request may be valid
    answers = run["answers"]
    refused = [clock for clock, ok in answers if not ok]
    if refused:
        stop = refused[0] + 1
    if run["abort"] is not None:
        stop = run["abort"] + 1 if stop is None else min(stop, run["abort"] + 1)
    if run["reset"] is not None:
        stop = run["reset"] + 1

    # FMA requests in order, with the operands of the model
    ops = expected_ops(case)
    fma = run["fma"]
    if stop is None and len(fma) != len(ops):
        errors.append(f"{len(fma)} FMA requests, expected {len(ops)}")
    for n, (clock, tag, a, b, c) in enumerate(fma[:len(ops)]):
        e_tag, e_a, e_b, e_c, _ = ops[n]
        if (tag, a, b, c) != (e_tag, e_a, e_b, e_c):
            errors.append(f"FMA request {n} (round {n // 16}, chain {n % 16}) in clock {clock}: "
                          f"tag {tag:02x} a {a:08x} b {b:08x} c {c:08x}, expected tag {e_tag:02x} "
                          f"a {e_a:08x} b {e_b:08x} c {e_c:08x}")
            break
        if stop is not None and clock >= stop:
            errors.append(f"FMA request {n} in clock {clock}, after the stop in clock {stop - 1}")
            break
        if case.extra_max == 0 and stop is None:
            want = compiler.fma_issue_clock(start, FMA_LATENCY, n // 16, n % 16)
            if clock != want:
                errors.append(f"FMA request {n} in clock {clock}, expected clock {want}")
                break
    # FMA results, checked against softfloatpy and the stated latency
    for n, (clock, tag, result) in enumerate(run["rsp"][:len(fma)]):
        if clock != fma[n][0] + FMA_LATENCY:
            errors.append(f"FMA result {n} in clock {clock}, {clock - fma[n][0]} clocks after "
                          f"its request, expected {FMA_LATENCY}")
            break
        if tag != fma[n][1]:
            errors.append(f"FMA result {n} tag {tag:02x}, request tag {fma[n][1]:02x}")
            break
        want = fp32.fma(fma[n][2], fma[n][3], fma[n][4])
        if result != want:
            errors.append(f"FMA result {n}: fma({fma[n][2]:08x}, {fma[n][3]:08x}, "
                          f"{fma[n][4]:08x}) = {result:08x}, softfloat {want:08x}")
            break
    if run["reset"] is None and len(run["rsp"]) != len(fma):
        errors.append(f"{len(run['rsp'])} FMA results for {len(fma)} requests")

    # Store requests: reads of the source and writes of the target, each in entry order
    reads = [s for s in run["store"] if s[1] == STORE_READ]
    writes = [s for s in run["store"] if s[1] == STORE_WRITE]
    others = [s for s in run["store"] if s[1] not in (STORE_READ, STORE_WRITE)]
    if others:
        errors.append(f"store op {others[0][1]} in clock {others[0][0]}")
    for n, (clock, _, beam, slot, entry, wdata) in enumerate(reads):
        if (beam, slot, entry, wdata) != (0, case.source, n, 0):
            errors.append(f"read {n} in clock {clock}: beam {beam} slot {slot} entry {entry}, "
                          f"expected beam 0 slot {case.source} entry {n} and zero wdata")
            break
    for n, (clock, _, beam, slot, entry, wdata) in enumerate(writes):
        want = compiler.pack_word(case.expected[n]) if n < ENTRIES else None
        if (beam, slot, entry) != (0, case.target, n):
            errors.append(f"write {n} in clock {clock}: beam {beam} slot {slot} entry {entry}, "
                          f"expected beam 0 slot {case.target} entry {n}")
            break
        if wdata != want:
            seen = compiler.unpack_word(wdata)
            diffs = [(b, seen[b], case.expected[n][b]) for b in range(8)
                     if seen[b] != case.expected[n][b]]
            errors.append(f"write of entry {n}: branch (seen, expected) {diffs[:3]}")
            break
    for clock, *_ in run["store"]:
        if stop is not None and clock >= stop:
            errors.append(f"store request in clock {clock}, after the stop in clock {stop - 1}")
            break
    if run["abort"] is not None and any(
            e.endswith(f"after the stop in clock {run['abort']}") for e in errors):
        # the abort section can also be read as stopping one clock later
        errors.append("(the first late request is in the clock right after the abort)")
    if stop is None and (len(reads) != ENTRIES or len(writes) != ENTRIES):
        errors.append(f"{len(reads)} reads and {len(writes)} writes, expected 64 each")

    # End of the compile. An abort counts only while busy is high in its clock, and then no
    # done may follow, also after a refusal or in the clock of the last answer.
    done = run["done"]
    busy_at_abort = False
    if run["abort"] is not None:
        for clock, value in run["busy"]:
            if clock <= run["abort"]:
                busy_at_abort = bool(value)
    if run["reset"] is not None:
        pass
    elif busy_at_abort:
        if done is not None:
            errors.append(f"done pulse in clock {done[0]} after an abort in clock {run['abort']}")
    elif done is None:
        errors.append("no done pulse")
    else:
        clock, error, sat_count, busy, chain = done
        if busy:
            errors.append(f"busy high in the done clock {clock}")
        if chain != case.chain:
            errors.append(f"compiler_adapt_chain {chain}, expected {case.chain}")
        if refused:
            if not error:
                errors.append(f"done without error after a refused op in clock {refused[0]}")
            if clock > refused[0] + FMA_LATENCY + 2:
                errors.append(f"done in clock {clock}, more than FmaLatency + 2 after the "
                              f"refusal in clock {refused[0]}")
        else:
            if error:
                errors.append(f"error pulse in clock {clock} without a refused op")
            if sat_count != case.sat_count:
                errors.append(f"saturation count {sat_count}, expected {case.sat_count}")
            if case.extra_max == 0:
                want = compiler.done_clock(start, FMA_LATENCY)
                if clock != want:
                    errors.append(f"done in clock {clock}, expected clock {want}")
    rises = [c for c, v in run["busy"] if v == 1]
    if run["reset"] is None and (not rises or rises[0] != start + 1):
        errors.append(f"busy rose in clock {rises[0] if rises else None}, expected {start + 1}")

    # Slot memory: only the target changes, in the entries whose write was accepted
    written = 0
    answer_iter = iter(answers)
    accepted = []
    for request, answer in zip(run["store"], answer_iter):
        if request[1] == STORE_WRITE and answer[1]:
            accepted.append(request[4])
    written = len(accepted)
    if accepted != list(range(written)):
        errors.append(f"accepted writes of entries {accepted[:8]}..., not 0 to w-1")
    for (slot, k), value in sorted(run["mem"].items()):
        if slot == case.target and k < written:
            want = compiler.pack_word(case.expected[k])
        else:
            want = compiler.pack_word(case.slots[slot][k])
        # a reset drops the answer of a Write that may already have reached the RAM
        if (run["reset"] is not None and slot == case.target and k == written
                and k < ENTRIES and value == compiler.pack_word(case.expected[k])):
            want = value
        if value != want:
            errors.append(f"slot {slot} entry {k} holds {value:064x}, expected {want:064x}")
            break
    if len(run["mem"]) != len(case.slots) * ENTRIES:
        errors.append(f"slot dump has {len(run['mem'])} words")

    # After a refusal the count covers the written entries 0 to w-1 up to h
    if refused and done is not None and run["reset"] is None:
        want = sum(compiler.compile_entry(case.slots[case.source][k], case.coef, k, case.hold)[1]
                   for k in range(min(written, case.hold + 1)))
        if done[2] != want:
            errors.append(f"saturation count {done[2]} after the refusal, expected {want} for "
                          f"entries 0 to {min(written, case.hold + 1) - 1}")
    return errors, written


def held_check(case, run):
    """Entries above h take the r and the update of entry h, so each is its old word minus the
    update of entry h, and only entries 0 to h are counted."""
    errors = []
    h = case.hold
    ratio = compiler.entry_ratio(h)
    fma = run["fma"]
    if len(fma) != compiler.ROUNDS * compiler.CHAINS:
        return errors, 0
    by_round = [fma[16 * n:16 * n + 16] for n in range(compiler.ROUNDS)]
    final = compiler.STEPS - 1
    update = [by_round[compiler.STEPS * h + final][j][2] for j in range(16)]
    counted = 0
    above = 0
    for k in range(ENTRIES):
        old = case.slots[case.source][k]
        for step in range(final):
            for j, (_, _, _, b, _) in enumerate(by_round[compiler.STEPS * k + step]):
                if k > h and b != ratio:
                    errors.append(f"entry {k} step {step} chain {j}: r {b:08x}, expected "
                                  f"{ratio:08x} of the hold entry {h}")
                    return errors, above
        _, count, _ = compiler.compile_entry(old, case.coef, k, hold=h)
        if k <= h:
            counted += count
            continue
        above += count
        for j in range(16):
            if by_round[compiler.STEPS * k + final][j][2] != update[j]:
                errors.append(f"entry {k} chain {j}: update {by_round[5 * k + final][j][2]:08x}, "
                              f"expected {update[j]:08x} of entry {h}")
                return errors, above
            component = old[j // 2][j % 2]
            value, _ = compiler.to_int16(
                fp32.fma(update[j], compiler.MINUS_UNITY, fp32.from_int(component)), component)
            if value != case.expected[k][j // 2][j % 2]:
                errors.append(f"entry {k} chain {j}: model {case.expected[k][j // 2][j % 2]}, "
                              f"old word minus the update of entry {h} gives {value}")
                return errors, above
    if counted != case.sat_count:
        errors.append(f"model saturation count {case.sat_count}, entries 0 to {h} give {counted}")
    return errors, above


def dr12_check(case):
    """Halved slopes of the compiled slot as the preload forms them."""
    slopes, unclamped = compiler.preload_slopes(case.expected)
    clamped = sum(1 for s, u in zip(slopes, unclamped) for a, b in zip(s, u) if a != b)
    worst = max(abs(v) for u in unclamped for v in u)
    # two 16-bit entries differ by at most 65535, so the unclamped halved slope is at most 32768
    bad = [v for u in unclamped for v in u if v < -32768 or v > 32768]
    steps = sum(1 for b in range(8) for comp in range(2) for k in range(ENTRIES - 1)
                if abs(case.expected[k + 1][b][comp] - case.expected[k][b][comp]) >= 65000)
    return clamped, worst, bad, steps


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", choices=["large", "small"], default="large")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--binary", default=None)
    parser.add_argument("--out", default=None)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    work = (os.path.abspath(args.out) if args.out else
            os.path.join(REPO, "build", f"unit_compiler_{args.build}_run"))
    os.makedirs(work, exist_ok=True)
    cases = build_cases(rng, args.build)
    case_path = os.path.join(work, f"cases_{args.seed}.txt")
    log_path = os.path.join(work, f"out_{args.seed}.txt")
    with open(case_path, "w") as f:
        for case in cases:
            case.write(f)

    binary = args.binary or os.path.join(
        REPO, "build", "unit_compiler" + ("_small" if args.build == "small" else ""), "Vtb")
    binary = os.path.abspath(binary)
    if not os.path.exists(binary):
        print(f"FAIL compiler_{args.build}: no testbench binary {binary}")
        return 1
    run = subprocess.run([binary, f"+cases={case_path}", f"+out={log_path}",
                          f"+verilator+seed+{args.seed}", "+verilator+rand+reset+2"],
                         cwd=work, capture_output=True, text=True, timeout=900)
    sys.stdout.write(run.stdout[-3000:])
    if run.returncode != 0 or "%Error" in run.stdout + run.stderr:
        print(run.stderr[-3000:])
        print(f"FAIL compiler_{args.build}: simulation exited with {run.returncode}")
        return 1

    runs = parse_log(log_path)
    failures = 0
    if len(runs) != len(cases):
        print(f"FAIL compiler_{args.build}: {len(runs)} compiles logged, {len(cases)} run")
        failures += 1
    for case, result in zip(cases, runs):
        errors, written = check_case(case, result)
        above = 0
        if case.hold < TOP_ENTRY:
            held_errors, above = held_check(case, result)
            errors += held_errors if not errors else []
        clamped, worst, bad, steps = dr12_check(case)
        mode = ("refuse" if case.refuse >= 0 else "abort" if case.abort_at >= 0 else
                "restart" if case.restart_at >= 0 else "reset" if case.reset_at >= 0 else "full")
        held = f" ({above} above entry {case.hold} not counted)" if case.hold < TOP_ENTRY else ""
        print(f"compile {case.ident} ({case.kind}, {mode}, k_max {case.k_max}, "
              f"extra latency up to {case.extra_max}): "
              f"{written} entries written, {case.sat_count} saturated components{held}, "
              f"{steps} full-scale steps, {clamped} slopes clamped")
        if bad:
            errors.append(f"DR-12: halved slope {bad[0]} outside -32768 to 32768")
        for e in errors[:10]:
            print(f"  {e}")
        failures += bool(errors)
    if failures:
        print(f"FAIL compiler_{args.build}: {failures} compiles with mismatches")
        return 1
    print(f"PASS compiler_{args.build}: {len(cases)} compiles")
    return 0


if __name__ == "__main__":
    sys.exit(main())
