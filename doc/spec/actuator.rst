GMP actuator
------------

The actuator computes, for every sample n at its input,

.. code-block:: text

   a[n] = sat16( round14( sum over b of x[n - d_b] * G_b(m[n - e_b]) ) )

with the delays d_b and e_b (0 to 7) of ``GMP_X_DELAY`` and ``GMP_MAG_DELAY``. Samples before
the chain was enabled are zero. Its delay is zero samples: a[n] depends on x up to n.

Magnitude
~~~~~~~~~

``m[n] = min(isqrt(I^2 + Q^2), 32767)``, where ``isqrt`` is the exact integer square root
(the floor of the real root). The top six bits ``m >> 9`` are the LUT index k and the low nine
bits ``m & 511`` are the fraction f.

Working LUT
~~~~~~~~~~~

A coefficient slot holds 64 complex base values ``B_b[k]`` per branch, 16-bit I and Q in Q2.14
(``0x4000`` is a gain of 1.0). Entry k is the gain at ``k/64`` of full scale. The preload writes
each working-LUT entry as the base value and the halved slope, computed per component:

.. code-block:: text

   S[k]  = clamp(floor((B[k+1] - B[k] + 1) / 2), -32768, 32767)   for k = 0..62
   S[63] = S[62]

Gain and product
~~~~~~~~~~~~~~~~

Per component, and exactly in integers:

.. code-block:: text

   G = B[k] + floor((f * S[k] + 128) / 256)               18-bit signed
   P = x * G                                               complex product, exact
   round14(v) = floor((v + 8192) / 16384)
   sat16(v)   = clamp(v, -32768, 32767)

The complex product is ``P.i = x.i*G.i - x.q*G.q`` and ``P.q = x.i*G.q + x.q*G.i``. The eight
products are summed exactly before ``round14``, and each component saturates on its own. Every
output sample with a saturated component counts once in ``DPD_SAT_COUNT``.

With ``DPD_CTRL`` bit 0 set the actuator outputs ``a[n] = x[n - d_0]`` unchanged.

Each output sample uses the half of the ping-pong set that the switcher selects for its sample
number, for all eight branches. The float64 reference evaluates the same base values with the
exact slope ``B[k+1] - B[k]`` (the slope of entry 62 again at entry 63), the real magnitude
clamped at 32767 and no rounding, and the fixed-point result must stay within -60 dB of output
rms of it across a 20 dB input range.

Ports
~~~~~

``lbg_gmp_actuator`` sits between CFR stage 1 and the blanking stage of each chain. Every
output is a flop. Cycle numbers below count from the clock in which a beat's
``cfr_act_valid`` is high.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Description
   * - ``clk``, ``rst_n``
     - 1 each
     - in
     - clock, asynchronous reset (active low)
   * - ``chain_act_clear``
     - 1
     - in
     - chain disabled, clears the history and drops beats in flight
   * - ``cfr_act_valid``, ``cfr_act_data``
     - 1, 32 x Lanes
     - in
     - input beat, lane 0 (the earlier sample) low
   * - ``switcher_act_sel``
     - 2 x Lanes
     - in
     - per lane ``{half, blank}`` of a beat, ``SwitchLead`` (4) clocks after its valid
   * - ``switcher_act_lut_write``
     - 520 (``lbg_lut_write_t``)
     - in
     - working-LUT write: one entry of all eight branches into one half
   * - ``regs_act_x_delay``, ``regs_act_mag_delay``
     - 8 x 3 each
     - in
     - active ``d_b`` and ``e_b``, branch b in bits 3b+2:3b
   * - ``regs_act_bypass``
     - 1
     - in
     - active ``DPD_CTRL`` bit 0
   * - ``act_blank_valid``, ``act_blank_data``
     - 1, 32 x Lanes
     - out
     - output beat, 36 clocks after its input beat
   * - ``act_blank_blank``
     - Lanes
     - out
     - blank bit of each lane, carried from ``switcher_act_sel``
   * - ``act_chain_sat_count``
     - 2
     - out
     - samples of the output beat that saturated (0 to Lanes)

Pipeline and timing
~~~~~~~~~~~~~~~~~~~

The actuator is a plain valid pipeline. It never stalls, takes one beat per clock at most and
gives exactly one output beat per input beat, in order. Only the history moves on valid beats,
so bubbles change when a result appears and never its value. The delays apply across lanes,
so in the large build lane 1 of a beat with ``d_b`` = 1 uses lane 0 of the same beat.

.. list-table::
   :header-rows: 1

   * - Clock
     - Event
   * - c
     - beat on ``cfr_act_data``, its magnitude starts in ``lbg_magnitude``
   * - c + 4
     - lane selects on ``switcher_act_sel``
   * - c + 23
     - beat enters the tap line, delays and bypass are sampled
   * - c + 24
     - working-LUT read (``ActLutReadDelay``)
   * - c + 25 to c + 30
     - RAM data, its output register, ``f * S``, ``G``, the four real products, the complex
       sums
   * - c + 31 to c + 33
     - adder tree over the eight branches, one level per clock
   * - c + 34, c + 35
     - ``round14``
   * - c + 36
     - ``sat16`` or bypass, ``act_blank_valid`` high

The latency is therefore 36 clocks in both builds, and a beat in bypass takes the same path
length. We pad the magnitude by three clocks after its 20-clock pipeline so the read falls
exactly on c + 24, which is the clock the switcher counts on to know when a half stops being
read.

Working-LUT organization
~~~~~~~~~~~~~~~~~~~~~~~~

Every branch has one ``lbg_ram_1r1w`` of 64 words by 64 bits per lane and per half, so a chain
holds 32 working-LUT RAMs in the large build and 16 in the small build. A lane reads only its own
RAM, one word per branch and sample, at address ``k = m >> 9``. The two lanes of a branch hold
identical contents, because every write goes to all lanes.

.. list-table::
   :header-rows: 1

   * - Word bits
     - Field
   * - 15:0
     - ``B[k]``, I
   * - 31:16
     - ``B[k]``, Q
   * - 47:32
     - ``S[k]``, I
   * - 63:48
     - ``S[k]``, Q

A write on ``switcher_act_lut_write`` puts word ``data[b]`` into entry ``entry`` of branch b,
for all eight branches, in every lane's RAM of half ``half``. It is registered once inside the
actuator, so a write presented in clock t reaches the RAM in clock t + 1. A beat of clock c that
reads half h then sees a write to h presented in clock t when ``t <= c + 22`` and does not see it
when ``t >= c + 24``. A write to h in clock ``c + 23`` would meet the read in the RAM, and the
writer must never present one. For example, if the last beat that reads half 1 has its valid in
clock 100, the first write into half 1 may come in clock 124, and after a last write in clock
200 the first beat that may read half 1 has its valid in clock 178.

Each lane reads the half its select names, and all eight branches of that sample read the
same half. A lane whose blank bit is set reads neither half. The halves of the two lanes of a
beat are independent, so a switch on an odd sample number is seen inside one beat.

Bypass
~~~~~~

In bypass the output is ``x[n - d_0]`` with the tap line and history of normal operation, so
leaving bypass needs no refill. Working-LUT reads go on as usual, and bypassed samples never
count as saturated.

Configuration changes
~~~~~~~~~~~~~~~~~~~~~

A beat uses the values of ``regs_act_x_delay``, ``regs_act_mag_delay`` and ``regs_act_bypass``
present in clock c + 23, the clock in which it enters the tap line, and both lanes use the same
values. A change affects only which history samples are picked. The history itself is kept, so
the first beat after a commit that changes ``d_b`` already uses ``x[n - d_b]`` with the new
``d_b`` and the samples before the commit. Beats already past the tap line finish with the old
values. Because ``COMMIT`` changes every active copy in one clock, a beat never mixes old and
new values.

Clear
~~~~~

While ``chain_act_clear`` is high the history of x and of the magnitude is zero and beats are
dropped. A beat of clock c is dropped when ``chain_act_clear`` is high in any clock from c to
c + 35. It produces no output, and it reads no working LUT when the clear came by c + 23. Beats
that arrive after the clear start from zero history. The working LUTs keep their contents, and writes are taken during a
clear.

Blanked samples and saturation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The blank bit of each lane travels with the beat to ``act_blank_blank``. The data of a blanked
lane is undefined, since it reads no working LUT, and the blanking stage replaces it with zero.
``act_chain_sat_count`` is valid with ``act_blank_valid`` and zero in every other clock. It
counts the lanes of the beat that are neither blanked nor bypassed and have a component that
``sat16`` clipped.

Accuracy
~~~~~~~~

The unit testbench in ``dv/unit/gmp`` checks the RTL bit for bit against a fixed-point model
written from this section, with random LUT contents including full-scale steps between entries,
random delays, bypass, lane selects, writes at the earliest allowed clocks, clears and input
gaps. ``dv/unit/gmp/gmp_error.py`` runs the same model against the float64 reference on an
OFDM-like signal that occupies 0.39 of the DPD rate and is hard clipped to 8 dB PAPR. Its LUT set
has a mild expansion on branch 0 and small memory terms, with the reset delays. The error is
highest at the lowest level, where the output rounding dominates, and stays below the -60 dB
target across the 20 dB range.

.. list-table::
   :header-rows: 1

   * - Input rms (dBFS)
     - Error (dB of output rms)
   * - -30
     - -67.5
   * - -20
     - -74.1
   * - -10
     - -77.0
