LUT compiler
------------

The LUT compiler (``lbg_lut_compiler``) turns the solver's coefficient update into a new
coefficient slot. For every entry k (0 to 63) it reads word k of the beam's current slot,
subtracts the update polynomial of each branch evaluated at ``r = k/64`` and writes the result
into word k of the TARGET slot that the engine reserved for the iteration. The solver gives 40
complex binary32 coefficients ``c[5*b + p - 1]`` in the units of the accumulator's unscaled basis,
so the new base value of branch b is

.. code-block:: text

   B_new[k] = B_old[k] - 2^14 * sum over p = 1..5 of c[5*b + p - 1] * r^(p-1)

per component, the real parts of the coefficients updating I and the imaginary parts Q. The
polynomial is evaluated by Horner's rule on the shared binary32 FMA, and the compiler keeps the
FMA busy on every clock by interleaving the 16 independent chains of one entry.

The update is only fitted where samples fell. Above the data the polynomial grows without bound,
saturates and bends the slope of the top populated interval, so the compiler holds the update
constant there. With ``h = min(k_max + 1, 63)``, where ``k_max`` is the accumulator's highest
populated index sampled at the start, entry k uses ``r = min(k, h)/64``. Entries above h
therefore keep the old shape shifted by the update of entry h, and the FMA work and the clock
count are the same for every ``k_max``. The clamp to 63 keeps ``k_max`` = 63 from wrapping the
6-bit index to 0.

Before the hold, we looked at which components saturate in the reference model's closed loop
(``dv/model/closed_loop.py``, both builds, two beams, six iterations, seed 1, four captures of
8,064 samples an iteration). ``k_max`` was 30 or 31 on every compile, and up to 37 components
a compile saturated, all of them in entries 43 to 63 of branch 0 (whose base values already sit
near 1.2) and branch 6, so at least 11 entries above ``k_max + 1``. No component at or below
``k_max + 1`` saturated, the largest there being 20,219 in branch 0 and 3,763 in the other
branches, so the saturation came only from the polynomial's growth above the data, which every
compile added again to the entries it had already moved. With the hold, the same runs saturate
no component of any entry.

FMA operations
~~~~~~~~~~~~~~

A chain is one branch b and one component of one entry k. Chain ``j = 2*b + comp`` takes the
real parts (comp 0, I) or the imaginary parts (comp 1, Q) of the coefficients, written
``c_p`` below for ``c[5*b + p - 1]``. With ``r`` the binary32 value of ``k/64`` and ``B`` the
component of ``B_old[k]`` converted to binary32 (both exact), the chain runs five FMA operations,
each ``fma(a, b, c) = a*b + c`` rounded once:

.. list-table::
   :header-rows: 1

   * - Step
     - a
     - b
     - c
     - result
   * - 0
     - ``c_5``
     - ``r``
     - ``c_4``
     - ``h_1``
   * - 1
     - ``h_1``
     - ``r``
     - ``c_3``
     - ``h_2``
   * - 2
     - ``h_2``
     - ``r``
     - ``c_2``
     - ``h_3``
   * - 3
     - ``h_3``
     - ``r``
     - ``c_1``
     - ``h_4``
   * - 4
     - ``h_4``
     - -16384.0 (``0xC6800000``)
     - ``B``
     - ``F``

``F`` is ``B_old - 2^14 * poly(r)`` with one rounding after the last product. Every result is
bit exact to ``f32_mul_add(a, b, c)`` of softfloatpy, so a model reproduces it with the same five
calls in the same operand order.

Conversion to 16 bits
~~~~~~~~~~~~~~~~~~~~~

``F`` becomes the new 16-bit component as follows.

.. list-table::
   :header-rows: 1

   * - F
     - Component written
     - Counted
   * - finite
     - ``clamp(y, -32768, 32767)``, with y the integer nearest to F, ties to even
     - when y is outside -32768 to 32767
   * - +infinity, -infinity
     - 32767, -32768
     - yes
   * - NaN
     - the old component ``B_old[k]``, unchanged
     - yes

So -0, subnormals and values below 0.5 in magnitude give 0, 2.5 gives 2, -32768.5 gives
-32768 and is not counted, and 32767.5 gives 32767 and is counted. This equals
``f32_to_i32(F, round_near_even)`` followed by the clamp, with NaN taken out first. A NaN
keeps the old value, so a corrupt coefficient can never reach the air as a full-scale step.
``compiler_adapt_sat_count`` counts the counted components of entries 0 to h of the compile
(0 to 1,024). Entries above h are converted and written by the same rules but never counted.
An entry's components are added when its Write is answered with ``ok`` = 1, so from the clock
after each such answer the count covers exactly the entries written so far. The count clears at
the start, is complete in the clock of the done pulse and holds its value after it.

Schedule
~~~~~~~~

The FMA work is a sequence of 320 rounds, rounds 5k to 5k+4 being steps 0 to 4 of entry k. A
round issues chains 0 to 15 of its entry on consecutive clocks and lasts
``RoundClocks = max(16, FmaLatency + 2)`` clocks, so each chain's result is back and registered
before the chain's next step reads it. With ``FmaLatency`` up to 14 the FMA takes a request on
every clock of the compile.

The store port carries one request at a time in this order of precedence: the Write of the last
finished entry, then the Read of the next entry. Read(k) may go out once entry k-1 has issued its
step-4 round, because until then its old word is still read by that round, and Write(k) once
the 16 results of entry k are converted. The step-4 round of entry k waits until word k has
arrived and Write(k-1) has gone out. Steps 0 to 3 never wait. The reads, the Horner chains and
the writes of neighbouring entries therefore overlap, and the store round trips (a Read is
answered about 5 clocks after its request and a Write about 3, longer while a preload or a
window access holds the slot RAM) hide behind the 64 clocks of steps 0 to 3 of the next entry.

With a start in clock S and every Read answered before its step-4 round is due, chain j of round
n has its FMA request in clock ``S + 4 + n*RoundClocks + j``. Write(63) goes out in clock
``S + 319*RoundClocks + FmaLatency + 23``, and ``compiler_adapt_done`` pulses in the clock after
its answer. With the Write answered w clocks after its request that is clock
``S + 319*RoundClocks + FmaLatency + 24 + w``. A store that uses the RAM two clocks after the
request and answers a Write in the next clock gives w = 3 and ``FmaLatency`` + 27, which is
5,144 clocks at ``FmaLatency`` = 13, about 10.5 us. In ``lbg_adapt`` the request passes the
store-port arbiter first, which adds 2 clocks (adaptation control section), so w = 5 there and
a compile takes 5,146 clocks when no preload or window access holds the slot RAM. Any other
store delay only stretches the wait of a step-4 round, or the done pulse when it holds up the
answer of Write(63).

Store requests
~~~~~~~~~~~~~~

Requests go out on ``compiler_store_req`` (``lbg_store_req_t``) with ``valid`` for one clock,
and the next one only after ``store_compiler_rsp`` has answered the previous one. A Read of entry
k has op ``StoreOpRead``, the source slot and ``entry`` = k, and a Write has op ``StoreOpWrite``,
the TARGET slot, ``entry`` = k and the new word in ``wdata``, branch b in bits ``32b+31:32b`` (I
low). ``beam`` is zero and ``wdata`` of a Read is zero. Reads go out for entries 0 to 63 in order,
and so do writes.

Errors and abort
~~~~~~~~~~~~~~~~

An answer with ``ok`` = 0 in clock E stops the compile. No FMA or store request is valid from
clock E+1 on, FMA results that arrive from E+1 on are discarded, and once the last FMA result
in flight has returned, ``compiler_adapt_done`` and ``compiler_adapt_error`` pulse together
(at most ``FmaLatency`` + 2 clocks after E). Since writes go out in entry order, the TARGET slot
then holds new words exactly in the entries whose Write was answered with ``ok`` = 1, which are
entries 0 to w-1 for some w, and its old contents everywhere else. The saturation count covers
the same entries 0 to w-1 (those of them at or below h), so it describes what the TARGET slot
holds. Components of entries that were converted but not written are never counted. For
example, a refusal of Write(20) with h = 31 leaves the count of the saturated components of
entries 0 to 19.

``adapt_compiler_abort`` high while busy stops the compile the same way from the next clock on.
The compiler waits for the answer of a store request that is out and for the FMA results in
flight, and then ``compiler_adapt_busy`` falls without a done pulse. What has been written,
and the saturation count, follow the same rule as for an error.

A reset ends a compile at once and drops the answer of a store request that is out. That
request may already have reached the slot RAM, so after a reset the TARGET slot holds new words
in entries 0 to w-1 or 0 to w, where w is the number of Writes that were answered.

A start while busy is ignored. The coefficients on ``solver_compiler_coef`` must stay unchanged
from the start until the compile ends. The chain, both slots and ``accum_compiler_k_max`` are
sampled with the start.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Direction
     - Description
   * - ``clk``, ``rst_n``
     - logic
     - in
     - clock, asynchronous reset (active low)
   * - ``adapt_compiler_start``
     - logic
     - in
     - one clock, starts a compile when idle
   * - ``adapt_compiler_chain``
     - ``lbg_chain_id_t``
     - in
     - chain of the beam, sampled with the start
   * - ``adapt_compiler_source``, ``adapt_compiler_target``
     - ``lbg_slot_id_t``
     - in
     - the beam's current slot and the TARGET slot, sampled with the start
   * - ``adapt_compiler_abort``
     - logic
     - in
     - stops a running compile
   * - ``solver_compiler_coef``
     - ``lbg_cfp32_t [NumBasis]``
     - in
     - coefficients c, element ``5*b + p - 1``
   * - ``accum_compiler_k_max``
     - logic [5:0]
     - in
     - the accumulator's highest populated index, sampled with the start
   * - ``compiler_fma_req``
     - ``lbg_fma_req_t``
     - out
     - FMA request, valid only while busy
   * - ``fma_compiler_rsp``
     - ``lbg_fma_rsp_t``
     - in
     - FMA result, ``FmaLatency`` clocks after its request
   * - ``compiler_store_req``
     - ``lbg_store_req_t``
     - out
     - request to the chain's beam store, one outstanding
   * - ``store_compiler_rsp``
     - ``lbg_store_rsp_t``
     - in
     - answer of the beam store
   * - ``compiler_adapt_chain``
     - ``lbg_chain_id_t``
     - out
     - chain sampled with the start, for routing the store port
   * - ``compiler_adapt_busy``
     - logic
     - out
     - high from the clock after the start until the compile ends
   * - ``compiler_adapt_done``
     - logic
     - out
     - one clock at the end of a compile, also after an error
   * - ``compiler_adapt_error``
     - logic
     - out
     - with done, a store request was answered with ``ok`` = 0
   * - ``compiler_adapt_sat_count``
     - logic [10:0]
     - out
     - components saturated or NaN in the entries written so far

Every output is a flop, and busy is low in the clock of the done pulse. The FMA tag of a
request is ``{1'b0, step, j}``, and the compiler matches each result to its chain by the tag,
so it relies on ``FmaLatency`` only for ``RoundClocks``. It takes every ``fma_compiler_rsp``
that is valid while it is busy as the answer of its own oldest request. The bound checker
``lbg_compiler_chk`` asserts that requests on both ports are valid only while busy, that the
FMA gets at most one request per clock and every result comes back with the tag of its request,
that the store has one request outstanding, that the coefficients hold still, and the entry
order of reads and writes.
