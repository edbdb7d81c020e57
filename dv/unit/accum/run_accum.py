#!/usr/bin/env python3
"""Normal-equation accumulator unit test: commands, a run of tb_accum, bit-exact compare."""

import argparse
import os
import random
import subprocess
import sys

REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(REPO, "dv", "model"))

from lbg_model import accum  # noqa: E402

READ_SPACE = accum.INDEX_SPACE
RESET_X_DELAY = [0, 1, 2, 3, 0, 0, 1, 2]
RESET_MAG_DELAY = [0, 1, 2, 3, 1, 2, 0, 0]
# Clocks from the take of a sample to the first clock in which k_max includes it
K_MAX_DELAY = 23


def pack3(values):
    return sum(v << (3 * b) for b, v in enumerate(values))


def pack4(values):
    return sum(v << (4 * p) for p, v in enumerate(values))


def sample(rng, kind):
    if kind == "full":
        return rng.choice([(-32768, -32768)] * 9 + [(32767, -32768), (-32768, 32767)])
    r = rng.random()
    if kind == "half":
        # peak magnitude under 15000, so the firmware shifts 0 to 4 never clip
        while True:
            x = rng.randrange(-15000, 15001), rng.randrange(-15000, 15001)
            if x[0] ** 2 + x[1] ** 2 <= 15000 ** 2:
                return x
    if kind == "low":
        return rng.randrange(-40, 41), rng.randrange(-40, 41)
    if kind.startswith("below"):
        # magnitude under 512 * top, so LUT index under top
        top = int(kind[5:])
        while True:
            x = rng.randrange(-512 * top, 512 * top), rng.randrange(-512 * top, 512 * top)
            if accum.magnitude(*x) < 512 * top:
                return x
    if r < 0.1:
        return rng.choice([-32768, 32767, 0, -32767]), rng.choice([-32768, 32767, 0, 1])
    if r < 0.5:
        scale = rng.choice([200.0, 2000.0, 8000.0])
        return tuple(max(-32768, min(32767, int(rng.gauss(0.0, scale)))) for _ in range(2))
    return rng.randrange(-32768, 32768), rng.randrange(-32768, 32768)


class Stimulus:
    """Commands for tb_accum and the model's expectation of every read."""

    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.model = accum.Accumulator()
        # per R or Q command: ({index: (re, im)}, state or None, k_max or None)
        self.expected_reads = []
        self.top_tests = []  # (read group, LUT index that its samples reach)
        self.beats = []  # (gap, hist, last) in command order
        self.first_pending = True
        self.since_clear = 0

    def clear(self, gap):
        self.lines.append(f"C {gap}")
        self.model.clear()
        self.first_pending = True
        self.since_clear = 0

    def beat(self, x, e, hist, last, x_delay, mag_delay, shifts, gap=0, junk=False,
             with_clear=False):
        # the first beat after a clear must show the real configuration, it is sampled then
        junk = junk and not self.first_pending
        kind = "K" if with_clear else "B"
        self.lines.append(f"{kind} {gap} {int(hist)} {int(last)} {x[0]} {x[1]} {e[0]} {e[1]} "
                          f"{pack3(x_delay):06x} {pack3(mag_delay):06x} {pack4(shifts):05x} "
                          f"{int(junk)}")
        if with_clear:
            self.beats.append((gap, int(hist), int(last), with_clear, 0))
            self.model.clear()
            self.first_pending = True
            self.since_clear = 0
            return
        self.model.beat(x, e, hist, x_delay, mag_delay, shifts)
        self.beats.append((gap, int(hist), int(last), with_clear, self.model.k_max))
        self.first_pending = False
        self.since_clear += 1

    def capture(self, samples, x_delay, mag_delay, shifts, kind="mixed", gaps=False, junk=False,
                low_error=False):
        rng = self.rng
        for i in range(7):
            gap = rng.choice([0, 0, 0, 1, 5, 30]) if gaps else 0
            self.beat(sample(rng, kind), sample(rng, "mixed"), True, False, x_delay, mag_delay,
                      shifts, gap, junk)
        for i in range(samples):
            gap = rng.choice([0, 0, 0, 0, 1, 2, 13, 40]) if gaps else 0
            e = sample(rng, "low" if low_error else kind)
            self.beat(sample(rng, kind), e, False, i == samples - 1, x_delay, mag_delay, shifts,
                      gap, junk)

    def top_capture(self, samples, top, x_delay, mag_delay, shifts):
        """A capture whose samples reach LUT index top exactly once, after full-scale history
        beats that must not count."""
        rng = self.rng
        peak = rng.randrange(samples)
        for i in range(7):
            # a gap before the first beat, which may follow a read instead of the last beat
            self.beat((-32768, -32768), sample(rng, "low"), True, False, x_delay, mag_delay,
                      shifts, gap=int(i == 0))
        for i in range(samples):
            x = (512 * top + rng.randrange(512), 0) if i == peak else sample(rng, f"below{top}")
            self.beat(x, sample(rng, "low"), False, i == samples - 1, x_delay, mag_delay, shifts)

    def read(self, mode):
        self.lines.append(f"R {mode}")
        values = {i: self.model.read(i) for i in range(READ_SPACE)}
        state = None
        if self.since_clear > 0:
            state = (self.model.shifts(), int(self.model.saturated), int(self.model.clipped),
                     int(self.model.overflow))
        self.expected_reads.append((values, state, self.model.k_max))

    def read_on_clear(self, index):
        self.lines.append(f"Q {index}")
        self.expected_reads.append(({index: self.model.read(index)}, None, None))
        self.model.clear()
        self.first_pending = True
        self.since_clear = 0

    def wait(self, clocks):
        self.lines.append(f"W {clocks}")


def build(rng, long_run):
    stim = Stimulus(rng)
    rng_delay = lambda: [rng.randrange(8) for _ in range(8)]  # noqa: E731

    # after reset every entry reads zero
    stim.read(0)

    # one capture at full rate with the reset delays
    stim.clear(0)
    stim.capture(120, RESET_X_DELAY, RESET_MAG_DELAY, [0, 1, 2, 3, 4], kind="half")
    stim.read(0)

    # three captures with gaps, random delays and shifts, junk configuration after the first beat
    stim.clear(3)
    shifts = [rng.randrange(0, 5) for _ in range(5)]
    x_delay, mag_delay = rng_delay(), rng_delay()
    for n in range(3):
        stim.capture(rng.randrange(60, 150), x_delay, mag_delay, shifts, gaps=True, junk=True)
    stim.read(2)

    # four captures, the most of one iteration
    stim.clear(rng.randrange(0, 5))
    x_delay, mag_delay = rng_delay(), rng_delay()
    shifts = [0, 1, 2, 3, 4]
    for n in range(4):
        stim.capture(rng.randrange(20, 60), x_delay, mag_delay, shifts, kind="half",
                     gaps=n % 2 == 1, junk=True)
    stim.read(0)

    # large shifts clip the higher orders
    stim.clear(0)
    stim.capture(80, rng_delay(), rng_delay(), [3, 6, 9, 12, 15], gaps=True)
    stim.read(1)

    # a clear with beats in flight, then a beat taken on the clock of a clear
    stim.clear(1)
    stim.capture(40, rng_delay(), rng_delay(), [1, 1, 2, 2, 3])
    stim.clear(rng.randrange(0, 20))
    stim.capture(20, rng_delay(), rng_delay(), [0, 0, 0, 0, 0])
    stim.beat(sample(rng, "mixed"), sample(rng, "mixed"), False, True, rng_delay(), rng_delay(),
              [2, 2, 2, 2, 2], with_clear=True)
    stim.wait(rng.randrange(0, 4))
    stim.capture(30, rng_delay(), rng_delay(), [0, 2, 4, 6, 8], gaps=True)
    stim.capture(25, RESET_X_DELAY, RESET_MAG_DELAY, [0, 2, 4, 6, 8], gaps=True, junk=True)
    stim.read(0)

    # a clear during the clear sweep, a read on the clock of a clear, then empty sums
    stim.read_on_clear(accum.ENERGY_ENTRY)
    stim.clear(rng.randrange(0, 20))
    stim.read(0)

    # samples that reach a known top index, then a second capture that stays under it, and a
    # clear that takes k_max back to 0
    top = rng.randrange(20, 50)
    stim.clear(0)
    stim.top_capture(60, top, RESET_X_DELAY, RESET_MAG_DELAY, [0, 0, 0, 0, 0])
    stim.read(0)
    stim.top_capture(40, top - 5, RESET_X_DELAY, RESET_MAG_DELAY, [0, 0, 0, 0, 0])
    stim.read(1)
    stim.top_tests += [(len(stim.expected_reads) - 2, top), (len(stim.expected_reads) - 1, top)]
    stim.clear(2)
    stim.wait(1)  # idle is still high in the clock of the clear
    stim.read(0)
    stim.top_tests.append((len(stim.expected_reads) - 1, 0))

    # a low-power capture, most higher-order columns vanish
    stim.clear(0)
    stim.capture(300, RESET_X_DELAY, RESET_MAG_DELAY, [0, 0, 0, 0, 0], kind="low")
    stim.read_on_clear(0)

    if long_run:
        # full-scale samples past 2^47 / 2^31 products saturate the 48-bit sums
        stim.clear(0)
        for n in range(9):
            stim.capture(7400, RESET_X_DELAY, RESET_MAG_DELAY, [0, 0, 0, 0, 0], kind="full")
        stim.read(2)
    return stim


def signed48(text):
    value = int(text, 16)
    return value - (1 << 48) if value >> 47 else value


def parse_log(path):
    """Events (kind, clock, ...) and read groups, one per S (with state) or G line."""
    events = []
    reads = []
    with open(path) as f:
        for line in f:
            fields = line.split()
            kind = fields[0]
            if kind == "S":
                shift_word = int(fields[2], 16)
                shifts = [(shift_word >> (4 * c)) & 15 for c in range(accum.NUM_BASIS)]
                reads.append({"state": (shifts, int(fields[3]), int(fields[4]), int(fields[5])),
                              "k_max": int(fields[6]), "values": {}})
            elif kind == "G":
                reads.append({"state": None, "k_max": None, "values": {}})
            elif kind == "R":
                if not reads:
                    raise ValueError("read answer before any read group")
                reads[-1]["values"][int(fields[1])] = (signed48(fields[2]), signed48(fields[3]))
            else:
                events.append((kind, *[int(v) for v in fields[1:]]))
    return events, reads


def check_timing(stim, events):
    errors = []
    takes = [e for e in events if e[0] == "T"]
    clears = sorted(e[1] for e in events if e[0] == "C")
    done = [e[1] for e in events if e[0] == "D"]
    if len(takes) != len(stim.beats):
        errors.append(f"{len(takes)} beats taken, {len(stim.beats)} sent")
        return errors

    def dropped(a):
        return [c for c in clears if a <= c <= a + accum.DONE_DELAY - 1]

    expected_done = [a + accum.DONE_DELAY for _, a, hist, last in takes
                     if last and not hist and not dropped(a)]
    if done != expected_done:
        extra = sorted(set(done) - set(expected_done))[:4]
        missing = sorted(set(expected_done) - set(done))[:4]
        errors.append(f"done pulses: {len(done)} seen, {len(expected_done)} expected, "
                      f"unexpected {extra}, missing {missing}")

    # full rate: a beat presented with no gap is taken 27 clocks after the previous one
    for n in range(1, len(takes)):
        gap = stim.beats[n][0]
        previous = takes[n - 1][1]
        between = [c for c in clears if previous <= c < takes[n][1]]
        if gap == 0 and not between and not stim.beats[n - 1][3]:
            if takes[n][1] - previous != accum.FRAME_CLOCKS:
                errors.append(f"beat {n} taken {takes[n][1] - previous} clocks after the "
                              f"previous one at full rate, expected {accum.FRAME_CLOCKS}")
                break

    # idle, checked from the first clear on
    if clears:
        first = clears[0]
        last_clock = max(e[1] for e in events)
        busy = bytearray(last_clock + 200)
        for c in clears:
            busy[c + 1:c + accum.CLEAR_CLOCKS + 1] = b"\x01" * accum.CLEAR_CLOCKS
        for _, a, _, _ in takes:
            drop = [c for c in clears if c >= a]
            end = a + accum.DONE_DELAY - 1
            if drop:
                end = min(end, drop[0])
            if end >= a + 1:
                busy[a + 1:end + 1] = b"\x01" * (end - a)
        transitions = [(e[1], e[2]) for e in events if e[0] == "I"]
        seen = {}
        value = 0
        pointer = 0
        for t in range(1, last_clock + 1):
            while pointer < len(transitions) and transitions[pointer][0] == t:
                value = transitions[pointer][1]
                pointer += 1
            seen[t] = value
        for t in range(first, last_clock + 1):
            want = 0 if busy[t] else 1
            if seen[t] != want:
                errors.append(f"accum_adapt_idle {seen[t]} in clock {t}, expected {want}")
                break
    return errors


def check_reads(stim, reads):
    errors = []
    if len(reads) != len(stim.expected_reads):
        errors.append(f"{len(reads)} read groups logged, {len(stim.expected_reads)} expected")
    for n, (seen, (values, state, k_max)) in enumerate(zip(reads, stim.expected_reads)):
        if k_max is not None and seen["k_max"] != k_max:
            errors.append(f"read group {n}: k_max {seen['k_max']}, model {k_max}")
        if set(seen["values"]) != set(values):
            errors.append(f"read group {n}: {len(seen['values'])} entries answered, "
                          f"{len(values)} requested")
        bad = [i for i in sorted(values) if seen["values"].get(i) != values[i]]
        if bad:
            i = bad[0]
            errors.append(f"read group {n}: {len(bad)} entries differ, entry {i} "
                          f"{seen['values'].get(i)}, expected {values[i]}")
        if state is not None:
            if seen["state"] is None:
                errors.append(f"read group {n}: no state logged")
            elif seen["state"] != state:
                names = ["shifts", "saturated", "clipped", "overflow"]
                diff = [name for name, a, b in zip(names, seen["state"], state) if a != b]
                errors.append(f"read group {n}: {diff} differ, seen "
                              f"{[seen['state'][k] for k in range(1, 4)]} expected "
                              f"{[state[k] for k in range(1, 4)]}")
    return errors


def check_k_max(stim, events):
    """k_max clock by clock: a sample's index counts from K_MAX_DELAY clocks after its take
    unless a clear falls in between, and a clear shows 0 from the next clock."""
    errors = []
    takes = [e for e in events if e[0] == "T"]
    clears = sorted(e[1] for e in events if e[0] == "C")
    if len(takes) != len(stim.beats):
        return errors
    effects = [(c + 1, 0, 0) for c in clears]
    for (_, a, hist, _), beat in zip(takes, stim.beats):
        if hist or beat[3] or any(a <= c < a + K_MAX_DELAY for c in clears):
            continue
        effects.append((a + K_MAX_DELAY, 1, beat[4]))
    expected = []
    value = 0
    for clock, kind, k in sorted(effects):
        value = 0 if kind == 0 else max(value, k)
        if expected and expected[-1][0] == clock:
            expected[-1] = (clock, value)
        else:
            expected.append((clock, value))
    changes = []
    value = 0
    for clock, k in expected:
        if k != value:
            changes.append((clock, k))
            value = k
    seen = [(e[1], e[2]) for e in events if e[0] == "M"]
    if seen != changes:
        bad = next((n for n, (a, b) in enumerate(zip(seen, changes)) if a != b),
                   min(len(seen), len(changes)))
        errors.append(f"k_max change {bad}: seen {seen[bad:bad + 3]}, expected "
                      f"{changes[bad:bad + 3]} ({len(seen)} changes seen, {len(changes)} "
                      f"expected)")
    for n, top in stim.top_tests:
        if stim.expected_reads[n][2] != top:
            errors.append(f"read group {n}: model k_max {stim.expected_reads[n][2]} for samples "
                          f"reaching LUT index {top}")
    return errors


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--short", action="store_true", help="leave out the saturation run")
    parser.add_argument("--binary", default=None)
    parser.add_argument("--out", default=None)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    work = (os.path.abspath(args.out) if args.out else
            os.path.join(REPO, "build", "unit_accum_run"))
    os.makedirs(work, exist_ok=True)
    stim = build(rng, not args.short)
    cmd_path = os.path.join(work, f"cmds_{args.seed}.txt")
    log_path = os.path.join(work, f"out_{args.seed}.txt")
    with open(cmd_path, "w") as f:
        f.write("\n".join(stim.lines) + "\n")

    binary = args.binary or os.path.join(REPO, "build", "unit_accum", "Vtb")
    binary = os.path.abspath(binary)
    if not os.path.exists(binary):
        print(f"FAIL accum: no testbench binary {binary}")
        return 1
    run = subprocess.run([binary, f"+cmds={cmd_path}", f"+out={log_path}",
                          f"+verilator+seed+{args.seed}", "+verilator+rand+reset+2"],
                         cwd=work, capture_output=True, text=True, timeout=900)
    sys.stdout.write(run.stdout[-3000:])
    if run.returncode != 0 or "%Error" in run.stdout + run.stderr:
        print(run.stderr[-3000:])
        print(f"FAIL accum: simulation exited with {run.returncode}")
        return 1

    events, reads = parse_log(log_path)
    errors = check_timing(stim, events) + check_reads(stim, reads) + check_k_max(stim, events)
    saturated = [s for _, s, _ in stim.expected_reads if s is not None]
    print(f"accum: {len(stim.beats)} beats, {len(stim.expected_reads)} read groups, "
          f"clipped in {sum(s[2] for s in saturated)}, overflow in {sum(s[3] for s in saturated)}, "
          f"k_max {[k for _, _, k in stim.expected_reads if k is not None]}")
    for e in errors[:20]:
        print(e)
    if errors:
        print(f"FAIL accum: {len(errors)} mismatches")
        return 1
    print("PASS accum")
    return 0


if __name__ == "__main__":
    sys.exit(main())
