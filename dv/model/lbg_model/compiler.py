"""LUT compiler: Horner evaluation of the update on the binary32 FMA and conversion to 16 bits."""

from . import fp32

NUM_BRANCHES = 8
NUM_ORDERS = 5
LUT_ENTRIES = 64
CHAINS = 2 * NUM_BRANCHES
STEPS = 5
ROUNDS = STEPS * LUT_ENTRIES
MINUS_UNITY = 0xC6800000  # -16384.0
INT16_MIN = -32768
INT16_MAX = 32767


def round_clocks(fma_latency):
    return max(CHAINS, fma_latency + 2)


def done_clock(start, fma_latency):
    """Clock of compiler_adapt_done for a start in clock start and a store without delay."""
    return start + (ROUNDS - 1) * round_clocks(fma_latency) + fma_latency + 27


def fma_issue_clock(start, fma_latency, round_index, chain):
    return start + 4 + round_index * round_clocks(fma_latency) + chain


def tag(step, chain):
    return (step << 4) | chain


def entry_ratio(k):
    """binary32 value of k/64 (exact)."""
    return fp32.from_int(k) if k == 0 else fp32.scale_pow2(fp32.from_int(k), -6)


def to_int16(value, old):
    """Converted component and whether it counts as saturated."""
    if fp32.is_nan(value):
        return old, True
    if fp32.is_inf(value):
        return (INT16_MAX, True) if fp32.sign(value) == 0 else (INT16_MIN, True)
    # round() of a float is round half to even, and the binary32 value is exact as a float
    y = round(fp32.to_double(value))
    if y > INT16_MAX:
        return INT16_MAX, True
    if y < INT16_MIN:
        return INT16_MIN, True
    return y, False


def chain_ops(coef_parts, r, base):
    """The five FMA operations of one chain as (a, b, c, result) tuples."""
    c1, c2, c3, c4, c5 = coef_parts
    ops = []
    h = fp32.fma(c5, r, c4)
    ops.append((c5, r, c4, h))
    for c in (c3, c2, c1):
        nxt = fp32.fma(h, r, c)
        ops.append((h, r, c, nxt))
        h = nxt
    f = fp32.fma(h, MINUS_UNITY, base)
    ops.append((h, MINUS_UNITY, base, f))
    return ops


def hold_index(k_max):
    """Highest entry whose update is evaluated at its own ratio."""
    return min(k_max + 1, LUT_ENTRIES - 1)


def compile_entry(old_word, coef, k, hold=LUT_ENTRIES - 1):
    """New word of entry k, with the update evaluated at r = min(k, hold)/64.

    old_word: list of 8 (i, q) signed 16-bit pairs. coef: list of 40 (re, im) binary32 patterns.
    Returns (new word, saturated count, ops by chain).
    """
    r = entry_ratio(min(k, hold))
    new_word = []
    count = 0
    ops_by_chain = {}
    for b in range(NUM_BRANCHES):
        parts = []
        for comp in range(2):
            chain = 2 * b + comp
            coef_parts = [coef[NUM_ORDERS * b + p][comp] for p in range(NUM_ORDERS)]
            old = old_word[b][comp]
            ops = chain_ops(coef_parts, r, fp32.from_int(old))
            ops_by_chain[chain] = ops
            value, saturated = to_int16(ops[-1][3], old)
            count += int(saturated)
            parts.append(value)
        new_word.append(tuple(parts))
    return new_word, count, ops_by_chain


def compile_slot(old_words, coef, k_max=LUT_ENTRIES - 1, written=LUT_ENTRIES):
    """New slot words (64 x 8 x (i, q)) and the saturation count of the compile.

    Entries above h = min(k_max + 1, 63) take the update of entry h and are not counted. A
    compile that a refused Write stops counts only the entries written before it, 0 to
    written-1.
    """
    hold = hold_index(k_max)
    words = []
    total = 0
    for k in range(LUT_ENTRIES):
        word, count, _ = compile_entry(old_words[k], coef, k, hold)
        words.append(word)
        if k <= hold and k < written:
            total += count
    return words, total


def pack_word(word):
    """256-bit slot word, branch b in bits 32b+31:32b with I low."""
    value = 0
    for b, (i, q) in enumerate(word):
        value |= ((i & 0xFFFF) | ((q & 0xFFFF) << 16)) << (32 * b)
    return value


def unpack_word(value):
    word = []
    for b in range(NUM_BRANCHES):
        part = (value >> (32 * b)) & 0xFFFFFFFF
        i = part & 0xFFFF
        q = part >> 16
        word.append((i - 65536 if i >= 32768 else i, q - 65536 if q >= 32768 else q))
    return word


def preload_slopes(words):
    """Halved slopes S[k] of every branch as the preload forms them, and the unclamped values."""
    slopes = []
    unclamped = []
    for b in range(NUM_BRANCHES):
        for comp in range(2):
            base = [words[k][b][comp] for k in range(LUT_ENTRIES)]
            raw = [(base[k + 1] - base[k] + 1) // 2 for k in range(LUT_ENTRIES - 1)]
            raw.append(raw[-1])
            unclamped.append(raw)
            slopes.append([min(max(s, INT16_MIN), INT16_MAX) for s in raw])
    return slopes, unclamped
