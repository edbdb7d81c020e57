Solver
------

The solver (``lbg_solver``) solves the regularized normal equations ``(A + lambda*I) c' = b``
that the accumulator has built, and hands the column-scaled result to the LUT compiler. It
converts each 48-bit accumulator component exactly into a binary32 high and low part, adds the
regularization to the diagonal by an exact two-sum, factors the matrix as ``L D L^H`` (unit lower
triangular L, real diagonal D, no square roots), and solves by forward and back substitution.
It then runs ``refine_steps`` refinement steps whose residual is computed in double binary32
against the regularized matrix, and finally removes the column scales and applies the step
size. Every floating-point operation runs on the shared binary32 FMA, and the order of the
operations given below fixes every result bit, whatever the FMA latency and whatever the
schedule.

Clock numbers follow the switcher section: "clock c" is the clock period that ends with the
c-th rising edge, and a flop loaded in clock c shows its value from clock c+1.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Direction
     - Description
   * - ``clk``
     - 1
     - in
     - clock
   * - ``rst_n``
     - 1
     - in
     - asynchronous reset, active low
   * - ``adapt_solver_start``
     - 1
     - in
     - one-clock pulse that starts a solve, taken only while the solver is idle
   * - ``adapt_solver_abort``
     - 1
     - in
     - one-clock pulse that ends a running solve without ``done``
   * - ``adapt_solver_cfg``
     - ``lbg_solve_cfg_t``
     - in
     - ``regularization``, ``step_size``, ``pivot_threshold`` and ``refine_steps``, sampled
       in the start clock (the other fields are the accumulator's)
   * - ``accum_solver_shift``
     - ``NumBasis`` x ``ShiftWidth``
     - in
     - column shifts ``s_c``, sampled in the start clock
   * - ``solver_accum_rd_req``
     - ``lbg_accum_rd_req_t``
     - out
     - accumulator read request, at most one per clock
   * - ``accum_solver_rd_rsp``
     - ``lbg_accum_rd_rsp_t``
     - in
     - read data, exactly ``AccumReadLatency`` clocks after its request
   * - ``solver_fma_req``
     - ``lbg_fma_req_t``
     - out
     - FMA issue, valid only while ``solver_adapt_busy`` is high
   * - ``fma_solver_rsp``
     - ``lbg_fma_rsp_t``
     - in
     - FMA result, exactly ``FmaLatency`` clocks after its issue, with the issue's tag
   * - ``solver_adapt_busy``
     - 1
     - out
     - a solve runs
   * - ``solver_adapt_done``
     - 1
     - out
     - one-clock pulse at the end of a solve
   * - ``solver_adapt_pivot_fail``
     - 1
     - out
     - valid with ``done``: a pivot failed and the coefficients must not be used
   * - ``solver_adapt_nonfinite``
     - 1
     - out
     - valid with ``done``: a final coefficient component is an infinity or a NaN
   * - ``solver_compiler_coef``
     - ``lbg_cfp32_t [NumBasis-1:0]``
     - out
     - coefficients ``c``, element ``c`` for column c, held from ``done`` until the next start

A start pulse in clock S while ``busy`` is low begins a solve. The configuration and the shifts
are taken as they stand in clock S, and every coefficient output reads +0 (all bits zero) from
clock S+1 until the done clock of a successful solve. ``busy`` is high from clock S+1. A start
pulse while ``busy`` is high is ignored.

The solve ends with ``done`` high for one clock E. In clock E ``busy`` is already low, every issued
FMA operation has returned, and the coefficients show their final values, which they keep until the
next start. ``pivot_fail`` is high in clock E when a pivot failed. A failed solve stops at the
failing pivot, issues nothing more and leaves every coefficient at +0. Its done clock is not fixed.
``nonfinite`` is high in clock E of a solve without a pivot failure when any of the 80 components
of the final coefficients has the exponent field 255 (an infinity or a NaN), and the coefficients
then show their final values as usual. A huge step size or column scale can overflow a coefficient
that was finite before the last multiply. The flag costs no clock, because each component is
checked as the last instructions of the program write it, and the clock counts below hold with it.
An abort pulse in clock T while ``busy`` is high stops the solve in the same way: nothing issues
from clock T+2 on, ``busy`` falls once the operations already issued have returned, no ``done``
follows, and the coefficients read +0. An abort while idle is ignored. Hard reset clears the
coefficients and returns the solver to idle.

The FMA computes ``a*b + c`` and returns it ``FmaLatency`` clocks after the issue clock. The
solver issues at most one operation per clock, only while ``busy`` is high, and numbers its
issues with the tag, counting modulo 256 from 0 at each start. The design works for any
``FmaLatency`` from 8 to 16. The accumulator must hold its contents from the start clock to
the end of the solve, because the solver reads entries several times and in an order of its
own. The matrix entry (r, c) with r <= c is accumulator entry ``r*NumBasis - r*(r-1)/2 + (c - r)``
and vector entry r is entry ``MatrixEntries + r``, as in the adaptation package.

Number formats and notation
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Below, ``n = NumBasis = 40``, every value is a binary32 bit pattern, and

* ``fma(a, b, c)`` is one FMA operation, SoftFloat's ``f32_mulAdd(a, b, c)``
  (``softfloatpy.f32_mul_add``) with round to nearest even,
* ``-x`` flips bit 31 of x and nothing else, for every x including zeros and NaNs,
* ``ONE = 0x3F800000`` (1.0), ``MZ = 0x80000000`` (-0.0) and ``PZ = 0x00000000`` (+0.0),
* ``mag(x)`` is bits 30:0 of x read as an unsigned integer.

A product is written ``fma(a, b, MZ)``, which equals ``f32_mul(a, b)`` bit for bit, and a sum
``fma(a, ONE, c)``.

**Conversion.** Each 48-bit two's complement component v of an accumulator entry becomes a
high part ``hi(v)`` and a low part ``lo(v)``:

* ``hi(v)`` is v rounded to 24 significant bits, to nearest with ties to even, which is the
  binary32 conversion of v (``i64_to_f32`` under round to nearest even),
* ``lo(v)`` is the integer ``v - hi(v)``, whose magnitude is at most 2^23, as a binary32
  (exact),
* a zero gives +0 for either part.

This conversion is integer logic and uses no FMA operation. Some examples:

.. list-table::
   :header-rows: 1

   * - v
     - hi(v)
     - lo(v)
   * - 1
     - ``0x3F800000``
     - ``0x00000000``
   * - 2^24 + 1
     - ``0x4B800000``
     - ``0x3F800000``
   * - 2^25 + 3
     - ``0x4C000001``
     - ``0xBF800000``
   * - 2^47 - 1
     - ``0x57000000``
     - ``0xBF800000``
   * - -2^47
     - ``0xD7000000``
     - ``0x00000000``
   * - ``0x0123456789AB``
     - ``0x5391A2B4``
     - ``0xC6ECAA00``

**Matrix parts.** For the accumulator entry e = (r, c), r <= c, write ``hr, hi_, lr, li`` for
``hi(re), hi(im), lo(re), lo(im)`` of entry e. The matrix element at row i and column j,
``A(i, j)``, is given by four parts ``(Ar, Ai, Alr, Ali)``:

* i < j: the parts of entry (i, j), ``(hr, hi_, lr, li)``,
* i > j: the conjugate of entry (j, i), ``(hr, -hi_, lr, -li)``,
* i = j: ``(DH[i], PZ, DL[i], PZ)`` from the regularized diagonal below. The imaginary part of
  a diagonal accumulator entry is never read.

The vector element ``b(i)`` has the parts ``(bhr, bhi, blr, bli)`` of entry
``MatrixEntries + i``, in the same order.

**Reciprocal seed.** For a positive normal d with biased exponent E and fraction bits 22:0,
the seed ``seed(d)`` is a binary32 with sign 0, biased exponent ``253 - E`` and fraction
``(T[i] - 512) << 14``, where i is bits 22:15 of d and

.. code-block:: text

   T[i] = (2^20 // (513 + 2*i) + 1) >> 1          i = 0..255, // is floor division

``T[i]`` is ``2^19 / (513 + 2i)`` rounded half up, 1024 times the reciprocal of the middle of
the interval that i selects, so ``T[0]`` = 1022, ``T[1]`` = 1018 and ``T[255]`` = 513. The table
lives in ``lbg_solver_seed_pkg`` and is written by its generator ``gen_solver_seed.py``. A
pivot that passes the check below always has E in 1..252, so the seed is a normal number.

**Pivot check.** A pivot d passes when bit 31 of d is 0, its biased exponent lies in 1..252
(2^-126 <= d < 2^126) and ``f32_lt(pivot_threshold, d)`` holds (a NaN threshold fails every
pivot). Any other d fails, including zeros, negative values, NaNs and infinities.

Operation order
~~~~~~~~~~~~~~~

The solve is the program below, in which every ``fma`` is exactly one FMA operation and no
other operation is issued. Loops run in the order written. Each statement names the value it
defines, and a value is overwritten only where the program assigns it again. ``lam`` is
``regularization``, ``thr`` is ``pivot_threshold``, ``step`` is ``step_size`` and ``s[c]`` is
the shift of column c. The hardware interleaves the statements of different rows and lanes
freely, but every operation takes exactly the operands written here.

.. code-block:: python

   # Regularized diagonal: two-sum of hi and lam, the low part folded in,
   # then a fast two-sum with the larger magnitude first
   for j in 0..n-1:
       h, l = hi(re of entry (j, j)), lo(re of entry (j, j))
       s   = fma(h, ONE, lam)
       bb  = fma(s, ONE, -h)
       aa  = fma(s, ONE, -bb)
       db  = fma(lam, ONE, -bb)
       da  = fma(h, ONE, -aa)
       err = fma(da, ONE, db)
       low = fma(err, ONE, l)
       mx, mn = (low, s) if mag(low) > mag(s) else (s, low)
       DH[j] = fma(mx, ONE, mn)
       z     = fma(DH[j], ONE, -mx)
       DL[j] = fma(mn, ONE, -z)

   # Factor A + lam*I = L * diag(WR) * L^H, column by column (left-looking).
   # WR[j] and WI[j] keep d_j and its reciprocal r_j once column j is done.
   for j in 0..n-1:
       if j == 0:
           for i in 0..n-1:
               WR[i] = fma(Ar(i, 0), ONE, MZ)
               WI[i] = fma(Ai(i, 0), ONE, MZ)
       else:
           for k in 0..j-1:                           # u = d_k * L(j, k)
               UR[k] = fma(WR[k], Lr(j, k), MZ)
               UI[k] = fma(WR[k], Li(j, k), MZ)
           for i in j..n-1:
               wr, wi = Ar(i, j), Ai(i, j)
               for k in 0..j-1:                       # W(i, j) -= L(i, k) * conj(u_k)
                   wr = fma(-Lr(i, k), UR[k], wr)
                   wi = fma(-Li(i, k), UR[k], wi)
                   wr = fma(-Li(i, k), UI[k], wr)
                   wi = fma( Lr(i, k), UI[k], wi)
               WR[i], WI[i] = wr, wi
       d = WR[j]
       if not pivot_passes(d, thr):
           stop with pivot_fail
       y0 = seed(d)
       e  = fma(-d, y0, ONE)
       t  = fma(e, e, e)
       WI[j] = fma(y0, t, y0)                          # r_j, replaces the unused WI[j]
       for i in j+1..n-1:
           L(i, j) = (fma(WR[i], WI[j], MZ), fma(WI[i], WI[j], MZ))

   # Solve (L D L^H) y = v in place on (YR, YI)
   def solve(YR, YI):
       for k in 0..n-2:                                # forward, L unit lower
           for i in k+1..n-1:
               YR[i] = fma(-Lr(i, k), YR[k], YR[i])
               YI[i] = fma(-Lr(i, k), YI[k], YI[i])
               YR[i] = fma( Li(i, k), YI[k], YR[i])
               YI[i] = fma(-Li(i, k), YR[k], YI[i])
       for i in n-1 down to 0:                         # divide by d_i
           YR[i] = fma(YR[i], WI[i], MZ)
           YI[i] = fma(YI[i], WI[i], MZ)
       for k in n-1 down to 1:                         # back, L^H
           for i in k-1 down to 0:
               YR[i] = fma(-Lr(k, i), YR[k], YR[i])
               YI[i] = fma(-Lr(k, i), YI[k], YI[i])
               YR[i] = fma(-Li(k, i), YI[k], YR[i])
               YI[i] = fma( Li(k, i), YR[k], YI[i])

   for i in 0..n-1:
       YR[i] = fma(bhr(i), ONE, MZ)
       YI[i] = fma(bhi(i), ONE, MZ)
   solve(YR, YI)
   for i in 0..n-1:
       XR[i] = fma(YR[i], ONE, MZ)
       XI[i] = fma(YI[i], ONE, MZ)

   # Refinement: r = b - (A + lam*I) x in double binary32, then x += solve(r)
   repeat refine_steps times:
       for i in 0..n-1:
           S = [fma(bhr(i), ONE, MZ), fma(bhi(i), ONE, MZ)]    # high sums, re and im
           C = [fma(blr(i), ONE, MZ), fma(bli(i), ONE, MZ)]    # low sums, re and im
           for j in 0..n-1:
               ar, ai, alr, ali = A(i, j)
               xr, xi = XR[j], XI[j]
               prod(-ar, xr, 0);  prod( ai, xi, 0)
               C[0] = fma(-alr, xr, C[0])
               C[0] = fma( ali, xi, C[0])
               prod(-ar, xi, 1);  prod(-ai, xr, 1)
               C[1] = fma(-alr, xi, C[1])
               C[1] = fma(-ali, xr, C[1])
           YR[i] = fma(S[0], ONE, C[0])
           YI[i] = fma(S[1], ONE, C[1])
       solve(YR, YI)
       for i in 0..n-1:
           XR[i] = fma(YR[i], ONE, XR[i])
           XI[i] = fma(YI[i], ONE, XI[i])

   # Error-free product u*v added to (S[m], C[m])
   def prod(u, v, m):
       p  = fma(u, v, MZ)
       q  = fma(u, v, -p)                              # product error, exact
       C[m] = fma(q, ONE, C[m])
       mx, mn = (p, S[m]) if mag(p) > mag(S[m]) else (S[m], p)
       sn = fma(mx, ONE, mn)
       z  = fma(sn, ONE, -mx)
       t  = fma(mn, ONE, -z)                           # sum error, exact
       C[m] = fma(t, ONE, C[m])
       S[m] = sn

   # Column scales and step size
   for c in 0..n-1:
       K[c] = fma(step, P2(s[c]), MZ)                  # P2(s) = (127 + s) << 23 = 2^s
   for c in 0..n-1:
       coef[c].re = fma(XR[c], K[c], MZ)
       coef[c].im = fma(XI[c], K[c], MZ)

Here ``(Lr(i, k), Li(i, k))`` is the factor element written for row i of column k. Note that
the residual adds the whole Hermitian matrix, the upper triangle as stored and the lower one
conjugated, and that the diagonal enters with both ``DH`` and ``DL``. A residual against the
unregularized matrix, or with the diagonal rounded to binary32, stalls between -9 and -59 dB
(DR-10 of the design review). The factor itself starts from the high parts only, because the
binary32 factor cannot hold more.

The program issues exactly 168,640 operations for ``refine_steps`` = 2:

.. list-table::
   :header-rows: 1

   * - Step
     - Operations
   * - regularized diagonal
     - 400
   * - factor (copy 80, u 1,560, updates 42,640, reciprocals 120, scaling 1,560)
     - 45,960
   * - right-hand side copy
     - 80
   * - one solve with its update of x
     - 6,400
   * - one residual
     - 51,440
   * - column scales and step size
     - 120

A solve with ``refine_steps`` = R therefore issues ``46,560 + 6,400 + R * 57,840`` operations.
A failed pivot at column j stops before the reciprocal of column j.

Reciprocal and examples
~~~~~~~~~~~~~~~~~~~~~~~

The reciprocal ``y0 * (1 + e + e^2)`` with ``e = 1 - d*y0`` has a relative error of ``e^3``
before rounding, and the seed keeps ``|e|`` below 2^-8.7, so ``r_j`` lies within about one
unit in the last place of ``1/d_j``. Some results:

.. list-table::
   :header-rows: 1

   * - d
     - seed(d)
     - e
     - t
     - r
   * - ``0x3F800000`` (1.0)
     - ``0x3F7F8000``
     - ``0x3B000000``
     - ``0x3B004000``
     - ``0x3F800000``
   * - ``0x40400000`` (3.0)
     - ``0x3EAA8000``
     - ``0x3A800000``
     - ``0x3A802000``
     - ``0x3EAAAAAB``
   * - ``0x4996B438`` (1234567.0)
     - ``0x35594000``
     - ``0x3A5C7BD0``
     - ``0x3A5CAB49``
     - ``0x35596ED1``

Schedule
~~~~~~~~

The solver is a small vector machine in front of the FMA. Its registers are 13 vectors of 40
binary32 lanes, one lane per matrix row, and the factor L sits in a single-port RAM of
780 words of 64 bits (``lbg_ram_1rw``, real part in bits 31:0), row by row, element (i, k) at
word ``i*(i-1)/2 + k``. D and its reciprocal stay in the lanes of two vectors, so the RAM holds
L only. A sequencer walks the program above one vector instruction at a time, an instruction
being one statement of the program over all the rows it covers, and emits one operation per
clock. The operands that come from the accumulator or the RAM are read while the operation
travels down a fixed delay line, and the accumulator values are converted on the way. The
operation then waits in a queue until a scoreboard with one pending bit per lane says that its
register operands have been written, and issues.

The vector registers sit in a RAM with two read ports and one write port (``lbg_ram_2r1w``),
made of two ``lbg_ram_1r1w`` copies that every write updates, so each copy serves one of the
two register reads of an operation. Each word holds one lane, because the register-file macros
have no write mask, and lane l of vector v is word ``16*l + v`` (640 words of 32 bits, of which
520 are used). The regularized diagonal (``DH`` and ``DL``) is also kept in flops, because the
fetch stage reads it by lane for the diagonal matrix elements. Issue takes three clocks:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - the queue head leaves when neither its register operands nor its destination lane have
       a result pending, and sends its two register reads to the RAM
   * - 2
     - the read data are registered
   * - 3
     - the three FMA operands are formed, the pivot is checked and the FMA request is
       registered

A lane becomes pending as its operation leaves stage 2 (stage 1 compares the lane with the
operation in stage 2 directly). The result returns in clock W, is written into both copies in
clock W and clears the pending bit in the same clock. An operation that reads it therefore
leaves the queue in clock W+1 at the earliest and sends its FMA request in clock W+4, so two
dependent operations issue at least ``FmaLatency + 4`` clocks apart. A read and a write of one
word never meet in a clock, so the behaviour of the macros for that case never matters. The
flag that a Max/Min operation (the fast two-sums of the program) leaves for its lane is written
in stage 3 and read in stage 1 by the next two statements of that lane. Both of them also read
the result of the Max/Min operation, directly or through each other, so they reach stage 1 only
after that result has been written.

Because a vector instruction spans up to 40 rows, an operation usually finds its operands
written long ago, so the FMA issues on nearly every clock, whatever its latency. The program
fixes the order of every sum, so the schedule changes only the clock count, never a result.
Within the factor the sequencer emits the statements of neighbouring columns in an order of
its own to keep the queue full. The u products of column j+1 (except the last) follow the
three reciprocal operations of column j in chunks, and the terms of column j+1 (except the
last) follow the scaling of column j. The RAM serves one read or one store a clock, so a read
gives way to a store that falls in the same clock, and the last term of column j+1, which
reads the column that the scaling has just stored, waits until every store has been written.

The clock count depends on ``FmaLatency`` and ``refine_steps`` only, never on the data, except that
a failed pivot ends the solve early. With the FMA of this block (``FmaLatency`` = 13) a solve
without a pivot failure takes

.. code-block:: text

   done - start = 59,533 + 58,126 * refine_steps        clocks

from the start clock to the done clock, every refinement step repeating the same schedule, so
``refine_steps`` = 2 takes 175,785 clocks. The solver unit test (``make unit-solver`` and its run
script) checks the count on its solves of 0, 1, 2 and 3 steps. A solve of 2 steps issues 168,640
operations, so the FMA is busy in 95.9% of the clocks. The unit test runs the block's own FMA
only, so the other latencies that the design allows are not covered by a test. Most of the idle
clocks fall in the last columns of the factor, where fewer than eight rows remain and the two
sums of each row wait on the FMA latency, and at the reciprocal of each column.

Every solve has operations that read a result in the first clock the scoreboard allows, through
port X (99 of them with 2 steps), through port Y (5,729) and as their destination (5,670), and
the unit test checks that each of these counts is above zero in every solve that ends. No
register read through a Max/Min flag comes that early in the program, because the values it
selects were written a whole vector before. The unit test therefore also drives
``lbg_solver_issue`` alone with random programs of dependent operations, in which reads through
X, Y, a Max/Min flag on either port and the destination all follow their write by one clock,
and compares every operand and result with SoftFloat, one program ending in a flush with
results in flight.