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

Processed sample i at integer lag k pairs x and u of reference sample 32 + i with observation
sample 32 + i + k. The search uses processed samples 0 to M-1, with ``M = 1024`` whatever the
count N, and the gain pass uses 0 to N-1. The apply pass also delivers the 18 processed samples
on either side of that range (i = -18 to N + 17), because the error stage filters the main-lobe
estimate over 37 samples. One capture takes these passes, in this order:

.. list-table::
   :header-rows: 1

   * - Pass
     - ``ref_first``
     - ``obs_first``
     - ``count``
     - Used for
   * - correlation p = 0 to 3
     - 32
     - 32 + 16p
     - M + 15
     - c(k) for k = 16p to 16p + 15
   * - refinement step 0 to 5
     - 18 - d
     - 25 + a
     - M + 15 + d
     - two candidate positions (a and d below)
   * - gain
     - 18
     - 25 + lag
     - N + 15
     - G and E over i = 0 to N-1
   * - apply
     - 0
     - 7 + lag
     - N + 51
     - the beats toward the observation model, i = -18 to N + 17

The Farrow filter of a processed sample reaches 7 observation samples before it and 8 after
it, so the first 15 beats of a refinement, gain or apply pass only fill the filter. In these
three passes the filter output that the newest sample of beat j completes is paired with x and u
of beat j - 1. In the
gain pass, for example, beat 15 + i brings o(40 + i + lag) and completes processed sample i,
whose reference 32 + i came in beat 14 + i. This offset of one beat lets the apply pass start at
reference sample 0 and still place its 15 fill beats before processed sample -18. The reference
of a pass's last beat is read but not used.

With the equalizer's two samples either side, the passes read these samples of the buffers:

.. list-table::
   :header-rows: 1

   * - Passes
     - Reference samples read
     - Observation samples read
   * - correlation and refinement
     - 17 to 1,070
     - 23 to 1,128
   * - gain
     - 18 to N + 32
     - 23 + lag to N + 41 + lag
   * - apply
     - 0 to N + 50
     - 5 + lag to N + 59 + lag

For N = 8,064 and lag 63 the apply pass ends at reference sample 8,114 and observation sample
8,186, so no pass reads outside the buffers, and the capture reader never supplies the zeros it
gives for samples outside them. The samples that the passes use lie within the processing
windows of the capture engine section.

Farrow fractional delay
~~~~~~~~~~~~~~~~~~~~~~~

The delayed observation at position m + f/64 (m an integer, f = 0 to 63) is a 16-tap filter
around m whose taps are cubic polynomials in the delay. Per component (I and Q alike),

.. code-block:: text

   y(m, f) = sat16( floor( (sum over t = 0..15 of h[f][t] * o(m - 7 + t) + 2^15) / 2^16 ) )

where ``sat16`` clamps to [-32768, 32767]. The refinement uses the same filter with two more
fraction bits,

.. code-block:: text

   y4(m, f) = clamp( floor( (sum over t = 0..15 of h[f][t] * o(m - 7 + t) + 2^13) / 2^14 ),
                     -2^17, 2^17 - 1 )

which is about four times y(m, f). The taps h[f][t] are 18-bit Q2.16 values. They come from the
64 polynomial coefficients C[p][t] (Q2.16) and a gain correction K[f] per phase (Q1.17) by one
exact rounding:

.. code-block:: text

   H[f][t] = sum over p = 0..3 of C[p][t] * f^p * 64^(3-p)
   h[f][t] = floor( (H[f][t] * K[f] + 2^34) / 2^35 )

.. list-table::
   :header-rows: 1

   * - t
     - C[0][t]
     - C[1][t]
     - C[2][t]
     - C[3][t]
   * - 0
     - 0
     - -471
     - 418
     - 53
   * - 1
     - 0
     - 1714
     - -1644
     - -70
   * - 2
     - 0
     - -4083
     - 4194
     - -111
   * - 3
     - 0
     - 8252
     - -9052
     - 800
   * - 4
     - 0
     - -15638
     - 18378
     - -2740
   * - 5
     - 0
     - 29755
     - -38148
     - 8393
   * - 6
     - 0
     - -65791
     - 96892
     - -31101
   * - 7
     - 65536
     - 695
     - -131072
     - 64841
   * - 8
     - 0
     - 66995
     - 63388
     - -64847
   * - 9
     - 0
     - -34752
     - 3640
     - 31112
   * - 10
     - 0
     - 21414
     - -13009
     - -8405
   * - 11
     - 0
     - -12939
     - 10187
     - 2752
   * - 12
     - 0
     - 7479
     - -6665
     - -814
   * - 13
     - 0
     - -3988
     - 3863
     - 125
   * - 14
     - 0
     - 1791
     - -1852
     - 61
   * - 15
     - 0
     - -526
     - 575
     - -49

``rtl/adapt/gen_farrow_coeffs.py`` designs the coefficients and writes them, with the gain
corrections and the 64 phase filters, into ``lbg_farrow_coeffs_pkg`` (``FarrowPoly``,
``FarrowPhaseGain`` and ``FarrowPhaseTaps``), which is the reference for every value in this
section. The coefficients are a weighted least-squares fit of the ideal delay
``exp(j 2 pi F f/64)`` over all 64 delays, with the occupied band ``|F| <= 0.1934`` of the DPD
rate weighted 10 and ``0.1934 < |F| <= 0.40`` weighted 1 (weights on the squared error). The fit
is constrained so that f = 0 is the identity (h[0][7] = 65536, every other tap zero) and the
polynomials reach the one-sample shift at f = 64 (tap 8). The shift stays exact after rounding,
because C[3][t] is set so that the four coefficients of each tap sum to it. The identity makes
y(m, 0) = o(m), and the constraint at 64 keeps the delay continuous across an integer lag, which
the refinement relies on. The unconstrained fit puts C[2][7] slightly below -2, so it is held at
-131072 and the others are fitted again, which costs under 0.1 dB. The adjacent channel of both
builds lies between 0.20 and 0.50 of the DPD rate, and the fit up to 0.40 keeps the distortion
there near its true size for the engine. A filter fitted to the occupied band alone would show
the engine that distortion attenuated, so the loop would correct it too little.

K[f] is ``round(2^17 / G(f))``, where G(f) is the band average of the real part of
``H_f(F) exp(-j 2 pi F f/64)`` for the polynomial filter H[f] / 2^34, taken on 2,001 points
over the occupied band. It makes the in-phase gain of every phase one. Without it the gain
changes by about 50 ppm from phase 0 to phase 1, while the correlation power one 1/64 step
away from the true delay falls by only about 115 ppm, so the refinement of a delay near an
integer lag could be pulled one step aside. K[0] = 2^17, so phase 0 is the identity and
y4(m, 0) = 4 o(m) exactly.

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
     - 131055
     - 131052
     - 131049
     - 131047
     - 131046
   * - 8 to 15
     - 131046
     - 131046
     - 131047
     - 131048
     - 131050
     - 131052
     - 131054
     - 131057
   * - 16 to 23
     - 131059
     - 131062
     - 131065
     - 131068
     - 131071
     - 131074
     - 131077
     - 131079
   * - 24 to 31
     - 131081
     - 131084
     - 131086
     - 131087
     - 131089
     - 131090
     - 131091
     - 131091
   * - 32 to 39
     - 131091
     - 131091
     - 131091
     - 131090
     - 131089
     - 131087
     - 131086
     - 131084
   * - 40 to 47
     - 131081
     - 131079
     - 131076
     - 131074
     - 131071
     - 131068
     - 131065
     - 131062
   * - 48 to 55
     - 131059
     - 131057
     - 131054
     - 131052
     - 131050
     - 131048
     - 131047
     - 131046
   * - 56 to 63
     - 131046
     - 131046
     - 131047
     - 131049
     - 131052
     - 131055
     - 131060
     - 131065

The error of phase f is ``E(F) = sum over t of h[f][t] exp(j 2 pi F (t-7)) - exp(j 2 pi F f/64)``.
Its mean of ``|E|^2`` over the occupied band is what a flat-spectrum signal loses as NMSE, and
the error up to 0.30 of the rate bounds what the adjacent channel loses.
``python3 rtl/adapt/gen_farrow_coeffs.py --check`` measures, on the quantized taps and at each
of the 64 delays, the band-averaged error (8,001 points over the band), the largest error at
0 to 0.30 of the rate (6,001 points, the same as at -0.30 to 0 because the taps are real) and
the error at 0.40. It fails when a band-averaged error is above -46.0 dB or an error up to 0.30
is above -40.0 dB, and when the committed package differs from a fresh design. The figures
below are from that check.

.. list-table::
   :header-rows: 1

   * - Delay f/64
     - Band-averaged error (dB)
     - Peak error up to 0.30 (dB)
     - Error at 0.40 (dB)
   * - 0
     - exact
     - exact
     - exact
   * - 1 (and 63)
     - -81.7 (-81.9)
     - -56.3 (-56.3)
     - -47.9 (-47.8)
   * - 8 (and 56)
     - -70.1 (-70.1)
     - -44.6 (-44.5)
     - -37.5 (-37.5)
   * - 16 (and 48)
     - -72.2 (-72.1)
     - -49.6 (-49.7)
     - -55.3 (-55.7)
   * - 24 (and 40)
     - -71.3 (-71.3)
     - -54.3 (-54.3)
     - -36.0 (-36.0)
   * - 32
     - -69.5
     - -48.8
     - -32.8
   * - worst of the 64 delays
     - -69.4 (at 33)
     - -44.5 (at 56)
     - -32.8 (at 32)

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

   c(k) = sum over n = 0..M-1 of o(32 + n + k) * conj(u(32 + n))        k = 0..63

computed exactly (no component exceeds 2^41 in magnitude). Correlation pass p gives
c(16p) to c(16p + 15). Pass 0 selects among its own 16 values in lag order. Each later pass
selects among the list formed by the best value so far followed by its 16 values in lag order,
so an earlier lag keeps its place on a tie. The lag L of the value that survives pass 3 is the
integer lag, and its c(L) goes on to the refinement. When L is 0 or 63 the true delay may lie
outside the search, where the refinement cannot reach it, so the unit flags the capture (Low
signal and edge lags below).

Fractional refinement
~~~~~~~~~~~~~~~~~~~~~

The refinement searches positions q = 64*lag + frac (0 to 4095) on the Farrow grid. The
correlation at position q is

.. code-block:: text

   r(q) = sum over n = 0..M-1 of y4(32 + n + floor(q/64), q mod 64) * conj(u(32 + n))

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
sample 25 + a. The upper filter takes the observation of the current beat and the lower one the
observation of the beat before when d = 1, so beat j = 15 + d + n completes processed sample n
of both candidates, and u(32 + n) came in beat 14 + d + n because the reference starts at
18 - d. When q - s < 0 the lower filter still runs at position 0, and its result is discarded.

Gain fit
~~~~~~~~

With the delayed observation ``o_d(i) = y(32 + i + lag, frac)`` of processed sample i, the gain
pass accumulates

.. code-block:: text

   G = sum over i = 0..N-1 of o_d(i) * conj(u(32 + i))       each component below 2^44
   E = sum over i = 0..N-1 of |u(32 + i)|^2                  0 <= E < 2^44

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

Low signal and edge lags
~~~~~~~~~~~~~~~~~~~~~~~~

Every pass has a fixed length, so no input can hang the unit. When all 64 correlations are zero
the rules above give lag 0 and frac 0 by themselves, and ``align_adapt_no_peak`` is set. When E
is zero or G is zero, the gain is zero (re = im = 0, exp = 0), the inverse is the largest value
the format holds (re = 131071, im = 0, exp = 127), and ``align_adapt_no_gain`` is set. A noisy
capture simply gives the lag, fraction and gain of its largest correlation.

``align_adapt_edge`` is set when the integer lag L of the correlation search, before the
refinement, is 0 or 63. A delay just below zero or just beyond 63 samples puts the peak on such
a lag, the refinement stops at the end of the grid, and the capture would be processed up to
half a sample off. The final position may still leave that lag (L = 63 can refine to lag 62, and
L = 0 to lag 1), and the flag follows L all the same. A capture whose correlations are all zero
has L = 0, so it carries both ``align_adapt_no_peak`` and ``align_adapt_edge``. The unit runs
every pass of a flagged capture as usual and leaves the decision to the engine. The three flags
are valid with the result.

Apply pass
~~~~~~~~~~

After ``adapt_align_apply`` the unit streams N + 36 beats (``lbg_pass_beat_t``) on
``align_model_beat``, one per processed sample i = -18 to N + 17, with x(32 + i), u(32 + i) and
``o = o_d(i)``, ``first`` on i = -18 and ``last`` on i = N + 17. The first 15 reader beats of the
pass only fill the filter. The output leaves through a 16-entry FIFO, and a reader beat is
taken only while a credit guarantees room for its result, so a stalled observation model stalls
the reader and loses nothing.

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
   * - ``align_adapt_edge``
     - logic
     - out
     - integer lag of the search at 0 or 63, valid with the result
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

   T = 4 * (M + 15 + R + 36) + sum over the six steps of (M + 15 + d + R + 25)
       + N + 15 + R + 53
     = 10 M + 11 R + N + 512 + sum of d

clocks, where d is the step's 0 or 1. The first request is taken 2 clocks after the start. With
M = 1024, R = 4 and N = 8,064 this is 18,860 to 18,866 clocks, about 2.3 clocks a processed
sample, and 11,820 to 11,826 clocks (11.5 a sample) for N = 1,024.

The apply pass request is taken 2 clocks after the apply pulse. When the observation model
takes every beat at once, each apply beat leaves the unit 13 clocks after the unit took the
reader beat that completes it, so the last apply beat is sent N + 51 + R + 14 clocks after the
clock of the apply pulse, and ``align_adapt_busy`` is low from the next clock. For example a pulse in clock 100
with N = 1,024 and R = 4 gives the last apply beat in clock 1,193. A reader with gaps or an
observation model that holds a beat only makes it later. The unit test
(``dv/unit/align/run_align.py``) checks both counts on two gapless captures, and on every other
capture that the last apply beat is not sent sooner and that busy falls in the clock after it.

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

``lbg_farrow`` is a 16-tap FIR per component whose taps are the phase filter h[f] of the pass,
since the delay is fixed for a whole pass. Its window shifts on valid beats. The 34-bit
products are split at bit 14 into a signed high part and a 14-bit low part, and the two sets of
halves are summed in separate four-level trees, to H (24 bits) and L (18 bits), so that the
exact sum is ``H * 2^14 + L``. The next stage forms ``V = H + floor(L / 2^14)``, with bit 13 of L
as carry-in when y4 is wanted, which gives y4 before its clamp. The 16-bit y is
``floor((V + 2) / 4)``, which equals rounding the exact sum at bit 16, and the last stage forms it
as ``floor(V / 4)`` plus bit 1 of V while it compares V with the clamp limits. One tree thus
gives both results, and no add is wider than 25 bits. From a valid input to its result the
filter takes 8 clocks: the tap and window registers, the product registers, the four tree
levels, the final add and the rounding.

The selection scans its list one value a clock after the common shift is known, with 36-bit
powers compared as two 18-bit halves. The gain fit runs on two 18 x 18
multipliers and one ``lbg_recip``. The MAC bank with its operand selection is
``lbg_align_corr``, the selection ``lbg_align_select`` and the gain fit ``lbg_align_gain``, all
instantiated by ``lbg_align``.
