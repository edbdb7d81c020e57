Time and gain alignment
-----------------------

``lbg_align`` finds where the observation of a capture sits against the reference and how
strongly it was scaled on the way. It cross-correlates the equalized observation with the
actuator output u over 64 integer lags, refines the best lag to 1/64 sample by correlating
Farrow-delayed copies of the observation, and fits the complex gain of the delayed observation
against u by least squares. Afterwards it streams the delayed observation beside x and u to the
observation model. Every step reads the capture through the capture reader in passes of one
sample per clock, so the unit keeps no copy of the capture.

All arithmetic below is on unbounded integers. ``floor`` rounds toward minus infinity and
``>>`` is the matching arithmetic shift. ``bitlen(v)`` of an integer v >= 0 is the number of
bits of its binary form (``bitlen(0) = 0``), and for any integer we write

.. code-block:: text

   w(v) = bitlen(v)        if v >= 0
   w(v) = bitlen(-1 - v)   if v < 0

so that v fits a two's complement word of w(v) + 1 bits. Complex values are pairs of integers,
and ``conj`` negates the second one.

Samples and passes
~~~~~~~~~~~~~~~~~~

Let x(n) and u(n) be reference sample n of the capture and o(m) the equalized observation
sample m, exactly as the capture reader delivers it in the ``o`` field of a pass beat. A pass
request with ``ref_first`` F_r, ``obs_first`` F_o and ``count`` K gives beats j = 0 to K-1 with
x(F_r + j), u(F_r + j) and o(F_o + j). The unit counts beats itself, and a beat's ``first`` and
``last`` must mark beats 0 and K-1.

The search uses the first ``M = 1024`` processed samples whatever the count N, and the gain and
apply passes use all N. One capture takes these passes, in this order:

.. list-table::
   :header-rows: 1

   * - Pass
     - ``ref_first``
     - ``obs_first``
     - ``count``
     - Used for
   * - correlation p = 0 to 3
     - 8
     - 8 + 16p
     - M + 15
     - c(k) for k = 16p to 16p + 15
   * - refinement step 0 to 5
     - 5 - d
     - 7 + a
     - M + 3 + d
     - two candidate positions (a and d below)
   * - gain
     - 5
     - 7 + lag
     - N + 3
     - G and E
   * - apply
     - 5
     - 7 + lag
     - N + 3
     - the beats toward the observation model

The gain and apply passes read reference samples 5 to N + 7 and observation samples 7 + lag to
N + 9 + lag, which with the equalizer's two samples either side lies within the processing
windows of the capture engine section for every N and lag. The search reads reference samples 4
to 1046 and observation samples 8 to 1097 whatever N. That is inside the windows for N of 1,039
or more, and for smaller N it reaches up to 15 reference samples past the window, still well
inside the buffers. No pass reads outside the buffers.

Farrow fractional delay
~~~~~~~~~~~~~~~~~~~~~~~

The delayed observation at position m + f/64 (m an integer, f = 0 to 63) is a four-tap filter
around m whose taps are cubic polynomials in the delay. Per component (I and Q alike),

.. code-block:: text

   y(m, f) = sat16( floor( (sum over t = 0..3 of h[f][t] * o(m - 1 + t) + 2^15) / 2^16 ) )

where ``sat16`` clamps to [-32768, 32767]. The refinement uses the same filter with two more
fraction bits,

.. code-block:: text

   y4(m, f) = clamp( floor( (sum over t = 0..3 of h[f][t] * o(m - 1 + t) + 2^13) / 2^14 ),
                     -2^17, 2^17 - 1 )

which is about four times y(m, f). The taps h[f][t] are 18-bit Q2.16 values. They come from the
16 polynomial coefficients C[p][t] (Q2.16) and a gain correction K[f] per phase (Q1.17) by one
exact rounding:

.. code-block:: text

   H[f][t] = sum over p = 0..3 of C[p][t] * f^p * 64^(3-p)
   h[f][t] = floor( (H[f][t] * K[f] + 2^34) / 2^35 )

.. list-table::
   :header-rows: 1

   * - p
     - C[p][0]
     - C[p][1]
     - C[p][2]
     - C[p][3]
   * - 0
     - 0
     - 65536
     - 0
     - 0
   * - 1
     - -27227
     - -26165
     - 66374
     - -14165
   * - 2
     - 40289
     - -77903
     - 37695
     - 1103
   * - 3
     - -13062
     - 38533
     - -38533
     - 13062

``rtl/adapt/gen_farrow_coeffs.py`` designs the coefficients and writes them, with the gain
corrections and the 64 phase filters, into ``lbg_farrow_coeffs_pkg``. The coefficients are a
least-squares fit of the ideal delay ``exp(j 2 pi F f/64)`` over the occupied band
``|F| <= 0.1934`` of the DPD rate and over all 64 delays, constrained so that f = 0 is the
identity (h[0] = 0, 65536, 0, 0) and the polynomials reach the one-sample shift at f = 64. The
identity makes y(m, 0) = o(m), and the constraint at 64 keeps the delay continuous across an
integer lag, which the refinement relies on. The textbook cubic Lagrange interpolator has the
same structure but is fitted at the tap positions only, and it loses about 11 dB against this
design.

K[f] is ``round(2^17 / G(f))``, where G(f) is the band average of the real part of
``H_f(F) exp(-j 2 pi F f/64)`` for the polynomial filter H[f] / 2^34, taken on 2,001 points
over the band. It makes the in-phase gain of every phase one. Without it the gain rises by
about 50 ppm from phase 0 to phase 1, while the correlation power one 1/64 step away from the
true delay falls by only about 115 ppm, so the refinement of a delay near an integer lag was
pulled one step aside on about a third of the captures. K[0] = 2^17, so phase 0 is the identity
and y4(m, 0) = 4 o(m) exactly.

.. list-table::
   :header-rows: 1

   * - f
     - +0
     - +1
     - +2
     - +3
     - +4
     - +5
     - +6
     - +7
   * - 0 to 7
     - 131072
     - 131065
     - 131060
     - 131056
     - 131052
     - 131050
     - 131048
     - 131047
   * - 8 to 15
     - 131047
     - 131047
     - 131048
     - 131050
     - 131051
     - 131054
     - 131056
     - 131059
   * - 16 to 23
     - 131062
     - 131065
     - 131068
     - 131071
     - 131074
     - 131077
     - 131080
     - 131082
   * - 24 to 31
     - 131085
     - 131087
     - 131089
     - 131091
     - 131092
     - 131093
     - 131094
     - 131095
   * - 32 to 39
     - 131095
     - 131095
     - 131094
     - 131093
     - 131092
     - 131091
     - 131089
     - 131087
   * - 40 to 47
     - 131084
     - 131082
     - 131079
     - 131076
     - 131073
     - 131070
     - 131067
     - 131064
   * - 48 to 55
     - 131061
     - 131058
     - 131055
     - 131053
     - 131050
     - 131049
     - 131047
     - 131046
   * - 56 to 63
     - 131046
     - 131046
     - 131047
     - 131048
     - 131051
     - 131054
     - 131059
     - 131064

The error of phase f is ``E(F) = sum over t of h[f][t] exp(j 2 pi F (t-1)) - exp(j 2 pi F f/64)``.
Its mean of ``|E|^2`` over the band is what a flat-spectrum signal loses as NMSE, and the peak is
reached at the band edge. ``python3 rtl/adapt/gen_farrow_coeffs.py --check`` measures both on
the quantized taps, compares the committed package with a fresh design, and fails when the
band-averaged error of any delay is above -46.0 dB.

.. list-table::
   :header-rows: 1

   * - Delay f/64
     - Band-averaged error (dB)
     - Peak error (dB)
   * - 0
     - exact
     - exact
   * - 1 (and 63)
     - -72.2 (-72.2)
     - -65.0 (-64.9)
   * - 8 (and 56)
     - -55.0 (-55.0)
     - -46.4 (-46.4)
   * - 16 (and 48)
     - -50.1 (-50.1)
     - -40.6 (-40.6)
   * - 24 (and 40)
     - -48.0 (-48.0)
     - -38.1 (-38.1)
   * - 32
     - -47.3 (worst)
     - -37.4 (worst)
   * - cubic Lagrange at 32, for comparison
     - -36.2
     - -26.9

Candidate selection
~~~~~~~~~~~~~~~~~~~

The search compares correlation powers many times, always with one rule. Given a list of
complex values v_0 to v_(K-1), SELECT scales all of them by one common shift so that the largest
component fits 18 bits, and returns the first value of the largest power:

.. code-block:: text

   S   = max(0, max over k of max(w(re_k), w(im_k)) - 17)
   P_k = floor(re_k / 2^S)^2 + floor(im_k / 2^S)^2
   SELECT = the smallest k with P_k = max(P_0, ..., P_(K-1))

Every shifted component lies in [-2^17, 2^17 - 1], so P_k has at most 36 bits. A list whose
values are all zero selects its first entry.

Integer lag
~~~~~~~~~~~

The correlation at integer lag k is

.. code-block:: text

   c(k) = sum over n = 0..M-1 of o(8 + n + k) * conj(u(8 + n))        k = 0..63

computed exactly (no component exceeds 2^41 in magnitude). Correlation pass p gives
c(16p) to c(16p + 15). Pass 0 selects among its own 16 values in lag order. Each later pass
selects among the list formed by the best value so far followed by its 16 values in lag order,
so an earlier lag keeps its place on a tie. The lag L of the value that survives pass 3 is the
integer lag, and its c(L) goes on to the refinement.

Fractional refinement
~~~~~~~~~~~~~~~~~~~~~

The refinement searches positions q = 64*lag + frac (0 to 4095) on the Farrow grid. The
correlation at position q is

.. code-block:: text

   r(q) = sum over n = 0..M-1 of y4(8 + n + floor(q/64), q mod 64) * conj(u(8 + n))

and r(64k) = 4 c(k), because phase 0 is the identity. We start at q = 64L with the value
4 c(L) and run six steps with s = 32, 16, 8, 4, 2 and 1. Each step builds the list

#. the current value, at position q,
#. r(q - s), at position q - s, only when q - s >= 0,
#. r(q + s), at position q + s,

and SELECT picks the new position and value, so the current position wins every tie and the
lower candidate wins a tie with the upper one. The final position gives ``lag = floor(q/64)``
and ``frac = q mod 64``.

The refinement correlates y4 rather than y because the rounding of each filter output is
independent between candidates. At 16 bits that rounding noise would mask the power difference
of a 1/64 step whenever the observation is small (tens of LSB rms), while the noise of the
observation itself is common to both candidates and cancels in the comparison.

The steps add up to 63, so the result lies within 63/64 sample of the integer lag on either
side and can move to the neighbouring integer lag. At L = 0 no candidate below position 0 is
ever evaluated, so a delay just under zero gives lag 0 and frac 0. At L = 63 the upper
candidates reach position 4095 (lag 63, frac 63) at most. We use this search instead of a
three-point fit of ``|c(k)|^2``, because that fit is biased by several hundredths of a sample on
band-limited signals and needs a divider, while the search evaluates the same phase filters that
the apply pass uses.

A refinement step evaluates both candidates in one pass. Let a = floor(max(q - s, 0) / 64) and
b = floor((q + s) / 64). Because 2s <= 64, d = b - a is 0 or 1. The pass reads from observation
sample 7 + a, so beat j = i + 3 + d gives processed sample i of both candidates, and u(8 + i)
arrives in the same beat because the reference starts at 5 - d. When q - s < 0 the lower filter
still runs at position 0, and its result is discarded.

Gain fit
~~~~~~~~

With the delayed observation ``o_d(i) = y(8 + i + lag, frac)`` for processed sample i = 0 to
N-1, the gain pass accumulates

.. code-block:: text

   G = sum over i = 0..N-1 of o_d(i) * conj(u(8 + i))        each component below 2^44
   E = sum over i = 0..N-1 of |u(8 + i)|^2                   0 <= E < 2^44

exactly. The gain is g = G / E and its inverse g_inv = E / G, both as ``lbg_cgain_t``, whose
value is ``(re + j im) * 2^exp`` with ``max(|re|, |im|)`` in [2^16, 2^17). The reciprocals come
from ``lbg_recip`` with ``Rsqrt`` = 0, written ``recip(x) = (y, e)`` with the value
``y * 2^-(17 + e)`` as the arithmetic primitives section defines it. When E > 0 and G is not
zero,

.. code-block:: text

   sG = max(0, max(w(G_re), w(G_im)) - 17)
   Gr = floor(G_re / 2^sG)              Gi = floor(G_im / 2^sG)             18-bit signed
   Q  = Gr^2 + Gi^2                                                       36 bits

   sE = max(0, bitlen(E) - 32)          (yE, eE) = recip(floor(E / 2^sE))
   sQ = max(0, bitlen(Q) - 32)          (yQ, eQ) = recip(floor(Q / 2^sQ))

   gain:      A = Gr * floor(yE / 2)    B = Gi * floor(yE / 2)
              (re, im, r) = NORM(A, B)
              exp = sG - sE - eE - 16 + r

   inverse:   sF = max(0, bitlen(E) - 17)       F  = floor(E / 2^sF)          17 bits
              Pb = F * floor(yQ / 2)            sb = max(0, bitlen(Pb) - 17)
              Fb = floor(Pb / 2^sb)                                           17 bits
              A' = Gr * Fb              B' = -(Gi * Fb)
              (re, im, r') = NORM(A', B')
              exp = sF + sb - sQ - eQ - 16 - sG + r'

NORM truncates a pair toward zero so that the larger magnitude lands in [2^16, 2^17):

.. code-block:: text

   r    = bitlen(max(|A|, |B|)) - 17                 always 0 to 17 here
   re   = sign(A) * floor(|A| / 2^r)
   im   = sign(B) * floor(|B| / 2^r)

Since floor(yE / 2) and Fb are at least 2^16 and Gr or Gi is nonzero, r is never negative.
Because ``|g|`` lies between 2^-44 and 2^22, both exponents stay within -62 to 45 and the 8-bit
field never saturates. Each truncation above costs at most about 2^-16 of relative error, so g
and g_inv are within 2^-13 of the exact G/E and E/G.

Low signal
~~~~~~~~~~

Every pass has a fixed length, so no input can hang the unit. When all 64 correlations are zero
the rules above give lag 0 and frac 0 by themselves, and ``align_adapt_no_peak`` is set. When E
is zero or G is zero, the gain is zero (re = im = 0, exp = 0), the inverse is the largest value
the format holds (re = 131071, im = 0, exp = 127), and ``align_adapt_no_gain`` is set. Both flags
are valid with the result. A noisy capture simply gives the lag, fraction and gain of its
largest correlation.

Apply pass
~~~~~~~~~~

After ``adapt_align_apply`` the unit streams one ``lbg_pass_beat_t`` per processed sample
i = 0 to N-1 on ``align_model_beat``, with x(8 + i), u(8 + i), ``o = o_d(i)``, ``first`` on
i = 0 and ``last`` on i = N-1. The first three reader beats of the pass only fill the filter.
The output leaves through a 16-entry FIFO, and a reader beat is taken only while a credit
guarantees room for its result, so a stalled observation model stalls the reader and loses
nothing.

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
     - clock, asynchronous reset
   * - ``adapt_align_start``
     - logic
     - in
     - one-clock pulse, search and gain phases of a new capture
   * - ``adapt_align_slot``
     - logic [CaptureSlotWidth-1:0]
     - in
     - capture slot, with start
   * - ``adapt_align_count``
     - logic [ProcCountWidth-1:0]
     - in
     - processed samples N (1,024 to 8,064), with start
   * - ``adapt_align_apply``
     - logic
     - in
     - one-clock pulse after done, runs the apply pass
   * - ``adapt_align_abort``
     - logic
     - in
     - one-clock pulse, ends any run at once (tied low if unused)
   * - ``align_adapt_done``
     - logic
     - out
     - one-clock pulse when search and gain are done
   * - ``align_adapt_result``
     - ``lbg_align_result_t``
     - out
     - lag, frac, gain and gain_inv, valid from done until the next start
   * - ``align_adapt_no_peak``, ``align_adapt_no_gain``
     - logic
     - out
     - low-signal flags, valid with the result
   * - ``align_adapt_busy``
     - logic
     - out
     - high from start until the apply pass has sent its last beat
   * - ``align_reader_req``
     - ``lbg_pass_req_t``
     - out
     - pass request, held until taken
   * - ``reader_align_req_ready``
     - logic
     - in
     - takes the request
   * - ``reader_align_beat``
     - ``lbg_pass_beat_t``
     - in
     - pass beats from the reader
   * - ``align_reader_beat_ready``
     - logic
     - out
     - takes a beat, from a flop
   * - ``align_model_beat``
     - ``lbg_pass_beat_t``
     - out
     - apply-pass beats, o = o_d
   * - ``model_align_beat_ready``
     - logic
     - in
     - takes a beat

The request carries ``adapt_align_slot`` as its slot. A start is taken while the unit is idle or
waiting for the apply pulse (which abandons that apply), and is ignored otherwise. An apply pulse
outside that wait is ignored too. An abort returns the unit to idle at the end of its clock,
withdraws a request not yet taken, drops the beats in flight and empties the output FIFO, and no
done pulse follows. The owner of the capture reader must clear the reader on the same clock,
because beats of the aborted pass left in the reader would otherwise be taken by the next pass.

Timing
~~~~~~

Every pass takes one beat per clock while the reader offers one. With a reader that takes each
request in the clock it appears and delivers beat 0 exactly R clocks after taking it and one
beat per clock after that, the search and gain phase take, from the start pulse to the done
pulse,

.. code-block:: text

   T = 4 * (M + 15 + R + 36) + sum over the six steps of (M + 3 + d + R + 22) + N + 3 + R + 50

clocks, where d is the step's 0 or 1. The first request is taken 2 clocks after the start. With
M = 1024, R = 4 and N = 8,064 this is 18,755 to 18,761 clocks, about 2.3 clocks a processed
sample, and 11,715 to 11,721 clocks (11.4 a sample) for N = 1,024. When the observation model
takes every beat at once, the last apply beat is sent N + 3 + R + 12 clocks after the apply
pulse and ``align_adapt_busy`` is low from the next clock. The unit test
(``dv/unit/align/run_align.py``) checks both counts on two gapless captures.

Implementation
~~~~~~~~~~~~~~

The correlation runs on a bank of 16 complex MACs, each four 18 x 16 multipliers with registered
inputs and outputs (the 18-bit operand carries y4 in the refinement). MAC b of pass p multiplies
the observation of the current beat by u from b beats earlier, out of a 16-entry delay line of u
that is cleared at the start of the pass and fed zeros after the first M beats. Each accumulator
is 45 bits per component, split into a 24-bit low part and a 21-bit high part with a registered
carry. In the refinement and gain passes MACs 0 and 1 take the outputs of two ``lbg_farrow``
filters (MAC 1 also accumulates ``u * conj(u)`` for E in the gain pass), and the other fourteen
stay idle.

``lbg_farrow`` is a four-tap FIR per component whose taps are the phase filter h[f] of the pass,
since the delay is fixed for a whole pass. Its window shifts on valid beats, and its products
are split at bit 14 into halves that are summed in separate trees, with the rounding half of y4
as one more leaf of the low tree. The 16-bit y is then floor((sum + 2) / 4) of the high sum with
the low tree's carry, which equals rounding at bit 16, so one tree gives both and no add is
wider than 22 bits. The selection scans its list one value a clock after the common shift is
known, with 36-bit powers compared as two 18-bit halves. The gain fit runs on two 18 x 18
multipliers and one ``lbg_recip``. The MAC bank with its operand selection is
``lbg_align_corr``, the selection ``lbg_align_select`` and the gain fit ``lbg_align_gain``, all
instantiated by ``lbg_align``.
