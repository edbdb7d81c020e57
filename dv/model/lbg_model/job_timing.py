"""Clocks of a job of the adaptation control, from its take to the MapTrial commit."""

import re

from . import align, farrow, obs_model
from .compiler import ROUNDS, round_clocks
from .params import SPEC_DIR

# FMA of this block (FMA section)
FMA_LATENCY = 13

# A control op decided in clock x reaches the store in x+3, executes in x+4 and is answered in
# x+5, and a compiler request sent in x reaches the store in x+2 (adaptation control section)
OP_EXECUTE = 4
OP_ANSWER = 5
COMPILER_REQUEST_DELAY = 2

# Beam store: a Write that arrives in clock a is answered in a+3 with the RAM free
STORE_WRITE_ANSWER = 3

# Engine section: the alignment starts one clock after the measurement start
ALIGN_AFTER_START = 1

# Capture reader: beat 0 of a pass 23 clocks after its request is taken
READER_LATENCY = 23

# Adaptation control section: the history pass follows the alignment's done D, and the
# accumulator takes its first history beat in D+27, then one beat every 27 clocks, and is done
# 71 clocks after the last processed sample, so R_a = D + 27 + 7*27 + 27(N-1) + 71
FIRST_HISTORY_BEAT = 27
ACCUM_SAMPLE_CLOCKS = 27
ACCUM_DONE_AFTER_LAST = 71
HISTORY_BEATS = 7


def _solver_clock_count():
    """The solver section's start-to-done count at FmaLatency 13, base and per refinement."""
    text = (SPEC_DIR / "solver.rst").read_text()
    match = re.search(r"done - start = ([\d,]+) \+ ([\d,]+) \* refine_steps", text)
    if match is None:
        raise ValueError("the solver section gives no clock count")
    return tuple(int(v.replace(",", "")) for v in match.groups())


SOLVE_CLOCKS_BASE, SOLVE_CLOCKS_PER_REFINE = _solver_clock_count()

# Compiler section: the last Write goes out 23 + FmaLatency clocks after the start of round 319,
# and the done pulse follows its answer by one clock
COMPILE_LAST_WRITE = 23


def refinement_sum_d(u_i, u_q, q_i, q_q):
    """Sum over the six refinement steps of d = b - a (alignment section), for the equalized
    observation q and the actuator output u of a capture, one clock of the search for each
    step with d = 1."""
    found = align.search(q_i, q_q, u_i, u_q)
    position = farrow.PHASES * found.integer_lag
    value = (4 * found.correlations[position // farrow.PHASES][0],
             4 * found.correlations[position // farrow.PHASES][1])
    total = 0
    for step in align.REFINE_STEPS:
        low = max(position - step, 0) // farrow.PHASES
        high = (position + step) // farrow.PHASES
        total += high - low
        positions = [position]
        values = [value]
        if position - step >= 0:
            positions.append(position - step)
            values.append(align.correlate_at(q_i, q_q, u_i, u_q, position - step))
        positions.append(position + step)
        values.append(align.correlate_at(q_i, q_q, u_i, u_q, position + step))
        pick = align.select(values)
        position, value = positions[pick], values[pick]
    assert (position // farrow.PHASES, position % farrow.PHASES) == (found.lag, found.frac)
    return total


def search_clocks(count, sum_d, reader=READER_LATENCY):
    """Start to done pulse of the alignment's search and gain phases (alignment section)."""
    correlation = align.LAGS // align.PASS_LAGS * (align.SEARCH_SAMPLES + 15 + reader + 36)
    refinement = len(align.REFINE_STEPS) * (align.SEARCH_SAMPLES + 15 + reader + 25) + sum_d
    return correlation + refinement + count + 15 + reader + 53


def capture_sum_d(u, o, eq_taps=obs_model.IDENTITY_TAPS):
    """refinement_sum_d of a capture from its u and observation buffers, (I, Q) pairs."""
    q_i, q_q = obs_model.equalize(*o, eq_taps)
    return refinement_sum_d(*u, q_i, q_q)


def solve_clocks(refine, fma_latency=FMA_LATENCY):
    """Solver start to done clock, without a pivot failure."""
    if fma_latency != FMA_LATENCY:
        raise ValueError(f"the solver's clock count is given for FmaLatency {FMA_LATENCY} only")
    if not 0 <= refine <= 3:
        raise ValueError(f"refinement steps {refine} outside 0..3")
    return SOLVE_CLOCKS_BASE + refine * SOLVE_CLOCKS_PER_REFINE


def compile_clocks(fma_latency=FMA_LATENCY,
                   write_answer=COMPILER_REQUEST_DELAY + STORE_WRITE_ANSWER):
    """Compiler start to done clock when every store Read is answered in time for its round and
    a Write is answered write_answer clocks after the compiler sends it."""
    return ((ROUNDS - 1) * round_clocks(fma_latency) + fma_latency + COMPILE_LAST_WRITE
            + write_answer + 1)


def measurement_start(opens):
    """Measurement start after the take T: A+1 for a capture that opens its iteration (Reserve
    decided in T+1 and answered in A), T+2 for one that joins it."""
    return 1 + OP_ANSWER + 1 if opens else 2


def take_to_accum_done(count, sum_d, opens=True):
    """Clocks from the take T to accum_adapt_done (R_a) of an accumulated capture."""
    align_done = measurement_start(opens) + ALIGN_AFTER_START + search_clocks(count, sum_d)
    first = align_done + FIRST_HISTORY_BEAT + HISTORY_BEATS * ACCUM_SAMPLE_CLOCKS
    return first + ACCUM_SAMPLE_CLOCKS * (count - 1) + ACCUM_DONE_AFTER_LAST


def take_to_commit(count, refine, sum_d, fma_latency=FMA_LATENCY, opens=True):
    """Clocks from the take T of the capture that completes an iteration to the clock in which
    the beam store executes the job's MapTrial.

    count is the processed sample count N, refine the solver's refinement steps and sum_d the
    alignment's refinement term (0 to 6). With opens the capture opens the iteration (one
    capture per iteration), otherwise it joins an open one. Assumes no firmware buffer read
    during the passes, no preload or window access holding the slot RAM during the compile, no
    other job or op of the control, no timer expiry and a clean solve and compile.
    """
    decide = take_to_accum_done(count, sum_d, opens) + 2
    solver_done = decide + 1 + solve_clocks(refine, fma_latency)
    compiler_done = solver_done + 1 + compile_clocks(fma_latency)
    return compiler_done + OP_EXECUTE
