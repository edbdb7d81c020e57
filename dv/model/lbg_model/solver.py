"""Regularized L D L^H solver on the binary32 FMA, operation for operation as the solver section."""

from dataclasses import dataclass, field

from . import accum, fp32

N = accum.NUM_BASIS
ONE = fp32.ONE
MZ = fp32.NEG_ZERO
PZ = fp32.POS_ZERO
MAG = 0x7FFFFFFF


def neg(x):
    return x ^ fp32.SIGN


def seed_table():
    return [((1 << 20) // (513 + 2 * i) + 1) >> 1 for i in range(256)]


SEED_TABLE = seed_table()


def seed(d):
    exponent = (d >> 23) & 0xFF
    index = (d >> 15) & 0xFF
    return ((253 - exponent) << 23) | ((SEED_TABLE[index] - 512) << 14)


def exponent_all_ones(x):
    return (x >> 23) & 0xFF == 0xFF


def pivot_passes(d, threshold):
    exponent = (d >> 23) & 0xFF
    return (d >> 31) == 0 and 1 <= exponent <= 252 and fp32.lt(threshold, d)


def split(value):
    """hi(v), lo(v) of a 48-bit component."""
    return fp32.split_int(value)


def p2(shift):
    return (127 + shift) << 23


def op_count(refine_steps):
    return 46560 + 6400 + refine_steps * 57840


@dataclass
class SolveConfig:
    regularization: int = PZ
    step_size: int = ONE
    pivot_threshold: int = PZ
    refine_steps: int = 2
    shifts: list = field(default_factory=lambda: [0] * N)


@dataclass
class SolveResult:
    coef: list                 # (re, im) binary32 patterns per column
    pivot_fail: bool
    fail_column: int
    operations: int
    x_steps: list              # (XR, XI) after the first solve and after every refinement step
    trace: list = None
    nonfinite: bool = False    # a final component has exponent 255


class Machine:
    """The solve program, one fma() per FMA operation."""

    def __init__(self, re, im, cfg, trace=False):
        self.cfg = cfg
        self.count = 0
        self.trace = [] if trace else None
        self.entry_hi_re = [0] * accum.ENTRIES
        self.entry_hi_im = [0] * accum.ENTRIES
        self.entry_lo_re = [0] * accum.ENTRIES
        self.entry_lo_im = [0] * accum.ENTRIES
        for e in range(accum.ENTRIES):
            self.entry_hi_re[e], self.entry_lo_re[e] = split(re[e])
            self.entry_hi_im[e], self.entry_lo_im[e] = split(im[e])
        self.dh = [0] * N
        self.dl = [0] * N
        self.lr = {}
        self.li = {}

    def fma(self, a, b, c):
        self.count += 1
        result = fp32.fma(a, b, c)
        if self.trace is not None:
            self.trace.append((a, b, c, result))
        return result

    # Matrix parts A(i, j) = (Ar, Ai, Alr, Ali) and vector parts b(i)
    def parts(self, i, j):
        if i == j:
            return self.dh[i], PZ, self.dl[i], PZ
        if i < j:
            e = accum.matrix_entry(i, j)
            return (self.entry_hi_re[e], self.entry_hi_im[e], self.entry_lo_re[e],
                    self.entry_lo_im[e])
        e = accum.matrix_entry(j, i)
        return (self.entry_hi_re[e], neg(self.entry_hi_im[e]), self.entry_lo_re[e],
                neg(self.entry_lo_im[e]))

    def vector_parts(self, i):
        e = accum.VECTOR_BASE + i
        return self.entry_hi_re[e], self.entry_hi_im[e], self.entry_lo_re[e], self.entry_lo_im[e]

    def regularize(self):
        fma = self.fma
        lam = self.cfg.regularization
        for j in range(N):
            e = accum.matrix_entry(j, j)
            h, l = self.entry_hi_re[e], self.entry_lo_re[e]
            s = fma(h, ONE, lam)
            bb = fma(s, ONE, neg(h))
            aa = fma(s, ONE, neg(bb))
            db = fma(lam, ONE, neg(bb))
            da = fma(h, ONE, neg(aa))
            err = fma(da, ONE, db)
            low = fma(err, ONE, l)
            mx, mn = (low, s) if (low & MAG) > (s & MAG) else (s, low)
            self.dh[j] = fma(mx, ONE, mn)
            z = fma(self.dh[j], ONE, neg(mx))
            self.dl[j] = fma(mn, ONE, neg(z))

    def factor(self):
        """Returns the failing column or -1."""
        fma = self.fma
        wr = [0] * N
        wi = [0] * N
        ur = [0] * N
        ui = [0] * N
        lr, li = self.lr, self.li
        for j in range(N):
            if j == 0:
                for i in range(N):
                    ar, ai, _, _ = self.parts(i, 0)
                    wr[i] = fma(ar, ONE, MZ)
                    wi[i] = fma(ai, ONE, MZ)
            else:
                for k in range(j):
                    ur[k] = fma(wr[k], lr[j, k], MZ)
                    ui[k] = fma(wr[k], li[j, k], MZ)
                for i in range(j, N):
                    w_r, w_i, _, _ = self.parts(i, j)
                    for k in range(j):
                        l_r, l_i = lr[i, k], li[i, k]
                        w_r = fma(neg(l_r), ur[k], w_r)
                        w_i = fma(neg(l_i), ur[k], w_i)
                        w_r = fma(neg(l_i), ui[k], w_r)
                        w_i = fma(l_r, ui[k], w_i)
                    wr[i], wi[i] = w_r, w_i
            d = wr[j]
            if not pivot_passes(d, self.cfg.pivot_threshold):
                return j
            y0 = seed(d)
            e = fma(neg(d), y0, ONE)
            t = fma(e, e, e)
            wi[j] = fma(y0, t, y0)
            for i in range(j + 1, N):
                lr[i, j] = fma(wr[i], wi[j], MZ)
                li[i, j] = fma(wi[i], wi[j], MZ)
        self.d = list(wr)
        self.r = list(wi)
        return -1

    def solve(self, yr, yi):
        fma = self.fma
        lr, li, r = self.lr, self.li, self.r
        for k in range(N - 1):
            for i in range(k + 1, N):
                yr[i] = fma(neg(lr[i, k]), yr[k], yr[i])
                yi[i] = fma(neg(lr[i, k]), yi[k], yi[i])
                yr[i] = fma(li[i, k], yi[k], yr[i])
                yi[i] = fma(neg(li[i, k]), yr[k], yi[i])
        for i in range(N - 1, -1, -1):
            yr[i] = fma(yr[i], r[i], MZ)
            yi[i] = fma(yi[i], r[i], MZ)
        for k in range(N - 1, 0, -1):
            for i in range(k - 1, -1, -1):
                yr[i] = fma(neg(lr[k, i]), yr[k], yr[i])
                yi[i] = fma(neg(lr[k, i]), yi[k], yi[i])
                yr[i] = fma(neg(li[k, i]), yi[k], yr[i])
                yi[i] = fma(li[k, i], yr[k], yi[i])

    def residual(self, xr, xi):
        fma = self.fma
        yr = [0] * N
        yi = [0] * N
        for i in range(N):
            bhr, bhi, blr, bli = self.vector_parts(i)
            s = [fma(bhr, ONE, MZ), fma(bhi, ONE, MZ)]
            c = [fma(blr, ONE, MZ), fma(bli, ONE, MZ)]

            def prod(u, v, m):
                p = fma(u, v, MZ)
                q = fma(u, v, neg(p))
                c[m] = fma(q, ONE, c[m])
                mx, mn = (p, s[m]) if (p & MAG) > (s[m] & MAG) else (s[m], p)
                sn = fma(mx, ONE, mn)
                z = fma(sn, ONE, neg(mx))
                t = fma(mn, ONE, neg(z))
                c[m] = fma(t, ONE, c[m])
                s[m] = sn

            for j in range(N):
                ar, ai, alr, ali = self.parts(i, j)
                x_r, x_i = xr[j], xi[j]
                prod(neg(ar), x_r, 0)
                prod(ai, x_i, 0)
                c[0] = fma(neg(alr), x_r, c[0])
                c[0] = fma(ali, x_i, c[0])
                prod(neg(ar), x_i, 1)
                prod(neg(ai), x_r, 1)
                c[1] = fma(neg(alr), x_i, c[1])
                c[1] = fma(neg(ali), x_r, c[1])
            yr[i] = fma(s[0], ONE, c[0])
            yi[i] = fma(s[1], ONE, c[1])
        return yr, yi

    def run(self):
        fma = self.fma
        cfg = self.cfg
        self.regularize()
        fail = self.factor()
        if fail >= 0:
            return SolveResult([(PZ, PZ)] * N, True, fail, self.count, [], self.trace)
        yr = [0] * N
        yi = [0] * N
        for i in range(N):
            bhr, bhi, _, _ = self.vector_parts(i)
            yr[i] = fma(bhr, ONE, MZ)
            yi[i] = fma(bhi, ONE, MZ)
        self.solve(yr, yi)
        xr = [fma(yr[i], ONE, MZ) for i in range(N)]
        xi = [fma(yi[i], ONE, MZ) for i in range(N)]
        steps = [(list(xr), list(xi))]
        for _ in range(cfg.refine_steps):
            yr, yi = self.residual(xr, xi)
            self.solve(yr, yi)
            for i in range(N):
                xr[i] = fma(yr[i], ONE, xr[i])
                xi[i] = fma(yi[i], ONE, xi[i])
            steps.append((list(xr), list(xi)))
        scale = [fma(cfg.step_size, p2(cfg.shifts[c]), MZ) for c in range(N)]
        coef = [(fma(xr[c], scale[c], MZ), fma(xi[c], scale[c], MZ)) for c in range(N)]
        nonfinite = any(exponent_all_ones(part) for pair in coef for part in pair)
        return SolveResult(coef, False, -1, self.count, steps, self.trace, nonfinite)


def solve(re, im, cfg, trace=False):
    """Solve from accumulator contents (lists of 861 signed 48-bit re and im components)."""
    return Machine(re, im, cfg, trace).run()


def failed_op_count(column):
    """Operations issued by a solve whose pivot fails at the given column."""
    count = 400 + 80  # regularized diagonal and the copy of column 0
    for j in range(1, column + 1):
        count += 2 * j + 4 * j * (N - j)
    for j in range(column):
        count += 3 + 2 * (N - 1 - j)
    return count
