"""Adaptation control: one iteration from the capture buffers to the new slot, and the job rules."""

from dataclasses import dataclass, field

import numpy as np

from . import accum, adapt, compiler, fixed, solver
from .params import BUILDS

IDLE = "IDLE"
COLLECTING = "COLLECTING"
SOLVING = "SOLVING"
TRIAL = "TRIAL"

SLOT_FREE = 0
SLOT_TARGET = 1
SLOT_MAPPED = 2
SLOT_HELD = 3

# The history pass: x of the seven reference samples before processed sample 0
HIST_COUNT = accum.HISTORY - 1
HIST_FIRST = adapt.PROC_REF_START - HIST_COUNT

# Outcomes of a job, in the order of the job steps
STALE = "stale"
STALE_AT_DECISION = "stale at decision"  # classified as a trial capture, discarded at R'
OTHER_BEAM = "other beam"
EDGE = "edge"
LOW_POWER = "low power"
NO_SPARE = "no spare"
NO_REFERENCE = "no reference"
COUNTED = "counted"
ROLLED_BACK = "rolled back"
ACCEPTED = "accepted"
COLLECTED = "collected"
ON_TRIAL = "on trial"
PIVOT_FAIL = "pivot fail"
NONFINITE = "nonfinite"
NOT_ADAPTED = "not adapted"
INTERRUPTED = "interrupted"
REFUSED = "refused"

# Store ops of a job that the beam store can refuse
REFUSE_WRITE = "write"
REFUSE_MAP_TRIAL = "maptrial"

# Points at which an abort, a loop disable or a chain disable ends a job, with the cleanup
# following by abort() or disable(). The kill comes while the capture is measured, before the
# op of the step named is handed to the store port (so the op is dropped), after that op was
# handed over but before its answer (so it executes and is followed without counting), or in
# the clock of a trial decision, whose Accept or Rollback is dropped.
KILL_MEASUREMENT = "measurement"
KILL_OPEN = "open"                      # the Reserve of a capture that opens an iteration
KILL_OPEN_ANSWERED = "open answered"
KILL_REOPEN = "reopen"                  # the Reserve that follows an accepted trial
KILL_MAP_TRIAL = "maptrial"             # the MapTrial after a clean compile
KILL_MAP_TRIAL_ANSWERED = "maptrial answered"
KILL_DROP = "drop"                      # the Free of an iteration that its job drops
KILL_DECISION = "decision"              # the decision of a trial's last capture
KILL_SOLVE_START = "solve start"        # the solver start of a completed iteration
KILLS = (KILL_MEASUREMENT, KILL_OPEN, KILL_OPEN_ANSWERED, KILL_REOPEN, KILL_MAP_TRIAL,
         KILL_MAP_TRIAL_ANSWERED, KILL_DROP, KILL_DECISION, KILL_SOLVE_START)


# Iteration arithmetic

def order_shifts(accum_shift_word):
    """ACCUM_SHIFT: shift of order p+1 in bits 4p+3:4p."""
    return [(accum_shift_word >> (4 * p)) & 0xF for p in range(accum.NUM_ORDERS)]


def xe_beats(x, e, count):
    """The accumulator beats of one capture: seven history beats, then the processed samples.

    x is the transmit buffer's (I, Q), e the error of the processed samples.
    """
    beats = []
    for n in range(HIST_FIRST, HIST_FIRST + HIST_COUNT):
        beats.append(((int(x[0][n]), int(x[1][n])), (0, 0), True))
    for i in range(count):
        n = adapt.PROC_REF_START + i
        beats.append(((int(x[0][n]), int(x[1][n])), (int(e[0][i]), int(e[1][i])), False))
    return beats


def accumulate(acc, x, measurement, count, x_delay, mag_delay, shifts):
    """Adds one measured capture to the sums of the open iteration."""
    for xv, ev, hist in xe_beats(x, measurement.e, count):
        acc.beat(xv, ev, hist, x_delay, mag_delay, shifts)
    return acc


def solve_config(acc, regularization=solver.PZ, step=solver.ONE, pivot=solver.PZ, refine=2):
    return solver.SolveConfig(regularization=regularization, step_size=step,
                              pivot_threshold=pivot, refine_steps=refine, shifts=acc.shifts())


def solve(acc, cfg):
    re = [int(v) for v in acc.acc_re]
    im = [int(v) for v in acc.acc_im]
    return solver.solve(re, im, cfg)


def lut_words(lut):
    """The 64 slot words of 8 (i, q) pairs each, from lut[branch, entry, comp]."""
    lut = fixed.as_int(lut)
    return [[(int(lut[b, k, 0]), int(lut[b, k, 1])) for b in range(accum.NUM_BRANCHES)]
            for k in range(compiler.LUT_ENTRIES)]


def words_lut(words):
    lut = np.zeros((accum.NUM_BRANCHES, compiler.LUT_ENTRIES, 2), dtype=np.int64)
    for k, word in enumerate(words):
        for b, (i, q) in enumerate(word):
            lut[b, k] = (i, q)
    return lut


def window_words(words):
    """The slot as the slot window reads it, entry by entry and branch by branch."""
    out = []
    for word in words:
        for i, q in word:
            out.append((i & 0xFFFF) | ((q & 0xFFFF) << 16))
    return out


# Beam store of one chain

class Store:
    """Table, generations and slot states of one chain's beam store."""

    def __init__(self, build):
        build = BUILDS[build] if isinstance(build, str) else build
        self.beams = build.beams
        self.slots = build.slots
        self.map = list(range(self.beams))
        self.generation = [0] * self.beams
        self.state = [SLOT_MAPPED] * self.beams + [SLOT_FREE] * (self.slots - self.beams)
        self.predecessor = [None] * self.beams
        self.locked = set()
        self.contents = {}

    def on_trial(self, beam):
        return self.predecessor[beam] is not None

    def reserve(self):
        for slot in range(self.slots):
            if self.state[slot] == SLOT_FREE and slot not in self.locked:
                self.state[slot] = SLOT_TARGET
                return slot
        return None

    def free(self, slot):
        assert self.state[slot] == SLOT_TARGET
        self.state[slot] = SLOT_FREE

    def map_trial(self, beam, slot):
        assert self.state[slot] == SLOT_TARGET and not self.on_trial(beam)
        old = self.map[beam]
        self.state[old] = SLOT_HELD
        self.predecessor[beam] = old
        self.state[slot] = SLOT_MAPPED
        self.map[beam] = slot
        self.generation[beam] = (self.generation[beam] + 1) & 0xFF

    def accept(self, beam):
        old = self.predecessor[beam]
        assert old is not None
        self.state[old] = SLOT_FREE
        self.predecessor[beam] = None

    def rollback(self, beam):
        old = self.predecessor[beam]
        assert old is not None
        self.state[self.map[beam]] = SLOT_FREE
        self.state[old] = SLOT_MAPPED
        self.map[beam] = old
        self.generation[beam] = (self.generation[beam] + 1) & 0xFF
        self.predecessor[beam] = None

    def remap_allowed(self, beam, slot, busy):
        return (0 <= beam < self.beams and 0 <= slot < self.slots and not self.on_trial(beam)
                and not busy and self.state[slot] == SLOT_FREE and slot not in self.locked)

    def remap(self, beam, slot):
        self.state[self.map[beam]] = SLOT_FREE
        self.state[slot] = SLOT_MAPPED
        self.map[beam] = slot
        self.generation[beam] = (self.generation[beam] + 1) & 0xFF

    def map_word(self, beam):
        """MAP: 4:0 slot, 15:8 generation."""
        return self.map[beam] | (self.generation[beam] << 8)

    def trial_word(self, beam, busy=False):
        """TRIAL: 4:0 predecessor, 8 on trial, 9 busy in the engine."""
        if not self.on_trial(beam):
            return int(busy) << 9
        return self.predecessor[beam] | (1 << 8) | (int(busy) << 9)


# Job control

# Registers of the adaptation control, offsets from the adaptation range
LOOP_CTRL = adapt.ADAPT_BASE + 0x040
LOOP_CAPTURES = adapt.ADAPT_BASE + 0x044
LOOP_MARGIN = adapt.ADAPT_BASE + 0x048
LOOP_ACP_TOL = adapt.ADAPT_BASE + 0x04C
LOOP_ENERGY_FLOOR = adapt.ADAPT_BASE + 0x050
LOOP_ITER_TIMEOUT = adapt.ADAPT_BASE + 0x054
LOOP_TRIAL_TIMEOUT = adapt.ADAPT_BASE + 0x058
LOOP_STATUS = adapt.ADAPT_BASE + 0x05C
LOOP_COUNT_CLEAR = adapt.ADAPT_BASE + 0x070
LOOP_TRIAL_CAPTURES = adapt.ADAPT_BASE + 0x074
SOLVE_STATUS = adapt.ADAPT_BASE + 0x078
SOLVE_STATUS_PIVOT = 1 << 0
SOLVE_STATUS_NONFINITE = 1 << 1
LOOP_CTRL_ENABLE = 1 << 0
LOOP_CTRL_ABORT = 1 << 1
LOOP_STATUS_JOB = 1 << 0
LOOP_STATUS_OPEN = 1 << 1
LOOP_STATUS_CLEANUP = 1 << 12
LOOP_STATUS_LATCH_SHIFT = 16
# Job, iteration, cleanup and the disable latches of LOOP_STATUS, bits 19:16 for every chain
LOOP_STATUS_MASK = 0x000F1FFF
TIMEOUT_RESET = 0x01000000
FLOOR_RESET = 0x8000

COUNTERS = ("ROLLBACK_COUNT", "ITER_TIMEOUT_COUNT", "TRIAL_TIMEOUT_COUNT", "PIVOT_FAIL_COUNT",
            "SATURATION_COUNT", "LOW_POWER_COUNT", "DISCARD_COUNT", "DECLINE_COUNT",
            "TRIAL_COUNT", "ACCEPT_COUNT", "TRIAL_NOREF_COUNT", "NONFINITE_COUNT",
            "EDGE_LAG_COUNT", "REFUSED_COUNT")
COUNTER_ADDRESS = {name: adapt.ADAPT_BASE + 0x080 + 4 * i for i, name in enumerate(COUNTERS)}

PORTS = 4
TRIAL_RECORDS = 2
SUM_WIDTH = 20
SUM_MASK = (1 << SUM_WIDTH) - 1

STATE_CODE = {IDLE: 0, COLLECTING: 1, SOLVING: 2, TRIAL: 3}

IRQ_LOOP_ROLLBACK = 19
IRQ_LOOP_TIMEOUT = 20
IRQ_LOOP_PIVOT = 21
IRQ_LOOP_SATURATION = 22
IRQ_LOOP_TRIAL = 23
IRQ_LOOP_NONFINITE = 24


def loop_beam_enable(chain):
    return adapt.ADAPT_BASE + 0x060 + 4 * chain


def beam_state_address(chain, beam):
    return adapt.ADAPT_BASE + 0x800 + 0x80 * chain + 8 * beam


def beam_ref_address(chain, beam, port):
    return adapt.ADAPT_BASE + 0xC00 + 16 * (16 * chain + beam) + 4 * port


def trial_nmse_sum_address(chain, record):
    return adapt.ADAPT_BASE + 0x0C0 + 8 * (2 * chain + record)


def trial_acp_sum_address(chain, record):
    return trial_nmse_sum_address(chain, record) + 4


def q88(value):
    """A signed Q8.8 register field."""
    return value & 0xFFFF


def sum_word(value):
    """A 20-bit signed trial sum as its register reads it."""
    return value & SUM_MASK


def refuses_margin(value):
    """LOOP_MARGIN and LOOP_ACP_TOL refuse a write with bit 15 set."""
    return bool(value & 0x8000)


def refuses_trial_captures(value):
    return not 1 <= (value & 0x7) <= 4


@dataclass
class Config:
    """Programmed figures of the control. margin, tolerance and floor are signed Q8.8 log2 like
    the result registers, and adapt_enable holds the (chain, beam) pairs of LOOP_BEAM_ENABLE."""
    captures: int = 1
    trial_captures: int = 1
    margin: int = 0
    tolerance: int = 0
    floor: int = -0x8000
    count: int = adapt.ADAPT_COUNT_RESET
    accum_shift: int = 0
    regularization: int = solver.PZ
    step: int = solver.ONE
    pivot: int = solver.PZ
    refine: int = 2
    loop_enable: bool = True
    adapt_enable: set = None            # None for every beam


@dataclass
class Capture:
    """What the control gets with a capture: its origin and its measured figures."""
    chain: int
    beam: int
    generation: int
    x: tuple                            # transmit buffer x as (I, Q) of 8192 samples
    measurement: object
    x_delay: tuple = (0, 1, 2, 3, 0, 0, 1, 2)
    mag_delay: tuple = (0, 1, 2, 3, 1, 2, 0, 0)
    port: int = 0


@dataclass
class Outcome:
    kind: str
    judged: bool = False
    accepted: bool = False
    target: int = None
    source: int = None
    solve: object = None
    words: list = None
    saturated: int = 0
    opened: bool = False
    counted: int = 0                    # trial captures counted after this one
    sums: tuple = None                  # (S_n, S_a) after this trial capture
    k_max: int = None

    @property
    def results_written(self):
        """A discarded or declined capture writes no result registers."""
        return self.kind not in (STALE, OTHER_BEAM, NO_SPARE)


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def accepts(sum_nmse, sum_acp, captures, margin, tolerance):
    """The trial decision on the sums of differences over K = captures trial captures."""
    return sum_nmse <= -captures * margin and sum_acp <= captures * tolerance


def improves(trial, reference, margin, tolerance):
    """A trial decided on one capture: (NMSE, ACP) against its port's reference, signed Q8.8."""
    return accepts(trial[0] - reference[0], trial[1] - reference[1], 1, margin, tolerance)


@dataclass
class TrialRecord:
    """One of the two trial records of a chain."""
    beam: int
    captures: int
    counted: int = 0
    sum_nmse: int = 0
    sum_acp: int = 0


@dataclass
class Iteration:
    chain: int
    beam: int
    target: int
    needed: int
    acc: accum.Accumulator = field(default_factory=accum.Accumulator)
    captures: int = 0


class Control:
    """The decisions of the adaptation control for a sequence of jobs."""

    def __init__(self, build, config=None, chains=None):
        build = BUILDS[build] if isinstance(build, str) else build
        self.build = build
        self.config = config or Config()
        self.stores = [Store(build) for _ in range(chains or build.chains)]
        self.state = {}
        self.reference = {}             # (chain, beam, port) with its valid bit set
        self.reference_ram = {}         # what BEAM_REF reads, valid or not
        self.records = [[None] * TRIAL_RECORDS for _ in self.stores]
        self.iteration = None
        self.counts = dict.fromkeys(COUNTERS, 0)
        self.irq = set()
        self.solve_status = 0
        self.history = []
        self.refusals = {}
        self.interrupted = False
        self.kill = None
        self.take_force = None

    def beam_state(self, chain, beam):
        return self.state.get((chain, beam), IDLE)

    def adapts(self, chain, beam):
        enable = self.config.adapt_enable
        return self.config.loop_enable and (enable is None or (chain, beam) in enable)

    def slot_words(self, chain, slot):
        return self.stores[chain].contents.get(slot)

    def load(self, chain, slot, lut):
        """Firmware loads a slot (lut[branch, entry, comp])."""
        self.stores[chain].contents[slot] = lut_words(lut)

    def count(self, name, irq=None):
        self.counts[name] = min(self.counts[name] + 1, 0xFFFF)
        if irq is not None:
            self.irq.add(irq)

    # references and trial records

    def valid_bits(self, chain, beam):
        return sum(1 << p for p in range(PORTS) if (chain, beam, p) in self.reference)

    def clear_references(self, chain, beam):
        for p in range(PORTS):
            self.reference.pop((chain, beam, p), None)

    def store_reference(self, chain, beam, port, quality):
        self.reference[(chain, beam, port)] = quality
        self.reference_ram[(chain, beam, port)] = quality

    def record_of(self, chain, beam):
        for t, record in enumerate(self.records[chain]):
            if record is not None and record.beam == beam:
                return t, record
        return None, None

    def free_record(self, chain, beam):
        t, _ = self.record_of(chain, beam)
        if t is not None:
            self.records[chain][t] = None

    def beam_state_word(self, chain, beam):
        """BEAM_STATE: 1:0 state, 7:4 reference valid by port, 12:8 predecessor, 23:16
        generation, 26:24 trial captures counted, 27 trial record."""
        store = self.stores[chain]
        predecessor = store.predecessor[beam] or 0
        t, record = self.record_of(chain, beam)
        counted = record.counted if record is not None else 0
        return (STATE_CODE[self.beam_state(chain, beam)] | (self.valid_bits(chain, beam) << 4)
                | (predecessor << 8) | (store.generation[beam] << 16) | (counted << 24)
                | ((t or 0) << 27))

    def beam_ref_word(self, chain, beam, port):
        nmse, acp = self.reference_ram.get((chain, beam, port), (0, 0))
        return q88(nmse) | (q88(acp) << 16)

    def trial_sums(self, chain, t):
        """(S_n, S_a) of trial record t, zero while it is free."""
        record = self.records[chain][t]
        return (0, 0) if record is None else (record.sum_nmse, record.sum_acp)

    def loop_status(self, job=False, cleanup=False, latched=()):
        """LOOP_STATUS: a job in flight, the open iteration, an abort or loop-disable cleanup
        running, and the chains whose disable latch holds."""
        it = self.iteration
        value = int(job) * LOOP_STATUS_JOB | int(cleanup) * LOOP_STATUS_CLEANUP
        for chain in latched:
            value |= 1 << (LOOP_STATUS_LATCH_SHIFT + chain)
        if it is None:
            return value
        return value | LOOP_STATUS_OPEN | (it.chain << 2) | (it.beam << 4) | (it.captures << 9)

    # jobs

    def refuse(self, chain, op, entry=0):
        """The chain's beam store refuses one op of a later job: its MapTrial, or the compile
        Write of the given entry. The store does so only when the TARGET slot or the beam is
        not in the state that the control keeps for it, which a testbench brings about by
        force."""
        assert op in (REFUSE_WRITE, REFUSE_MAP_TRIAL), op
        assert 0 <= entry < compiler.LUT_ENTRIES and (op == REFUSE_WRITE or entry == 0)
        self.refusals[chain] = (op, entry)

    def _refused(self, cap, result, source, written, saturated, opened, k_max):
        """A compile that ended with an error or a MapTrial answered with ok = 0: the control
        frees the TARGET slot, which keeps the words that the compile wrote, the beam is IDLE
        on the slot its iteration measured and REFUSED_COUNT advances with no interrupt bit."""
        it = self.iteration
        store = self.stores[cap.chain]
        old = store.contents.get(it.target)
        if len(written) == compiler.LUT_ENTRIES:
            store.contents[it.target] = list(written)
        elif old is not None:
            store.contents[it.target] = list(written) + old[len(written):]
        else:
            store.contents.pop(it.target, None)
        self._drop_iteration()
        self.count("REFUSED_COUNT")
        return Outcome(REFUSED, target=it.target, source=source, solve=result,
                       words=store.contents.get(it.target), saturated=saturated, opened=opened,
                       k_max=k_max)

    def force_at_take(self, chain, beam, accept):
        """A FORCE that the beam store executes in the take clock T of the next job's capture.
        The control classifies the capture in T+1 before it follows the FORCE, so a capture of
        a beam on trial is classified as a trial capture and is discarded at its decision."""
        self.take_force = (chain, beam, accept)

    def job(self, capture, interrupted=False, kill=None):
        """One job. interrupted stands for an abort or a chain disable while the solver or the
        compiler works, which ends the job before MapTrial and counts nothing. kill names the
        point (KILLS) at which an abort or a disable ends the job instead. Either way the caller
        then runs the cleanup with abort() or disable()."""
        assert kill is None or kill in KILLS, kill
        assert not (interrupted and kill), "one kill a job"
        self.interrupted = interrupted
        self.kill = kill
        outcome = self._job(capture)
        self.history.append((capture.chain, capture.beam, outcome.kind))
        return outcome

    def _drop_iteration(self):
        it = self.iteration
        self.stores[it.chain].free(it.target)
        self.state[(it.chain, it.beam)] = IDLE
        self.iteration = None

    def _reserve(self, chain, beam):
        """Reserve, opening the beam's iteration with its valid bits cleared, or None."""
        target = self.stores[chain].reserve()
        if target is None:
            return None
        self.iteration = Iteration(chain, beam, target, self.config.captures)
        self.state[(chain, beam)] = COLLECTING
        self.clear_references(chain, beam)
        return target

    def _judge(self, cap, quality):
        cfg = self.config
        store = self.stores[cap.chain]
        key = (cap.chain, cap.beam)
        reference = self.reference.get((cap.chain, cap.beam, cap.port))
        t, record = self.record_of(*key)
        if reference is None:
            self.count("TRIAL_NOREF_COUNT")
            return Outcome(NO_REFERENCE, counted=record.counted,
                           sums=(record.sum_nmse, record.sum_acp))
        record.sum_nmse += quality[0] - reference[0]
        record.sum_acp += quality[1] - reference[1]
        record.counted += 1
        sums = (record.sum_nmse, record.sum_acp)
        if record.counted < record.captures:
            return Outcome(COUNTED, counted=record.counted, sums=sums)
        self.records[cap.chain][t] = None
        if not accepts(*sums, record.captures, cfg.margin, cfg.tolerance):
            store.rollback(cap.beam)
            self.state[key] = IDLE
            self.count("ROLLBACK_COUNT", IRQ_LOOP_ROLLBACK)
            return Outcome(ROLLED_BACK, judged=True, counted=record.captures, sums=sums)
        store.accept(cap.beam)
        self.count("ACCEPT_COUNT")
        self.state[key] = IDLE
        if self.kill == KILL_REOPEN:
            # the Accept was answered before the kill, the Reserve behind it is dropped
            return Outcome(ACCEPTED, judged=True, accepted=True, counted=record.captures,
                           sums=sums)
        target = self._reserve(*key)
        return Outcome(ACCEPTED, judged=True, accepted=True, target=target,
                       opened=target is not None, counted=record.captures, sums=sums)

    def _job(self, cap):
        cfg = self.config
        store = self.stores[cap.chain]
        key = (cap.chain, cap.beam)

        # classification at the take
        if not self.adapts(*key):
            return Outcome(NOT_ADAPTED)
        if cap.generation != store.generation[cap.beam]:
            self.count("DISCARD_COUNT")
            return Outcome(STALE)
        it = self.iteration
        if it is not None and (it.chain, it.beam) != key:
            self.count("DISCARD_COUNT")
            return Outcome(OTHER_BEAM)
        state = self.beam_state(*key)
        opened = False
        forced, self.take_force = self.take_force, None
        if forced is not None and forced[:2] == key and self.force(*forced):
            assert state == TRIAL and self.kill is None, "a FORCE needs a trial"
            self.count("DISCARD_COUNT")
            return Outcome(STALE_AT_DECISION)
        if state == IDLE and self.kill == KILL_OPEN:
            # the Reserve is dropped before the store sees it, so no measurement starts
            return Outcome(INTERRUPTED)
        if state == IDLE:
            if self._reserve(*key) is None:
                self.count("DECLINE_COUNT")
                return Outcome(NO_SPARE)
            opened = True
            if self.kill == KILL_OPEN_ANSWERED:
                # the iteration opens for the cleanup to free, and nothing is measured for it
                return Outcome(INTERRUPTED, target=self.iteration.target, opened=True)

        # the measurement completes with its results, and nothing of it is used
        if self.kill == KILL_MEASUREMENT:
            it = self.iteration
            return Outcome(INTERRUPTED, target=None if it is None else it.target, opened=opened)

        # decision: an edge capture reaches nothing, so an iteration it opened stays open empty
        if cap.measurement.edge:
            self.count("EDGE_LAG_COUNT")
            return Outcome(EDGE, target=self.iteration.target if self.iteration else None,
                           opened=opened)

        # decision: energy floor
        figures = cap.measurement.quality
        quality = (figures.nmse, figures.acp)
        if figures.ref_energy < cfg.floor:
            self.count("LOW_POWER_COUNT")
            if state != TRIAL and self.kill != KILL_DROP:
                self._drop_iteration()
            return Outcome(LOW_POWER)

        # a trial capture is judged and never accumulated. A kill in the clock of the decision
        # drops its op and counts nothing, and the cleanup rolls the trial back.
        if state == TRIAL and self.kill == KILL_DECISION:
            return Outcome(INTERRUPTED)
        if state == TRIAL:
            return self._judge(cap, quality)
        it = self.iteration

        # the capture is used
        self.store_reference(cap.chain, cap.beam, cap.port, quality)
        accumulate(it.acc, cap.x, cap.measurement, cfg.count, cap.x_delay, cap.mag_delay,
                   order_shifts(cfg.accum_shift))
        it.captures += 1
        if it.captures < it.needed:
            return Outcome(COLLECTED, target=it.target, opened=opened)

        # solve, compile and commit as trial
        self.state[key] = SOLVING
        if self.kill == KILL_SOLVE_START:
            # the saturation is counted at the solver start R'+1, where the job is already
            # killed, so it is not counted, and the cleanup drops the iteration
            return Outcome(INTERRUPTED, target=it.target, opened=opened, k_max=it.acc.k_max)
        if it.acc.saturated:
            self.count("SATURATION_COUNT", IRQ_LOOP_SATURATION)
        k_max = it.acc.k_max
        self.solve_status = 0
        result = solve(it.acc, solve_config(it.acc, cfg.regularization, cfg.step, cfg.pivot,
                                            cfg.refine))
        if self.interrupted:
            words = None
            if not result.pivot_fail and not result.nonfinite:
                words, _ = compiler.compile_slot(store.contents[store.map[cap.beam]], result.coef,
                                                 k_max)
            self._drop_iteration()
            return Outcome(INTERRUPTED, target=it.target, solve=result, words=words,
                           opened=opened, k_max=k_max)
        if result.pivot_fail:
            if self.kill != KILL_DROP:
                self._drop_iteration()
            self.solve_status = SOLVE_STATUS_PIVOT
            self.count("PIVOT_FAIL_COUNT", IRQ_LOOP_PIVOT)
            return Outcome(PIVOT_FAIL, target=it.target, solve=result, opened=opened,
                           k_max=k_max)
        if result.nonfinite:
            if self.kill != KILL_DROP:
                self._drop_iteration()
            self.solve_status = SOLVE_STATUS_NONFINITE
            self.count("NONFINITE_COUNT", IRQ_LOOP_NONFINITE)
            return Outcome(NONFINITE, target=it.target, solve=result, opened=opened,
                           k_max=k_max)
        source = store.map[cap.beam]
        words, saturated = compiler.compile_slot(store.contents[source], result.coef, k_max)
        refusal, entry = self.refusals.get(cap.chain, (None, 0))
        if refusal is not None:
            del self.refusals[cap.chain]
        if refusal == REFUSE_WRITE:
            # the compiler stops at the refused Write with entries 0 to entry-1 written, and its
            # count covers those entries only. The control ignores it for a compile that ends
            # with an error.
            _, written_saturated = compiler.compile_slot(store.contents[source], result.coef,
                                                         k_max, entry)
            return self._refused(cap, result, source, words[:entry], written_saturated, opened,
                                 k_max)
        if saturated:
            self.count("SATURATION_COUNT", IRQ_LOOP_SATURATION)
        if self.kill == KILL_MAP_TRIAL:
            # the compile has written the whole TARGET slot, which the cleanup frees
            store.contents[it.target] = words
            return Outcome(INTERRUPTED, target=it.target, source=source, solve=result,
                           words=words, saturated=saturated, opened=opened, k_max=k_max)
        if refusal == REFUSE_MAP_TRIAL:
            return self._refused(cap, result, source, words, saturated, opened, k_max)
        store.contents[it.target] = words
        store.map_trial(cap.beam, it.target)
        self.iteration = None
        self.state[key] = TRIAL
        t = self.records[cap.chain].index(None)
        self.records[cap.chain][t] = TrialRecord(cap.beam, cfg.trial_captures)
        if self.kill == KILL_MAP_TRIAL_ANSWERED:
            # on trial for the cleanup to roll back, and not counted
            return Outcome(INTERRUPTED, target=it.target, source=source, solve=result,
                           words=words, saturated=saturated, opened=opened, k_max=k_max)
        self.count("TRIAL_COUNT", IRQ_LOOP_TRIAL)
        return Outcome(ON_TRIAL, target=it.target, source=source, solve=result, words=words,
                       saturated=saturated, opened=opened, k_max=k_max)

    # timers, abort and disable

    def iteration_timeout(self):
        if self.iteration is not None:
            self._drop_iteration()
            self.count("ITER_TIMEOUT_COUNT", IRQ_LOOP_TIMEOUT)

    def trial_timeout(self, chain, beam):
        if self.beam_state(chain, beam) == TRIAL:
            self.stores[chain].rollback(beam)
            self.state[(chain, beam)] = IDLE
            self.free_record(chain, beam)
            self.count("TRIAL_TIMEOUT_COUNT", IRQ_LOOP_TIMEOUT)

    def abort(self, chains=None):
        """Abort, or chain disable for the given chains, which also clears the reference valid
        bits of their beams and their trial records."""
        chains = range(len(self.stores)) if chains is None else chains
        it = self.iteration
        if it is not None and it.chain in chains:
            self._drop_iteration()
        for (chain, beam), state in sorted(self.state.items()):
            if chain in chains and state == TRIAL:
                self.stores[chain].rollback(beam)
                self.state[(chain, beam)] = IDLE
        for chain in chains:
            self.records[chain] = [None] * TRIAL_RECORDS
        for key in [key for key in self.reference if key[0] in chains]:
            del self.reference[key]

    def disable(self, chain):
        self.abort([chain])

    def force(self, chain, beam, accept):
        if self.beam_state(chain, beam) != TRIAL:
            return False
        if accept:
            self.stores[chain].accept(beam)
        else:
            self.stores[chain].rollback(beam)
        self.state[(chain, beam)] = IDLE
        self.free_record(chain, beam)
        return True

    def remap(self, chain, beam, slot):
        store = self.stores[chain]
        busy = self.beam_state(chain, beam) in (COLLECTING, SOLVING)
        if not store.remap_allowed(beam, slot, busy):
            return False
        store.remap(beam, slot)
        return True


def nmse_db(value):
    """A Q8.8 log2 figure in dB."""
    return signed16(value) * 10 * np.log10(2) / 256
