#!/usr/bin/env python3
"""GMP actuator unit test: random stimulus, a run of tb_gmp, bit-exact compare with gmp_model."""

import argparse
import os
import subprocess
import sys

import numpy as np

import gmp_model

REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))

# Timing of the actuator as the specification states it, in clocks after cfr_act_valid
SWITCH_LEAD = 4
TAP_CLOCK = 23
READ_CLOCK = 24
LATENCY = 36
# A write presented in clock t lands in clock t + 1
WRITE_LAND = 1

NUM_BRANCHES = gmp_model.NUM_BRANCHES
DEFAULT_X_DELAY = [0, 1, 2, 3, 0, 0, 1, 2]
DEFAULT_MAG_DELAY = [0, 1, 2, 3, 1, 2, 0, 0]

def random_lut(rng, kind):
    """Base values [branch][entry] of one working-LUT version."""
    shape = (NUM_BRANCHES, gmp_model.LUT_ENTRIES)
    if kind == "random":
        return [rng.integers(-32768, 32768, shape) for _ in range(2)]
    if kind == "steps":
        # full-scale steps between neighbours, the case that needs the halved slope
        pattern = np.where(np.arange(gmp_model.LUT_ENTRIES) % 2 == 0, -32768, 32767)
        base = [np.tile(pattern, (NUM_BRANCHES, 1)), np.tile(pattern[::-1], (NUM_BRANCHES, 1))]
        mix = rng.random(shape) < 0.3
        base[0] = np.where(mix, rng.integers(-32768, 32768, shape), base[0])
        return base
    # near unity gain on branch 0, small memory terms elsewhere
    r = np.arange(gmp_model.LUT_ENTRIES) / 64.0
    base_i = rng.integers(-1500, 1500, shape) + np.outer(rng.uniform(-2000, 2000, NUM_BRANCHES), r)
    base_q = rng.integers(-1500, 1500, shape) + np.outer(rng.uniform(-2000, 2000, NUM_BRANCHES), r)
    base_i[0] = 16384 + 3000 * r ** 2 + rng.integers(-50, 50, gmp_model.LUT_ENTRIES)
    base_q[0] = 800 * r ** 2
    return [np.rint(base_i).astype(np.int64), np.rint(base_q).astype(np.int64)]


def random_sample(rng):
    kind = rng.random()
    if kind < 0.3:
        return rng.integers(-32768, 32768, 2)
    if kind < 0.75:
        scale = rng.choice([300.0, 3000.0, 9000.0, 16000.0])
        return np.clip(np.rint(rng.normal(0.0, scale, 2)), -32768, 32767).astype(np.int64)
    if kind < 0.82:
        return rng.choice([-32768, 32767, -32767, 0], 2)
    if kind < 0.88:
        return np.zeros(2, dtype=np.int64)
    return rng.integers(-64, 64, 2)


class Stimulus:
    """Cycle-level stimulus and the beats it carries."""

    def __init__(self, lanes, cycles, rng):
        self.lanes = lanes
        self.rng = rng
        self.length = cycles + 4000
        self.valid = np.zeros(self.length, dtype=np.int64)
        self.data = rng.integers(-32768, 32768, (self.length, lanes, 2))
        self.sel_half = rng.integers(0, 2, (self.length, lanes))
        self.sel_blank = rng.integers(0, 2, (self.length, lanes))
        self.write = [None] * self.length
        self.clear = np.zeros(self.length, dtype=np.int64)
        self.x_delay = np.zeros((self.length, NUM_BRANCHES), dtype=np.int64)
        self.mag_delay = np.zeros((self.length, NUM_BRANCHES), dtype=np.int64)
        self.bypass = np.zeros(self.length, dtype=np.int64)
        self.beats = []  # (cycle, [lut id per lane])
        self.luts = {}
        self.version = [0, 1]
        self.last_read = [-1000, -1000]
        self.half = 0
        self.blank = False
        self.write_free = 0

    def add_lut(self, kind):
        lut_id = len(self.luts)
        base_i, base_q = random_lut(self.rng, kind)
        self.luts[lut_id] = gmp_model.Lut(np.clip(base_i, -32768, 32767),
                                          np.clip(base_q, -32768, 32767))
        return lut_id

    def schedule_writes(self, start, half, lut_id):
        """Write all 64 entries into one half from clock start on, returns the last clock."""
        t = max(start, self.write_free)
        order = np.arange(gmp_model.LUT_ENTRIES)
        if self.rng.random() < 0.5:
            order = self.rng.permutation(order)
        for entry in order:
            while self.rng.random() < 0.3:
                t += 1
            self.write[t] = (half, int(entry), lut_id)
            t += 1
        self.write_free = t
        return t - 1

    def emit_beat(self, t, allowed):
        """One beat at clock t, halves restricted to the set allowed for reads."""
        ids = []
        for lane in range(self.lanes):
            if self.rng.random() < (0.05 if self.blank else 0.01):
                self.blank = not self.blank
            if self.rng.random() < 0.03:
                self.half = 1 - self.half
            if self.half not in allowed:
                self.half = allowed[0]
            half = self.half if not self.blank else int(self.rng.integers(0, 2))
            self.data[t, lane] = random_sample(self.rng)
            self.sel_half[t + SWITCH_LEAD, lane] = half
            self.sel_blank[t + SWITCH_LEAD, lane] = int(self.blank)
            if not self.blank:
                self.last_read[half] = max(self.last_read[half], t)
            ids.append(self.version[half])
        self.valid[t] = 1
        self.beats.append((t, ids))

    def traffic(self, start, stop, rate, allowed):
        for t in range(start, stop):
            if self.rng.random() < rate:
                self.emit_beat(t, allowed)

    def build(self, cycles):
        rng = self.rng
        self.version = [self.add_lut("smooth"), self.add_lut("steps")]
        t = 2
        for half in range(2):
            t = self.schedule_writes(t, half, self.version[half]) + 1
        t += 2
        clears = 0
        while t < cycles:
            kind = rng.choice(["mixed", "rewrite", "idle", "clear"], p=[0.5, 0.3, 0.1, 0.1])
            rate = rng.choice([1.0, 1.0, 0.9, 0.5, 0.2])
            if kind == "mixed":
                stop = t + int(rng.integers(100, 500))
                self.traffic(t, stop, rate, [0, 1])
                t = stop
            elif kind == "rewrite":
                target = int(rng.integers(0, 2))
                other = 1 - target
                lut_id = self.add_lut(rng.choice(["random", "steps", "smooth"], p=[0.25, 0.25, 0.5]))
                # first write right after the last read of the target half, at the earliest
                start = max(t, self.last_read[target] + READ_CLOCK) + int(rng.choice([0, 0, 1, 3]))
                last = self.schedule_writes(start, target, lut_id)
                # first beat that may read the new contents
                stop = last + WRITE_LAND + 1 - READ_CLOCK + int(rng.choice([0, 0, 1, 4]))
                self.traffic(t, stop, rate, [other])
                self.version[target] = lut_id
                t = max(t, stop)
            elif kind == "idle":
                t += int(rng.integers(10, 80))
            elif clears < 3:
                clears += 1
                at = t + int(rng.integers(0, 40))
                duration = int(rng.integers(1, 5))
                self.clear[at:at + duration] = 1
                stop = at + duration + int(rng.integers(0, 60))
                self.traffic(t, stop, 1.0, [0, 1])
                t = stop
        self.length = t + LATENCY + 8
        self.config(rng)

    def config(self, rng):
        """Delays and bypass as held on the ports, changing at random clocks."""
        t = 0
        x_delay, mag_delay, bypass = DEFAULT_X_DELAY, DEFAULT_MAG_DELAY, 0
        while t < self.length:
            stop = t + int(rng.integers(1, 300))
            self.x_delay[t:stop] = x_delay
            self.mag_delay[t:stop] = mag_delay
            self.bypass[t:stop] = bypass
            t = stop
            x_delay = rng.integers(0, 8, NUM_BRANCHES)
            mag_delay = rng.integers(0, 8, NUM_BRANCHES)
            bypass = int(rng.random() < 0.15)

    def write_file(self, path):
        with open(path, "w") as f:
            for t in range(self.length):
                data = 0
                sel = 0
                for lane in range(self.lanes):
                    i, q = (int(v) & 0xFFFF for v in self.data[t, lane])
                    data |= (i | (q << 16)) << (32 * lane)
                    sel |= ((int(self.sel_half[t, lane]) << 1) | int(self.sel_blank[t, lane])) << (2 * lane)
                # idle clocks carry junk in every field but the valid bit
                write = int.from_bytes(self.rng.bytes(65), "little") & ((1 << 519) - 1)
                if self.write[t] is not None:
                    half, entry, lut_id = self.write[t]
                    lut = self.luts[lut_id]
                    words = 0
                    for b in range(NUM_BRANCHES):
                        word = ((int(lut.base_i[b, entry]) & 0xFFFF)
                                | (int(lut.base_q[b, entry]) & 0xFFFF) << 16
                                | (int(lut.slope_i[b, entry]) & 0xFFFF) << 32
                                | (int(lut.slope_q[b, entry]) & 0xFFFF) << 48)
                        words |= word << (64 * b)
                    write = (1 << 519) | (half << 518) | (entry << 512) | words
                x_delay = sum(int(d) << (3 * b) for b, d in enumerate(self.x_delay[t]))
                mag_delay = sum(int(d) << (3 * b) for b, d in enumerate(self.mag_delay[t]))
                f.write(f"{self.valid[t]:x} {data:x} {sel:x} {write:x} {x_delay:x} "
                        f"{mag_delay:x} {self.bypass[t]:x} {self.clear[t]:x}\n")

    def expected(self):
        """Output beats by clock: (blank bits, [(i, q) or None per lane], saturation count)."""
        clear_clocks = np.flatnonzero(self.clear)
        epochs = []
        current = []
        last_clear = -1
        for t, ids in self.beats:
            window = clear_clocks[(clear_clocks >= t) & (clear_clocks < t + LATENCY)]
            between = clear_clocks[(clear_clocks > last_clear) & (clear_clocks < t)]
            if len(between):
                epochs.append(current)
                current = []
                last_clear = between[-1]
            if len(window):
                continue
            current.append((t, ids))
        epochs.append(current)

        out = {}
        for epoch in epochs:
            if not epoch:
                continue
            lanes = self.lanes
            cycles = np.array([t for t, _ in epoch])
            x = self.data[cycles].reshape(-1, 2)
            tap = cycles + TAP_CLOCK
            x_delay = np.repeat(self.x_delay[tap], lanes, axis=0)
            mag_delay = np.repeat(self.mag_delay[tap], lanes, axis=0)
            bypass = np.repeat(self.bypass[tap], lanes)
            lut_id = np.array([i for _, ids in epoch for i in ids])
            blank = self.sel_blank[cycles + SWITCH_LEAD].reshape(-1)
            a_i, a_q, sat = gmp_model.actuate(x[:, 0], x[:, 1], x_delay, mag_delay, bypass,
                                              lut_id, self.luts)
            for m, t in enumerate(cycles):
                lanes_out = []
                count = 0
                for lane in range(lanes):
                    n = m * lanes + lane
                    if blank[n]:
                        lanes_out.append(None)
                    else:
                        lanes_out.append((int(a_i[n]) & 0xFFFF, int(a_q[n]) & 0xFFFF))
                        count += int(sat[n])
                blank_bits = sum(int(blank[m * lanes + lane]) << lane for lane in range(lanes))
                out[int(t) + LATENCY] = (blank_bits, lanes_out, count)
        return out


def compare(expected, log_path, lanes, offset):
    seen = {}
    errors = []
    with open(log_path) as f:
        for line in f:
            cycle, valid, data, blank, sat = line.split()
            cycle = int(cycle)
            if int(valid, 16) == 0:
                errors.append(f"clock {cycle}: saturation count {sat} without a valid beat")
                continue
            seen[cycle - offset] = (int(data, 16), int(blank, 16), int(sat, 16))
    for cycle in sorted(set(expected) | set(seen)):
        if cycle not in seen:
            errors.append(f"clock {cycle}: expected an output beat, none seen")
            continue
        if cycle not in expected:
            errors.append(f"clock {cycle}: output beat not expected")
            continue
        data, blank, sat = seen[cycle]
        exp_blank, exp_lanes, exp_sat = expected[cycle]
        if blank != exp_blank:
            errors.append(f"clock {cycle}: blank {blank:x}, expected {exp_blank:x}")
        if sat != exp_sat:
            errors.append(f"clock {cycle}: saturation count {sat}, expected {exp_sat}")
        for lane, value in enumerate(exp_lanes):
            if value is None:
                continue
            word = (data >> (32 * lane)) & 0xFFFFFFFF
            got = (word & 0xFFFF, word >> 16)
            if got != value:
                errors.append(f"clock {cycle} lane {lane}: (i, q) = {got[0]:04x} {got[1]:04x}, "
                              f"expected {value[0]:04x} {value[1]:04x}")
    return errors, len(seen)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", choices=["large", "small"], default="large")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cycles", type=int, default=12000)
    parser.add_argument("--binary", default=None, help="testbench built by make unit-gmp[-small]")
    parser.add_argument("--out", default=None, help="work folder (default build/unit_gmp_<build>_run)")
    args = parser.parse_args()

    lanes = 2 if args.build == "large" else 1
    work = args.out or os.path.join(REPO, "build", f"unit_gmp_{args.build}_run")
    os.makedirs(work, exist_ok=True)

    rng = np.random.default_rng(args.seed)
    stim = Stimulus(lanes, args.cycles, rng)
    stim.build(args.cycles)
    stim_path = os.path.join(work, f"stim_{args.seed}.txt")
    log_path = os.path.join(work, f"out_{args.seed}.txt")
    stim.write_file(stim_path)
    expected = stim.expected()

    binary = args.binary or os.path.join(
        REPO, "build", "unit_gmp" if args.build == "large" else "unit_gmp_small", "Vtb")
    if not os.path.exists(binary):
        print(f"FAIL gmp_{args.build}: no testbench binary {binary} (make unit-gmp"
              f"{'-small' if args.build == 'small' else ''})")
        return 1
    run = subprocess.run([binary, f"+stim={stim_path}", f"+out={log_path}",
                          f"+verilator+seed+{args.seed}", "+verilator+rand+reset+2"],
                         cwd=work, capture_output=True, text=True, timeout=600)
    sys.stdout.write(run.stdout[-2000:])
    if run.returncode != 0:
        print(run.stderr[-4000:])
        print(f"FAIL gmp_{args.build}: simulation exited with {run.returncode}")
        return 1
    if "%Error" in run.stdout or "%Error" in run.stderr:
        print(f"FAIL gmp_{args.build}: assertion failed")
        return 1

    errors, beats = compare(expected, log_path, lanes, 0)
    saturated = sum(v[2] for v in expected.values())
    print(f"gmp_{args.build}: {len(stim.beats)} beats in, {beats} out, {len(stim.luts)} LUT "
          f"versions, {saturated} saturated samples")
    for e in errors[:20]:
        print(e)
    if errors or beats == 0:
        print(f"FAIL gmp_{args.build}: {len(errors)} mismatches")
        return 1
    print(f"PASS gmp_{args.build}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
