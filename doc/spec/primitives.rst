Arithmetic primitives
---------------------

Magnitude
~~~~~~~~~

``lbg_magnitude`` returns ``min(isqrt(I^2 + Q^2), 32767)`` for a complex 16-bit sample, where
``isqrt`` is the floor of the real square root. It is fully pipelined, one sample per lane per
clock.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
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
   * - ``advance``
     - 1
     - in
     - pipeline enable
   * - ``in_data``
     - 32 (``lbg_iq_t``)
     - in
     - complex sample, I in bits 15:0
   * - ``out_mag``
     - ``MagWidth`` (15)
     - out
     - magnitude, unsigned

Every pipeline register loads only at a rising edge of ``clk`` at which ``advance`` is high
(an advancing edge). The sample on ``in_data`` at one advancing edge is on ``out_mag`` after
exactly ``MagLatency`` (20) advancing edges, counting the edge that samples it, and stays
there until the next advancing edge. With ``advance`` held high, a sample presented in clock
cycle t therefore gives its magnitude in cycle t + 20. The unit has no valid bit and its
pipeline registers are not reset, so the user carries valid alongside and masks the first
results after reset. Because the root is exact, a testbench compares ``out_mag`` with the
formula for every input, including the full-scale corner ``(-32768, -32768)`` that clamps to
32767.

Reciprocal and reciprocal square root
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``lbg_recip`` returns a floating-point approximation of ``1/sqrt(x)`` (parameter ``Rsqrt`` = 1)
or ``1/x`` (``Rsqrt`` = 0) for a 32-bit unsigned operand x. The result is given as a mantissa
``y`` and a shift ``e`` with

.. code-block:: text

   result = y * 2^-(17 + e)      y in [2^17, 2^18 - 1], that is Q1.17 in [1, 2)

.. list-table::
   :header-rows: 1

   * - Port
     - Width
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
   * - ``advance``
     - 1
     - in
     - pipeline enable
   * - ``operand``
     - 32
     - in
     - x, unsigned
   * - ``mantissa``
     - ``RecipMantWidth`` (18)
     - out
     - y, unsigned
   * - ``shift``
     - ``RecipShiftWidth`` (6)
     - out
     - e, unsigned

Timing follows the magnitude unit. The operand at one advancing edge gives its result after
exactly ``RecipLatency`` (14) advancing edges, counting the edge that samples it. There is no
valid bit and no reset of the pipeline registers.

The unit normalizes the operand by its leading-zero count, reads a seed from a table indexed
by the top bits of the normalized operand, and refines it with one Newton step. The residual of
the seed is small, so we compute it to about 2^-21 and multiply only its low bits back into the
seed. The result is bit exact to the integer algorithm below, which a reference model follows
line by line. Every variable is an unbounded integer, ``>>`` is an arithmetic shift (the floor
of the division) and ``clz(x)`` is the number of leading zeros of x as a 32-bit word.

.. code-block:: text

   if x == 0:
       return (y, e) = (2^18 - 1, 0)

   lz = clz(x)                                  0..31
   if Rsqrt:
       k   = lz - (lz mod 2)                    even shift
       xn  = x << k                             2^30 <= xn < 2^32
       e   = 16 - k / 2
       b   = xn >> 31
       idx = 256*b + ((xn >> (22 + b)) mod 256)
       xt  = xn >> 9                            X = xn / 2^30 = xt / 2^21
       s0  = seed_rsqrt[idx]
       st  = (s0 * s0) >> 9                     s0^2 / 2^32 = st / 2^23
   else:
       k   = lz
       xn  = x << k                             2^31 <= xn < 2^32
       e   = 32 - k
       idx = (xn >> 23) mod 256
       xt  = xn >> 10                           X = xn / 2^31 = xt / 2^21
       s0  = seed_recip[idx]
       st  = s0 << 7                            s0 / 2^16 = st / 2^23

   # product X * st, about 1, in Q.22 from three partial products
   xh = xt >> 5
   xl = xt mod 32
   sh = st >> 5
   sl = st mod 32
   p  = ((xh * sh) >> 12) + ((xh * sl + xl * sh) >> 17)

   # Newton step on the residual
   d  = p - 2^22                                always -2^14 <= d < 2^14
   t  = s0 * d
   if Rsqrt:
       u = (s0 << 6) - (t >> 17)                y1 = u / 2^22
   else:
       u = (s0 << 6) - (t >> 16)

   y = clamp((u + 8) >> 4, 2^17, 2^18 - 1)
   return (y, e)

The seed ``s0`` is the minimax seed of the table interval, rounded to 16 bits, so
``s0 / 2^16`` lies in (0.5, 1). For the reciprocal, entry ``i`` (0 to 255) covers
``X`` in ``[j/2^8, (j+1)/2^8)`` with ``j = 256 + i``. For the reciprocal square root, entry
``idx = 256*b + i`` covers ``X`` in ``[j/2^(8-b), (j+1)/2^(8-b))``, so each octave of X gets
its own 256 entries. With ``isqrt`` the integer floor square root and ``//`` the floor
division, the entries are

.. code-block:: text

   seed_recip[i]         = ((2^26 // (2*j + 1)) + 1) >> 1                     j = 256 + i
   seed_rsqrt[256*b + i] = (isqrt(2^(43 - b) // (2*j + 1)) + 1) >> 1          j = 256 + i

which are ``round(2^16 * 2/(lo + hi))`` and ``round(2^16 * sqrt(2/(lo + hi)))`` for the
interval ends lo and hi. A few values help to check a model: ``seed_recip[0]`` = 65408,
``seed_recip[255]`` = 32800, ``seed_rsqrt[0]`` = 65472 and ``seed_rsqrt[511]`` = 32784.

Some examples of the results:

.. list-table::
   :header-rows: 1

   * - x
     - Rsqrt
     - y
     - e
     - value
   * - 1
     - 1
     - 262143
     - 1
     - 0.9999962
   * - 2
     - 1
     - 185364
     - 1
     - 0.7071075
   * - 1
     - 0
     - 262143
     - 1
     - 0.9999962
   * - 3
     - 0
     - 174762
     - 2
     - 0.3333321
   * - 0
     - either
     - 262143
     - 0
     - 1.9999924

Over every operand from 1 to 2^32 - 1 the relative error of ``y * 2^-(17+e)`` against the
exact value is below 2^-17.5 for both functions, inside the 2^-16 that the CFR gain needs. A
power of two gives ``y = 2^18 - 1`` and a shift one larger than the exact
``2^17 * 2^-(17+e)`` form would, because the clamp keeps y below 2^18. An operand of zero
returns the largest representable value, and the users never send it.
