Capture engine
--------------

The capture engine (``lbg_capture``) records what a chain sent and what the observation
receiver saw, so the adaptation engine and firmware can compare the two. It owns two capture
slots. Each slot holds a reference buffer and an observation buffer of 8,192 samples, stored in
single-port RAMs of 1,024 words of 256 bits (eight samples a word, sample 8w+j in bits
``32j+31:32j`` of word w). A slot records one dwell of one chain. Clock numbers below follow the
switcher section, so "clock c" is the clock period that ends with the c-th rising edge, and a
value on an engine port in clock c is the value the engine samples at the end of c.

The engine sees each chain through two records, both registered once in the chain. The tap
carries every valid beat at the actuator input with the sample number of lane 0. The execution
record is valid for one clock per executed command (beam or TX off) and carries the capture
flag, the beam, the slot and generation latched at its preload, and its actual start sample.
Because the switcher decides a switch two clocks after the beat and the chain registers both
records, the execution record of a command reaches the engine exactly 3 clocks after the tap
beat that contains its start. The engine takes 5 clocks from the record to an armed slot, and
it runs the taps and the observation stream through a delay line of 8 clocks before any slot
looks at them, so every record is acted on before its start sample reaches a slot, whatever the
settling offset.

Requests and allocation
~~~~~~~~~~~~~~~~~~~~~~~

An execution record with the capture flag set, arriving in clock E, is a request. It is
decided in clock A = E+3. It is declined when any of these holds in clock A:

* the command is TX off (beam 31),
* the chain's ``CHAIN_ENABLE`` bit is low in clock A,
* the adaptation engine declines that chain and beam (``adapt_capture_decline``),
* no slot is free.

A slot is free in clock A when it is IDLE and no allocation of clock A-1 took it, when it is
COMPLETE and released in clock A, or when a next command of its chain rejects it in clock A.
The last case lets a command that ends a capture by starting inside its window take the same
slot on the same clock. A slot rejected in clock A for any other reason is free from clock
A+1. Requests of several chains in one clock are served in chain order, and each takes the
lowest free slot. A declined request is counted in ``CAP_DECLINE_COUNT`` and raises the
``declined`` strobe in clock A+1.

An allocated slot is loaded in clock A+1 and is ARMED from clock A+2. It records the chain,
beam, slot and generation of the command, its trigger sample, the chain's CAP_DELAY and the
watchdog count. CAP_SETTLE and CAP_DELAY are taken as they stand in clock A-2 and
``CAP_WATCHDOG`` as it stands in clock A+1.

Trigger and windows
~~~~~~~~~~~~~~~~~~~

The trigger sample is the command's start plus CAP_SETTLE, rounded up to a whole beat:

.. code-block:: text

   t = Lanes * ceil((start + CAP_SETTLE) / Lanes)      modulo 2^48

In the small build this is ``start + CAP_SETTLE``. In the large build an odd sum moves the
trigger one sample later, so the trigger is always lane 0 of a beat and the settling time is
never shorter than CAP_SETTLE. For example a command starting at sample 1001 with CAP_SETTLE =
20 triggers at sample 1022.

Let c_t be the clock in which the tap presents the beat whose lane-0 number equals t. The
reference window is the tap beats of clocks c_t to c_t + 8192/Lanes - 1, and reference sample i
(0 to 8191) is sample t+i of the chain. Every clock of the window must carry a valid tap beat of
the chain. The observation window opens CAP_DELAY clocks later. It is the observation beats of
clocks c_t + CAP_DELAY to c_t + CAP_DELAY + 8192/Lanes - 1, and observation sample i is lane
``i mod Lanes`` of the beat in clock ``c_t + CAP_DELAY + floor(i / Lanes)``. Every clock of that
window must carry a valid observation beat tagged with the capture's chain. The coupler port of
its first beat is the capture's port. Observation beats outside a window, and beats of other
chains while no window of theirs is open, are ignored.

The slot sees the beat of clock c in clock c+8. It becomes FILLING on the trigger beat and
COMPLETE in clock c_t + CAP_DELAY + 8192/Lanes + 10, after the last word of both buffers has been
written. In that clock it enters the completion queue and the ``complete`` strobe is high, one
clock after the completion was decided. Two slots can fill at the same time. Their reference
windows may overlap freely, but because they share one observation stream their observation
windows can overlap only when both belong to the same chain.

Rejection
~~~~~~~~~

A capture is rejected when one of the cases below is decided while its slot is ARMED or
FILLING. The slot becomes IDLE at the end of the deciding clock, its ``CAP_SLOT_STATUS`` keeps
the reason, the counter of the reason advances and the ``rejected`` strobe is high in the next
clock. Its buffers keep whatever had been written.

.. list-table::
   :header-rows: 1

   * - Code
     - Reason
     - Case
     - Deciding clock
   * - 1
     - next command
     - a later execution record of the chain, arriving in clock E', has a start s' with
       ``s' - t`` below 8192, read as a signed 48-bit difference
     - E' + 3
   * - 2
     - reference missing
     - a clock p of the reference window has no valid tap beat of the chain, or the chain's
       ``CHAIN_ENABLE`` bit is low in a clock p from A+1 on
     - p + 8 for a missing beat, p + 1 for the enable
   * - 3
     - observation missing
     - a clock p of the observation window has no valid observation beat, or one with another
       ``tid``
     - p + 8
   * - 4
     - port change
     - a beat of the observation window after the first has another ``tuser[1:0]``
     - p + 8
   * - 5
     - saturation
     - a beat of the observation window has ``tuser[2]`` set, or a component of any lane equal
       to 0x7FFF or 0x8000
     - p + 8
   * - 6
     - watchdog
     - the slot is still ARMED or FILLING W clocks after A+1, where W is ``CAP_WATCHDOG`` at
       allocation and W = 0 never expires
     - A + 1 + W

So a next command starting on sample t + 8191 rejects the capture, and one starting on t + 8192
does not. A command whose start precedes t (inside the settling time) rejects it too. When
several cases are decided on one clock the lowest code is recorded and only its counter
advances, and a rejection on the
clock the capture would complete wins over the completion. The reference is not checked for
full-scale codes, since only the observation comes from the ADC.

A trigger is never missed while the execution records keep to their timing. If the trigger
sample has passed the slot anyway (a record over 3 clocks late), the slot waits until the next
command or the watchdog rejects it. A stalled DAC stops the chain's tap and a stalled or
reassigned observation stream breaks the observation window, so neither can hold a slot.

Processing windows
~~~~~~~~~~~~~~~~~~

The alignment searches integer lags k = 0 to 63 beyond the coarse delay. At most N = 8,064
samples of a capture are processed, starting 8 samples into the reference buffer. Processed
sample i (0 to N-1) at lag k pairs reference sample 8+i with observation sample 8+i+k. The
actuator branch delays reach back to reference sample 8+i-7, and the Farrow filter and
equalizer may reach at most 7 observation samples either side of 8+i+k. The windows of a
capture are therefore

.. code-block:: text

   reference    [8 + i - 7,  8 + i]             within [1, N + 7]   = [1, 8071]
   observation  [8 + i + k - 7,  8 + i + k + 7]  within [1, N + 77]  = [1, 8141]

which leaves 50 observation samples unused at the end of the buffer. CAP_DELAY should place the
true loop delay within the 64 lags, so the observation of reference sample n lies between
observation samples n and n+63.

Completion queue and release
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Completed captures wait in a queue in completion order, with the lower slot first when both
complete on one clock. The queue has one entry per slot, so it cannot overflow. Its head is
offered on ``capture_adapt_head`` with the slot and its record (chain, beam, port, beam slot,
generation). The adaptation engine takes the head by raising ``adapt_capture_head_ready`` while
``capture_adapt_head.valid`` is high, which removes the entry but leaves the slot COMPLETE. It
releases a slot with ``adapt_capture_release``. Firmware releases a slot by writing 1 to its bit
of ``CAP_RELEASE``. A release of a slot that is not COMPLETE has no effect, and a released slot
also leaves the queue.

The adaptation engine does not exist yet, so the top level ties ``adapt_capture_head_ready``,
``adapt_capture_release`` and ``adapt_capture_decline`` to zero. Every completed capture then
stays in its slot for firmware until it is released through ``CAP_RELEASE``, and the head shows
the oldest one.

Capture registers
~~~~~~~~~~~~~~~~~

Offsets are from ``0x00400``. Every register is one 32-bit word, and an address that is not
4-byte aligned, an unlisted offset and a write to a read-only register answer with an error.
Write-only registers read as zero.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x000``
     - ``CAP_WATCHDOG``
     - RW
     - ``0x00040000``
     - 31:0 watchdog count W in clocks, 0 disables
   * - ``0x004``
     - ``CAP_RELEASE``
     - WO
     - ``0``
     - bit s releases slot s
   * - ``0x008``
     - ``CAP_COUNTER_CLEAR``
     - WO
     - ``0``
     - bit 0 clears every capture counter
   * - ``0x00C``
     - ``CAP_QUEUE``
     - RO
     - ``0``
     - 1:0 slot s queued, 4 head valid, 5 head slot
   * - ``0x010 + 0x10*s``
     - ``CAP_SLOT_STATUS``
     - RO
     - ``0``
     - 1:0 state (0 IDLE, 1 ARMED, 2 FILLING, 3 COMPLETE), 6:4 code of the last rejection of
       the slot (0 none since reset), 8 queued
   * - ``0x014 + 0x10*s``
     - ``CAP_SLOT_RECORD``
     - RO
     - ``0``
     - 1:0 chain, 3:2 port, 8:4 beam, 16:12 beam slot, 31:24 generation
   * - ``0x018 + 0x10*s``
     - ``CAP_SLOT_TRIGGER_LO``
     - RO
     - ``0``
     - 31:0 of the trigger sample t
   * - ``0x01C + 0x10*s``
     - ``CAP_SLOT_TRIGGER_HI``
     - RO
     - ``0``
     - 15:0 bits 47:32 of t
   * - ``0x040``
     - ``CAP_COMPLETE_COUNT``
     - RO
     - ``0``
     - captures completed
   * - ``0x044``
     - ``CAP_DECLINE_COUNT``
     - RO
     - ``0``
     - requests declined
   * - ``0x044 + 4*r``
     - ``CAP_REJECT_COUNT``
     - RO
     - ``0``
     - captures rejected with code r (1 to 6, offsets 0x048 to 0x05C)

The record and trigger of a slot describe its latest allocation and keep their values after it
is released or rejected. The port reads 0 until the observation window opens. Counters are 32
bits and stay at ``0xFFFFFFFF`` once there. They count every event, so two slots completing on
one clock add 2, while the strobes toward the register bank are one bit each.

Capture buffers
~~~~~~~~~~~~~~~

Buffer b (0 reference, 1 observation) of slot s holds sample i at ``0x80000 + s*0x10000 +
b*0x8000 + 4*i``, I in bits 15:0 and Q in bits 31:16. The buffers are read-only. A read is
refused with an error when its slot is ARMED or FILLING in the clock the request arrives, or is
being loaded in that clock (clock A+1 of its allocation). A read of an IDLE slot returns
whatever its buffers hold from earlier captures, and before the first capture after reset the
content is undefined.

Window timing
~~~~~~~~~~~~~

A window request that arrives in clock Q is decoded in clock Q. A register access, and every
refused access, is answered in clock Q+1. A buffer read uses the RAM in clock Q and is answered
in clock Q+3. A register read returns the value of clock Q. A ``CAP_WATCHDOG`` write is used by
allocations decided from clock Q on, because a slot takes the count when it is loaded. A
release or counter clear takes effect in clock Q+1 (the slot is free for a request decided in
Q+1 and IDLE from Q+2). An event decided in clock d is in its counter from clock d+2, and a
clear in clock Q+1 drops the events decided in clock Q.

Collisions
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - a next command with the capture flag rejects a capture
     - the slot is rejected and allocated to the new request on the same clock, and both are
       counted
   * - requests of several chains on one clock
     - served in chain order, lowest free slot first, the rest declined
   * - buffer read in the clock an allocation of that slot is decided
     - the read is served, since the slot is loaded one clock later
   * - buffer read in the clock that slot is loaded
     - the read is refused with an error
   * - a rejection other than a next command and a request on one clock
     - the rejected slot is free from the next clock, so the request takes another free slot or
       is declined
   * - release and a request on one clock
     - the released slot is free for the request
   * - rejection and completion on one clock
     - the capture is rejected
   * - two slots complete on one clock
     - the lower slot enters the queue first
   * - counter clear and an increment on one clock
     - the clear wins and the increment is lost

Ports
~~~~~

.. list-table:: ``lbg_capture``
   :header-rows: 1

   * - Port
     - Type
     - Direction
     - Description
   * - ``clk``, ``rst_n``
     - logic
     - in
     - clock, asynchronous reset
   * - ``chain_capture_tap``
     - ``lbg_tap_t [NumChains]``
     - in
     - actuator input of each chain
   * - ``chain_capture_exec``
     - ``lbg_cmd_exec_t [NumChains]``
     - in
     - execution record of each chain
   * - ``regs_capture_chain_enable``
     - logic [NumChains]
     - in
     - ``CHAIN_ENABLE``
   * - ``regs_capture_settle``, ``regs_capture_delay``
     - logic [NumChains][16]
     - in
     - active CAP_SETTLE (samples) and CAP_DELAY (clocks) of each chain
   * - ``s_axis_obs_tvalid``, ``s_axis_obs_tdata``, ``s_axis_obs_tid``, ``s_axis_obs_tuser``
     - as at the top level
     - in
     - observation stream
   * - ``regs_capture_win_req``, ``capture_regs_win_rsp``
     - ``lbg_win_req_t``, ``lbg_win_rsp_t``
     - in, out
     - register window
   * - ``capture_regs_event``
     - ``lbg_capture_event_t``
     - out
     - one-clock strobes ``complete``, ``rejected``, ``declined``
   * - ``capture_adapt_head``
     - ``lbg_capture_head_t``
     - out
     - queue head: valid, capture slot, record
   * - ``adapt_capture_head_ready``
     - logic
     - in
     - takes the head
   * - ``adapt_capture_release``
     - logic [CaptureSlots]
     - in
     - releases a COMPLETE slot
   * - ``adapt_capture_decline``
     - logic [NumChains][NumBeams]
     - in
     - requests of that chain and beam are declined

``lbg_capture_head_t`` and the state and reason codes are defined in ``lbg_capture_pkg``.
