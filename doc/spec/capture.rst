Capture engine
--------------

The capture engine (``lbg_capture``) records what a chain sent and what the observation
receiver saw, so the adaptation engine and firmware can compare the two. It owns two capture
slots, and a slot records one dwell of one chain. Each slot holds a transmit buffer and an
observation buffer of 8,192 samples in single-port RAMs of 256-bit words. The transmit buffer
keeps the actuator input x and the actuator output u of every sample (before blanking), 64 bits
a sample in 2,048 words, with sample 4w+j in bits ``64j+63:64j`` of word w, x in the low and u
in the high 32 bits. The observation buffer keeps the coupler samples o in 1,024 words, sample
8w+j in bits ``32j+31:32j`` of word w. We keep u because the main-lobe model scales only the PA
distortion, which is measured against what the PAs were driven with. Clock numbers below follow
the switcher section, so "clock c" is the clock period that ends with the c-th rising edge, and
a value on an engine port in clock c is the value the engine samples at the end of c.

Records from the chains
~~~~~~~~~~~~~~~~~~~~~~~

The engine sees each chain through three records, each registered once in the chain.

.. list-table::
   :header-rows: 1

   * - Record
     - Content
     - Timing
   * - tap (``lbg_tap_t``)
     - every beat at the actuator output: its lane-0 sample number, x of every lane as it
       entered the actuator and u of every lane as the actuator produced it
     - a beat at the actuator input in clock c is on the tap in clock c+37
   * - DAC record (``lbg_dac_tap_t``)
     - every handshake on ``m_axis_dac`` (``tvalid`` and ``tready`` high) with the lane-0
       sample number of the beat taken
     - a handshake in clock h is on the record in clock h+1
   * - execution record (``lbg_cmd_exec_t``)
     - one clock per executed command (beam or TX off): capture flag, beam, the slot and
       generation latched at its preload, and its actual start sample
     - the switch beat at the actuator input in clock c gives a record in clock c+4

The switch beat is the beat that contains the command's start (or, for a late command, the beat
it switches in), so the execution record reaches the engine exactly 33 clocks before the tap
presents the beat of its start. The engine takes 5 clocks from a record to an armed slot, so
every record is acted on before its start sample reaches a slot, whatever the settling offset.

Inside the engine the tap runs through 2 registers, and the DAC record and the observation
stream (which comes straight from the ``s_axis_obs`` port) through 2 and 3 registers. A slot
therefore sees the tap beat of clock p in clock p+2, and the handshake and the observation beat
of top-level clock p both in clock p+3.

The tap and the DAC record count samples as the switcher does: both number the beats that
leave the actuator and ``m_axis_dac`` from 0 after the chain is enabled, so every beat has the
same lane-0 number on all three records. In a completed capture no sample is blanked (a TX-off
command inside the window rejects it), so u equals what the DAC received.

Requests and allocation
~~~~~~~~~~~~~~~~~~~~~~~

An execution record with the capture flag set, arriving in clock E, is a request. It is
decided in clock A = E+3. It is declined when any of these holds in clock A:

* the command is TX off (beam 31),
* the chain's ``CHAIN_ENABLE`` bit is low in clock A,
* the adaptation engine declines that chain and beam (``adapt_capture_decline``),
* no slot is free.

An execution record reaches the engine when the chain's disable takes effect in its clock E or
later, and it is then declined if the chain's bit is low in clock A. A disable that takes effect
before E drops the record with the chain's state.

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

A capture has three windows of 8192/Lanes clocks each:

* The reference window starts in clock c_t, the clock in which the tap presents the beat whose
  lane-0 number is t. It is the tap beats of clocks c_t to c_t + 8192/Lanes - 1, and every clock
  of it must carry a valid tap beat of the chain. Reference sample i (0 to 8191) is sample t+i
  of the chain, with its x and u.
* The DAC window starts in clock h_t, the top-level clock in which the beat whose lane-0 number
  is t is accepted on the chain's ``m_axis_dac``. It covers clocks h_t to h_t + 8192/Lanes - 1,
  and ``m_axis_dac`` of the chain must complete a handshake in every one of them, so the beat
  holding sample t+8191 is accepted in the last one.
* The observation window opens CAP_DELAY clocks after the DAC window. It is the observation
  beats of clocks h_t + CAP_DELAY to h_t + CAP_DELAY + 8192/Lanes - 1, and observation sample i
  is lane ``i mod Lanes`` of the beat in clock ``h_t + CAP_DELAY + floor(i / Lanes)``. Every
  clock of it must carry a valid observation beat tagged with the capture's chain. The coupler
  port of its first beat is the capture's port (undefined when that beat is not valid, which
  rejects the capture with code 3).

CAP_DELAY is therefore the loop delay from the DAC port through the plant to the observation
port, and the occupancy of the output FIFO does not enter it. For example, with CAP_DELAY = 100
a 40-clock DAC stall before the trigger leaves 40 more beats in the FIFO, the trigger beat is
accepted 40 clocks later than it would have been, and the observation window opens 40 clocks
later too. Observation beats outside a window, and beats of other chains while no window of
theirs is open, are ignored.

The chain's output FIFO and output register delay every beat by at least 4 clocks after the
tap, so h_t is at least c_t + 4. The slot becomes FILLING on the trigger tap beat (in clock
c_t + 2), waits for the handshake of sample t, and becomes COMPLETE in clock h_t + CAP_DELAY +
8192/Lanes + 5, after the last word of both buffers has been written. In that clock it enters
the completion queue and the ``complete`` strobe is high, one clock after the completion was
decided. Two slots can fill at the same time. Their reference and DAC windows may overlap
freely, but because they share one observation stream their observation windows can overlap
only when both belong to the same chain.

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
     - p + 2 for a missing beat, p + 1 for the enable
   * - 3
     - observation missing
     - a clock p of the observation window has no valid observation beat, or one with another
       ``tid``
     - p + 3
   * - 4
     - port change
     - a beat of the observation window after the first has another ``tuser[1:0]``
     - p + 3
   * - 5
     - saturation
     - a beat of the observation window has ``tuser[2]`` set, or a component of any lane equal
       to 0x7FFF or 0x8000
     - p + 3
   * - 6
     - watchdog
     - the slot is still ARMED or FILLING W clocks after A+1, where W is ``CAP_WATCHDOG`` at
       allocation and W = 0 never expires
     - A + 1 + W
   * - 7
     - DAC miss
     - a clock p of the DAC window has no handshake on the chain's ``m_axis_dac``
     - p + 3

So a next command starting on sample t + 8191 rejects the capture, and one starting on t + 8192
does not. A command whose start precedes t (inside the settling time) rejects it too. When
several cases are decided on one clock the lowest code is recorded and only its counter
advances, and a rejection on the clock the capture would complete wins over the completion. The
reference is not checked for full-scale codes, since only the observation comes from the ADC.

A DAC miss is rejected because it moves the loop delay: after a stall of d clocks inside the
DAC window the remaining beats leave d clocks later than the observation window expects. A
stall before h_t, or after the DAC window, only moves h_t or nothing and rejects nothing. A DAC
window ends no later than the observation window, so a DAC miss is always decided before the
capture could complete.

A trigger is never missed while the execution records keep to their timing. If the trigger
sample has passed the slot anyway, the slot waits until the next command or the watchdog
rejects it, and the same holds for a slot whose handshake of sample t never comes. A long DAC
stall runs the chain out of credits and stops its tap, and a stalled or reassigned observation
stream breaks the observation window, so neither can hold a slot.

Processing windows
~~~~~~~~~~~~~~~~~~

The alignment searches integer lags k = 0 to 63 beyond the coarse delay. At most N = 8,064
samples of a capture are processed, starting 32 samples into the transmit buffer. Processed
sample i (0 to N-1) at lag k pairs x and u of reference sample 32+i with observation sample
32+i+k. Four spans reach beyond that pair:

* the actuator branch delays reach x back to reference sample 32+i-7 (the history pass reads
  reference samples 25 to 31 for processed samples 0 to 6),
* the error low-pass of the observation model filters the raw error ``ml - x`` of processed
  samples i-18 to i+18, so the alignment's apply pass delivers x, u and the delayed observation
  of processed samples -18 to N+17,
* the Farrow filter of a processed sample reaches 7 observation samples before it and 8 after
  it,
* the equalizer reaches 2 observation samples either side of each sample it equalizes.

The windows of a capture are therefore

.. code-block:: text

   x            [32 + i - 7,  32 + i]                     within [25, N + 31]  = [25, 8095]
   u            [32 + i - 18,  32 + i + 18]               within [14, N + 49]  = [14, 8113]
   observation  [32 + i + k - 27,  32 + i + k + 28]       within [5, N + 122]  = [5, 8186]

for i = 0 to N-1 and k = 0 to 63, with the figures on the right for N = 8,064. The apply pass
carries x beside u from reference sample 14 on, but only x of the samples in its window is used.
The bounds come from 32 - 18 - 7 - 2 = 5 at the start and 32 + (N - 1) + 63 + 18 + 8 + 2 =
N + 122 at the end. N = 8,064 is the largest count that the buffers allow with room to spare:
5 samples are unused at the start of the observation buffer and 5 at its end, so N could reach
8,069 before the observation window left the buffer. The error low-pass may have up to 45 taps
at N = 8,064. Every two taps beyond 37 widen the u and observation windows by one sample at
either end, so at 45 taps one sample is left unused at either end of the observation buffer.
The correlation search works on the first
1,024 processed samples whatever N, and its windows lie inside these for every N. The
alignment section lists every sample that each pass reads, including those that only fill the
Farrow filter, and all of them lie inside the buffers.

CAP_DELAY should place the true loop delay within the 64 lags, so the observation of reference
sample n lies between observation samples n and n+63, and away from lags 0 and 63, because the
alignment flags a capture whose correlation peak lies on either of them and the engine does not
use it.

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

While ``adapt_capture_busy[s]`` is high the adaptation engine is measuring slot s. A firmware
release of that slot has no effect then: the slot stays COMPLETE, keeps its place in the queue
if it had one, and ``CAP_SLOT_STATUS`` shows state 3 with the busy bit set. A firmware release
of the head in the clock in which the engine takes it has no effect either, because the engine
raises the busy input only from the next clock. A release by ``adapt_capture_release`` works
whatever the busy input. The busy bit shows the input of the
clock of the register read.

With all of these inputs at zero, every completed capture stays in its slot for firmware until
it is released through ``CAP_RELEASE``, and the head shows the oldest one. The sections of the
adaptation engine say how it drives them.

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
       the slot (0 none since reset), 8 queued, 9 busy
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
     - captures rejected with code r (1 to 7, offsets 0x048 to 0x060)

The busy bit of ``CAP_SLOT_STATUS`` is ``adapt_capture_busy[s]``. The record and trigger of a
slot describe its latest allocation and keep their values after it is released or rejected.
The port reads 0 until the slot sees the first beat of the observation window, in clock
h_t + CAP_DELAY + 3, and reads the port of that beat from the next clock. Counters are 32 bits
and stay at ``0xFFFFFFFF`` once there. They count every event, so two slots completing on one
clock add 2, while the strobes toward the register bank are one bit each.

Capture buffers
~~~~~~~~~~~~~~~

The register window shows every sample of a slot as three words, x, u and o, each a complex
sample. Buffer b (0 x, 1 u, 2 observation) of slot s holds sample i at ``0x80000 + s*0x20000 +
b*0x8000 + 4*i``, I in bits 15:0 and Q in bits 31:16. So the capture buffers span
``0x80000``-``0xBFFFF``, and the quarter of each slot's range at b = 3 answers with an error.
For example x of sample 5 of slot 1 is at ``0xA0014``, its u at ``0xA8014`` and its
observation at ``0xB0014``. The buffers are read-only. A read is refused with an error when its
slot is ARMED or FILLING in the clock the request arrives, or is being loaded in that clock
(clock A+1 of its allocation). A read of an IDLE slot returns whatever its buffers hold from
earlier captures, and before the first capture after reset the content is undefined.

Read port of the adaptation engine
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The adaptation engine reads whole 256-bit words on ``adapt_capture_rd_req``. A request names
the slot, the buffer (``CapBufTx`` or ``CapBufObs``) and the word: 0 to 2,047 of the transmit
buffer, with four samples a word laid out as above, or 0 to 1,023 of the observation buffer,
whose address bit 10 is ignored. A request is taken in a clock Q in which its valid and
``capture_adapt_rd_ready`` are both high, and ``capture_adapt_rd_rsp`` is valid with the word
in clock Q+3 exactly, one response per taken request and in order. A request may be taken on
every clock, so the engine can stream a buffer at one word per clock.

``capture_adapt_rd_ready`` is low in exactly the clocks in which a register-window buffer read
is served (it uses a RAM in that clock), and high otherwise. So when a firmware read and an
engine read meet on one clock the window wins, and the engine request waits at least one clock.
It does not depend on the request.

Only a COMPLETE slot is read. A taken request for a slot that is not COMPLETE in clock Q reads no
RAM and is answered in clock Q+3 with valid high and all data bits zero. The engine marks the
slots it measures busy, which keeps firmware from releasing them under it.

Window timing
~~~~~~~~~~~~~

A window request that arrives in clock Q is decoded in clock Q. A register access, and every
refused access, is answered in clock Q+1. A buffer read uses the RAM in clock Q and is answered
in clock Q+3. A register read returns the value of clock Q. A ``CAP_WATCHDOG`` write is used by
allocations decided from clock Q on, because a slot takes the count when it is loaded. A
release or counter clear takes effect in clock Q+1 (the slot is free for a request decided in
Q+1 and IDLE from Q+2). A firmware release is checked against ``adapt_capture_busy`` in clock
Q+1.

A counter event is decided in the deciding clock of its rejection, in clock A of a declined
request, and for a completion in the clock before the slot becomes COMPLETE. Its strobe toward
the register bank comes one clock later, and an event decided in clock d is in its counter from
clock d+2. A ``CAP_COUNTER_CLEAR`` write that arrives in clock Q (S+1 of its APB transfer, which
completes in S+3) zeroes the counters at the end of Q+1, and the increment of that clock is lost.
So the events decided up to Q are cleared and those decided from Q+1 on are counted, and a
counter read that arrives in Q returns the events decided up to Q-2. For example, a capture
whose completion is decided in d (COMPLETE from d+1) stays counted after a clear arriving in d-1
or earlier and is cleared by one arriving in d or later.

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
   * - register-window buffer read and an engine read request on one clock
     - the window read is served, and the engine request is not taken in that clock
   * - firmware release of a slot while ``adapt_capture_busy`` is high for it
     - no effect, the slot stays COMPLETE and busy
   * - firmware release of the head checked in the clock the engine takes it
     - no effect, the engine measures the capture and the slot stays COMPLETE
   * - engine release and firmware release of one slot on one clock
     - the slot is released once
   * - engine read of a slot that is not COMPLETE
     - taken, answered with zero data, no RAM read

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
     - actuator output of each chain with x, u and the sample number
   * - ``chain_capture_dac``
     - ``lbg_dac_tap_t [NumChains]``
     - in
     - ``m_axis_dac`` handshakes of each chain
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
   * - ``adapt_capture_busy``
     - logic [CaptureSlots]
     - in
     - the engine is measuring that slot
   * - ``adapt_capture_decline``
     - logic [NumChains][NumBeams]
     - in
     - requests of that chain and beam are declined
   * - ``adapt_capture_rd_req``
     - ``lbg_cap_rd_req_t``
     - in
     - buffer read request: valid, slot, buffer, word
   * - ``capture_adapt_rd_ready``
     - logic
     - out
     - takes the read request
   * - ``capture_adapt_rd_rsp``
     - ``lbg_cap_rd_rsp_t``
     - out
     - read word, 3 clocks after the taken request

``lbg_capture_head_t``, the read-port types and the state and reason codes are defined in
``lbg_capture_pkg``, and ``lbg_tap_t`` and ``lbg_dac_tap_t`` in ``lbg_pkg``.
