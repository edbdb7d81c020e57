#!/usr/bin/env python3
"""Error-stage unit test: apply passes through tb_obs_model, checked against the error-stage formulas."""
import argparse
import cmath
import math
import os
import random
import subprocess
import sys
from dataclasses import dataclass, field

REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))

# Figures of the error-stage specification
HALF = 18
LEAD_BEATS = 2 * HALF
HIST_BEATS = 7
QUALITY_CLOCKS = 19
ACCUM_CLOCKS = 22
COEFFS = [113543, 16946, -15277, 12747, -9689, 6478, -3478, 979, 842, -1929,
          2342, -2228, 1779, -1186, 612, -163, -114, 224, -421]
PASS_EDGE = 0.40
STOP_EDGE = 0.46
RIPPLE_DB = 0.05
STOP_DB = -30.0

# Stall modes of the accumulator side
READY = 0          # ready every clock
ACCUM_PACED = -1   # ready once in every 27 clocks, as the accumulator takes samples


def clamp(value, low, high):
    return max(low, min(high, value))


def s16(value):
    return clamp(value, -32768, 32767)


def main_lobe(u, od, gain, weight):
    """ml = u + r of one beat, per the integer formulas of the error stage, never saturated."""
    m_re, m_im, exp = gain
    p_i = (od[0] * m_re) // 4 - (od[1] * m_im) // 4
    p_q = (od[0] * m_im) // 4 + (od[1] * m_re) // 4
    s = -(exp + 2)
    y = []
    for p in (p_i, p_q):
        v = (p + (1 << (s - 1))) // (1 << s) if s >= 1 else p * (1 << -s)
        y.append(clamp(v, -65536, 65535))
    d = [clamp(y[c] - u[c], -32767, 32767) for c in range(2)]
    t_i = d[0] * weight[0] - d[1] * weight[1]
    t_q = d[0] * weight[1] + d[1] * weight[0]
    return tuple(u[c] + (t + 8192) // 16384 for c, t in enumerate((t_i, t_q)))


def raw_error(x, u, od, gain, weight):
    """v = clamp(u - x + r) of one beat."""
    ml = main_lobe(u, od, gain, weight)
    return tuple(s16(ml[c] - x[c]) for c in range(2))


def lowpass(v, i):
    """e of processed sample i, with v indexed from processed sample -HALF."""
    out = []
    for c in range(2):
        total = sum(COEFFS[abs(k)] * v[i + k + HALF][c] for k in range(-HALF, HALF + 1))
        out.append(s16((total + 65536) // 131072))
    return tuple(out)


def response(freq):
    return (COEFFS[0] + 2 * sum(COEFFS[k] * math.cos(2 * math.pi * freq * k)
                                for k in range(1, HALF + 1))) / 131072.0


@dataclass
class Pass:
    name: str
    count: int
    gain: tuple
    weight: tuple
    hist: list
    beats: list                  # (x, u, od) for processed samples -HALF to count+HALF-1
    gap: int = 0                 # percent of clocks without an apply beat
    stall: int = READY           # percent of clocks with accumulator ready low, or a mode
    reset_beat: int = -1         # reset while this beat is offered
    cut: int = 0                 # beats driven without a last, then the next pass follows
    tone: float = None
    raw: list = field(default_factory=list)
    expected_quality: list = field(default_factory=list)
    expected_accum: list = field(default_factory=list)

    def driven(self):
        return self.cut if self.cut else len(self.beats)

    def model(self):
        self.raw = [raw_error(x, u, od, self.gain, self.weight) for (x, u, od) in self.beats]
        outputs = self.driven() - LEAD_BEATS
        self.expected_quality = []
        self.expected_accum = [(1, 0, h, (0, 0)) for h in self.hist]
        for i in range(max(outputs, 0)):
            x = self.beats[i + HALF][0]
            e = lowpass(self.raw, i)
            ml_q = tuple(s16(x[c] + e[c]) for c in range(2))
            last = int(not self.cut and i == self.count - 1)
            self.expected_quality.append((int(i == 0), last, x, ml_q, e))
            self.expected_accum.append((0, last, x, e))


def random_gain(rng, kind):
    mag = (1 << 16) + rng.randrange(1 << 16)
    re = mag if rng.random() < 0.5 else -mag
    im = rng.randrange(1 << 17) - (1 << 16)
    if rng.random() < 0.5:
        re, im = im, re
    if kind == 0:
        exp = -16 + rng.randrange(5) - 2
    elif kind == 1:
        exp = -rng.randrange(40)
    elif kind == 2:
        exp = rng.randrange(256) - 128
    else:
        return (65536, 0, -16)
    return (re, im, exp)


def random_weight(rng):
    if rng.random() < 0.25:
        return (rng.randrange(65536) - 32768, rng.randrange(65536) - 32768)
    return (12288 + rng.randrange(8192), rng.randrange(8192) - 4096)


def random_iq(rng):
    return (rng.randrange(65536) - 32768, rng.randrange(65536) - 32768)


def random_beats(rng, count):
    beats = []
    for _ in range(count + LEAD_BEATS):
        u = random_iq(rng)
        if rng.random() < 0.75:
            u = (u[0] >> 2, u[1] >> 2)
        x = u if rng.random() < 0.5 else random_iq(rng)
        od = random_iq(rng) if rng.random() < 0.33 else u
        beats.append((x, u, od))
    return beats


def history(rng):
    return [random_iq(rng) for _ in range(HIST_BEATS)]


def random_pass(rng, name, count, kind, **options):
    return Pass(name, count, random_gain(rng, kind), random_weight(rng), history(rng),
                random_beats(rng, count), **options)


def tone_pass(rng, name, freq, count=2048, amplitude=20000.0, **options):
    """u = o_d = a complex tone and x = 0, unit gain and weight, so v is the tone itself and e
    the tone through the low-pass."""
    beats = []
    for n in range(-HALF, count + HALF):
        z = amplitude * cmath.exp(2j * math.pi * freq * n)
        tone = (round(z.real), round(z.imag))
        beats.append(((0, 0), tone, tone))
    return Pass(name, count, (65536, 0, -16), (16384, 0), history(rng), beats, tone=freq,
                **options)


def full_scale_pass(rng, name, count, **options):
    """Unit gain and weight with u = o_d at full scale, so v, e and ml_q reach every
    saturation. Over the first two filter spans x is -u, so v = 2u follows the signs of the
    coefficients and saturates e both ways."""
    beats = []
    pattern = [32767 if c >= 0 else -32768 for c in COEFFS[:0:-1] + COEFFS]
    for n in range(count + LEAD_BEATS):
        if n < 2 * len(pattern):
            sign = 1 if n < len(pattern) else -1
            v = pattern[n % len(pattern)] * sign
            u = (clamp(v, -32768, 32767), clamp(-v, -32768, 32767))
            x = (-u[0] // 2, -u[1] // 2)
        else:
            u = (rng.choice([-32768, 32767, -32767]), rng.choice([-32768, 32767, 0]))
            x = random_iq(rng) if rng.random() < 0.5 else (-u[0] if u[0] > -32768 else 32767,
                                                            u[1])
        beats.append((x, u, u))
    return Pass(name, count, (65536, 0, -16), (16384, 0), history(rng), beats, **options)


def build_passes(seed):
    rng = random.Random(seed)
    passes = []

    # Timing with an accumulator that is always ready and no gaps
    passes.append(random_pass(rng, "timing_unit_gain", 64, 3))
    passes.append(random_pass(rng, "timing_random_gain", 200, 0))
    passes.append(random_pass(rng, "single_sample", 1, 0))
    passes.append(random_pass(rng, "two_samples", 2, 1))

    # Tones inside the passband and in the stopband
    for freq in (0.1, -0.25, 0.30, 0.39):
        passes.append(tone_pass(rng, f"tone_{freq:+.2f}", freq, gap=20, stall=40))
    for freq in (0.47, -0.47, 0.49):
        passes.append(tone_pass(rng, f"tone_{freq:+.2f}", freq, gap=10, stall=20))

    # Gaps, stalls and every exponent range
    for k in range(16):
        passes.append(random_pass(rng, f"random_{k}", 50 + rng.randrange(300), k % 3,
                                  gap=30, stall=60))
    passes.append(random_pass(rng, "stall_90", 400, 0, stall=90))
    passes.append(full_scale_pass(rng, "full_scale", 300, gap=10, stall=30))

    # The accumulator's own rate, so the queue fills and the credit holds the apply pass
    passes.append(random_pass(rng, "accum_paced", 1024, 0, stall=ACCUM_PACED))

    # A reset in mid-stream, then a clean pass
    passes.append(random_pass(rng, "reset_mid", 600, 0, gap=20, stall=50,
                              reset_beat=150 + rng.randrange(300)))
    passes.append(random_pass(rng, "after_reset", 300, 1, gap=20, stall=50))
    passes.append(random_pass(rng, "reset_in_lead", 100, 0, stall=30,
                              reset_beat=5 + rng.randrange(25)))
    passes.append(random_pass(rng, "after_reset_2", 100, 0))

    # A pass cut short and restarted by the first beat of the next
    passes.append(random_pass(rng, "cut", 200, 0, gap=10, stall=30, cut=120))
    passes[-1].hist = history(rng)
    passes.append(random_pass(rng, "restarted", 150, 0, gap=10, stall=30))
    passes[-1].hist = []
    passes[-1].gain = passes[-2].gain
    passes[-1].weight = passes[-2].weight

    # The largest capture
    passes.append(random_pass(rng, "longest", 8064, 0, gap=5, stall=50))

    for p in passes:
        p.model()
    return passes


def write_stimulus(path, passes):
    with open(path, "w") as out:
        out.write(f"{len(passes)}\n")
        for p in passes:
            g = p.gain
            out.write(f"{p.driven()} {len(p.hist)} {g[0]} {g[1]} {g[2]} {p.weight[0]} "
                      f"{p.weight[1]} {p.gap} {p.stall} {p.reset_beat} {int(bool(p.cut))}\n")
            for h in p.hist:
                out.write(f"{h[0]} {h[1]}\n")
            for (x, u, od) in p.beats[:p.driven()]:
                out.write(f"{x[0]} {x[1]} {u[0]} {u[1]} {od[0]} {od[1]}\n")


class Checker:
    def __init__(self):
        self.errors = 0
        self.checks = 0

    def expect(self, condition, message):
        self.checks += 1
        if not condition:
            self.errors += 1
            if self.errors <= 30:
                print(f"ERROR: {message}")


def parse(path):
    takes = {}
    quality = []
    accum = []
    events = []
    with open(path) as dump:
        for line in dump:
            f = line.split()
            if not f:
                continue
            if f[0] == "T":
                takes[(int(f[1]), int(f[2]))] = (int(f[3]), int(f[4]))
            elif f[0] == "Q":
                v = [int(a) for a in f[1:]]
                quality.append((v[0], v[1], v[2], (v[3], v[4]), (v[5], v[6]), (v[7], v[8])))
                events.append(("Q", len(quality) - 1))
            elif f[0] == "X":
                v = [int(a) for a in f[1:]]
                accum.append((v[0], v[1], v[2], v[3], (v[4], v[5]), (v[6], v[7])))
                events.append(("X", len(accum) - 1))
            elif f[0] in ("R", "P", "E"):
                events.append((f[0], int(f[1])))
            else:
                raise ValueError(f"unparsed dump line: {line.strip()}")
    return takes, quality, accum, events


class Stream:
    """Position in one output stream, pass by pass."""

    def __init__(self, passes, field_name, what):
        self.passes = passes
        self.field_name = field_name
        self.what = what
        self.current = 0
        self.position = [0] * len(passes)

    def expected(self, k):
        return getattr(self.passes[k], self.field_name)

    def complete(self, k):
        return self.position[k] == len(self.expected(k))

    def next_beat(self):
        """Pass and index of the next expected beat, or None after every pass."""
        while self.current < len(self.passes) and self.complete(self.current):
            self.current += 1
        if self.current >= len(self.passes):
            return None
        k = self.current
        self.position[k] += 1
        return k, self.position[k] - 1

    def reset_in(self, reset_pass, checker):
        """A reset ends the pass it falls in, so every earlier pass must be complete."""
        for k in range(self.current, reset_pass):
            checker.expect(self.complete(k),
                           f"pass {self.passes[k].name}: {self.what} missing before reset")
        self.current = reset_pass + 1

    def check_complete(self, k, checker):
        checker.expect(self.complete(k), f"pass {self.passes[k].name}: {self.position[k]} of "
                       f"{len(self.expected(k))} {self.what}")


def check(passes, takes, quality, accum, events, checker):
    """Walk the dump in order, pass by pass, with a reset ending the pass it falls in."""
    quality_stream = Stream(passes, "expected_quality", "main-lobe beats")
    accum_stream = Stream(passes, "expected_accum", "accumulator beats")
    prev_accum_take = None
    measured = {}
    ended = False
    for kind, value in events:
        if kind == "E":
            ended = True
        elif kind == "R":
            quality_stream.reset_in(value, checker)
            accum_stream.reset_in(value, checker)
            prev_accum_take = None
        elif kind == "Q":
            cycle, first, last, x, ml, e = quality[value]
            place = quality_stream.next_beat()
            if place is None:
                checker.expect(False, f"main-lobe beat at clock {cycle} after every pass")
                continue
            k, i = place
            p = passes[k]
            want = p.expected_quality[i]
            checker.expect((first, last, x, ml, e) == want,
                           f"pass {p.name} sample {i}: main-lobe beat first {first} last {last} "
                           f"x {x} ml {ml} e {e}, expected {want}")
            take = takes.get((k, i + LEAD_BEATS))
            checker.expect(take is not None and cycle == take[1] + QUALITY_CLOCKS,
                           f"pass {p.name} sample {i}: main-lobe beat in clock {cycle}, "
                           f"beat {i + LEAD_BEATS} taken in {take}")
            if p.tone is not None:
                measured.setdefault(k, []).append(e)
        elif kind == "X":
            offer, take_cycle, hist, last, x, e = accum[value]
            place = accum_stream.next_beat()
            if place is None:
                checker.expect(False, f"accumulator beat at clock {take_cycle} after every pass")
                continue
            k, j = place
            p = passes[k]
            want = p.expected_accum[j]
            got = (hist, last, x, e if not hist else (0, 0))
            checker.expect(got == want, f"pass {p.name} accumulator beat {j}: {got}, "
                           f"expected {want}")
            if not hist:
                i = j - len(p.hist)
                take = takes.get((k, i + LEAD_BEATS))
                earliest = None if take is None else take[1] + ACCUM_CLOCKS
                if earliest is not None and prev_accum_take is not None:
                    earliest = max(earliest, prev_accum_take + 1)
                checker.expect(earliest is not None and offer == earliest,
                               f"pass {p.name} sample {i}: offered to the accumulator in clock "
                               f"{offer}, expected {earliest}")
            prev_accum_take = take_cycle
    checker.expect(ended, "the testbench did not finish")

    # Passes that ran to their end gave every beat
    for k, p in enumerate(passes):
        if p.reset_beat < 0:
            quality_stream.check_complete(k, checker)
            accum_stream.check_complete(k, checker)

    # The credit held beats back where the accumulator is slow, and v, e and ml_q saturated
    held = sum(1 for (offer, take) in takes.values() if take > offer)
    paced = [k for k, p in enumerate(passes) if p.stall == ACCUM_PACED]
    paced_held = sum(1 for (k, b), (offer, take) in takes.items() if k in paced and take > offer)
    full = (-32768, 32767)
    # ml past 16 bits with v inside them, where a saturated ml would give another v
    beyond = sum(1 for p in passes for (x, u, od), r in zip(p.beats, p.raw) for c in range(2)
                 if r[c] not in full
                 and not -32768 <= main_lobe(u, od, p.gain, p.weight)[c] <= 32767)
    saturated = {
        "v": sum(1 for p in passes for r in p.raw for v in r if v in full),
        "e": sum(1 for p in passes for q in p.expected_quality for v in q[4] if v in full),
        "ml_q": sum(1 for p in passes for q in p.expected_quality for v in q[3] if v in full),
    }
    print(f"{held} beats held back by the credit ({paced_held} at the accumulator's rate), "
          + ", ".join(f"{count} saturated {name}" for name, count in saturated.items())
          + f" components, {beyond} components of ml past 16 bits with v inside")
    checker.expect(paced_held > 0, "the accumulator's rate never held an apply beat")
    checker.expect(beyond > 0, "no beat has ml past 16 bits with v inside them")
    for name, count in saturated.items():
        checker.expect(count > 0, f"no pass saturates {name}")

    # Without gaps or stalls the stage takes every beat in the clock it is offered
    for k, p in enumerate(passes):
        if p.gap == 0 and p.stall == READY and p.reset_beat < 0:
            late = [b for b in range(p.driven()) if takes.get((k, b), (0, 1))[0] !=
                    takes.get((k, b), (0, 1))[1]]
            checker.expect(not late, f"pass {p.name}: beats {late[:5]} not taken at once")
    return measured


def tone_report(passes, measured, checker):
    print("tone      expected    measured   (gain of e against v, dB)")
    for k, p in enumerate(passes):
        if p.tone is None:
            continue
        e = measured.get(k, [])
        checker.expect(len(e) == p.count, f"{p.name}: {len(e)} outputs")
        if not e:
            continue
        ref = [20000.0 * cmath.exp(2j * math.pi * p.tone * n) for n in range(len(e))]
        num = sum(complex(*v) * r.conjugate() for v, r in zip(e, ref))
        gain = num / sum(abs(r) ** 2 for r in ref)
        gain_db = 20.0 * math.log10(max(abs(gain), 1e-12))
        want_db = 20.0 * math.log10(abs(response(p.tone)))
        print(f"{p.tone:+.2f}   {want_db:+9.4f}   {gain_db:+9.4f}   phase {cmath.phase(gain):+.5f}")
        if abs(p.tone) <= PASS_EDGE:
            checker.expect(abs(gain_db - want_db) <= 0.002 and abs(gain_db) <= RIPPLE_DB,
                           f"{p.name}: passband gain {gain_db:+.4f} dB")
            checker.expect(abs(cmath.phase(gain)) <= 1e-3, f"{p.name}: phase {cmath.phase(gain)}")
        elif abs(p.tone) >= STOP_EDGE:
            checker.expect(gain_db <= STOP_DB, f"{p.name}: stopband gain {gain_db:+.1f} dB")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--binary", default=os.path.join(REPO, "build", "unit_obs_model", "Vtb"))
    parser.add_argument("--out", default=None)
    args = parser.parse_args()
    out = args.out or os.path.join(REPO, "build", "unit_obs_model", f"seed{args.seed}")
    os.makedirs(out, exist_ok=True)

    passes = build_passes(args.seed)
    stim = os.path.join(out, "stimulus.txt")
    dump = os.path.join(out, "dump.txt")
    write_stimulus(stim, passes)
    if os.path.exists(dump):
        os.remove(dump)
    run = subprocess.run([args.binary, f"+stim={stim}", f"+dump={dump}", f"+seed={args.seed}",
                          f"+verilator+seed+{args.seed}", "+verilator+rand+reset+2"],
                         cwd=REPO, capture_output=True, text=True, timeout=1200)
    sys.stdout.write(run.stdout)
    sys.stderr.write(run.stderr)
    if run.returncode != 0:
        print(f"ERROR: tb_obs_model exited with {run.returncode}")
        return 1
    if not os.path.exists(dump):
        print("ERROR: tb_obs_model wrote no dump")
        return 1

    checker = Checker()
    measured = check(passes, *parse(dump), checker)
    tone_report(passes, measured, checker)
    print(f"{len(passes)} passes, {checker.checks} checks, {checker.errors} errors")
    if checker.errors:
        print("ERROR: error stage differs from its specification")
        return 1
    print("PASS unit_obs_model")
    return 0


if __name__ == "__main__":
    sys.exit(main())
