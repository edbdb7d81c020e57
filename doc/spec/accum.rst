Normal-equation accumulator
---------------------------

The normal-equation accumulator (``lbg_neq_accum``) turns the processed samples of the captures
of one iteration into the normal equations of the least-squares fit that the solver solves. For
every sample n it forms the 40 basis functions of the GMP actuator, one per branch b (0 to 7) and
order p (1 to 5), and adds the products of every pair into the upper triangle of a 40x40
Hermitian matrix, and the products with the main-lobe error e into a 40-entry vector:

.. code-block:: text

   R[r][c] = sum over n of conj(phi_r(n)) * phi_c(n)      0 <= r <= c <= 39
   V[r]    = sum over n of conj(phi_r(n)) * e(n)          0 <= r <= 39

Column ``c = 5*b + p - 1`` is the basis function of branch b and order p. The sums run over
every sample of every capture since the last clear, so an iteration of 1 to 4 captures of one
beam opens with a clear and then streams its captures one after the other. That is 861 complex
products a sample (820 of the matrix's upper triangle, 40 of the vector and the error energy),
which 32 complex multiply-accumulate units (MACs) compute in 27 clocks, so the
accumulator takes one sample every 27 clocks.

Input beats and history
~~~~~~~~~~~~~~~~~~~~~~~

Beats arrive on ``adapt_accum_xe`` (``lbg_xe_beat_t``) and are taken in a clock in which
``valid`` and ``accum_adapt_xe_ready`` are both high. A beat with ``hist`` set only enters the
history. A beat with ``hist`` clear is a sample: it enters the history and its products are
accumulated with its own ``e``. A capture sends seven history beats (x of reference samples 25
to 31) and then its processed samples (x of reference sample 32 + i with e of processed sample
i), ``last`` marking the final sample.

The history holds x and the magnitude powers of the eight latest beats, so x(n - k) for k = 0 to
7 is the beat taken k beats before sample n, whatever its kind. A clear and a reset set the
whole history to zero. The seven history beats of a capture refill it completely, so the
previous capture's samples never reach a product.

Basis functions
~~~~~~~~~~~~~~~

The basis functions are computed exactly in integers. Every beat's magnitude and its powers are

.. code-block:: text

   m    = min(isqrt(x.i^2 + x.q^2), 32767)          isqrt is the floor of the real root
   P_0  = 32768
   P_1  = m
   P_k  = floor((P_(k-1) * m + 16384) / 32768)      k = 2, 3, 4 in this order

so ``P_k / 2^15`` approximates ``(m / 2^15)^k`` and every P_k with k of 1 or more is 0 to
32767. With d_b and e_b the branch delays, s_p the shift of order p (see below) and per
component (I and Q separately),

.. code-block:: text

   v              = x(n - d_b) * P_(p-1)(n - e_b)
   phi_(b,p)(n)   = sat16(floor((v * 2^(s_p) + 16384) / 32768))
   sat16(y)       = clamp(y, -32768, 32767)

where ``P_(p-1)(n - e_b)`` is the power of the beat taken e_b beats before n. For p = 1 this is
``sat16(x(n - d_b) * 2^(s_1))``. In real terms, phi is ``2^(s_p) * x(n - d_b) * (m(n - e_b) /
2^15)^(p-1)`` with x as a 16-bit integer sample, rounded to the nearest integer (halves upward)
and saturated. A sample with any component clipped by ``sat16`` sets the sticky flag
``accum_adapt_clipped``. History beats produce no basis values and set no flag.

The delays d_b and e_b (0 to 7) come from ``adapt_accum_x_delay`` and ``adapt_accum_mag_delay``,
branch b in bits ``3b+2:3b``, in the format of the actuator's ``GMP_X_DELAY`` and
``GMP_MAG_DELAY``. The engine drives them with the active values of the capture's chain.

Populated range
~~~~~~~~~~~~~~~

The accumulator keeps ``k_max``, the highest LUT index that the samples it has accumulated since
the last clear reach. The LUT index of a sample is the actuator's, the top six bits of its
magnitude m (``min(m >> 9, 63)``), and it is taken for every beat with ``hist`` clear, so
``k_max`` covers exactly the samples whose products are in the sums. A clear and reset set it to
0. It is a flop on ``accum_compiler_k_max`` and in ``ACCUM_STATUS``, and the LUT compiler holds
its update constant above it.

The magnitude is the one the actuator indexes its LUTs with. Both come from ``lbg_magnitude`` on
the same x, because the capture records the actuator's input, so a sample of magnitude 18,000
has index 35 in the actuator and here. A branch with a magnitude delay e_b looks up
``m(n - e_b)``, which for the first e_b samples of a capture is the magnitude of a history beat.
Those beats are left out of ``k_max``, so in each capture up to seven magnitudes that enter the
sums through the delayed powers can lie above it.

``k_max`` includes a sample taken in clock a from clock a+23 on. A clear in clock c sets it to 0
from clock c+1, and a sample taken in clock a with a clear in clocks a to a+22 never reaches it.

Column scale
~~~~~~~~~~~~

Each column carries a power-of-two scale 2^s, with s from 0 to 15, so that the small
higher-order terms keep their precision through the rounding to 16 bits. Every branch uses the
same shift for a given order, ``s_p = order_shift[p-1]`` of ``adapt_accum_cfg``
(``lbg_solve_cfg_t``), and ``accum_solver_shift[c]`` gives the shift of column c to the solver,
which removes it. The shifts must not change inside an iteration, so the accumulator samples
``order_shift``, d_b and e_b in the clock in which it takes the first beat after a clear or a
reset, and uses those values until the next clear. ``accum_solver_shift`` shows the sampled
values from the following clock on.

Firmware picks the shifts from the signal level. For a signal whose magnitude peaks at M, the
shifts ``s_p = floor(p * log2(32767 / M))`` bring the largest basis value of every order close
to full scale. A signal that peaks at half of full scale (M = 16384) takes 0, 1, 2, 3 and 4 for
orders 1 to 5. The rounding of the powers can still push a peak a few LSBs over full scale, so
when ``accum_adapt_clipped`` is set the next iteration takes one step less for the top orders.

``auto_shift`` is reserved and the accumulator ignores it. An automatic choice would need the
peak of the captures before their first sample, and the accumulator sees each sample only once,
so the shifts stay programmed.

Products and accumulators
~~~~~~~~~~~~~~~~~~~~~~~~~

Write ``v_q`` for the 41 operands of a sample: ``v_q = phi_q`` for q = 0 to 39 and ``v_40 = e``.
Every accumulated product is ``conj(v_r) * v_c`` with r <= c, computed exactly:

.. code-block:: text

   re = a.i * b.i + a.q * b.q
   im = a.i * b.q - a.q * b.i            a = v_r, b = v_c

Each accumulator entry has a 48-bit signed real and imaginary part, and each part adds its
product with saturation, ``acc = clamp(acc + re, -2^47, 2^47 - 1)`` and the same for im. A
product's magnitude is at most 2^31, so 4 captures of 8,064 samples (32,256 products) cannot
saturate an entry, and a longer run saturates instead of wrapping. Any saturating add sets the
sticky flag ``accum_adapt_overflow``. ``accum_solver_saturated`` is the OR of
``accum_adapt_clipped`` and ``accum_adapt_overflow``. The imaginary part of a diagonal entry is
always zero.

The entries follow the numbering of the package: matrix entry (r, c) is entry
``r*40 - r*(r-1)/2 + (c - r)`` and vector entry r is entry ``820 + r``. The product
``conj(e) * e`` falls into the schedule as well and is kept as entry 860, the sum of ``|e|^2``.

MAC schedule
~~~~~~~~~~~~

The 41 operands of a sample sit in a ring of 41 operand registers. The ring is loaded once per
sample and rotates by one position every clock of the sample's 27-clock frame, so in slot t
(0 to 26) of the frame register q holds ``v_((q + t) mod 41)``. Every MAC reads two fixed ring
positions, one of them chosen from two taps, so no operand passes through a crossbar.

The schedule walks the pairs ``(i, (i + d) mod 41)`` for the distances d = 0 to 20 and i = 0 to 40,
which visits every unordered pair of the 41 operands exactly once (861 pairs). Global slot
``g = 27*m + t`` of MAC m (0 to 31) in slot t takes distance ``d = floor(g / 41)`` and
``i = g mod 41``, for g = 0 to 860:

.. code-block:: text

   j = (i + d) mod 41
   if i + d <= 40:  product conj(v_i) * v_j   into entry (r, c) = (i, j)
   else:            product conj(v_j) * v_i   into entry (r, c) = (j, i)

The second case is a swap of the two operands at the MAC input. A MAC therefore reads ``v_i``
from ring position ``(27*m) mod 41`` and ``v_j`` from ``(27*m + d) mod 41``. The distance
steps up by one at most once inside a MAC's 27 slots, which moves its second tap by one
position. MAC 31 has 24 slots (g = 837 to 860) and idles in slots 24 to 26, and entry 860 comes
from MAC 1 in slot 13. The table lists the taps, the slot from which the second tap is used
and the slots in which the operands are swapped.

.. list-table::
   :header-rows: 1

   * - MAC
     - first tap
     - second tap
     - second tap from slot
     - swapped slots
   * - 0
     - 0
     - 0
     -
     -
   * - 1
     - 27
     - 27, 28
     - 14
     -
   * - 2
     - 13
     - 14
     -
     -
   * - 3
     - 40
     - 0, 1
     - 1
     - 0
   * - 4
     - 26
     - 28, 29
     - 15
     - 13 to 14
   * - 5
     - 12
     - 15
     -
     - 26
   * - 6
     - 39
     - 1, 2
     - 2
     - 0 to 1
   * - 7
     - 25
     - 29, 30
     - 16
     - 12 to 15
   * - 8
     - 11
     - 16
     -
     - 25 to 26
   * - 9
     - 38
     - 2, 3
     - 3
     - 0 to 2
   * - 10
     - 24
     - 30, 31
     - 17
     - 11 to 16
   * - 11
     - 10
     - 17
     -
     - 24 to 26
   * - 12
     - 37
     - 3, 4
     - 4
     - 0 to 3
   * - 13
     - 23
     - 31, 32
     - 18
     - 10 to 17
   * - 14
     - 9
     - 18
     -
     - 23 to 26
   * - 15
     - 36
     - 4, 5
     - 5
     - 0 to 4
   * - 16
     - 22
     - 32, 33
     - 19
     - 9 to 18
   * - 17
     - 8
     - 19
     -
     - 22 to 26
   * - 18
     - 35
     - 5, 6
     - 6
     - 0 to 5
   * - 19
     - 21
     - 33, 34
     - 20
     - 8 to 19
   * - 20
     - 7
     - 20
     -
     - 21 to 26
   * - 21
     - 34
     - 6, 7
     - 7
     - 0 to 6
   * - 22
     - 20
     - 34, 35
     - 21
     - 7 to 20
   * - 23
     - 6
     - 21
     -
     - 20 to 26
   * - 24
     - 33
     - 7, 8
     - 8
     - 0 to 7
   * - 25
     - 19
     - 35, 36
     - 22
     - 6 to 21
   * - 26
     - 5
     - 22
     -
     - 19 to 26
   * - 27
     - 32
     - 8, 9
     - 9
     - 0 to 8
   * - 28
     - 18
     - 36, 37
     - 23
     - 5 to 22
   * - 29
     - 4
     - 23
     -
     - 18 to 26
   * - 30
     - 31
     - 9, 10
     - 10
     - 0 to 9
   * - 31
     - 17
     - 37
     -
     - 4 to 23

For example, MAC 3 in slot 0 has g = 81, so d = 1 and i = 40. Its taps hold ``v_40 = e`` and
``v_0``, and since i + d = 41 the operands are swapped to give ``conj(phi_0) * e``, vector entry
820. Each MAC owns a bank of one accumulator entry per slot (a 27-word by 96-bit
``lbg_ram_1r1w``, 24 words for MAC 31), and slot t always updates word t of its bank.

Pipeline and timing
~~~~~~~~~~~~~~~~~~~

Clock numbers follow the switcher section, so a flop loaded in clock c shows its value from
clock c+1. For a beat taken in clock a:

.. list-table::
   :header-rows: 1

   * - Clock
     - Step
   * - a
     - beat taken, its magnitude starts in ``lbg_magnitude``
   * - a+21 to a+27
     - m, then P_2, P_3 and P_4 on one multiplier
   * - a+23
     - ``accum_compiler_k_max`` includes the LUT index of a sample
   * - a+28
     - the beat enters the history
   * - a+29 to a+38
     - per branch, x(n - d_b) and the powers of n - e_b are selected, and the five orders are
       multiplied, rounded and saturated one after the other
   * - a+39
     - a sample's 41 operands are loaded into the ring
   * - a+40+t
     - frame slot t (0 to 26), the ring shows ``v_((q + t) mod 41)``
   * - a+43+t
     - the products of slot t are added to word t of every bank
   * - a+71
     - ``accum_adapt_done`` pulses for a sample with ``last`` set, and every sum and flag includes
       the beat

``accum_adapt_xe_ready`` is low in the 26 clocks after a taken beat, so beats are taken at
least 27 clocks apart and the frames of consecutive samples follow each other without overlap.
With ``valid`` held high a capture of N samples and seven history beats takes
``27*(N + 7)`` clocks up to its last beat, plus 71 clocks to the done pulse. A beat must stay on
the port with ``valid`` high, unchanged, until it is taken or a clear drops it.

``accum_adapt_idle`` is high when no beat is in flight and no clear runs. It is low from the
clock after a beat is taken up to and including its clock a+70, and high again from a+71.

Clear and reset
~~~~~~~~~~~~~~~

``adapt_accum_clear`` high in clock c drops every beat in flight (including a beat taken in
clock c), clears the flags and the history (both read zero from c+1) and writes zero into every
accumulator entry in clocks c+1 to c+27. Ready and idle are low in clocks c+1 to c+27 and high
from c+28 when no further clear comes. A clear during the sweep starts it again. The next beat
taken samples the delays and shifts again. Reset starts the same sweep in the first 27
clocks after its release, so every entry reads zero once ``accum_adapt_idle`` first rises.

Read port
~~~~~~~~~

The solver reads entries through ``solver_accum_rd`` (``lbg_accum_rd_req_t``). A request with
``valid`` in clock A is answered on ``accum_solver_rd`` (``lbg_accum_rd_rsp_t``) in clock
A + ``AccumReadLatency`` (3), with ``valid`` and the real and imaginary parts of entry ``index``.
Requests may come in every clock. Indices 0 to 860 return their entries, index 860 returning the
sum of ``|e|^2`` with a zero imaginary part, and indices 861 to 1023 return zero.

Reads are allowed only in clocks in which ``accum_adapt_idle`` is high. A request in another
clock is still answered at the same latency, but its data are undefined, because the read
shares each bank's read port with the MACs. The bound checker reports such a request as an
error. A read in the clock of a clear returns the entry before the clear.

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
   * - ``adapt_accum_clear``
     - logic
     - in
     - empties the accumulator, opens an iteration
   * - ``adapt_accum_xe``
     - ``lbg_xe_beat_t``
     - in
     - input beat with its ``valid``
   * - ``accum_adapt_xe_ready``
     - logic
     - out
     - beat taken when high with ``valid``
   * - ``adapt_accum_x_delay``, ``adapt_accum_mag_delay``
     - logic [7:0][2:0] each
     - in
     - d_b and e_b of the capture's chain
   * - ``adapt_accum_cfg``
     - ``lbg_solve_cfg_t``
     - in
     - ``order_shift`` is used, ``auto_shift`` is reserved
   * - ``solver_accum_rd``
     - ``lbg_accum_rd_req_t``
     - in
     - read request
   * - ``accum_solver_rd``
     - ``lbg_accum_rd_rsp_t``
     - out
     - read answer, ``AccumReadLatency`` clocks after its request
   * - ``accum_solver_shift``
     - logic [39:0][3:0]
     - out
     - shift s of every column, ``order_shift[c mod 5]`` as sampled
   * - ``accum_solver_saturated``
     - logic
     - out
     - clipped or overflow since the last clear
   * - ``accum_compiler_k_max``
     - logic [5:0]
     - out
     - highest LUT index of the samples since the last clear
   * - ``accum_adapt_clipped``
     - logic
     - out
     - sticky, a basis value was clipped by ``sat16``
   * - ``accum_adapt_overflow``
     - logic
     - out
     - sticky, an accumulator saturated
   * - ``accum_adapt_idle``
     - logic
     - out
     - no beat in flight and no clear running
   * - ``accum_adapt_done``
     - logic
     - out
     - one clock, the products of a sample with ``last`` are all in

Every output is a flop. The bound checker ``lbg_accum_chk`` asserts the input handshake (a beat
is held until taken or cleared, and beats are taken at least 27 clocks apart), the read rule,
the frame sequence and, for every MAC and slot, that the operands in the MAC's input registers
are the pair and the order that the formulas above give.
