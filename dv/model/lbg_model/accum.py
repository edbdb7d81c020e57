"""Normal-equation accumulator: basis functions, 48-bit saturating sums and the entry numbering."""

from math import isqrt

import numpy as np

NUM_BRANCHES = 8
NUM_ORDERS = 5
NUM_BASIS = NUM_BRANCHES * NUM_ORDERS
NUM_OPERANDS = NUM_BASIS + 1
MATRIX_ENTRIES = NUM_BASIS * (NUM_BASIS + 1) // 2
VECTOR_BASE = MATRIX_ENTRIES
ENERGY_ENTRY = MATRIX_ENTRIES + NUM_BASIS
ENTRIES = ENERGY_ENTRY + 1
INDEX_SPACE = 1024
HISTORY = 8
ACC_WIDTH = 48
ACC_MAX = (1 << (ACC_WIDTH - 1)) - 1
ACC_MIN = -(1 << (ACC_WIDTH - 1))
MAG_MAX = 32767
LUT_INDEX_SHIFT = 9
LUT_INDEX_MAX = 63
POWER_ONE = 32768
FRAME_CLOCKS = 27
DONE_DELAY = 71
CLEAR_CLOCKS = 27


def column(branch, order):
    """Column of basis function (b, p), p = 1..5."""
    return branch * NUM_ORDERS + order - 1


def matrix_entry(r, c):
    """Accumulator entry of matrix element (r, c), r <= c."""
    assert 0 <= r <= c < NUM_BASIS
    return r * NUM_BASIS - r * (r - 1) // 2 + (c - r)


def entry_of_pair(r, c):
    """Entry of the product conj(v_r) * v_c over the 41 operands, r <= c."""
    if c < NUM_BASIS:
        return matrix_entry(r, c)
    if r < NUM_BASIS:
        return VECTOR_BASE + r
    return ENERGY_ENTRY


def _pair_tables():
    rows = np.zeros(ENTRIES, dtype=np.int64)
    cols = np.zeros(ENTRIES, dtype=np.int64)
    for r in range(NUM_OPERANDS):
        for c in range(r, NUM_OPERANDS):
            index = entry_of_pair(r, c)
            rows[index] = r
            cols[index] = c
    return rows, cols


PAIR_ROW, PAIR_COL = _pair_tables()


def magnitude(i, q):
    return min(isqrt(i * i + q * q), MAG_MAX)


def lut_index(i, q):
    """The actuator's LUT index of a sample."""
    return min(magnitude(i, q) >> LUT_INDEX_SHIFT, LUT_INDEX_MAX)


def powers(i, q):
    """P_0..P_4 of one beat."""
    m = magnitude(i, q)
    p = [POWER_ONE, m]
    for _ in range(3):
        p.append((p[-1] * m + 16384) >> 15)
    return p


def sat16(value):
    return min(max(value, -32768), 32767)


def unpack_delays(word):
    """Branch b in bits 3b+2:3b."""
    return [(word >> (3 * b)) & 7 for b in range(NUM_BRANCHES)]


class Accumulator:
    """Sums of one iteration, updated beat by beat in the order the beats are taken."""

    def __init__(self):
        self.clear()

    def clear(self):
        self.acc_re = np.zeros(ENTRIES, dtype=np.int64)
        self.acc_im = np.zeros(ENTRIES, dtype=np.int64)
        self.history = [((0, 0), [0] * NUM_ORDERS) for _ in range(HISTORY)]
        self.clipped = False
        self.overflow = False
        self.sampled = None
        self.samples = 0
        self.k_max = 0

    @property
    def saturated(self):
        return self.clipped or self.overflow

    def shifts(self):
        """Column shifts as accum_solver_shift shows them (zero before the first beat)."""
        if self.sampled is None:
            return [0] * NUM_BASIS
        order_shift = self.sampled[2]
        return [order_shift[c % NUM_ORDERS] for c in range(NUM_BASIS)]

    def operands(self):
        """phi_0..phi_39 of the latest beat and whether a component was clipped."""
        x_delay, mag_delay, order_shift = self.sampled
        phi = []
        clipped = False
        for b in range(NUM_BRANCHES):
            x = self.history[x_delay[b]][0]
            power = self.history[mag_delay[b]][1]
            for p in range(1, NUM_ORDERS + 1):
                parts = []
                for comp in x:
                    v = comp * power[p - 1]
                    y = (v * (1 << order_shift[p - 1]) + 16384) >> 15
                    s = sat16(y)
                    clipped |= s != y
                    parts.append(s)
                phi.append(tuple(parts))
        return phi, clipped

    def beat(self, x, e, hist, x_delay, mag_delay, order_shift):
        """One taken beat. x and e are (i, q); delays and shifts are lists."""
        if self.sampled is None:
            self.sampled = (list(x_delay), list(mag_delay), list(order_shift))
        self.history = [(tuple(x), powers(*x))] + self.history[:-1]
        if hist:
            return
        self.k_max = max(self.k_max, lut_index(*x))
        phi, clipped = self.operands()
        self.clipped |= clipped
        v = phi + [tuple(e)]
        vi = np.array([a[0] for a in v], dtype=np.int64)
        vq = np.array([a[1] for a in v], dtype=np.int64)
        a_i, a_q = vi[PAIR_ROW], vq[PAIR_ROW]
        b_i, b_q = vi[PAIR_COL], vq[PAIR_COL]
        re = a_i * b_i + a_q * b_q
        im = a_i * b_q - a_q * b_i
        for part, prod in ((self.acc_re, re), (self.acc_im, im)):
            total = part + prod
            if np.any(total > ACC_MAX) or np.any(total < ACC_MIN):
                self.overflow = True
            np.clip(total, ACC_MIN, ACC_MAX, out=part)
        self.samples += 1

    def read(self, index):
        """Answer of the read port for an index 0..1023."""
        if index < ENTRIES:
            return int(self.acc_re[index]), int(self.acc_im[index])
        return 0, 0

    def matrix(self):
        """Hermitian matrix R and vector V as complex128 (exact while below 2^53)."""
        r_full = np.zeros((NUM_BASIS, NUM_BASIS), dtype=np.complex128)
        for r in range(NUM_BASIS):
            for c in range(r, NUM_BASIS):
                k = matrix_entry(r, c)
                r_full[r, c] = complex(self.acc_re[k], self.acc_im[k])
                r_full[c, r] = complex(self.acc_re[k], -self.acc_im[k])
        v = self.acc_re[VECTOR_BASE:ENERGY_ENTRY] + 1j * self.acc_im[VECTOR_BASE:ENERGY_ENTRY]
        return r_full, v


def entries_from_system(matrix, vector, energy=0):
    """Accumulator contents (re, im lists of 861 integers) of a Hermitian system."""
    re = [0] * ENTRIES
    im = [0] * ENTRIES
    for r in range(NUM_BASIS):
        for c in range(r, NUM_BASIS):
            k = matrix_entry(r, c)
            value = matrix[r][c]
            re[k] = int(round(value.real))
            im[k] = 0 if r == c else int(round(value.imag))
    for r in range(NUM_BASIS):
        re[VECTOR_BASE + r] = int(round(vector[r].real))
        im[VECTOR_BASE + r] = int(round(vector[r].imag))
    re[ENERGY_ENTRY] = int(energy)
    for value in re + im:
        assert ACC_MIN <= value <= ACC_MAX
    return re, im
