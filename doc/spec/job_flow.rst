Adaptation control
------------------

The adaptation control (``lbg_adapt_ctrl``) turns the measuring engine into a loop. It decides
what happens to every capture that the engine takes, reserves and frees spare slots, starts the
solver and the LUT compiler, puts new sets on trial and judges them. Clock numbers follow the
capture section, so a flop loaded in clock c shows its value from clock c+1.

With ``LOOP_CTRL.ENABLE`` clear, which is the reset value, the control does nothing. The engine
then measures every capture, keeps its results and leaves the slot COMPLETE for firmware, it
declines no request and leaves the beam stores alone, with exactly the timing of the engine
section. Captures of a beam whose bit in ``LOOP_BEAM_ENABLE`` is clear are treated the same way
while the loop is enabled, so firmware can still calibrate those beams.

State
~~~~~

The control keeps, for every chain c and beam b, a state, the predecessor slot of a beam on
trial and the reference quality (the NMSE and adjacent-channel power of the latest capture that
was used for the beam, with a valid bit). Both are flops, cleared by reset to IDLE, predecessor
0 and no reference. At most one iteration is open in the engine. It belongs to one chain and
beam, holds one TARGET slot of that chain and counts the captures accumulated so far.

.. list-table::
   :header-rows: 1

   * - State
     - Code
     - Meaning
   * - IDLE
     - 0
     - nothing in the engine
   * - COLLECTING
     - 1
     - the beam owns the open iteration, and its captures are accumulated
   * - SOLVING
     - 2
     - the iteration is complete and the solver or the compiler works on it
   * - TRIAL
     - 3
     - the beam's new set is mapped and its predecessor is HELD

The iteration stays open from its Reserve until MapTrial, failure, timeout or abort, so a beam is
COLLECTING or SOLVING exactly while it owns the open iteration.

Jobs
~~~~

A job starts when the engine takes a capture from the head of the completion queue in clock T,
as in the engine section. The engine holds one job at a time. A job ends in a clock E and
releases its capture slot in clock E+1, and the next head can be taken from clock E+2 on. The
take is held off in any clock in which a timer expires or a cleanup of abort or chain disable is
pending (see below). In clock T+1 the record is classified in this order, and the first case
that holds decides:

.. list-table::
   :header-rows: 1

   * - Case in clock T+1
     - Outcome
   * - loop disabled, or the beam's ``LOOP_BEAM_ENABLE`` bit clear
     - measured only, the slot stays COMPLETE for firmware
   * - the capture's chain is disabled
     - discarded
   * - the generation differs from the beam's current generation
     - discarded
   * - an iteration is open for another chain or beam
     - discarded
   * - the beam is IDLE
     - opens an iteration (Reserve below)
   * - the beam is COLLECTING
     - joins the open iteration
   * - the beam is on TRIAL
     - judged, and opens an iteration if it is accepted

A discarded capture ends its job in clock T+2 and is released in clock T+3
(``adapt_capture_release`` high for one clock),
``DISCARD_COUNT`` advances and nothing else changes. Its results are not written, and
``RES_STATUS.VALID`` of its slot stays 0. The control tracks the generation of every beam from
the answers of MapTrial and Rollback and from every REMAP and FORCE rollback that the beam store
accepts through the window, and it checks the generation once more when the job decides (below),
so a capture whose set was remapped while it was measured is discarded too.

**Reserve.** A capture that opens an iteration sends Reserve to its chain's beam store. The
store moves the lowest FREE unlocked slot to TARGET in the clock the op executes, so no REMAP or
window write can take it. When the answer in clock A is ``ok`` = 0 there is no spare: the
capture is declined before any alignment work, its job ends in clock A+1 and ``DECLINE_COUNT``
advances. On ``ok`` = 1 the iteration opens and the measurement starts in clock A+1. The beam is
COLLECTING from then on, ``LOOP_CAPTURES`` is sampled for the iteration in clock A, and the
accumulator is cleared in clock A+2. A capture of a beam on TRIAL reserves nothing, because the
predecessor of an accepted trial becomes the new reservation. It starts its measurement in clock
T+2 and clears the accumulator in clock T+3. A capture that joins the open iteration starts its
measurement in clock T+2 without a clear.

**Measurement.** The engine runs the steps of the engine section, with the history pass one
clock after the measurement start and the settings still taken in clock T+1. The main-lobe error
stream goes to the normal-equation accumulator, so the apply pass runs at the accumulator's rate
(27 clocks a sample). With ``quality_adapt_done`` in clock R and ``accum_adapt_done`` in clock
R_a, the job decides in clock R' = max(R, R_a) + 2. For a measured-only capture the error stream
is dropped, which keeps the timing of the engine section.

**Decision in clock R'.** The quality figures of the capture (``RES_NMSE``, ``RES_ACP`` and
``RES_ENERGY``) are written in R as the engine section says, and the control uses the same
values.

1. A capture whose generation is no longer current is discarded and counted as above. Its error
   stream has already entered the accumulator, so the iteration that holds it is dropped (Free
   of the reservation, beam IDLE). A beam on TRIAL stays on TRIAL. 2. A capture whose reference
   energy is under ``LOOP_ENERGY_FLOOR`` (signed compare of Q8.8 values) is rejected as low
   power and ``LOW_POWER_COUNT`` advances. The error stream of the capture has already entered
   the accumulator, so the iteration that holds it is dropped: its reservation is freed and the
   beam returns to IDLE. A beam on TRIAL stays on TRIAL, and its trial timer resumes. 3. A
   capture of a beam on TRIAL is judged against the beam's reference, which is the quality of
   the latest capture used with the predecessor set. With NMSE n and adjacent-channel power a of
   the capture and reference n_r and a_r, the set is accepted when ``n <= n_r - LOOP_MARGIN``
   and ``a <= a_r + LOOP_ACP_TOL``, computed in 18-bit signed integers without overflow. A beam
   without a valid reference is accepted. On acceptance the control sends Accept (the
   predecessor becomes FREE, ``ACCEPT_COUNT`` advances) and then Reserve, which takes the lowest
   FREE slot and opens the beam's next iteration with this capture as its first. If a REMAP took
   the freed slot between the two ops and no other slot is FREE, the Reserve fails, the beam
   becomes IDLE and the accumulator is left to the next clear. On rejection the control sends
   Rollback (the table points at the predecessor again, the generation advances and the trial
   slot becomes FREE), ``ROLLBACK_COUNT`` advances, the ``LOOP_ROLLBACK`` interrupt bit is set
   and the beam is IDLE. The capture is not used. 4. A used capture (every capture not ended by
   steps 1 to 3) stores its NMSE and adjacent-channel power as the beam's reference, and its
   sums stay in the accumulator. 5. When the iteration now holds the sampled number of captures
   (1 to 4), the beam becomes SOLVING (from R'+1) and the solver is started in clock R'+1.
   Otherwise the job ends and the iteration waits for the next capture of its beam.

**Solve and compile.** The solver runs on the accumulator with the ``SOLVE_*`` settings. When
the accumulator reports saturation at the solver start, ``SATURATION_COUNT`` advances and the
``LOOP_SATURATION`` bit is set, and the solve goes on. A pivot failure frees the reservation,
leaves the table as it was, makes the beam IDLE, advances ``PIVOT_FAIL_COUNT`` and sets
``LOOP_PIVOT``. After a successful solve the compiler is started in the clock after the solver's
done pulse with the capture's chain, the beam's current slot as the source and the TARGET slot.
A compile that reports saturated entries counts and flags saturation as above. A compile that
ends with an error frees the reservation and makes the beam IDLE. After a clean compile the
control sends MapTrial. When it is answered with ``ok`` = 1 the beam is on TRIAL from the clock
after the answer, its predecessor is the slot it was mapped to, the generation has advanced,
``TRIAL_COUNT`` advances, ``LOOP_TRIAL`` is set and the trial timer starts from zero. The
iteration closes in the same clock.

A job ends (clock E) in the clock after its last store answer, or in R'+1 when it sends no op.
Its capture slot is released in clock E+1. A measured-only capture has no job of the control
and stays COMPLETE. While a job runs, its capture
slot is marked busy, which keeps firmware from releasing it.

Store ops and the store port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The control has one op in flight at a time over all chains. The compiler has one store request
in flight for its own chain. Per chain the engine has one request outstanding on
``adapt_store_req``. A request of the compiler is sent first when both wait for the same chain,
and every request goes out from a flop, one clock after it was asked for. An answer that arrives
for the control is acted on in the clock after the answer.

Toward each store the control drives, from flops, ``adapt_store_beam_busy[b]`` high while beam b
is COLLECTING or SOLVING or the job in flight holds a capture of it, and
``adapt_store_job_idle`` high while no job is in flight and the control has no op in flight or
pending. The store therefore refuses a REMAP of a beam in the open iteration or in a job, and a
FORCE while the engine works.

Capture requests
~~~~~~~~~~~~~~~~

``adapt_capture_decline[c][b]`` comes from a flop. It is high, with the loop enabled, for every
beam whose ``LOOP_BEAM_ENABLE`` bit is set while an iteration is open for another chain or beam.
So the beam of the open iteration is the only adapting beam whose captures are served, and
during SOLVING even it is declined, since a capture of a set that is about to change would be
discarded. Beams that do not adapt are never declined by the control. The capture engine's own
rule (both capture slots busy) applies as before.

Timers
~~~~~~

The iteration timer counts the clocks of the open iteration in which the beam is COLLECTING and
no job is in flight. It restarts from zero when a job of the iteration ends. When it reaches
``LOOP_ITER_TIMEOUT`` the iteration is dropped: the control sends Free of the TARGET slot, the
beam becomes IDLE, ``ITER_TIMEOUT_COUNT`` advances and ``LOOP_TIMEOUT`` is set. While a job of
the iteration runs, and while the beam is SOLVING, the timer does not count, so it never
expires inside the job that would decide its beam.

Each chain has one trial timer per spare. A timer is given to a beam when MapTrial puts it on
trial and counts every clock in which no job holds a capture of that beam. When it reaches
``LOOP_TRIAL_TIMEOUT`` the control sends Rollback, the beam becomes IDLE,
``TRIAL_TIMEOUT_COUNT`` advances and ``LOOP_TIMEOUT`` is set. A trial timer that has stopped for
a job resumes, with its count kept, when the job ends without judging the trial (a low-power
capture). A timer expiry is acted on in the clock after it, and no take happens in that clock,
so a job never starts on a beam whose timer has expired.

A timeout of 0 expires in the first clock the timer counts.

Abort and chain disable
~~~~~~~~~~~~~~~~~~~~~~~

A write of 1 to ``LOOP_CTRL.ABORT`` in clock Q, and a write that clears ``LOOP_CTRL.ENABLE``,
abort the loop from clock Q+1. The job in flight ends as follows: during a measurement the
error stream is dropped and the measurement completes with its results, during a solve the solver
is aborted, during a compile the compiler is aborted and its outstanding store request is
answered first. No further op of the job is sent. Then the control sends Free for the TARGET
slot of the open iteration and Rollback for every beam on trial, chain by chain and beam by beam
in increasing order, releases the job's capture slot and returns every beam to IDLE. References
are kept. No take happens until the cleanup has ended, and the datapath keeps running.

A chain whose ``CHAIN_ENABLE`` bit is low gets the same cleanup for its own work only: the job in
flight if it holds a capture of that chain, the open iteration if it is that chain's, and the
trials of that chain. The beam store's window lets firmware write every slot of a disabled
chain, so in ``lbg_top`` every window request of chain c is held back while ``CHAIN_ENABLE`` of c
is low and the control still has work on that chain (a job, an iteration, a trial or an op). The
request is passed on in the clock after that work has ended, which makes the APB access wait.
The wait is bounded by the compiler abort (at most ``FmaLatency`` + 2 clocks after its store
answer) and one op per spare of the chain.

Firmware commands
~~~~~~~~~~~~~~~~~

Firmware may REMAP a beam through its beam store only while it is IDLE and outside every job
(``adapt_store_beam_busy`` low), and FORCE a beam on trial only while ``adapt_store_job_idle``
is high. The control follows an accepted FORCE from the store's answer: the beam is IDLE from the
clock after the answer, its trial timer is freed, and a rollback advances its tracked
generation. An accepted REMAP advances the generation. Every other REMAP or FORCE is refused
by the store with ``pslverr``.

Collisions
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - MapTrial on the clock of a switch of that beam
     - the switch uses the half already preloaded, and the trial set is used from the beam's
       next preload, as the beam store section says
   * - abort during a solve or a compile
     - the unit is aborted, the reservation is freed once it is idle, no slot is mapped
   * - abort during a measurement
     - the measurement completes and its results are written, nothing of it is used
   * - chain disable during a compile of that chain
     - the compiler is aborted, the TARGET slot is freed, and window writes to the chain wait
       until then
   * - chain disable during a measurement of that chain
     - the measurement completes unused, and the capture is released at its end
   * - FORCE or REMAP and a control op on one clock
     - the window op executes first and the control's op against the new state, an op that
       is then refused leaves the beam IDLE
   * - REMAP while a capture of the beam is measured
     - refused by the store, since the beam is busy from T+1; a REMAP executed in T or
       earlier makes the capture stale, and it is discarded at the decision
   * - FORCE against a beam in a job, COLLECTING or SOLVING
     - refused, since ``adapt_store_job_idle`` is low or the beam is not on trial
   * - trial or iteration timer reaching its limit while a job holds its beam
     - cannot happen, the timer is stopped
   * - timer expiry and a queue head on one clock
     - the expiry is handled first and the head is taken later
   * - acceptance when the freed predecessor was taken by a REMAP
     - Reserve takes another FREE slot or fails, and the beam is then IDLE with its new
       reference
   * - loop disabled with work in the engine
     - same as abort

Registers
~~~~~~~~~

The control's registers are in the adaptation range and follow the access rules of the engine
section. Register accesses are answered in clock Q+1, a ``BEAM_STATE`` or ``BEAM_REF`` read in
clock Q+2. The Q8.8 fields (``LOOP_MARGIN``, ``LOOP_ACP_TOL``, ``LOOP_ENERGY_FLOOR``,
``BEAM_REF``) are signed base-2 logarithms in the units of the quality section. Counters are 16
bits, saturate at ``0xFFFF`` and are cleared by ``LOOP_COUNT_CLEAR``. An event decided in clock
d is in its counter from clock d+2, and a clear on the same clock wins. ``LOOP_STATUS`` shows
whether a job is in flight, whether an iteration is open, its chain, beam and captures
accumulated so far (chain, beam and captures read 0 while no iteration is open), and whether
an abort or disable cleanup runs. Beam records are indexed by
i = 16*c + b for chain c and beam b, so the small build uses i = 0 to 7.

Offsets are from ``0x08000``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x040``
     - ``LOOP_CTRL``
     - RW
     - ``0``
     - 0 enable, 1 abort (write 1, reads 0)
   * - ``0x044``
     - ``LOOP_CAPTURES``
     - RW
     - ``0x00000001``
     - 2:0 count (captures per iteration, 1 to 4, other values refused)
   * - ``0x048``
     - ``LOOP_MARGIN``
     - RW
     - ``0``
     - 15:0 value (NMSE improvement required)
   * - ``0x04C``
     - ``LOOP_ACP_TOL``
     - RW
     - ``0``
     - 15:0 value (adjacent-channel power increase allowed)
   * - ``0x050``
     - ``LOOP_ENERGY_FLOOR``
     - RW
     - ``0x00008000``
     - 15:0 value (low-power floor on the reference energy)
   * - ``0x054``
     - ``LOOP_ITER_TIMEOUT``
     - RW
     - ``0x01000000``
     - 31:0 iteration time in clocks
   * - ``0x058``
     - ``LOOP_TRIAL_TIMEOUT``
     - RW
     - ``0x01000000``
     - 31:0 trial time in clocks
   * - ``0x05C``
     - ``LOOP_STATUS``
     - RO
     - ``0``
     - 0 job, 1 open, 3:2 chain, 8:4 beam, 11:9 captures, 12 cleanup
   * - ``0x060 + 4*c``
     - ``LOOP_BEAM_ENABLE``
     - RW
     - ``0``
     - 15:0 beams (0 to 3 for c), bit b adapts beam b of chain c
   * - ``0x070``
     - ``LOOP_COUNT_CLEAR``
     - WO
     - ``0``
     - 0 all (clears every counter below)
   * - ``0x080``
     - ``ROLLBACK_COUNT``
     - RO
     - ``0``
     - 15:0 value (trials rolled back by judgment)
   * - ``0x084``
     - ``ITER_TIMEOUT_COUNT``
     - RO
     - ``0``
     - 15:0 value (iterations dropped by their timer)
   * - ``0x088``
     - ``TRIAL_TIMEOUT_COUNT``
     - RO
     - ``0``
     - 15:0 value (trials rolled back by their timer)
   * - ``0x08C``
     - ``PIVOT_FAIL_COUNT``
     - RO
     - ``0``
     - 15:0 value (solves ended by a pivot failure)
   * - ``0x090``
     - ``SATURATION_COUNT``
     - RO
     - ``0``
     - 15:0 value (saturated accumulators and compiles)
   * - ``0x094``
     - ``LOW_POWER_COUNT``
     - RO
     - ``0``
     - 15:0 value (captures rejected as low power)
   * - ``0x098``
     - ``DISCARD_COUNT``
     - RO
     - ``0``
     - 15:0 value (captures discarded)
   * - ``0x09C``
     - ``DECLINE_COUNT``
     - RO
     - ``0``
     - 15:0 value (captures declined at dequeue for lack of a spare)
   * - ``0x0A0``
     - ``TRIAL_COUNT``
     - RO
     - ``0``
     - 15:0 value (sets put on trial)
   * - ``0x0A4``
     - ``ACCEPT_COUNT``
     - RO
     - ``0``
     - 15:0 value (trials accepted by judgment)
   * - ``0x800 + 8*i``
     - ``BEAM_STATE``
     - RO
     - ``0``
     - 1:0 state (0 IDLE, 1 COLLECTING, 2 SOLVING, 3 TRIAL), 2 ref valid, 12:8 predecessor
       (0 unless on TRIAL), 23:16 generation (0 to 63 for i)
   * - ``0x804 + 8*i``
     - ``BEAM_REF``
     - RO
     - ``0``
     - 15:0 nmse, 31:16 acp (0 to 63 for i)

Chains and beams that the build does not have answer with an error. Interrupt bits of the
control in ``IRQ_STATUS`` (register section) are ``LOOP_ROLLBACK`` (19), ``LOOP_TIMEOUT`` (20),
``LOOP_PIVOT`` (21), ``LOOP_SATURATION`` (22) and ``LOOP_TRIAL`` (23). Each is set by the event
that advances the matching counter.
