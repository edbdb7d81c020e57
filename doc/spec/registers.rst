Register bank
-------------

The register bank (``lbg_regs``) terminates APB4 and holds the global registers and the
configuration, status and counters of every chain. Every other range of the address map is a
window into a unit, and the bank forwards those accesses over an internal bus with one access
outstanding. ``pprot`` is ignored.

A register access completes with one wait state. ``pslverr`` answers an unmapped address, a
write to a read-only register and any refusal that a window returns. A write to a register with
reserved bits ignores them, and they read as zero. Write-only registers read as zero. Register
writes honour ``pstrb`` byte by byte, so a write with ``pstrb`` of 0 changes nothing and
completes without error. Address bits 1:0 are ignored for registers (``0x00F`` reaches
``SCRATCH``).

Per-chain configuration registers are shadowed. A write changes the shadow, a read returns the
shadow, and the unit sees the active copy. Writing 1 to bit c of ``COMMIT`` copies every shadow
of chain c to its active copy on one clock, so the chain sees the whole new configuration on the
same sample. The active copies leave reset with the same values as the shadows.
``CHAIN_ENABLE`` is not shadowed.

Counters are 32 bits wide, saturate at ``0xFFFFFFFF`` and are cleared through
``COUNTER_CLEAR``.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x000``
     - ``ID``
     - RO
     - ``0x4C424744``
     - block identifier
   * - ``0x004``
     - ``VERSION``
     - RO
     - ``0x00010000``
     - major in 31:16, minor in 15:0
   * - ``0x008``
     - ``BUILD``
     - RO
     - build dependent
     - 3:0 chains, 7:4 lanes, 15:8 beams per chain, 23:16 slots per chain
   * - ``0x00C``
     - ``SCRATCH``
     - RW
     - ``0``
     - 31:0 free for software
   * - ``0x010``
     - ``CHAIN_ENABLE``
     - RW
     - ``0``
     - bit c enables chain c
   * - ``0x014``
     - ``COMMIT``
     - WO
     - ``0``
     - bit c commits the shadows of chain c
   * - ``0x018``
     - ``COUNTER_CLEAR``
     - WO
     - ``0``
     - bit c clears the counters of chain c
   * - ``0x020``
     - ``IRQ_STATUS``
     - RW1C
     - ``0``
     - sticky event bits (below), write 1 to clear
   * - ``0x024``
     - ``IRQ_ENABLE``
     - RW
     - ``0``
     - bit i enables ``IRQ_STATUS`` bit i onto ``irq``

Bits of chains that the build does not have are reserved. ``BUILD`` reads ``0x00121024`` in
the large build and ``0x000A0811`` in the small build.

.. list-table:: ``IRQ_STATUS`` bits
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - ``4c+0``
     - ``LATE``
     - chain c switched a command later than its start sample
   * - ``4c+1``
     - ``INVALID``
     - chain c dropped a command with an invalid beam id
   * - ``4c+2``
     - ``CFR_DROP``
     - chain c dropped a peak in either CFR stage (a peak of a group that was not taken, or a
       taken peak that found every CPG busy)
   * - ``4c+3``
     - ``DPD_SAT``
     - the actuator of chain c saturated an output component
   * - 16
     - ``CAP_DONE``
     - a capture completed
   * - 17
     - ``CAP_REJECT``
     - a capture was rejected
   * - 18
     - ``CAP_DECLINE``
     - a capture request was declined
   * - 19
     - ``LOOP_ROLLBACK``
     - the adaptation control rolled a trial back by judgment
   * - 20
     - ``LOOP_TIMEOUT``
     - an iteration or a trial timer of the adaptation control expired
   * - 21
     - ``LOOP_PIVOT``
     - a solve ended with a pivot failure
   * - 22
     - ``LOOP_SATURATION``
     - the accumulator or the LUT compiler saturated in an iteration
   * - 23
     - ``LOOP_TRIAL``
     - a new coefficient set was put on trial
   * - 24
     - ``LOOP_NONFINITE``
     - a solve gave a coefficient that is not finite

The adaptation control presents its bits (19 to 24) in clock d+1 for an event decided in clock
d, so they are set from clock d+3, one clock after its counters. The capture engine presents
its bits (16 to 18) in the clock after it decides the event, so they are set from d+3 too. Bits
31:25 are reserved.

Chain registers
~~~~~~~~~~~~~~~

Offsets are from ``0x01000 + c*0x1000``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x000``
     - ``CFR_CTRL``
     - RW, shadowed
     - ``0``
     - bit 0 enables CFR stage 0, bit 1 enables CFR stage 1
   * - ``0x004``
     - ``CFR_THRESH0``
     - RW, shadowed
     - ``0x7FFF``
     - 15:0 magnitude threshold of stage 0
   * - ``0x008``
     - ``CFR_THRESH1``
     - RW, shadowed
     - ``0x7FFF``
     - 15:0 magnitude threshold of stage 1
   * - ``0x00C``
     - ``DPD_CTRL``
     - RW, shadowed
     - ``0``
     - bit 0 bypasses the actuator
   * - ``0x010``
     - ``GMP_X_DELAY``
     - RW, shadowed
     - ``0x21003210``
     - bits ``4b+2:4b`` hold the data delay d of branch b
   * - ``0x014``
     - ``GMP_MAG_DELAY``
     - RW, shadowed
     - ``0x00213210``
     - bits ``4b+2:4b`` hold the magnitude delay e of branch b
   * - ``0x018``
     - ``CAP_SETTLE``
     - RW, shadowed
     - ``0``
     - 15:0 capture settling offset in samples
   * - ``0x01C``
     - ``CAP_DELAY``
     - RW, shadowed
     - ``0``
     - 15:0 coarse loop delay in clocks
   * - ``0x100``
     - ``STATUS``
     - RO
     - ``0x0000001F``
     - 4:0 active beam (31 in TX off), 5 an active half exists, 6 active half, 11:8 command
       queue level, 12 preload busy, 20:16 active slot
   * - ``0x104``
     - ``SAMPLE_LO``
     - RO
     - ``0``
     - 31:0 of the sample number at the actuator input; a read latches the upper bits
   * - ``0x108``
     - ``SAMPLE_HI``
     - RO
     - ``0``
     - 15:0 upper bits latched by the last ``SAMPLE_LO`` read
   * - ``0x110``
     - ``SWITCH_COUNT``
     - RO
     - ``0``
     - commands switched
   * - ``0x114``
     - ``LATE_COUNT``
     - RO
     - ``0``
     - commands switched late
   * - ``0x118``
     - ``INVALID_COUNT``
     - RO
     - ``0``
     - commands dropped for an invalid beam id
   * - ``0x11C``
     - ``CFR_DROP0_COUNT``
     - RO
     - ``0``
     - peaks of stage 0 that got no CPG
   * - ``0x120``
     - ``CFR_DROP1_COUNT``
     - RO
     - ``0``
     - peaks of stage 1 that got no CPG
   * - ``0x124``
     - ``DPD_SAT_COUNT``
     - RO
     - ``0``
     - output samples with a component the actuator saturated

The reset taps of ``GMP_X_DELAY`` and ``GMP_MAG_DELAY`` give branches 0 to 3 the main taps
(0,0), (1,1), (2,2) and (3,3) as (d, e), branches 4 and 5 the lagging terms (0,1) and (0,2),
and branches 6 and 7 the leading terms (1,0) and (2,0).

APB timing
~~~~~~~~~~

We number the clocks of a transfer from its setup cycle S. The first access cycle is S+1, and
the access completes on the cycle C in which ``pready`` is high. ``pslverr`` is high only on C,
and ``prdata`` is zero except on C of a read.

.. list-table::
   :header-rows: 1

   * - Access
     - Completing cycle C
     - Wait states
   * - register read or write
     - S+2
     - 1
   * - refused access (any ``pslverr`` the bank raises itself)
     - S+2
     - 1
   * - window access answered k clocks after its request
     - S+k+2
     - k+1

A register read returns the value the register holds on S+1. A register write takes effect at
the end of C, so the next transfer already sees it. For ``COMMIT`` this means the active copies,
and ``regs_chain_cfg``, change at the end of C. ``CHAIN_ENABLE`` reaches the chains at the same
edge.

The sample number is the switcher's sample count (beam store section), the count against which
a beam command's start sample is compared. On S+1 it holds the number of lane 0 of the next beat
at the actuator input, which is the beat whose ``cfr_act_valid`` is high in S+1 or, in a clock
without a beat, the next beat to come. So it equals the number of samples that entered the
actuator input after the chain was enabled and before S+1, and it reads 0 while the chain is
disabled. A start sample equal to that number names the first sample at the actuator input from
S+1 on. For example, a read of ``SAMPLE_LO`` that returns 1,000 in the large build, with a beat
in every clock, means that samples 1,000 and 1,001 are at the actuator input in S+1 and sample
1,000 + 2k in S+1+k. The same samples reach ``m_axis_dac`` later, after the actuator and the
output FIFO.

Reading ``SAMPLE_LO`` returns bits 31:0 of that number on S+1 and latches bits 47:32 of the same
value into ``SAMPLE_HI``. Software reads ``SAMPLE_LO`` first and then ``SAMPLE_HI`` to get a
consistent 48-bit number. ``STATUS`` is not latched and shows its fields
as they are on S+1.

A reset in the middle of a transfer abandons it. The bank returns to idle, drops any window
access in flight and gives no completion for it.

Windows
~~~~~~~

The bank decodes the address on S and forwards every access to a window range to exactly one
unit. The request is a registered ``lbg_win_req_t`` that is valid for exactly one clock, on S+1.
It carries the whole 20-bit ``paddr`` (bits 1:0 included), so a unit decodes its own offset from
bit 2 up.

.. list-table::
   :header-rows: 1

   * - Range
     - Unit
   * - ``0x00400``-``0x007FF`` and ``0x80000``-``0xBFFFF``
     - capture engine
   * - ``0x08000``-``0x0BFFF``
     - adaptation engine
   * - ``0x01400 + c*0x1000``-``0x01FFF + c*0x1000``
     - chain c (beam store and switcher, CFR pulse)
   * - ``0x40000 + c*0x10000``-``0x4FFFF + c*0x10000``
     - chain c (coefficient slots)

The unit answers with ``lbg_win_rsp_t``, valid for exactly one clock. The answer comes at least
one clock and at most ``WinMaxLatency`` = 256 clocks after the request. Every window unit must
keep to this bound, which covers a slot write that waits behind two preloads, so an access
completes within 257 wait states. A request to a chain window of a disabled chain may first wait
for the adaptation control to end its work on that chain's store. That wait (adaptation control
section) is part of the same bound and never lasts for a measurement. Otherwise the chain's
beam store receives the request in S+1 itself, so a REMAP or FORCE whose setup cycle is S
executes in S+2 (beam store section) and completes in S+4. The bank registers the answer, and on the following clock ``err`` becomes
``pslverr`` and ``rdata`` becomes ``prdata`` (``prdata`` stays zero for a write). Because APB
holds the bus until ``pready``, there is never more than one window access outstanding, and a
unit never sees a second request before it has answered the first.

.. list-table:: Window bus fields
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``req.valid``
     - 1
     - request, one clock
   * - ``req.write``
     - 1
     - ``pwrite`` of the transfer
   * - ``req.addr``
     - 20
     - ``paddr`` of the transfer
   * - ``req.wdata``
     - 32
     - ``pwdata`` of the transfer
   * - ``rsp.valid``
     - 1
     - answer, one clock
   * - ``rsp.err``
     - 1
     - the unit refuses the access
   * - ``rsp.rdata``
     - 32
     - read data, ignored for a write

A window write with ``pstrb`` other than ``0xF`` is refused by the bank with ``pslverr`` and is
never forwarded, because the units only take whole words. Windows of chains that the build does
not have, and every address outside the map, are answered by the bank itself.

Counters
~~~~~~~~

The units report their events to the bank as strobes and small counts on every clock. The bank
registers them once and adds them on the next clock, so an event presented on clock k is in the
counter from clock k+2, and a read returns the events presented up to S-1.

.. list-table::
   :header-rows: 1

   * - Counter
     - Added per clock
   * - ``SWITCH_COUNT``
     - 1 for every command the switcher executes
   * - ``LATE_COUNT``
     - 1 for every command switched late
   * - ``INVALID_COUNT``
     - 1 for every command dropped for an invalid beam id
   * - ``CFR_DROP0_COUNT``, ``CFR_DROP1_COUNT``
     - the dropped peaks of that stage on this clock (0 to ``Lanes``)
   * - ``DPD_SAT_COUNT``
     - the saturated output samples of this clock (0 to ``Lanes``)

A counter that would pass ``0xFFFFFFFF`` stays there. Writing 1 to bit c of ``COUNTER_CLEAR``
zeroes all six counters of chain c at the end of C. The clear wins over an increment on the same
clock, and that increment is lost. In port terms, every event presented up to C-1 is cleared
and every event from C on is counted. ``COUNTER_CLEAR`` touches no other counter. The capture
engine and the adaptation control keep their own counters in their windows, cleared by
``CAP_COUNTER_CLEAR`` and ``LOOP_COUNT_CLEAR`` with the timing that their sections give.

Interrupts
~~~~~~~~~~

Each ``IRQ_STATUS`` bit is sticky. It is set by its event and stays set until software writes 1
to it (``pstrb`` applies). The chain bits are set by any nonzero report, so one clock with three
dropped peaks sets ``CFR_DROP`` once and adds 3 to the counter. An event presented on clock k
sets its bit from clock k+2, on the same clock as the counter.

A set and a clear of the same bit on the same clock leave the bit set. A write-one-to-clear
takes effect at the end of C, so an event presented on C-1 or later keeps its bit set, while
events presented up to C-2 are cleared. Software that clears a bit and then reads it again can
therefore see it set again, which means a new event arrived.

``irq`` is registered. It is high from the clock after an ``IRQ_STATUS`` bit and its
``IRQ_ENABLE`` bit are both set, and it falls on the clock after the last such pair clears. An
event on clock k therefore raises ``irq`` on clock k+3 when its bit is enabled.

Collisions
~~~~~~~~~~

APB carries one transfer at a time, so two register accesses never meet. The remaining cases are
between a register access and the units.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - ``COUNTER_CLEAR`` on the clock of an increment
     - the clear wins and the increment is lost
   * - ``IRQ_STATUS`` clear on the clock of a set
     - the set wins and the bit stays set
   * - ``COMMIT`` of a chain while the chain runs
     - every active field changes at the end of C together
   * - ``SAMPLE_LO`` read while the sample number moves
     - ``SAMPLE_LO`` and the latched ``SAMPLE_HI`` come from the same clock
