Binary32 fused multiply-add
---------------------------

``lbg_fp32_fma`` computes ``a*b + c`` on IEEE 754 binary32 operands with a single rounding,
round to nearest even, and full subnormal support. The solver and the LUT compiler share one
instance. It takes a new operation on every clock, never stalls, and returns each result after
a fixed number of clocks together with the tag that came with the request.

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Direction
     - Description
   * - ``clk``
     - logic
     - in
     - clock
   * - ``rst_n``
     - logic
     - in
     - asynchronous reset, active low
   * - ``req``
     - ``lbg_fma_req_t``
     - in
     - ``valid``, ``tag`` (``FmaTagWidth`` = 8 bits) and the operands ``a``, ``b``, ``c``
   * - ``rsp``
     - ``lbg_fma_rsp_t``
     - out
     - ``valid``, ``tag`` and ``result``

Timing
~~~~~~

A request with ``req.valid`` high in clock cycle t gives ``rsp.valid`` high in cycle
t + ``FmaLatency``, where ``FmaLatency`` = 13, with the request's tag and result. Each request
gives exactly one response, requests may come in every cycle or with any gaps, and responses
leave in request order. ``rsp.valid`` is low after reset until the first response.
``rsp.tag`` and ``rsp.result`` are meaningful only while ``rsp.valid`` is high.

Results
~~~~~~~

The result is bit exact to ``f32_mul_add(a, b, c)`` of softfloatpy (Berkeley SoftFloat 3 with
its default settings: round to nearest even, tininess after rounding), for every combination
of operand bits. The rules that follow are what that function returns and what the unit
implements.

For finite operands the exact value ``a*b + c`` is rounded once to binary32. Subnormal
operands are used at their value and subnormal results are delivered, never flushed to zero.
An exact result whose magnitude is 2^128 - 2^103 or more rounds to infinity with its sign.
Anything smaller rounds to at most the largest finite value ``0x7F7FFFFF``, so
round to nearest even never returns the largest finite value for an overflow. Tininess
detection only decides the underflow flag, and the unit reports no flags, so it has no
effect on any result.

Zero results follow round to nearest:

.. list-table::
   :header-rows: 1

   * - Case
     - Result
   * - ``a*b`` exactly zero (a or b is ±0) and c is ±0
     - -0 when the product's sign and c's sign are both negative, +0 otherwise
   * - ``a*b`` exactly zero and c nonzero and finite
     - c, unchanged
   * - ``a*b`` nonzero and c is ±0
     - ``a*b`` rounded, whatever the sign of c
   * - exact cancellation, ``a*b = -c`` with both nonzero
     - +0
   * - a nonzero exact result that rounds to zero
     - zero with the sign of the exact result

Infinities and NaNs:

.. list-table::
   :header-rows: 1

   * - Case
     - Result
   * - any operand is a NaN, quiet or signalling, of either sign and any payload
     - ``0x7FC00000``
   * - an infinite operand times a zero operand, whatever c is
     - ``0x7FC00000``
   * - ``a*b`` infinite and c infinite of the opposite sign
     - ``0x7FC00000``
   * - ``a*b`` infinite otherwise
     - infinity with the sign of the product
   * - ``a*b`` finite and c infinite
     - c

So every NaN result is the default NaN ``0x7FC00000``. Operand payloads are never propagated,
and a signalling NaN gives the same result as a quiet one (the invalid exception that IEEE
754 signals for it has no flag at the port). softfloatpy behaves this way for every NaN
operand, which is SoftFloat's RISC-V style propagation rather than the x86 one that would
return ``0xFFC00000`` and keep payloads. The sign of a product is the exclusive OR of the
signs of a and b, also when one of them is zero or infinite.

Examples (hexadecimal bit patterns):

.. list-table::
   :header-rows: 1

   * - a
     - b
     - c
     - result
     - note
   * - ``3F800000``
     - ``3F800000``
     - ``3F800000``
     - ``40000000``
     - 1*1 + 1 = 2
   * - ``3F800000``
     - ``BF800000``
     - ``3F800000``
     - ``00000000``
     - exact cancellation
   * - ``80000000``
     - ``00000000``
     - ``80000000``
     - ``80000000``
     - (-0)*0 + (-0)
   * - ``80000001``
     - ``3E800000``
     - ``00000000``
     - ``80000000``
     - -2^-151 rounds to -0
   * - ``00000003``
     - ``3F000000``
     - ``00000000``
     - ``00000002``
     - 1.5 * 2^-149, tie to even
   * - ``7F7FFFFF``
     - ``3F800000``
     - ``73000000``
     - ``7F800000``
     - max finite + 2^103, a tie, overflows
   * - ``7F7FFFFF``
     - ``3F800000``
     - ``72800000``
     - ``7F7FFFFF``
     - max finite + 2^102
   * - ``7F800000``
     - ``00000000``
     - ``7FC12345``
     - ``7FC00000``
     - invalid, NaN c not returned
   * - ``7F812345``
     - ``3F800000``
     - ``3F800000``
     - ``7FC00000``
     - signalling NaN

Pipeline
~~~~~~~~

The unit normalizes subnormal a and b first, so the 48-bit significand product always has
its leading one in the top two bits. The product is formed from four 12x12 partial products,
and c is aligned against it in a 75-bit window with c at most 50 bits above the product's
least significant bit. A c further above keeps that position, because the product then only
decides the sticky bit. Bits of c below the window are represented by a sticky bit alone. The
sum is formed in three 25-bit chunks that compute both carry-in cases, so an effective
subtraction gives the magnitude in one pass whichever operand is larger. A marker bit at the
position of the smallest normal exponent limits the leading-zero count, so the normalization
shift stops at the subnormal boundary by itself.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - request registered
   * - 2
     - unpack, classify special operands, leading zeros of subnormal a and b, trailing
       zeros of c
   * - 3
     - normalize a and b, product and window exponents, alignment shift, special result
   * - 4
     - four 12x12 partial products, c aligned by multiples of 16 bits
   * - 5
     - middle partial products added, c aligned by 0 to 15 bits and inverted for an
       effective subtraction, sticky bit of c
   * - 6
     - 3:2 carry-save compression of product and aligned c
   * - 7
     - three 25-bit chunks, each with carry-in 0 and 1
   * - 8
     - chunk carries resolved, magnitude and sign selected
   * - 9
     - leading-zero count of each 16-bit group, with the marker
   * - 10
     - first nonzero group chosen, shift by whole groups
   * - 11
     - shift by 0 to 15 bits, round and sticky bits, round-up decision
   * - 12
     - fraction incremented
   * - 13
     - exponent, overflow, special results, response registered

Every multiplier has registered inputs and a registered output, and no addition is wider than
25 bits.

Verification
~~~~~~~~~~~~

The unit testbench (``dv/unit/fma``) compares every result bit for bit with softfloatpy over
vectors from ``dv/unit/fma/gen_fma_vectors.py``, fed one per clock with random gaps and
bursts, with a reset in mid-stream after which the lost requests are sent again. It also
checks each tag and the latency. The directed part is every combination of 42 values in a,
b and c (74,088 triples): both zeros, subnormals at both ends and in the middle, the smallest
normals, values around one, the largest finite values, both infinities, and quiet and
signalling NaNs with several payloads, all in both signs. It covers exact cancellation and
the sign of zero, inf times zero, inf minus inf and NaNs in each operand. The random part
mixes uniform bit patterns, operands of chosen exponents, addends near ``-(a*b)`` so that the
sum cancels deeply, products and addends around the subnormal boundary, short significands
that land on ties, results near overflow, zero products and NaN operands. Test ``unit_fma``
of ``make test`` runs 200,000 random vectors on seed 1 and ``unit_fma_seed2`` 400,000 on
seed 2 with more gaps.
