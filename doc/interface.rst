Lubango-DPD interface specification
===================================

This is the contract at the ports and registers of ``lbg_top``. It is written so that a
testbench and a reference model can be built from it without reading the RTL. The unit
sections that follow the top-level material give the number formats and rounding points of
every datapath unit, so the reference model can match the design bit for bit.

Builds
------

One source gives two builds. The small build is selected by the ``LBG_SMALL`` define, which
its file list ``rtl/lbg_small.f`` sets, and ``lbg_pkg`` derives every size from it.

.. list-table::
   :header-rows: 1

   * - Constant (``lbg_pkg``)
     - Large build
     - Small build
   * - ``NumChains``
     - 4
     - 1
   * - ``Lanes`` (DPD samples per clock)
     - 2
     - 1
   * - Input rate at 491.52 MHz
     - one sample per clock
     - one sample every other clock
   * - ``NumBeams`` / ``NumSlots``
     - 16 / 18
     - 8 / 10
   * - ``m_axis_dac`` and ``s_axis_obs`` tdata
     - 64 bits
     - 32 bits

Every clocked element runs on ``clk`` (491.52 MHz). ``rst_n`` is asynchronous and active
low. It is synchronized inside the block by two flops, so the design leaves reset on the third
rising edge of ``clk`` after ``rst_n`` rises.

Top-level ports
---------------

Per-chain ports are packed arrays indexed by chain (``[NumChains-1:0]``). A complex sample
always has I in bits 15:0 and Q in bits 31:16, two's complement. A beat of several lanes
carries lane 0, the earlier sample, in the low 32 bits.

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
   * - ``s_axis_tx_tvalid``, ``s_axis_tx_tready``
     - NumChains
     - in, out
     - transmit input handshake
   * - ``s_axis_tx_tdata``
     - NumChains x 32
     - in
     - one complex sample per beat
   * - ``s_axis_beam_tvalid``, ``s_axis_beam_tready``
     - NumChains
     - in, out
     - beam command handshake
   * - ``s_axis_beam_tdata``
     - NumChains x 64
     - in
     - beam command (see `Beam commands`_)
   * - ``m_axis_dac_tvalid``, ``m_axis_dac_tready``
     - NumChains
     - out, in
     - DAC output handshake
   * - ``m_axis_dac_tdata``
     - NumChains x (32 x Lanes)
     - out
     - predistorted samples, lane 0 low
   * - ``s_axis_obs_tvalid``
     - 1
     - in
     - observation beat valid
   * - ``s_axis_obs_tready``
     - 1
     - out
     - held high
   * - ``s_axis_obs_tdata``
     - 32 x Lanes
     - in
     - observation samples, lane 0 low
   * - ``s_axis_obs_tid``
     - 2
     - in
     - chain the observation belongs to
   * - ``s_axis_obs_tuser``
     - 3
     - in
     - bits 1:0 coupler port, bit 2 ADC over-range
   * - ``paddr``
     - 20
     - in
     - APB4 byte address
   * - ``psel``, ``penable``, ``pwrite``
     - 1 each
     - in
     - APB4 control
   * - ``pwdata``, ``prdata``
     - 32 each
     - in, out
     - APB4 data
   * - ``pstrb``
     - 4
     - in
     - APB4 write strobes
   * - ``pprot``
     - 3
     - in
     - accepted and ignored
   * - ``pready``, ``pslverr``
     - 1 each
     - out
     - APB4 completion and error
   * - ``irq``
     - 1
     - out
     - level interrupt, OR of the enabled sticky status bits

The ``tlast``, ``tkeep`` and ``tstrb`` signals are not used by any stream.

Sample numbering and the chain's content
----------------------------------------

Each chain numbers the DPD-rate samples it produces from 0 after it is enabled. Lane l of
output beat m is sample ``Lanes*m + l``. Every beam-related number (start samples, status,
capture triggers) is a 48-bit sample number of this count, compared modulo 2^48 as a signed
difference.

The datapath never stalls and never drops a sample. Every stage produces exactly one output
sample for each input sample, in order, and its output sample n depends only on its input
samples up to n. Bubbles in the input therefore change when a sample appears, never its
value. The content of the chain is the composition of its stages:

.. code-block:: text

   h = interpolate(x)        half-band interpolator, two samples per input sample
   c1 = cfr_stage(h, 0)      CFR stage 0
   c2 = cfr_stage(c1, 1)     CFR stage 1
   a = actuate(c2, sel)      GMP actuator with the beam schedule's set selects
   y[n] = 0 if blank(n) else a[n]

Input sample k of the chain (the k-th beat accepted on ``s_axis_tx`` after enable) produces
``h[2k]`` and ``h[2k+1]``. After enable every stage starts from zero history, so any input
sample with a negative index is taken as zero. The unit sections give each function exactly,
including its delay in samples.

Chain enable and flow control
-----------------------------

A chain is enabled by its bit in ``CHAIN_ENABLE``, which the chain registers, so an enable
or a disable takes effect one clock after the bit changes. While it is disabled
``s_axis_tx_tready`` and ``m_axis_dac_tvalid`` are low, queued output is discarded and its
history is cleared. An input beat accepted in the clock in which the bit falls is dropped,
like every beat in flight at the disable. A
chain leaves reset, and is enabled, in the TX-off state with no active coefficient half, so
it outputs zeros until its first beam command switches.

Admission is by credit. The chain accepts an input beat only when the output FIFO
(``OutFifoDepth`` = 256 beats) has room for every beat the input beat will produce, one in the
large build and two in the small build. The small build also accepts at most one input beat
every other clock. With ``m_axis_dac_tready`` held high the chain sustains one input sample
per clock (large) or one every other clock (small). ``m_axis_dac`` follows AXI4-Stream rules:
once ``tvalid`` is high, it and ``tdata`` hold until ``tready``. The one exception is a chain
disable, which discards the queued output at once, so ``tvalid`` can fall without a transfer
once the disable takes effect. At most
``OutFifoDepth`` output beats are ever outstanding, counted from the accepted input beats to the
beats taken on ``m_axis_dac``.

Chain timing
~~~~~~~~~~~~

The chain's latency up to the actuator is fixed. Let an input beat be accepted in clock a
(``s_axis_tx_tvalid`` and ``s_axis_tx_tready`` both high). It enters the interpolator in clock
a+1, and its first output beat (samples ``h[2k]`` and ``h[2k+1]`` in the large build, ``h[2k]``
alone in the small build) is at the actuator input in clock a+89. The capture engine sees that
beat, with its actuator output, on its tap in clock a+126. In the small build the second beat,
``h[2k+1]``, follows one clock later. The time from the actuator to ``m_axis_dac`` depends on
the output FIFO's occupancy, so the capture section times the observation from the DAC
handshake, not from the tap. While ``m_axis_dac_tready`` has stayed high the FIFO holds nothing,
and every beat is taken 4 clocks after it is on the tap.

Beam commands
-------------

.. list-table::
   :header-rows: 1

   * - tdata bits
     - Field
     - Meaning
   * - 47:0
     - ``start``
     - sample number at which the command takes effect
   * - 52:48
     - ``beam``
     - beam id, ``NumBeams-1`` or less, or 31 for TX off
   * - 53
     - ``capture``
     - request a capture of this dwell
   * - 63:54
     - reserved
     - ignored

Each chain queues up to ``CmdQueueDepth`` = 8 commands, and ``s_axis_beam_tready`` is low
while the queue is full. Commands execute strictly in order. The switcher section gives the
switch rule, the preload time and the late and invalid cases.

Observation stream
------------------

``s_axis_obs`` carries ``Lanes`` observation samples per beat from the shared observation
ADC, tagged with the chain (``tid``) and the coupler port (``tuser[1:0]``). ``tuser[2]`` flags
ADC over-range. The stream cannot be stalled, so ``tready`` is always high.

Address map
-----------

APB addresses are byte addresses and every register is 32 bits wide at a 4-byte aligned
address. The map is the same in both builds. Ranges of chains that a build does not have
answer with ``pslverr``, as does every address not listed here.

.. list-table::
   :header-rows: 1

   * - Range
     - Content
     - Section
   * - ``0x00000``-``0x000FF``
     - global registers
     - `Register bank`_
   * - ``0x00400``-``0x007FF``
     - capture registers
     - `Capture engine`_
   * - ``0x01000 + c*0x1000``, 0x400 bytes
     - chain c configuration and status registers
     - `Register bank`_
   * - ``0x01400 + c*0x1000``, 0x400 bytes
     - chain c beam table, slot states and commands
     - `Beam store and switcher`_
   * - ``0x01800 + c*0x1000``, 0x200 bytes
     - chain c CFR pulse
     - `Peak-cancellation CFR`_
   * - ``0x08000``-``0x0BFFF``
     - adaptation engine registers and windows
     - `Adaptation engine`_
   * - ``0x40000 + c*0x10000``, ``NumSlots*0x800`` bytes
     - chain c coefficient slots
     - `Beam store and switcher`_
   * - ``0x80000``-``0xBFFFF``
     - capture buffers
     - `Capture engine`_

The register bank answers its own registers and forwards every window access over an internal
bus with one access outstanding, so window accesses take wait states. Each window answers
every access exactly once. An APB write to any window address with ``pstrb`` other than
``0xF`` is refused with ``pslverr`` and has no effect. Register writes honour ``pstrb`` byte by
byte.

.. include:: spec/registers.rst
.. include:: spec/primitives.rst
.. include:: spec/hb_interp.rst
.. include:: spec/cfr.rst
.. include:: spec/actuator.rst
.. include:: spec/beam.rst
.. include:: spec/capture.rst
.. include:: spec/adapt.rst
.. include:: spec/align.rst
.. include:: spec/quality.rst
.. include:: spec/accum.rst
.. include:: spec/fma.rst
.. include:: spec/solver.rst
.. include:: spec/compiler.rst
.. include:: spec/job_flow.rst
.. include:: spec/collisions.rst
