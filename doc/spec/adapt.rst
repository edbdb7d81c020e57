Adaptation engine
-----------------

The adaptation engine (``lbg_adapt``) measures completed captures. It takes them one at a time
from the head of the capture engine's completion queue, reads their buffers through the capture
reader, aligns the observation in time and gain (``lbg_align``), maps it onto the main lobe
(``lbg_obs_model``) and measures the result (``lbg_quality``). The figures of every capture are
kept per capture slot for firmware. Behind the measurement sit the normal-equation accumulator,
the solver and the LUT compiler on one shared FMA, and the adaptation control
(``lbg_adapt_ctrl``) decides what every capture is used for, as the adaptation control section
says. With ``LOOP_CTRL.ENABLE`` clear (the reset value) the engine measures every completed
capture and leaves the slot COMPLETE, for firmware to read and release through
``CAP_RELEASE``, and it never releases a slot itself or declines a request. This section gives
that measurement and its timing. Clock numbers follow the capture section, so a flop loaded in
clock c shows its value from clock c+1.

Measuring a capture
~~~~~~~~~~~~~~~~~~~

The engine is idle after reset. It takes the queue head in the first clock T in which it is
idle, ``ADAPT_CTRL.MEASURE`` is set, ``capture_adapt_head`` is valid and the control allows a
take, by raising ``adapt_capture_head_ready`` for that one clock. With the loop disabled the
control always allows it, so a capture that completes while the engine is idle is taken in its
completion clock. The steps of one measurement are listed below for a capture that is measured
only. A capture that the control adapts from starts the same steps later, from its measurement
start (adaptation control section), with the settings still taken in T+1.

.. list-table::
   :header-rows: 1

   * - Clock
     - Step
   * - T
     - the head of slot s is taken, ``RES_STATUS.VALID`` of slot s clears (reads 0 from T+1)
   * - T+1
     - the engine takes its settings, as listed below; ``adapt_capture_busy[s]`` is high from
       T+1
   * - T+2
     - ``lbg_align`` is started with slot s and the processed sample count N
   * - D
     - ``lbg_align`` reports done with lag, fractional delay, g, g_inv, its two low-signal
       flags and its edge flag
   * - D+1
     - the history pass is requested and the reader takes it in D+1
   * - D+21
     - ``lbg_align`` is told to run its apply pass, in the clock after the reader has taken in
       the last history sample (D+20); the apply beats go through the error stage into
       ``lbg_quality``
   * - R
     - ``lbg_quality`` reports done; the results of slot s are written and ``RES_STATUS.VALID``
       is set (both read from R+1), and ``adapt_capture_busy[s]`` falls (low from R+1)

The engine is idle again from R+1 and can take the next head in R+1. While it measures, the
capture engine ignores firmware releases of slot s, so the buffers cannot change underneath it.

The edge flag (``align_adapt_edge``) is set when the integer lag of the correlation search,
before the fractional refinement, is 0 or 63. The true delay may then lie outside the search,
where the refinement cannot follow it, and a capture processed there can be up to half a sample
off. So on a done with the edge flag set the engine runs neither the history pass nor the apply
pass and ends the measurement at once. The results of slot s are written in clock D with
``RES_STATUS.EDGE`` set, and ``adapt_capture_busy[s]`` falls (low from D+1), so R = D. This
holds for every capture, also one that is measured only. Firmware moves the loop delay back into
the search with ``CAP_DELAY``.

Settings taken in clock T+1 are used for the whole measurement: the processed sample count N
(``ADAPT_COUNT``), the equalizer taps of the capture's chain and port, the weight of its chain,
beam and port, and the 32 channel-filter coefficients. Each is taken with every window write
whose request arrived in clock T or earlier, so a write that arrives later, while the capture is
measured, is used from the next capture on.

The history pass reads x of reference samples 25 to 31, the seven samples before processed
sample 0 (a pass with reference and observation start 25 and count 7). Its beats go to the
observation model instead of ``lbg_align``, and the model sends them to the accumulator stream
ahead of the processed samples. The history feeds the normal-equation accumulator only, so it
changes no figure of the measurement. We run it after the alignment's done, because nothing of
an edge capture may reach the error stage or the accumulator, not even its history, whose first
beat would sample the column shifts and branch delays of an iteration that the capture opened.
The apply pass starts only when the reader is free again, so it finds the reader idle and the
alignment's own timing holds.

Results
~~~~~~~

Every capture slot has a set of result registers. They are written together in clock R and hold
their values until the next capture of the same slot completes its measurement. From the take of
a new capture of the slot (T) until R, ``RES_STATUS.VALID`` reads 0 and the other result
registers still return the figures of the previous capture of that slot (zero after reset).
Releasing a slot does not change its results.

.. list-table::
   :header-rows: 1

   * - Result
     - Source
     - Format
   * - no peak, no gain
     - low-signal flags of ``lbg_align``
     - set when every correlation was zero, or when the gain fit found E or G zero
   * - edge
     - edge flag of ``lbg_align``
     - set when the integer lag was 0 or 63; the apply pass was skipped, and NMSE, ACP and
       reference energy read 0
   * - lag
     - integer delay found by ``lbg_align``
     - 0 to 63, observation samples beyond the coarse delay
   * - frac
     - fractional delay
     - 0 to 63, in 1/64 sample
   * - g
     - least-squares complex gain ``sum(o u*) / sum(|u|^2)``
     - ``lbg_cgain_t``: ``(re + j*im) * 2^exp`` with 18-bit mantissas and 8-bit exponent
   * - NMSE, ACP, reference energy
     - ``lbg_quality``
     - base-2 logarithms in signed Q8.8 (``lbg_quality_t``)

Capture reader
~~~~~~~~~~~~~~

The reader (``lbg_adapt_reader``) serves passes over one capture slot. A pass request
(``lbg_pass_req_t``) gives the slot, the first reference sample ``ref_first``, the first
observation sample ``obs_first`` and the number of samples ``count`` (1 or more). The reader
answers with ``count`` beats (``lbg_pass_beat_t``), valid and ready, where beat i carries x and u
of reference sample ``ref_first + i`` and the equalized observation ``q(obs_first + i)``, with
``first`` on beat 0 and ``last`` on beat ``count - 1``. Every sample index outside 0 to 8191 reads
as zero, for x, u and the observation alike, including the neighbours that the equalizer needs.
The engine's own passes never use that rule: the history pass and every pass of the alignment
section lie inside the buffers with the equalizer's neighbours, and a checker bound to the
reader asserts it on every request, as it asserts that a pass reads each word of its span once,
in order, and no other.

The reader fetches whole words through the capture engine's read port, four samples of x and u a
transmit word and eight observation samples a word. It keeps at most four words of each buffer
in flight or buffered, and issues a read only when it has room for the answer, so a low
``capture_adapt_rd_ready`` or a stalled consumer never loses a word. The equalized beats wait in
a 16-entry output queue, and a sample enters the equalizer only when a place in that queue is
free for it, so every beat is kept under backpressure. The reader takes one pass at a time.

With ``capture_adapt_rd_ready`` high and a consumer that takes every beat, a pass request taken
in clock P gives beat 0 in clock P+23 and one beat in every following clock, so the last beat is
in clock P+22+count. The reader takes its next request from clock P+12+count on. A low
``capture_adapt_rd_ready`` or a consumer that holds ready low delays the beats and loses none.

Equalizer
~~~~~~~~~

The equalizer is a 5-tap complex FIR per chain and coupler port, with its centre at tap 2. Tap k
(``h_k``, Q2.14, so ``0x4000`` is 1.0) multiplies observation sample n+2-k, so tap 0 sees the
latest sample and tap 4 the earliest. With ``o`` the observation buffer (zero outside 0 to
8191), each beat's observation is, exactly in integers and per component,

.. code-block:: text

   T.i = sum over k = 0..4 of  floor(o.i(n+2-k) * h_k.i / 8) - floor(o.q(n+2-k) * h_k.q / 8)
   T.q = sum over k = 0..4 of  floor(o.i(n+2-k) * h_k.q / 8) + floor(o.q(n+2-k) * h_k.i / 8)
   q(n) = clamp(floor((T + 1024) / 2048), -32768, 32767)

Each product is cut to 28 bits before the sum so that the sum fits 32 bits. The reset taps are
the identity (``h_2 = 0x4000``, the others zero), for which ``q(n) = o(n)`` exactly.

Error stage
~~~~~~~~~~~

The apply pass of ``lbg_align`` gives N + 36 beats, for processed samples i = -18 to N+17 in
this order, with ``first`` on i = -18 and ``last`` on i = N+17. Beat i carries x and u of
reference sample 32+i and the equalized observation delayed onto that sample, ``o_d``. For every
beat the error stage removes the gain of the coupler path with ``g_inv = 1/g``, keeps only the
distortion against u and weights it onto the main lobe with the weight w of the capture's chain,
beam and port. The raw error of the main-lobe estimate against x then passes a fixed low-pass:

.. code-block:: text

   d_p  = o_d * g_inv - u
   ml   = u + w * d_p
   e    = lowpass(ml - x)
   ml_q = x + e

No second gain fit is made on ml. The distortion ``d_p`` is orthogonal to u, so e keeps the
actuator's own linear gain at one. The low-pass acts on the difference, so its ripple and its
stopband never act on x, and a distortion-free observation leaves in e only the rounding and the
residual of the alignment (below). The quality monitor takes ``ml_q``, the main-lobe signal that
goes with e. Exactly in integers and per component, with ``m`` the
mantissas and ``E`` the exponent of ``g_inv`` (``lbg_cgain_t``) and w in Q2.14, every beat gives

.. code-block:: text

   p.i = floor(o_d.i * m.i / 4) - floor(o_d.q * m.q / 4)
   p.q = floor(o_d.i * m.q / 4) + floor(o_d.q * m.i / 4)
   s   = -(E + 2)
   y   = floor((p + 2^(s-1)) / 2^s)            if s >= 1
       = p * 2^(-s)                            if s <= 0
   y   = clamp(y, -65536, 65535)
   d   = clamp(y - u, -32767, 32767)
   t.i = d.i * w.i - d.q * w.q
   t.q = d.i * w.q + d.q * w.i
   r   = floor((t + 8192) / 16384)
   v   = clamp(u - x + r, -32768, 32767)

The distortion saturates symmetrically at 32767, so every sum of two weight products fits 32
bits. The raw error v is ``ml - x`` with ml never rounded or saturated on its own: u - x takes
17 bits, r 18 bits and their sum 19 bits, and only the sum saturates to 16 bits. For example a
gain of exactly one gives ``g_inv`` mantissas (65536, 0) with E = -16, so s = 14, y = o_d and
d = o_d - u.

The low-pass is a zero-phase symmetric FIR of 37 taps at the DPD rate with the coefficients
c_k (k = -18 to 18, ``c_-k = c_k``) in Q1.17. For processed samples i = 0 to N-1 and per
component,

.. code-block:: text

   S(i)    = sum over k = -18..18 of c_|k| * v(i+k)
   e(i)    = clamp(floor((S(i) + 65536) / 131072), -32768, 32767)
   ml_q(i) = clamp(x(i) + e(i), -32768, 32767)

so e is the filtered raw error rounded to whole units (halves upward) and saturated to 16 bits,
and ``ml_q`` the 17-bit sum of x and e saturated to 16 bits. Every v(i+k) comes from a beat of
the same pass, which is why the pass runs 18 samples beyond the processed ones at either end.
The reference x is delayed to the centre of the filter and never filtered. The filter sees v
only after u has been added, so u needs no delay of its own. The basis functions of the
accumulator are not filtered either. The coefficients c_0 to c_18 are

.. code-block:: text

   113543, 16946, -15277, 12747, -9689, 6478, -3478, 979, 842, -1929,
   2342, -2228, 1779, -1186, 612, -163, -114, 224, -421

They are the equiripple design of ``rtl/adapt/gen_error_lowpass.py`` (passband to 0.40 of the
DPD rate weighted 5, stopband from 0.46), kept in ``lbg_error_lowpass_pkg``. Quantized, the
gain lies within -0.040 to +0.040 dB of one up to 0.40 of the DPD rate and at -32.8 dB or
below from 0.46 to 0.50, against the required +-0.05 dB and -30 dB, as ``python3
rtl/adapt/gen_error_lowpass.py --check`` measures. The absolute values of the coefficients add
up to 2.048, so S needs 35 bits and a raw error near full scale can saturate e.

The stage numbers the beats it takes from each ``first`` beat on, so beat b of a pass (b = 0 to
N+35) carries processed sample b-18, and the beat that completes the filter span of processed
sample i is beat i+36. Beats 0 to 35 give no output, and every later beat gives the output of
processed sample b-36, so a pass gives exactly N outputs. A ``first`` beat restarts the count,
also in the middle of a pass. The outputs go to ``lbg_quality`` as ``lbg_ml_beat_t`` beats (x(i),
``ml_q(i)`` in the ``ml`` field and e(i), ``first`` on i = 0 and ``last`` on i = N-1), never
stalled. The stage also
sends an ``lbg_xe_beat_t`` stream, valid and ready, toward the normal-equation accumulator: the
seven history beats (``hist`` set, x of reference samples 25 to 31, e zero) and then one beat per
processed sample with x(i) and e(i), ``last`` on i = N-1. For a capture that the control
accumulates the stream goes to ``lbg_neq_accum`` with the active ``GMP_X_DELAY`` and
``GMP_MAG_DELAY`` of the capture's chain, and otherwise its ready is held high and the beats are
dropped.

The stage takes a beat from ``lbg_align`` only when its 32-entry accumulator queue has room for
the output that the beat will produce. The credit count includes every output beat in the
pipeline and in the queue, and beats 0 to 35 of a pass take no credit, so the accumulator
(27 clocks a sample) slows the apply pass and nothing is lost. With the accumulator stream's
ready held high the queue never fills and every beat is taken in the clock it is offered.

The timing of the stage is fixed from the clock in which it takes a beat. Processed sample i is
sent to ``lbg_quality`` 19 clocks after the stage takes beat i+36 (the beat of processed sample
i+18), and it is offered to the accumulator from 22 clocks after that take, or from the clock
after the accumulator took the beat before it (sample i-1, or the last history beat for i = 0)
if that is later. So with an accumulator that is ready and a pass whose beats leave
``lbg_align`` at once, one a clock from beat 0, processed sample 0 is taken by the accumulator
58 clocks after beat 0, and every later sample 27 clocks after the one before. The main-lobe
beat of the last processed sample comes 19 clocks after the stage takes the last beat of the
pass.

The model is made of four units in the order of the data: the equalizer (``lbg_obs_equalizer``),
the steps up to v with the take and the beat count (``lbg_obs_error``), the low-pass
(``lbg_obs_lowpass``) and the output stage (``lbg_obs_output``), which forms ``ml_q`` and holds
the accumulator queue, its credit count and the order of the history beats. The low-pass's
window of 37 samples and a delay line of x move only on beats that the stage takes, so a stalled
accumulator changes the timing of the outputs but never their values. It adds each symmetric
pair of v, multiplies the 19 sums per component by the constant coefficients in 17x18-bit
products, and adds the products in a tree of one level a clock. Each product is split into its
low 17 bits and the rest, and the two parts are summed in separate trees of at most 23 bits,
because ``floor((S + 2^16) / 2^17)`` is the sum of the high parts plus ``floor((sum of the low
parts + 2^16) / 2^17)``. The whole filter takes eight clocks and ``ml_q`` one more.

The unit testbench (``dv/unit/obs_model``, run by ``dv/unit/obs_model/run_obs_model.py``) plays
37 apply passes through ``lbg_obs_model`` and checks every main-lobe and accumulator beat, and
the clock it comes in, against a model of this section. The passes cover every exponent range
of ``g_inv``, random gaps in the apply pass, an accumulator side that stalls at random or takes
a beat every 27 clocks, full-scale samples that saturate v, e and ``ml_q``, beats whose ml lies
beyond 16 bits while v does not, passes of 1, 2 and 8,064 samples, a pass cut short and
restarted by the next first beat, and resets in mid-pass and within the first 36 beats.
Complex tones of amplitude 20,000 in u and ``o_d`` with x = 0 and a unit gain and weight (so v
is the tone) give the gains of e below, as ``python3 dv/unit/obs_model/run_obs_model.py --seed
1`` (test ``unit_obs_model``) measures them.

.. list-table::
   :header-rows: 1

   * - Tone (of the DPD rate)
     - Gain of the coefficients (dB)
     - Measured on e (dB)
   * - 0.10
     - -0.017
     - -0.017
   * - -0.25
     - +0.036
     - +0.036
   * - 0.30
     - +0.040
     - +0.040
   * - 0.39
     - +0.034
     - +0.034
   * - 0.47 and -0.47
     - -33.30
     - -33.30
   * - 0.49
     - -38.94
     - -38.94

The test requires a passband tone within 0.002 dB of the coefficients' gain and within 0.05 dB
of one, with no phase shift, and a stopband tone 30 dB down or more.

A distortion-free observation (o an exact delayed and scaled copy of u) leaves in e only the
rounding of the front end and the residual of the alignment, which is u through the response
error of the Farrow filter at the capture's phase and of the equalizer against the coupler
path, scaled by w. Because the solve and the compiler are linear in e apart from their own
rounding, the update that one such capture gives an identity set must stay within
``|U(r)| + 6 sigma + 1`` LSB in every LUT component. U(r) is the update that the capture's
normal equations (with the programmed regularization, step and column shifts) give in float64
for the residual r alone, the error stage computed without rounding from the capture's buffers,
the Farrow phase taps of ``lbg_farrow_coeffs_pkg``, the equalizer taps and ``g_inv``. sigma is
the update's standard deviation for white rounding noise in e, whose variance adds the
roundings of the equalizer, the Farrow filter, y, r and e where they round (1/12 LSB^2 a
component each) through the gains 1/|g| and |w| and the low-pass's largest passband gain. The
last LSB is the compiler's rounding. The model's self-test
``ctrl_distortion_free_plant_gives_no_update`` and the top-level case ``loop_distortion_free``
check every component against this bound, and the reference model's README gives their
figures.

Clock count
~~~~~~~~~~~

One measurement takes R - T clocks, with the capture read port always ready. The alignment
starts in T+2 and reports done in D = T + 2 + W, where W is the time of its search and gain
phases by the formula of the alignment section, with the reader's 23 clocks from a taken
request to its beat 0, which gives W = 11,005 + N + sum of d, the sum being taken over the six
refinement steps (0 to 6). A capture whose done has the edge flag set ends in D. Otherwise the
apply pulse follows in D+21, and the apply pass sends its last beat (processed sample N + 17)
N + 88 clocks after the clock of the pulse (N + 51 + 23 + 14 by the alignment section), in
D + 109 + N. The error stage takes that beat at once and gives the main-lobe beat of processed
sample N - 1 19 clocks later (error stage), and the quality monitor is done 25 clocks after
that, in R. Altogether

.. code-block:: text

   R - T = 2 + W                              = 11,007 + N + sum of d    (edge capture)
   R - T = 2 + W + 21 + (N + 88) + 19 + 25    = 11,160 + 2N + sum of d   (measured capture)

.. list-table::
   :header-rows: 1

   * - N
     - R - T, measured capture (clocks)
     - R - T, edge capture (clocks)
   * - 8,064
     - 27,288 to 27,294 (55.5 us)
     - 19,071 to 19,077 (38.8 us)
   * - 1,024
     - 13,208 to 13,214 (26.9 us)
     - 12,031 to 12,037 (24.5 us)

The search works on 1,024 samples whatever N, so a short capture costs more than half of a long
one. A low ``capture_adapt_rd_ready`` (a firmware buffer read) adds about one clock for every
clock it is low while a pass is being read. An error stage that holds an apply beat, as it does
for a capture that is accumulated, makes the apply pass longer too. For such a capture R is not
fixed and lies between D and the accumulator's done clock R_a. The checker bound to the
engine (``lbg_adapt_chk``) asserts that the last apply beat comes exactly at the clock above
when ``capture_adapt_rd_ready`` stays high and the error stage takes every apply beat in the
clock it is offered, from the pulse to that beat, and that it never comes sooner.

Registers and windows
~~~~~~~~~~~~~~~~~~~~~

The engine answers the range ``0x08000``-``0x0BFFF``. Offsets are from ``0x08000``. Every
register is one 32-bit word. An address that is not 4-byte aligned, an unlisted offset and a
write to a read-only register answer with an error. Reserved bits of a write are ignored and
read as zero.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x000``
     - ``ADAPT_CTRL``
     - RW
     - ``0x00000001``
     - 0 measure (take completed captures from the queue)
   * - ``0x004``
     - ``ADAPT_STATUS``
     - RO
     - ``0``
     - 0 busy, 4 slot (the capture slot taken last)
   * - ``0x008``
     - ``ADAPT_COUNT``
     - RW
     - ``0x00001F80``
     - 13:0 processed samples N (1,024 to 8,064)
   * - ``0x010``
     - ``SOLVE_REGULARIZATION``
     - RW
     - ``0``
     - 31:0 value added to the matrix diagonal (binary32)
   * - ``0x014``
     - ``SOLVE_STEP``
     - RW
     - ``0x3F800000``
     - 31:0 step size of the update (binary32)
   * - ``0x018``
     - ``SOLVE_PIVOT``
     - RW
     - ``0``
     - 31:0 smallest accepted Cholesky pivot (binary32)
   * - ``0x01C``
     - ``SOLVE_REFINE``
     - RW
     - ``0x00000002``
     - 1:0 refinement steps
   * - ``0x020``
     - ``ACCUM_SHIFT``
     - RW
     - ``0``
     - bits 4p+3:4p column shift of order p+1 (p = 0 to 4), 20 automatic shift
   * - ``0x024``
     - ``ACCUM_STATUS``
     - RO
     - ``0``
     - 5:0 k_max (highest LUT index of the samples accumulated since the last clear)
   * - ``0x100 + 0x20*s``
     - ``RES_STATUS``
     - RO
     - ``0``
     - 0 valid, 1 busy, 2 no peak, 3 no gain, 4 edge
   * - ``0x104 + 0x20*s``
     - ``RES_ALIGN``
     - RO
     - ``0``
     - 5:0 lag, 13:8 frac
   * - ``0x108 + 0x20*s``
     - ``RES_GAIN_I``
     - RO
     - ``0``
     - 17:0 real mantissa of g
   * - ``0x10C + 0x20*s``
     - ``RES_GAIN_Q``
     - RO
     - ``0``
     - 17:0 imaginary mantissa of g
   * - ``0x110 + 0x20*s``
     - ``RES_GAIN_EXP``
     - RO
     - ``0``
     - 7:0 exponent of g
   * - ``0x114 + 0x20*s``
     - ``RES_NMSE``
     - RO
     - ``0``
     - 15:0 main-lobe NMSE
   * - ``0x118 + 0x20*s``
     - ``RES_ACP``
     - RO
     - ``0``
     - 15:0 adjacent-channel power
   * - ``0x11C + 0x20*s``
     - ``RES_ENERGY``
     - RO
     - ``0``
     - 15:0 reference energy

Signed fields (the gain mantissas and exponent, and the three logarithms) are two's complement
within their bits. ``ADAPT_STATUS.BUSY`` is high from T+1 to R, and ``RES_STATUS.BUSY`` of slot s
is ``adapt_capture_busy[s]``. A write of ``ADAPT_COUNT`` outside 1,024 to 8,064 is refused with
an error and leaves the register as it was, and so is a write of ``SOLVE_STEP`` whose value is
not a finite, non-negative binary32 (exponent field 255, or sign bit set with any other bit set).
A step of -0 is accepted. Clearing ``MEASURE`` stops the engine from taking
new captures, which then wait in the queue for firmware. A measurement under way completes.

The solver and accumulator registers (``SOLVE_*`` and ``ACCUM_SHIFT``) feed the solver and the
normal-equation accumulator. Together with N they form ``lbg_solve_cfg_t``. The control's
registers use offsets ``0x040`` to ``0x0FF`` and ``0x800`` to ``0xFFF`` of this block and are
listed in the adaptation control section.

Tap k of the equalizer of chain c and port p is at ``0x09000 + c*0x80 + p*0x20 + 4*k`` for
k = 0..4, with I in bits 15:0 and Q in bits 31:16. Taps 5 to 7 of every port and chains that
the build does not have answer with an error. The taps are flops and leave reset as the
identity, ``0x00004000`` for tap 2 and zero for the others.

The weight of chain c, beam b and port p is at ``0x0A000 + c*0x100 + b*0x10 + 4*p``, with I in
bits 15:0 and Q in bits 31:16. Beams and chains that the build does not have answer with an
error. The weights are held in a RAM and are undefined after reset, so firmware writes every
weight that a measured capture can use. A weight of ``0x00004000`` (1.0) maps the port
distortion unchanged onto the main lobe.

Coefficient k of the channel filter is at ``0x0B000 + 4*k`` for k = 0..31, in bits 17:0.
Coefficient 31 is the centre. The quality section gives their meaning. They leave reset holding
the suggested filter listed in the quality section, so coefficient 0 reads ``0x00000024`` (36)
and coefficient 1 reads ``0x0003FFD2`` (-46).

Window timing
~~~~~~~~~~~~~

A window request that arrives in clock Q is decoded in clock Q. A register, equalizer or filter
access, and every refused access, is answered in clock Q+1. A read returns the value of clock
Q, and a write takes effect at the end of clock Q.

A weight access uses the weight RAM in clock Q, or in Q+1 when the engine reads its weight in
clock Q (clock T+1 of a take). A write is answered in the clock after its RAM clock and a read
two clocks after it.

Collisions
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - write of a weight, an equalizer tap, a filter coefficient or ``ADAPT_COUNT`` while a
       capture is measured
     - stored at once and used from the next capture taken; the current measurement keeps the
       settings of its clock T+1
   * - window write arriving in the take clock T
     - used by that capture
   * - weight access in the clock the engine reads its weight
     - the engine reads first, and the window access uses the RAM one clock later
   * - result read while slot s is measured
     - ``VALID`` reads 0, the other fields the previous capture of the slot
   * - result read in clock R
     - returns the values before the write
   * - ``MEASURE`` cleared by a write arriving in clock Q
     - a head that the idle engine can take in clock Q is still taken, and none from Q+1 on
   * - firmware release of the measured slot, also one checked in the take clock
     - no effect (capture engine), the measurement completes
   * - firmware release of a slot whose results are valid
     - the results stay readable and valid until the slot's next capture is taken

Ports
~~~~~

.. list-table:: ``lbg_adapt``
   :header-rows: 1

   * - Port
     - Type
     - Direction
     - Description
   * - ``clk``, ``rst_n``
     - logic
     - in
     - clock, asynchronous reset
   * - ``capture_adapt_head``
     - ``lbg_capture_head_t``
     - in
     - completion queue head
   * - ``adapt_capture_head_ready``
     - logic
     - out
     - takes the head, one clock
   * - ``adapt_capture_busy``
     - logic [CaptureSlots]
     - out
     - the slot is being measured or held by a job of the control
   * - ``adapt_capture_release``
     - logic [CaptureSlots]
     - out
     - one clock, releases the slot of a job that ended
   * - ``adapt_capture_decline``
     - logic [NumChains][NumBeams]
     - out
     - requests of that chain and beam are declined
   * - ``adapt_capture_rd_req``, ``capture_adapt_rd_ready``
     - ``lbg_cap_rd_req_t``, logic
     - out, in
     - buffer read request
   * - ``capture_adapt_rd_rsp``
     - ``lbg_cap_rd_rsp_t``
     - in
     - buffer word, ``CapReadLatency`` clocks after the request
   * - ``regs_adapt_win_req``, ``adapt_regs_win_rsp``
     - ``lbg_win_req_t``, ``lbg_win_rsp_t``
     - in, out
     - register window
   * - ``regs_adapt_chain_cfg``, ``regs_adapt_chain_enable``
     - ``lbg_chain_cfg_t [NumChains]``, logic [NumChains]
     - in
     - active chain settings (branch delays) and ``CHAIN_ENABLE``
   * - ``adapt_regs_irq``
     - ``lbg_loop_irq_t``
     - out
     - one-clock events of ``IRQ_STATUS`` bits 19 to 24
   * - ``adapt_store_req``, ``store_adapt_rsp``
     - ``lbg_store_req_t [NumChains]``, ``lbg_store_rsp_t [NumChains]``
     - out, in
     - beam-store port of every chain, one request outstanding each
   * - ``adapt_store_beam_busy``, ``adapt_store_job_idle``
     - logic [NumChains][NumBeams], logic [NumChains]
     - out
     - REMAP and FORCE gates of every store
   * - ``regs_store_win_req``, ``store_regs_win_rsp``
     - ``lbg_win_req_t [NumChains]``, ``lbg_win_rsp_t [NumChains]``
     - in
     - the chain windows as the stores see them, to follow REMAP and FORCE
   * - ``adapt_chain_hold``
     - logic [NumChains]
     - out
     - holds the chain's window requests while a disabled chain still has engine work
