Quality monitor
---------------

``lbg_quality`` measures each processed capture from the main-lobe model's beats. It sums the
energy of the wanted signal x and of the error e over every beat, filters the main-lobe
signal ml with the programmable channel filter, and sums the energy of the filter output
(inside) and of what the filter removes (outside). After the last beat it converts the sums to
base-2 logarithms and reports NMSE, adjacent-channel power and the reference energy. The
main-lobe signal of a beat is ``ml_q = x + e`` of the same sample, which the observation model
forms after its error low-pass (error stage), so the adjacent-channel power is taken on the
signal whose error the accumulator sees. The
control compares two figures with a subtraction, so no divider is needed anywhere.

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
   * - ``model_quality_beat``
     - ``lbg_ml_beat_t``
     - in
     - one processed sample per valid, first and last marked, never stalled
   * - ``regs_quality_taps``
     - ``logic signed [QualityTaps-1:0][QualityCoefWidth-1:0]``
     - in
     - unique channel-filter coefficients h[0] to h[31], h[31] the centre
   * - ``quality_adapt_done``
     - logic
     - out
     - one-clock pulse when the figures of a capture are final
   * - ``quality_adapt_result``
     - ``lbg_quality_t``
     - out
     - the figures, held from done until the next done

The unit takes a beat on every clock, and beats may also come with gaps. A capture is the
beats from one with ``first`` set to the next one with ``last`` set, numbered n = 0 to N-1.
Every capture must begin with a ``first`` beat, and a ``first`` beat restarts every sum, also
in the middle of a capture. The next capture may begin on the clock after a ``last`` beat.

Energies
~~~~~~~~

All sums are exact unsigned integers of 48 bits. For a capture of N beats, with every
component a signed 16-bit integer:

.. code-block:: text

   E_ref = sum over n = 0..N-1 of  x_I(n)^2 + x_Q(n)^2
   E_err = sum over n = 0..N-1 of  e_I(n)^2 + e_Q(n)^2
   E_in  = sum over n = 62..N-1 of y_I(n)^2 + y_Q(n)^2
   E_out = sum over n = 62..N-1 of g_I(n)^2 + g_Q(n)^2

For N up to 8,064 none of them can overflow: E_ref and E_err stay below 2^44, E_in below 2^46
and E_out below 2^48. Longer captures are outside the contract and wrap modulo 2^48.

Channel filter
~~~~~~~~~~~~~~

The channel filter is a symmetric real FIR of 63 taps at the DPD rate, applied to I and Q
alike. Its unique coefficients h[k], k = 0 to 31, are signed Q1.17 (value h[k] / 2^17, from -1
to 1 - 2^-17), and the full response is h[0], h[1], ..., h[31], ..., h[1], h[0]. The output
is counted only where the whole span lies inside the capture, so the first 62 beats of a
capture produce no output and nothing outside the capture is ever read. For n = 62 to N-1 and
each component separately, with integer arithmetic and ``floor`` the floor of a division:

.. code-block:: text

   p[k] = ml(n - k) + ml(n - 62 + k)        k = 0..30
   p[31] = ml(n - 31)
   q[k] = floor(p[k] * h[k] / 2^8)          k = 0..31
   S    = q[0] + q[1] + ... + q[31]
   y(n) = clamp(floor((S + 2^8) / 2^9), -65536, 65535)
   g(n) = ml(n - 31) - y(n)

So y is the filtered ml rounded to whole units of ml and saturated to 17 bits, and g is the
power that the filter rejects, measured against the sample at the centre tap. We take the
outside power from the complementary filter rather than from ``sum |ml|^2 - E_in``, because
a difference of two large sums would turn a passband ripple of 0.01 dB into an outside power
near -26 dBc. With the complement, the passband error ``|1 - H|`` is what leaks into the
outside figure. Saturation never happens when the coefficients' absolute values add up to
less than 2.

The coefficients are sampled once per capture, in clock cycle t + 2 for a first beat on the
port in cycle t, so the register block must hold them steady then. A change at any other time
takes effect with the next capture, and the last beats of one capture never see the next
capture's coefficients, even when it follows on the next clock. The reset values are the register block's. We suggest the 63-tap least-squares
lowpass that ``rtl/adapt/gen_quality_filter.py`` designs, with its passband to 0.1934 of the
DPD rate (the occupied band of the 400 MHz carrier in the large build and of the 200 MHz
carrier in the small build) and its stopband from 0.25. Quantized, it keeps ``|1 - H|`` at
-63.5 dB or less over the passband, so the outside figure of a clean carrier is about -64 dB
below the inside, and ``|H|`` at -42.9 dB or less over the stopband. The part of the spectrum
between 0.1934 and 0.25 is split between inside and outside by the filter's transition. The
coefficients h[0] to h[31] are:

.. code-block:: text

   36, -46, -56, 80, 113, -108, -213, 110, 361, -53, -551, -101, 754, 392, -919, -850,
   970, 1486, -804, -2283, 295, 3195, 723, -4144, -2504, 5034, 5627, -5763, -12169, 6242,
   41123, 59127

Logarithm
~~~~~~~~~

Every figure is a base-2 logarithm in signed Q8.8 (``lbg_log2_t``, value L / 256). For an
energy E > 0 the logarithm is defined as below, where ``clz48(E)`` is the number of leading
zeros of E as a 48-bit word, ``>>`` is a right shift of a non-negative integer and T is a
table of 33 entries.

.. code-block:: text

   T[i] = floor(4096 * log2(1 + i/32) + 1/2)     i = 0..32
   z = clz48(E)                                  0..47
   m = (E << z) mod 2^48                         bit 47 of m is set
   i = (m >> 42) mod 32
   r = (m >> 34) mod 256
   t = T[i] + (((T[i+1] - T[i]) * r) >> 8)
   L(E) = 256 * (47 - z) + ((t + 8) >> 4)

The table starts 0, 182, 358, 530, 696 and ends 3812, 3908, 4003, 4096, and no entry is a
tie. The interpolation is within 0.58 of the last bit of the exact ``256 * log2(E)`` for every
E. Some values: L(1) = 0, L(2) = 256, L(3) = 406, L(10) = 850, L(1000) = 2551 and
L(2^48 - 1) = 12288. The logarithm of a zero energy is the code ``0x8000`` (-128.0), which no
nonzero energy can give.

Figures
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``ref_energy``
     - L(E_ref), or ``0x8000`` when E_ref = 0
   * - ``nmse``
     - ratio(E_err, E_ref)
   * - ``acp``
     - ratio(E_out, E_in)

with ``ratio(num, den)`` = ``0x7FFF`` when den = 0 (whatever num is), ``0x8000`` when num = 0
and den > 0, and L(num) - L(den) otherwise, which lies between -12288 and 12288. A figure in
decibels is ``10 * log10(2) * L / 256``, so an NMSE of -35 dB reads about -2977 and an
adjacent-channel power of -40 dBc about -3402. A capture shorter than 63 beats has
E_in = E_out = 0 and so an ``acp`` of ``0x7FFF``, but the engine never processes fewer than
1,024 samples. Because the codes for zero sit at the ends of the range, a control that
subtracts a margin from a figure should do it in 17 bits.

Timing
~~~~~~

If the last beat of a capture is on the port in clock cycle t, ``quality_adapt_done`` is high
in cycle t + 25, and ``quality_adapt_result`` carries that capture's figures from cycle t + 25
until the cycle of the next done, when it changes to the next capture's. After reset the
result is all zeros until the first done.

Implementation
~~~~~~~~~~~~~~

The filter keeps a 63-sample history that moves only on valid beats, adds the symmetric
pairs, and multiplies them by the 32 coefficients in 64 multipliers of 17x18 bits. The
products go through a five-level adder tree, one level a clock, and x and e wait in a delay
line so that all four sums use the same stages. Each sum is accumulated in two 24-bit halves,
the upper half adding the lower half's carry one clock later. The logarithm takes a
leading-zero count over 16-bit groups, a shift by whole groups and then by bits, the table
lookup, an 8x8 interpolation product and two additions, one stage each.

The directed unit testbench (``dv/unit/quality``) drives ten captures against
``dv/unit/quality/quality_model.py``, a model of this section. They cover a carrier
with distortion on the suggested filter, random samples and coefficients, full-scale captures
of 8,064 beats with saturating coefficients, zero energies, captures of 70, 10 and 1 beats,
random gaps, captures on consecutive clocks, coefficient changes after the sample point and
a reset in mid-capture.
