Peak-cancellation CFR
---------------------

Each chain has two identical stages in series. A stage delays its input by D samples and
subtracts the cancellation pulses of its eight CPGs:

.. code-block:: text

   y[n] = sat16( x[n - D] - sum over active CPGs i of u_i[n - D] )

Both x and u are indexed by the stage's input sample, so a pulse centred on input sample c is
subtracted from output samples c - 63 + D to c + 63 + D and lines up with the peak itself. The
contributions of all CPGs are summed exactly, and only the stage output saturates.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Large build
     - Small build
   * - Stage delay D in samples
     - 69
     - 67
   * - CPG busy span K after the centre sample (see `Allocation`_)
     - 126
     - 126
   * - Clocks from an input beat of a stage to its output beat
     - 39
     - 39
   * - Clocks from an input beat of ``lbg_cfr`` to its output beat
     - 78
     - 78

Every register of a stage advances on valid beats only, so bubbles change when a beat comes
out but never its content. The stage's output beat k carries y[Lanes*k] to
y[Lanes*k + Lanes - 1] and leaves a fixed number of clocks after input beat k, as the table
gives. While the input pauses the most recent samples stay inside the stage.

Pulse
~~~~~

One programmable complex pulse p[t], t = 0..126, serves both stages of a chain. Taps are
16-bit I and Q in Q1.15, and tap 63 is the centre. A CPG allocated to a peak centred on sample
c with complex amplitude A contributes, for t = 0..126,

.. code-block:: text

   u[c - 63 + t] = floor((A * p[t] + 2^14) / 2^15)   per component, exact complex product

The complex product is ``(A.i*p.i - A.q*p.q, A.i*p.q + A.q*p.i)``. The pulse is usually a
windowed low-pass shaped to the carrier's occupied band with ``p[63]`` close to 1.0
(``0x7FFF``), so that the cancelled peak lands on the threshold.

Detection
~~~~~~~~~

The detector compares squared magnitudes on a grid of twice the sample rate. Sample n gives
``q[2n] = I^2 + Q^2`` of x[n], and the midpoint between n and n+1 gives ``q[2n+1]`` from

.. code-block:: text

   v[n+1/2] = sat16( floor( (-x[n-1] + 9*x[n] + 9*x[n+1] - x[n+2] + 8) / 16 ) )   per component

A grid point j is a local maximum when ``q[j] > T^2``, ``q[j] > q[j-1]`` and
``q[j] >= q[j+1]``, with T the stage threshold. Its complex value z is x[n] for ``j = 2n`` or
v[n+1/2] for ``j = 2n+1``, and its centre sample c is n for ``j = 2n`` and, for a midpoint, n
when ``q[2n] >= q[2n+2]`` and n+1 otherwise. The amplitude is

.. code-block:: text

   A = z * (1 - T / |z|)

where ``1 - T/|z|`` comes from the reciprocal square root of ``q[j]`` (see `Arithmetic
primitives`_). With ``(y, e)`` the mantissa and shift that ``lbg_recip`` returns for ``q[j]``,
the stage forms the 16-bit gain and the amplitude exactly as

.. code-block:: text

   g = clamp(2^16 - floor(T * y / 2^(e + 1)), 0, 2^16 - 1)
   A = floor((z * g + 2^15) / 2^16)   per component

T is the 16-bit threshold taken as an unsigned number, and ``T^2`` is exact.

Samples are numbered from 0 at the first beat after reset or a clear, and the stage starts
from zero history. Every sample before index 0 is zero, and ``q[j]`` is taken as 0 for every grid point
``j < 0``, including the midpoints just before sample 0. Nothing is therefore detected before
sample 0, and a peak at ``j = 0`` needs only ``q[0] >= q[1]`` and the threshold.

Clock groups
~~~~~~~~~~~~

The detector takes at most one peak per clock. Grid points are grouped by the input beat that
holds their samples, so group g contains the ``2*Lanes`` points from ``2*Lanes*g`` to
``2*Lanes*g + 2*Lanes - 1`` and starts at sample ``Lanes*g``. In the large build, group g
holds q[4g] to q[4g+3], that is the samples 2g and 2g+1 and the midpoints after each.

Among the local maxima of one group, the one with the largest q is taken, and a tie goes to
the lowest grid point. Every other local maximum of the group is dropped. Because two
neighbouring grid points can never both be local maxima, a group holds at most ``Lanes`` of
them. Groups are handled in order, and each one sees the CPG state that the earlier groups
left.

Allocation
~~~~~~~~~~

A taken peak goes to the lowest-numbered free CPG of its stage. A CPG allocated to a peak
centred on sample c is busy for every later peak whose group starts at or before sample
``c + K``, so it is free again for a group that starts at ``c + K + 1`` or later. With
K = 126 the next pulse of that CPG begins no earlier than sample ``c + 64``, just after the
last tap of the current one. A taken peak that finds all eight CPGs busy is dropped.

For example, in the large build a peak centred on sample 1000 keeps its CPG busy through the
group that starts at sample 1126, and the group starting at 1128 can use it again.

``cfr_chain_drop_count[s]`` reports, for one clock, the number of peaks of stage s dropped in
one group (the local maxima that were not taken plus a taken peak that found no free CPG).
It appears 30 clocks after the stage input beat that tests the group and is at most
``Lanes``. The chain adds it to ``CFR_DROP0_COUNT`` or ``CFR_DROP1_COUNT`` and
raises ``CFR_DROP`` when it is not zero.

Enable and threshold
~~~~~~~~~~~~~~~~~~~~

Each stage takes its enable and threshold from the chain's active ``CFR_CTRL`` bit and
``CFR_THRESH0`` or ``CFR_THRESH1`` on the clock that its input beat arrives. Stage 0 sees the
beat on the clock it enters ``lbg_cfr``, and stage 1 sees the same beat 39 clocks later. Those values hold for
everything that beat does in the stage, so a commit never splits a beat.

Group g is tested with the threshold and enable of stage input beat ``g + G``, with G = 2 in
the large build and G = 3 in the small build, because the test needs the samples up to two
beyond the group. The same threshold gives both ``T^2`` and the gain of the taken peak, and a
CPG already allocated keeps its amplitude when the threshold changes.

A beat that arrives while the stage is disabled leaves it as ``x[n - D]`` unchanged (output
beat k carries ``x[Lanes*k - D]`` onward), tests no group and so drops nothing, and frees
every CPG of the stage. A pulse in progress therefore stops at that beat and does not resume. After the stage is enabled again it starts with every CPG free, and
the first group it can take is the one that its first enabled beat tests. An enable that falls
and rises again with no beat in between changes nothing, because the stage samples it only with
a beat. A disabled stage still delays by D, so the chain's timing does not change with
``CFR_CTRL``.

Chain clear
~~~~~~~~~~~

While ``chain_cfr_clear`` is asserted (the chain is disabled), every beat in flight is
discarded, the history of both stages is zeroed and every CPG is freed. The next beat accepted
is sample number 0 of both stages. The pulse RAMs keep their contents.

Pulse window
~~~~~~~~~~~~

Tap t of chain c is at APB byte address ``0x01800 + c*0x1000 + 4*t`` for t = 0..127, with I in
bits 15:0 and Q in bits 31:16. Address bits 8:2 select the tap, and bits 1:0 are ignored. A
write goes to all sixteen pulse copies of the chain (eight CPGs in each stage) at once, and a
read returns the tap from the copy of CPG 0 in stage 0.

.. list-table::
   :header-rows: 1

   * - Access
     - Condition
     - Outcome
   * - read or write
     - ``CFR_CTRL`` bit 0 or bit 1 of the chain set (active copy)
     - refused with ``pslverr``, no effect, reads as zero
   * - write, t = 0..126
     - both stages disabled
     - tap t written in every copy, every CPG of the chain freed
   * - write, t = 127
     - both stages disabled
     - accepted and ignored
   * - read, t = 0..126
     - both stages disabled
     - the tap last written
   * - read, t = 127
     - both stages disabled
     - zero

Tap 127 does not exist, so it always reads as zero and never contributes. A refused access
is answered on the clock after the request, an access to tap 127 two clocks after it and any
other access five clocks after it. An access that arrives within 32 clocks after the last clock
on which an enable of the chain was set waits until those 32 clocks have passed, because beats
accepted while CFR was enabled may still be reading the pulse, so no answer takes more than 36
clocks.

The pulse RAMs are not reset, so the pulse must be written before CFR is enabled. A tap that
has never been written reads and acts as an unknown value. The CPG amplitudes are reset to
zero, so a CPG that has not yet taken a peak contributes exactly zero, also in a 4-state
simulation. A chain that is disabled and
enabled again keeps its pulse, and so does a stage that is disabled and enabled.

Ports
~~~~~

``lbg_cfr`` is placed once in every chain. Its beats use ``lbg_beat_t`` with lane 0, the
earlier sample, in the low word.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Description
   * - ``clk``, ``rst_n``
     - 1 each
     - in
     - clock and asynchronous reset, active low
   * - ``chain_cfr_clear``
     - 1
     - in
     - synchronous clear while the chain is disabled
   * - ``hb_cfr_valid``, ``hb_cfr_data``
     - 1, 32 x Lanes
     - in
     - input beat from the interpolator
   * - ``cfr_act_valid``, ``cfr_act_data``
     - 1, 32 x Lanes
     - out
     - output beat to the actuator, 78 clocks after its input beat
   * - ``regs_cfr_enable``
     - 2
     - in
     - active ``CFR_CTRL`` bits, one per stage
   * - ``regs_cfr_threshold``
     - 2 x 16
     - in
     - active thresholds, stage 0 in the low half
   * - ``chain_cfr_win_req``
     - ``lbg_win_req_t``
     - in
     - pulse window request, valid only for this chain's window
   * - ``cfr_chain_win_rsp``
     - ``lbg_win_rsp_t``
     - out
     - exactly one response per request, at least one clock later
   * - ``cfr_chain_drop_count``
     - 2 x 2
     - out
     - dropped peaks per stage in this clock

