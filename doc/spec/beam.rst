Beam store and switcher
-----------------------

Every chain has its own beam store (``lbg_beam_store``) and switcher (``lbg_beam_switcher``).
The store holds ``NumSlots`` coefficient slots, the table that maps each beam to a slot, and
the state of every slot. The switcher runs the beam schedule. It copies the slot of the next
beam into the idle half of the actuator's ping-pong working LUTs (the preload) and moves each
lane to that half on the command's start sample. Clock numbers below are clocks of ``clk``,
and "clock c" means the clock period that ends with the c-th rising edge, so a flop loaded in
clock c shows its value from clock c+1.

Slots and the table
~~~~~~~~~~~~~~~~~~~

A slot holds the base values ``B_b[k]`` of the eight branches (b = 0..7) for the 64 entries
(k = 0..63) in the format of the GMP actuator section. It is stored as 64 words of 256 bits,
one word per entry, with branch b in bits ``32b+31:32b`` (I low, Q high). All slots of a chain
share one single-port RAM of ``NumSlots*64`` words, addressed ``slot*64 + entry``. The RAM has
no write mask.

The table maps beam ``b`` to a slot and keeps a mapping generation per beam (8 bits, wrapping),
which advances on every change of the beam's entry. Each slot is in one state:

.. list-table::
   :header-rows: 1

   * - State
     - Code
     - Meaning
   * - FREE
     - 0
     - a spare
   * - TARGET
     - 1
     - reserved for the LUT compiler of one iteration
   * - MAPPED
     - 2
     - the table points at it
   * - HELD
     - 3
     - predecessor of a beam on trial

A beam is on trial while it has a HELD predecessor. A slot is locked while a preload reads it,
in every state. After reset the table is the identity (beam b in slot b, generation 0), slots
0 to ``NumBeams-1`` are MAPPED, the others FREE, and nothing is locked or on trial. Chain
enable does not change the table or the states.

Preload and switch
~~~~~~~~~~~~~~~~~~

Beam commands from ``s_axis_beam`` enter an 8-entry queue. ``s_axis_beam_tready`` is high while
the chain is enabled and the queue holds fewer than 8 commands. A command accepted in clock a
is at the queue head from clock a+1 at the earliest. The switcher has one pending register.
In clock D it takes the head when one of these holds:

* the head is a beam command (id below ``NumBeams``), nothing is pending, and at least 17
  clocks have passed since the switch decision of the previous beam command (see below) and
  since the last clock in which the chain was disabled, or
* the head is a TX-off command (id 31) and nothing is pending.

A head with any other id is dropped in the clock it is at the head, whatever is pending, and
``invalid_beam`` pulses in the next clock. At most one command leaves the queue per clock.

A beam command taken in clock D preloads into half ``H = 1 - active_half`` as it stands in
clock D. In clock D+1 the store latches ``slot = map[beam]`` and the beam's generation, as they
stand before any table change that executes in that same clock. It reads the slot's words 0 to
63 in clocks D+2 to D+65, and the slot is locked in exactly those clocks. The switcher writes
working-LUT entry k of half H in clock D+7+k (``switcher_act_lut_write``, one entry of all eight
branches per clock) with base ``B[k]`` and the halved slope

.. code-block:: text

   S[k]  = clamp(floor((B[k+1] - B[k] + 1) / 2), -32768, 32767)   k = 0..62, per component
   S[63] = S[62]

So the preload takes 70 clocks, and ``preload_busy`` is high in clocks D+1 to D+70. A TX-off
command needs no preload.

Every beat at the actuator input (``cfr_act_valid`` high in clock t) is compared with the
pending command. Lane l of beat m is sample ``n = Lanes*m + l``, and it has reached a start s
when ``(n - s) mod 2^48``, read as a signed 48-bit number, is zero or positive. The beat is
eligible when the pending command was taken in clock D with ``t >= D+48`` for a beam command
(its working-LUT read at t+24 comes after entry 63, written in D+70, has reached the RAM) or ``t >= D+1`` for TX off.
The first eligible beat whose last lane has reached the start is the switch beat. In it, every
lane that has reached the start takes the new setting, and the other lanes keep the old one.
All later beats use the new setting. A start on an odd sample (large build) therefore switches
lane 1 of its beat and lane 0 of the next.

The command is late when lane 0 of the switch beat lies after the start, which happens when no
eligible beat contained the start sample. A late command switches every lane of that beat, so
its actual start is the beat's lane-0 sample. Clock t+2 is the switch decision. In clock t+3
``switched`` pulses (with ``late`` when late), the execution record appears, the status shows
the new state, and the pending register is empty.

For every beat the switcher drives ``switcher_act_sel`` in clock t+4 with one half and one
blank bit per lane:

.. list-table::
   :header-rows: 1

   * - Lane
     - half
     - blank
   * - takes a beam command
     - H of that command
     - 0
   * - takes a TX-off command
     - the active half
     - 1
   * - any other
     - the active half
     - 1 in TX off or with no active half, else 0

A beam switch makes H the active half, sets "an active half exists", and ends TX off. A TX-off
switch starts TX off and leaves the halves alone. So a chain blanks from the sample of a
TX-off command until the next beam command switches. Because the next preload writes the half
that is not active, a lane never reads a half while the preload writes it. Note that the old
half is still read by the switch beat at t+24, which is why the next beam take waits 17
clocks after the decision.

``switcher_capture_exec`` is valid for one clock per executed command (beam or TX off) and
carries the command's capture flag and beam, its actual start, and the slot and generation
latched at its preload. A TX-off command carries slot 0 and generation 0.

Status and events
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``active_beam``
     - beam of the last beam switch, 31 in TX off or before the first switch
   * - ``active_slot``
     - slot latched for the preload of the last beam switch, kept in TX off (0 until the first
       beam switch after reset or enable)
   * - ``active_valid``
     - a beam has switched since the chain was enabled
   * - ``active_half``
     - the active half, 0 after enable
   * - ``queue_level``
     - commands in the queue (0 to 8)
   * - ``preload_busy``
     - a preload is running
   * - ``sample_num``
     - lane-0 sample of the beat whose ``cfr_act_valid`` is high in the same clock
   * - ``switched``, ``late``, ``invalid_beam``
     - one-clock event strobes

The switcher owns the chain's sample counter. It counts beats of ``cfr_act_valid`` from zero
after the chain is enabled, and ``sample_num`` shows the number of lane 0 of the beat whose
valid is high in the same clock. The capture tap and the DAC record of the chain count the same
beats at the actuator output and at ``m_axis_dac`` (see the capture section).

Spacing and the first command
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The next beam take comes at the earliest 19 clocks after the previous beam's switch beat, and
its first eligible beat 48 clocks after that. With one beat per clock (full rate, both builds),
a beam command is never late when its start is at least 67 beats after the switch of the
previous beam command, that is 135 samples in the large build and 67 in the small build, and
when it was accepted on ``s_axis_beam`` before that take. Bubbles in ``cfr_act_valid`` only add
clocks between beats and never make a command late. A TX-off command is eligible from the clock
after it is taken, so it needs 4 beats after the previous beam's switch (9 samples large, 4
small), and a beam command after a TX-off command needs 51 beats after the TX-off switch (103
samples large, 51 small) as well as the 67 beats after the previous beam switch. Back-to-back
commands closer than this switch late and raise ``late``.

A chain leaves reset, and is enabled, in TX off with no active half. Every beat is blanked
until the first beam command switches. That command is taken 17 clocks after the chain is
enabled at the earliest, and it switches 48 clocks after its take at the earliest.

Chain disable
~~~~~~~~~~~~~

While ``regs_chain_enable`` is low the queue is empty, ``s_axis_beam_tready`` is low, no preload
runs (one in progress is abandoned and its lock released), nothing is pending, the sample
counter is zero, and the chain is in TX off with no active half and active half 0. Beats already
in the compare pipeline are dropped. So every command queued before a disable, a pending switch
and both preloaded halves are forgotten, and after the enable the first beam command preloads
afresh into half 1 and switches on its own start, as the first command after reset does. The
working LUTs keep their contents, but no half is read until a preload after the enable has
filled it. The slot write rule of the window follows ``regs_chain_enable`` too, so every slot
can be written while it is low.

Adaptation port
~~~~~~~~~~~~~~~

The adaptation engine has one request outstanding per chain on ``adapt_store_req``. Each
request is answered once on ``store_adapt_rsp``, at least one clock later. An op that the state
forbids answers ``ok = 0`` and changes nothing. Ops on slot ids of ``NumSlots`` or more, or on
beam ids of ``NumBeams`` or more, are forbidden.

.. list-table::
   :header-rows: 1

   * - Op
     - Allowed when
     - Effect and answer
   * - Reserve
     - some slot is FREE and unlocked
     - the lowest such slot becomes TARGET in the clock the op executes, ``slot`` returns it
   * - Free
     - ``slot`` is TARGET
     - ``slot`` becomes FREE
   * - Read
     - always
     - ``rdata`` is word ``entry`` of ``slot``
   * - Write
     - ``slot`` is TARGET and unlocked, checked in the clock of the RAM write
     - ``wdata`` replaces word ``entry`` of ``slot``
   * - MapTrial
     - ``slot`` is TARGET and ``beam`` is not on trial
     - the beam's slot becomes HELD as its predecessor, ``slot`` becomes MAPPED,
       ``map[beam] = slot``, generation + 1, all in one clock
   * - Accept
     - ``beam`` is on trial
     - the predecessor becomes FREE, the beam leaves trial
   * - Rollback
     - ``beam`` is on trial
     - ``map[beam]`` = predecessor, generation + 1, predecessor MAPPED, trial slot FREE

A reserved slot stays TARGET until MapTrial maps it (then MAPPED) or Free returns it (then
FREE), so no REMAP or window write can take it in between. The encoding 7 of
``lbg_store_op_e`` is no op and is always forbidden. The answer's ``slot`` is the reserved slot
(Reserve), the beam's slot after the op (MapTrial, Accept, Rollback) or the request's slot
(other ops). ``generation`` is the beam's generation after MapTrial, Accept and Rollback and
zero otherwise.

A request that arrives in clock A is examined in clock A+1. A table op executes in the first
clock from A+1 on in which the window does not decide a REMAP or FORCE write, accepted or
refused, and it is answered in the next clock. A Read or Write uses the RAM in the first clock from A+2 on in which
no preload reads and no window slot access is in progress (from two clocks after the window
request until the clock before its answer). A Read is
answered 3 clocks after its RAM read and a Write in the clock after its RAM write.

Register window
~~~~~~~~~~~~~~~

The chain forwards every access of its beam registers and of its slot window to the store,
which answers each exactly once, at least one clock later. Address bit 18 selects the slot
window. Any address that is not 4-byte aligned, or not in the tables below, answers with an
error.

Offsets are from ``0x01400 + c*0x1000``. Reads of write-only registers return zero and writes
to read-only registers are refused.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - ``0x000 + 4*beam``
     - ``MAP``
     - RO
     - 4:0 slot, 15:8 generation
   * - ``0x080 + 4*slot``
     - ``SLOT_STATE``
     - RO
     - 1:0 state, 2 locked
   * - ``0x100``
     - ``REMAP``
     - WO
     - 4:0 beam, 12:8 slot
   * - ``0x104``
     - ``FORCE``
     - WO
     - 4:0 beam, 8 set for accept and clear for rollback
   * - ``0x180 + 4*beam``
     - ``TRIAL``
     - RO
     - 4:0 predecessor slot (kept after the trial ends, 0 after reset), 8 on trial, 9 busy in
       the adaptation engine

A REMAP is accepted only for an idle beam (not on trial and ``adapt_store_beam_busy`` low) to a
slot that is FREE and unlocked, so a TARGET slot is refused. The beam's old slot becomes FREE, the new one
MAPPED, and the generation advances. A FORCE is accepted only for a beam on trial while
``adapt_store_job_idle`` is high, and it has the effect of Accept or Rollback. Any other REMAP
or FORCE, including one with a beam or slot id out of range, is refused with an error and
changes nothing.

The slot window is at ``0x40000 + c*0x10000``. Address bits 15:11 give the slot, 10:5 the entry
and 4:2 the branch, so an access reads or writes one complex base value. Slots of
``NumSlots`` or more answer with an error. A read always succeeds. While the chain is enabled a
write is accepted only to a slot that is FREE and unlocked, and it is refused with an error
otherwise (a TARGET slot included). While the chain is disabled every slot is writable. A write reads the word,
replaces the branch and writes the word back, and the rule is checked in the clock of the RAM
write.

A window access that arrives in clock A is examined in clock A+1. A register access is
answered in clock A+2, and a REMAP or FORCE takes effect in that clock. A slot read uses the RAM
in the first clock R from A+2 on in which no preload reads, and is answered in R+3. A slot
write reads in that clock R, writes in the first clock W from R+3 on in which no preload reads,
and is answered in W+1. The preload has top priority on the RAM, the window comes next and the
adaptation port last. Two preloads are taken at least 67 clocks apart, so a slot read is answered at most 69 clocks
after its request and a slot write at most 134.

Collisions
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - switch on the same clock as a MapTrial or Rollback of that beam
     - the switch uses the half already preloaded, and the new mapping is used at the beam's
       next preload
   * - MapTrial, Rollback, REMAP or FORCE on the clock of the preload latch (D+1)
     - the preload uses the table before the change, and the latched slot stays locked for the
       whole read even if it becomes FREE
   * - window REMAP or FORCE and an adaptation table op on the same clock
     - the window op is decided first, and the adaptation op executes in the next clock against
       the new state (the same clock's state when the window op is refused)
   * - window slot write and a Reserve of that slot on the same clock
     - the write is checked against the state before the clock and is accepted, and the
       compiler overwrites the slot later
   * - REMAP to a slot and a Reserve on the same clock
     - the REMAP executes first, so the Reserve takes the next FREE slot or fails
   * - window and adaptation RAM accesses
     - the window wins, and the adaptation access waits until the window's read-modify-write
       is over
   * - invalid command at the head while a command is pending
     - dropped at once, with ``invalid_beam``

Integration
~~~~~~~~~~~

The switcher and the store of a chain connect to each other through the ``switcher_store_*``
and ``store_switcher_*`` ports, names matching.

Both modules take their sizes as parameters. The chain leaves every parameter at its default,
so both builds have the sizes and clock numbers given above. Other values exist for the formal
proofs, which run at 2 beams, 4 slots, 4 entries, a 2-deep queue and an 8-bit sample count.

.. list-table:: Parameters
   :header-rows: 1

   * - Parameter
     - Module
     - Default
     - Meaning
   * - ``BeamCount``
     - both
     - ``NumBeams`` (16 large, 8 small)
     - beams in the table, at most 31
   * - ``SlotCount``
     - store
     - ``NumSlots`` (18 large, 10 small)
     - physical slots, at most 31
   * - ``EntryCount``
     - both
     - ``LutEntries`` (64)
     - words per slot and entries per working LUT, a power of two
   * - ``QueueDepth``
     - switcher
     - ``CmdQueueDepth`` (8)
     - command queue depth, a power of two
   * - ``SampleCountWidth``
     - switcher
     - ``SampleNumWidth`` (48)
     - bits of the sample counter and of the start compare

With E entries the preload takes E+6 clocks (``preload_busy`` in clocks D+1 to D+E+6), the slot
is read and locked in clocks D+2 to D+E+1, and a beam command is eligible from the beat with
``t >= D + max(1, E-16)``. The ports keep the package widths. With a narrower sample count a
command uses only the low bits of its start, the compare is taken modulo 2^SampleCountWidth,
and ``sample_num`` and the start of the execution record are zero-extended.

.. list-table:: ``lbg_beam_switcher``
   :header-rows: 1

   * - Port
     - Type
     - Direction
     - Description
   * - ``clk``, ``rst_n``
     - logic
     - in
     - clock, asynchronous reset
   * - ``regs_chain_enable``
     - logic
     - in
     - this chain's ``CHAIN_ENABLE`` bit, registered in the chain
   * - ``s_axis_beam_tvalid``, ``s_axis_beam_tready``
     - logic
     - in, out
     - command handshake
   * - ``s_axis_beam_tdata``
     - logic [63:0]
     - in
     - ``lbg_beam_cmd_t``
   * - ``cfr_act_valid``
     - logic
     - in
     - beat valid at the actuator input
   * - ``switcher_act_sel``
     - ``lbg_beat_sel_t``
     - out
     - lane selects, SwitchLead clocks after the beat
   * - ``switcher_act_lut_write``
     - ``lbg_lut_write_t``
     - out
     - preload write into the working LUTs
   * - ``switcher_store_preload_start``
     - logic
     - out
     - one clock in clock D+1
   * - ``switcher_store_preload_beam``
     - ``lbg_beam_id_t``
     - out
     - beam to preload, with the start
   * - ``switcher_store_preload_abort``
     - logic
     - out
     - chain disabled
   * - ``store_switcher_preload_valid``
     - logic
     - in
     - preload word valid, word k in clock D+4+k
   * - ``store_switcher_preload_word``
     - ``lbg_slot_word_t``
     - in
     - preload word
   * - ``store_switcher_preload_slot``, ``store_switcher_preload_generation``
     - ``lbg_slot_id_t``, ``lbg_gen_t``
     - in
     - latched slot and generation
   * - ``switcher_capture_exec``
     - ``lbg_cmd_exec_t``
     - out
     - execution record
   * - ``switcher_chain_status``
     - ``lbg_chain_status_t``
     - out
     - status fields
   * - ``switcher_chain_switched``, ``switcher_chain_late``, ``switcher_chain_invalid_beam``
     - logic
     - out
     - event strobes of ``lbg_chain_event_t``

.. list-table:: ``lbg_beam_store``
   :header-rows: 1

   * - Port
     - Type
     - Direction
     - Description
   * - ``clk``, ``rst_n``
     - logic
     - in
     - clock, asynchronous reset
   * - ``regs_chain_enable``
     - logic
     - in
     - this chain's ``CHAIN_ENABLE`` bit
   * - ``chain_store_win_req``
     - ``lbg_win_req_t``
     - in
     - window request, beam registers and slot window only
   * - ``store_chain_win_rsp``
     - ``lbg_win_rsp_t``
     - out
     - window answer
   * - ``adapt_store_req``, ``store_adapt_rsp``
     - ``lbg_store_req_t``, ``lbg_store_rsp_t``
     - in, out
     - adaptation port
   * - ``adapt_store_beam_busy``
     - logic [NumBeams-1:0]
     - in
     - beam in the open iteration or being solved
   * - ``adapt_store_job_idle``
     - logic
     - in
     - no adaptation job in flight
   * - ``switcher_store_preload_start``, ``switcher_store_preload_beam``,
       ``switcher_store_preload_abort``
     - as above
     - in
     - preload control
   * - ``store_switcher_preload_valid``, ``store_switcher_preload_word``,
       ``store_switcher_preload_slot``, ``store_switcher_preload_generation``
     - as above
     - out
     - preload data

Until the adaptation engine exists the chain ties ``adapt_store_req`` to zero,
``adapt_store_beam_busy`` to zero and ``adapt_store_job_idle`` to one.
