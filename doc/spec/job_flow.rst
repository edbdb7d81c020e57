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

The control keeps, for every chain c and beam b, a state and the predecessor slot of a beam on
trial, both in flops that reset clears to IDLE and predecessor 0. For every chain, beam and
coupler port p it keeps a reference: the NMSE and adjacent-channel power of the latest capture
on port p that was used in the beam's current iteration, with a valid bit. The valid bits are
flops, and the figures sit in a RAM whose contents mean nothing while their bit is clear. A
beam's four valid bits are cleared when its iteration opens, by reset, by abort and, for the
beams of a chain, by the disable of that chain. A trial is therefore judged only against figures
that the iteration which produced it measured with the predecessor set, on the same port. The
bits are held clear in every clock in which ``LOOP_CTRL.ENABLE`` is clear or an abort cleanup
runs, and those of a chain's beams in every clock in which its ``CHAIN_ENABLE`` bit is low, so
they read 0 from the second clock after the write that aborts or disables.

The references are per port because every coupler port sees its own group of PAs, and the
engine's figures for one set differ between ports by several dB. So a trial capture is only ever
compared with a capture of the same port.

Each chain has two trial records t = 0 and 1, one per spare. A record is given to a beam when
MapTrial puts it on trial and is freed when the trial ends. It holds the trial timer, the number
of trial captures K sampled from ``LOOP_TRIAL_CAPTURES`` in the clock of the MapTrial answer, the
count k of trial captures judged so far and two 20-bit signed sums of differences, ``S_n`` for
NMSE and ``S_a`` for adjacent-channel power. Count and sums are zero when the beam enters TRIAL
and are cleared whenever the record is freed.

At most one iteration is open in the engine. It belongs to one chain and beam, holds one TARGET
slot of that chain and counts the captures accumulated so far.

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
   * - loop disabled, or the beam's ``LOOP_BEAM_ENABLE`` bit clear, in clock T or in T+1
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

The loop and beam enables are read in both clocks because the job's flags toward the store and
``LOOP_STATUS`` follow the take clock (see "Store ops and the store port"). For example, a
capture taken in the clock in which a write sets ``LOOP_CTRL.ENABLE``, so the loop is on from
T+1 only, is measured only.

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
COLLECTING from then on, ``LOOP_CAPTURES`` is sampled for the iteration in clock A, the beam's
four reference valid bits are cleared in clock A and the accumulator is cleared in clock A+2. A
capture that joins the open iteration starts its measurement in clock T+2 without a clear. A
capture of a beam on TRIAL reserves nothing, because the predecessor of an accepted trial becomes
the next reservation. It starts its measurement in clock T+2, and its error stream is dropped as
for a measured-only capture, because trial captures are never accumulated.

**Measurement.** The engine runs the steps of the engine section, with the alignment started
one clock after the measurement start and the settings still taken in clock T+1. The main-lobe
error stream goes to the normal-equation accumulator, so the apply pass runs at the
accumulator's rate (27 clocks a sample). With ``quality_adapt_done`` in clock R and
``accum_adapt_done`` in clock R_a, the job decides in clock R' = max(R, R_a) + 2. The history
pass runs after the alignment's done in clock D (engine section), and the accumulator takes the
first history beat in clock D+27, the six others 27 clocks apart, processed sample 0 in clock
D+216 (the error stage offers it earlier) and each later sample 27 clocks after the one
before. By the accumulator section R_a = D + 27N + 260, which always comes after R. For a trial
capture, whose error stream is dropped, the job decides in clock R' = R + 2. For a
measured-only capture the error stream is dropped too, which keeps the timing of the engine
section.

An edge capture (the alignment's edge flag set) ends its measurement in R = D with neither the
history pass nor the apply pass, as the engine section says. Nothing of it reaches the
accumulator, so its job decides in clock R' = R + 2 whatever the capture is used for.

**Decision in clock R'.** The quality figures of the capture (``RES_NMSE``, ``RES_ACP`` and
``RES_ENERGY``) are written in R as the engine section says, and the control uses the same
values.

1. A capture whose generation is no longer current is discarded and counted as above, also
   when its edge flag is set. Its error stream may already have entered the accumulator, so the
   iteration that holds it is dropped (Free of the reservation, beam IDLE). A beam on TRIAL stays on TRIAL. A capture that was
   classified as a trial capture is discarded the same way when its beam is no longer on TRIAL,
   which happens only when a FORCE accept executed in the store in clock T, before the control
   followed it.
2. A capture with ``RES_STATUS.EDGE`` set is rejected as an edge capture, ``EDGE_LAG_COUNT``
   advances and the job ends with no op. Nothing of the capture has reached the accumulator, so
   the open iteration keeps what it holds: its captures, its sums, its reservation and the
   reference valid bits of its used captures. A capture that opened the iteration leaves it
   open with no capture, like the iteration that an acceptance opens. The beam stays COLLECTING,
   its TARGET slot stays reserved, and the next capture of the beam joins the iteration. A
   capture of a beam on TRIAL is not judged, so k and the sums of its record stay as they were
   and the beam stays on TRIAL. The figures of an edge capture are never used, and no interrupt
   bit is set, as for a low-power capture.
3. A capture whose reference energy is under ``LOOP_ENERGY_FLOOR`` (signed compare of Q8.8
   values) is rejected as low power and ``LOW_POWER_COUNT`` advances. The error stream of the
   capture has already entered the accumulator, so the iteration that holds it is dropped: its
   reservation is freed and the beam returns to IDLE. A beam on TRIAL stays on TRIAL.
4. A capture of a beam on TRIAL is a trial capture of port p, the port of its record. When the
   beam's reference of port p is not valid, the capture is discarded, ``TRIAL_NOREF_COUNT``
   advances and the trial goes on unchanged. Otherwise, with NMSE n and adjacent-channel power a
   of the capture and the reference figures n_p and a_p, the record adds ``n - n_p`` to ``S_n``
   and ``a - a_p`` to ``S_a`` and counts the capture (k + 1). The differences and sums are exact
   in signed integers. While k + 1 is below K the job ends there. When k + 1 reaches K the trial
   is decided with the new sums and the ``LOOP_MARGIN`` and ``LOOP_ACP_TOL`` values of clock R.
   The set is accepted when ``S_n <= -K * LOOP_MARGIN`` and ``S_a <= K * LOOP_ACP_TOL``, and
   rolled back otherwise. We form the differences and the products K times margin and tolerance
   in clock R, the new sums and the limits in R+1, and compare them in R', so every compare takes
   its operands from flops. A counted capture is in its record from R'+1 (k + 1 and the new
   sums in ``BEAM_STATE`` and ``TRIAL_NMSE_SUM``, ``TRIAL_ACP_SUM``). The record of a decided
   trial keeps k = K and its final sums until its Accept or Rollback (or the Rollback of a
   cleanup, see "Abort and chain disable") is answered, and is cleared in the clock of that
   answer. On acceptance the control sends Accept (the predecessor becomes FREE,
   ``ACCEPT_COUNT`` advances) and then Reserve, which takes the lowest FREE slot and opens the
   beam's next iteration with no capture accumulated, with the Reserve rules above (valid bits
   cleared in the answer clock, accumulator cleared two clocks later). If a REMAP took the freed
   slot between the two ops and no other slot is FREE, the Reserve fails and the beam becomes
   IDLE. On rejection the control sends Rollback (the table points at the predecessor again, the
   generation advances and the trial slot becomes FREE), ``ROLLBACK_COUNT`` advances, the
   ``LOOP_ROLLBACK`` interrupt bit is set and the beam is IDLE. Either decision frees the trial
   record. A trial capture's figures never become a reference.
5. A used capture (a capture of a COLLECTING beam, or one that opened the iteration, not ended by
   steps 1 to 3) stores its NMSE and adjacent-channel power as the reference of its port and
   sets that port's valid bit, and its sums stay in the accumulator. The bit reads 1 from R'+1,
   and a ``BEAM_REF`` read of that port that arrives in R'+1 or later returns the new figures.
6. When the iteration now holds the sampled number of captures (1 to 4), the beam becomes
   SOLVING (from R'+1) and the solver is started in clock R'+1. Otherwise the job ends and the
   iteration waits for the next capture of its beam.

For example, with K = 2, a margin of 0.5 (``0x0080``) and a tolerance of 0, two trial captures
on ports 0 and 2 that come out 0.4 and 0.7 better in NMSE than the references of their ports
and 0.1 and 0.2 lower in adjacent-channel power give ``S_n = -1.1 <= -1.0`` and
``S_a = -0.3 <= 0``, and the set is accepted. Had the second capture been only 0.5 better, the
sum -0.9 would miss -1.0 and the set would roll back, although each capture alone was better.

**Solve and compile.** The solver runs on the accumulator with the ``SOLVE_*`` settings. When
the accumulator reports saturation at the solver start, ``SATURATION_COUNT`` advances and the
``LOOP_SATURATION`` bit is set, and the solve goes on. A pivot failure frees the reservation,
leaves the table as it was, makes the beam IDLE, advances ``PIVOT_FAIL_COUNT`` and sets
``LOOP_PIVOT``. A solve whose coefficients are not all finite (the solver's ``nonfinite``
flag) ends the same way, but advances ``NONFINITE_COUNT`` and sets ``LOOP_NONFINITE``, and no
compile runs on it. ``SOLVE_STATUS`` shows which of the two ended the last solve. Its bits are
set with the counters, from clock d+2 for a solve whose done pulse is in clock d, and are
cleared from clock s+2 for a solve started in clock s. After a successful solve the compiler is
started in the clock after the solver's done pulse with the capture's chain, the beam's current
slot as the source and the TARGET slot. A compile that ends without an error and reports a
saturation count above 0 counts and flags saturation as above, in its done clock. After a clean
compile the control sends MapTrial. When it is
answered with ``ok`` = 1 the beam is on TRIAL from the clock after the answer, its predecessor is
the slot it was mapped to, the generation has advanced, ``TRIAL_COUNT`` advances, ``LOOP_TRIAL``
is set and the trial timer starts from zero. The iteration closes in the same clock.

The beam store refuses a compile write or a MapTrial only when the TARGET slot or the beam is not
in the state that the control keeps for it, which no sequence of ops and window commands should
bring about (the TARGET slot leaves TARGET only by the control's own Free or MapTrial, and the
beam goes on trial only by its MapTrial). Both are still handled. A compile that ends with an
error (the store answered a Write with ``ok`` = 0), decided in the compiler's done clock, and a
MapTrial answered with ``ok`` = 0 in clock M, decided in M, end the iteration the same way. The
control sends Free of the TARGET slot (for the MapTrial it arrives in M+3, executes in M+4 and is
answered in M+5), and from the clock after the Free's answer the iteration is closed and the
beam is IDLE. ``REFUSED_COUNT`` advances and no interrupt bit is set. The saturation count of
a compile that ends with an error covers only the entries written before the refusal, of a set
that never goes on trial, so the control ignores it: ``SATURATION_COUNT`` does not advance and
``LOOP_SATURATION`` is not set, whatever the count. Nothing is committed: the
beam stays mapped to the slot its iteration measured, which stays on air, its generation does
not change, ``TRIAL_COUNT`` does not advance and ``LOOP_TRIAL`` is not set. The TARGET slot is
FREE again from the clock after the Free executes, with whatever the compile wrote into it. The
reference valid bits that the iteration set stay until the beam's next iteration opens, and the
job ends in the clock after the Free's answer (M+6 for the MapTrial). A job that an abort or a
chain disable has ended sends no Free and counts nothing, and the cleanup frees the slot.

A job ends (clock E) in the clock after its last store answer, or in R'+1 when it sends no op.
Its capture slot is released in clock E+1. A measured-only capture has no job of the control
and stays COMPLETE. While a job runs, its capture
slot is marked busy, which keeps firmware from releasing it.

Store ops and the store port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The control has one op in flight at a time over all chains. The compiler has one store request
in flight for its own chain. Per chain the engine has one request outstanding on
``adapt_store_req``. A request of the compiler is sent first when both wait for the same chain.
Every request reaches the store from a flop of the chain's store-port arbiter. A compiler
request sent in clock x arrives in x+2.

The control decides an op in clock x and hands it to the arbiter in x+1 when its op register
is free. A cleanup or timer op is decided only in a clock in which the register is free and no
job's op waits, so it can be decided as late as the clock x of a job's op and then goes first.
It holds the register until the clock of its answer, and the job's op is handed over in the
clock after that answer. An op arrives at the store two clocks after its hand-over when no
other request holds the port, so by the beam store section a table op with no window REMAP or
FORCE beside it executes in x+4 and is answered in x+5.

An answer reaches the control and the compiler in the clock A in which the store gives it, and
both act on it in that clock. Every record of the control that the answer changes is loaded in A
and reads its new value from A+1, an event that the answer counts is decided in A, and an op
that follows from the answer is decided in A, so it is answered in A+5 at the earliest. The
compiler treats its Read and Write answers the same way (compiler section). Its done pulse
comes in the clock after the answer of Write(63), or at most ``FmaLatency`` + 2 clocks after an
answer with ``ok`` = 0, and the control decides its MapTrial or Free in that done clock. The
table gives the clock in which each op is decided and what its answer does.

.. list-table::
   :header-rows: 1

   * - Op
     - Decided in
     - In the answer clock A
   * - Reserve of a capture that opens an iteration
     - T+1
     - with ``ok`` = 1 the iteration opens on the answered slot, ``LOOP_CAPTURES`` is sampled,
       the beam becomes COLLECTING and its four reference valid bits are cleared. The
       measurement starts in A+1 and the accumulator is cleared in A+2. With ``ok`` = 0
       ``DECLINE_COUNT`` advances and the job ends in A+1
   * - Accept
     - R'
     - the beam becomes IDLE on the accepted set, its trial record is freed, ``ACCEPT_COUNT``
       advances and the Reserve after it is decided
   * - Reserve after an accepted trial
     - the Accept's answer clock, R'+5 at the earliest
     - with ``ok`` = 1 the iteration opens as above with no capture, and the accumulator is
       cleared in A+2. With ``ok`` = 0 the beam stays IDLE. The job ends in A+1
   * - Rollback of a judged trial
     - R'
     - the beam becomes IDLE on its predecessor, its tracked generation is taken from the
       answer, its trial record is freed, ``ROLLBACK_COUNT`` advances and ``LOOP_ROLLBACK`` is
       set. The job ends in A+1
   * - MapTrial
     - the compiler's done clock
     - with ``ok`` = 1 the beam goes on TRIAL with its predecessor and the answered generation,
       gets a trial record with K sampled in A, the iteration closes, ``TRIAL_COUNT`` advances,
       ``LOOP_TRIAL`` is set and the job ends in A+1. With ``ok`` = 0 ``REFUSED_COUNT``
       advances and the Free of the TARGET slot is decided
   * - Free of an iteration that its job drops
     - R' (stale or low-power capture), the solver's done clock (pivot failure, coefficient not
       finite), the compiler's done clock (compile error) or the refused MapTrial's answer clock
     - the iteration closes and the beam becomes IDLE. The job ends in A+1. The cause was
       counted in the clock in which the Free was decided
   * - Free or Rollback of an expired timer
     - the expiry clock or later (see "Timers")
     - the iteration closes, or the trial record is freed and the tracked generation is taken
       from the answer, and the beam becomes IDLE. ``ITER_TIMEOUT_COUNT`` or, with ``ok`` = 1,
       ``TRIAL_TIMEOUT_COUNT`` advances and ``LOOP_TIMEOUT`` is set
   * - Free or Rollback of a cleanup
     - Y or later (see "Abort and chain disable")
     - the same records as for a timer, with nothing counted. The next op of the cleanup can be
       decided in A+1

A killed job follows the answers of the ops that it handed over before the kill in the same
way, but counts nothing and decides no further op (see "Abort and chain disable"). Window
answers of REMAP and FORCE are followed by the same rule (see "Firmware commands").

Toward each store the control drives, from flops, ``adapt_store_beam_busy[b]`` high while beam b
is COLLECTING or SOLVING or the job in flight holds a capture of it and has not been killed by an
abort or a chain disable, and
``adapt_store_job_idle`` high while no job is in flight and the control has no op in flight or
pending. A job of a capture that the loop adapts from counts from T+1, so both flags change in
clock T+1 of its take. Every other change reaches the flags one clock after the records show
it, so ``adapt_store_job_idle`` rises in E+2 after a job that ends in E, and for a cleanup or
timer op decided in x and answered in A it is low from x+2 to A+1. The store therefore refuses a
REMAP of a beam in the open iteration or in a job, and a FORCE while the engine works.

Job clock count
~~~~~~~~~~~~~~~

A capture that completes its beam's iteration ends in a MapTrial, and a beam switch placed against
that commit needs its clock. We count from the take T to the clock C in which the beam store
executes the MapTrial. For a capture that opens the iteration (``LOOP_CAPTURES`` = 1) the rules
above and those of the engine, accumulator, solver and compiler sections give:

.. list-table::
   :header-rows: 1

   * - Clock
     - Step
   * - T+1
     - Reserve decided
   * - A = T+6
     - Reserve answered (decided in x, executed in x+4, answered in x+5)
   * - T+7
     - measurement start, A+1
   * - T+8
     - alignment start, one clock after the measurement start
   * - D = T + 8 + W
     - alignment done, with W the search and gain time of the engine section's clock count
   * - D+1
     - history pass requested
   * - D+27
     - first history beat taken by the accumulator
   * - D+216
     - processed sample 0 taken by the accumulator
   * - R_a = D + 27N + 260
     - ``accum_adapt_done``
   * - R' = R_a + 2
     - decision, the solver starts in R'+1
   * - R'+1+S
     - solver done, with S = 59,533 + 58,126 * ``SOLVE_REFINE`` clocks (solver section)
   * - R'+2+S
     - compiler start
   * - R'+2+S+P
     - compiler done, with P = 319 * ``RoundClocks`` + ``FmaLatency`` + 29 (compiler section,
       w = 5)
   * - C
     - MapTrial executed, 4 clocks after the compiler's done clock

Altogether, with the FMA of this block (``FmaLatency`` = 13, ``RoundClocks`` = 16) and
W = 11,005 + N + sum of d (engine section),

.. code-block:: text

   C - T = W + 27N + 276 + S + 319 * RoundClocks + FmaLatency + 29
         = 75,960 + 28N + 58,126 * SOLVE_REFINE + sum of d

where the sum of d over the six refinement steps (alignment section) is 0 to 6 and depends on
the capture. With an integer lag of 1 or more the first step always has d = 1. A capture that
joins the iteration (the last of 2 to 4) starts its measurement in T+2, five clocks earlier,
and gives 75,955 + 28N + 58,126 * ``SOLVE_REFINE`` + sum of d. For example N = 1,024 with no
refinement step and a sum of d of 1 gives 104,633 clocks (213 us), and N = 8,064 with 2 steps
gives 418,004 to 418,010 clocks (850 us).

The count holds while

* the capture read port stays ready during the passes, so no firmware buffer read runs,
* no preload or window slot access holds the slot RAM during the compile, and no window REMAP or
  FORCE executes in the clock of the Reserve or the MapTrial,
* the control runs no other job or op, no timer expires and no abort or chain disable comes,
* the capture is used and completes its iteration, the Reserve succeeds and the solve and the
  compile end without a failure.

Of the settings only N, ``SOLVE_REFINE``, whether the capture opens or joins its iteration
(``LOOP_CAPTURES``) and ``FmaLatency`` enter. The other ``SOLVE_*`` values, ``ACCUM_SHIFT``,
the weights and taps, the trial settings and the data (apart from the sum of d) change no clock.
The solver's count is known for ``FmaLatency`` = 13 only.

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
no job is in flight. This timer, like the trial timers below, stops for a job from clock T+1 of
its take through its end clock E. It restarts from zero when a job of the iteration ends, also a
job that leaves the iteration as it was, such as that of an edge capture. The job of a capture
of another beam, which is discarded, stops the timer in clocks T+1 to E but does not restart it.
When the count reaches ``LOOP_ITER_TIMEOUT``, or is already past it because firmware wrote a
smaller value, the iteration is dropped: the control sends Free of the TARGET slot, the
beam becomes IDLE, ``ITER_TIMEOUT_COUNT`` advances and ``LOOP_TIMEOUT`` is set. While a job of
the iteration runs, and while the beam is SOLVING, the timer does not count, so it never
expires inside the job that would decide its beam.

Each chain has one trial timer per spare. A timer is given to a beam when MapTrial puts it on
trial and counts every clock in which no job holds a capture of that beam. When it reaches or
is past ``LOOP_TRIAL_TIMEOUT`` the control sends Rollback, the beam becomes IDLE,
``TRIAL_TIMEOUT_COUNT`` advances, ``LOOP_TIMEOUT`` is set and the trial record is freed with its
count and sums. A trial timer that has stopped for a job resumes, with its count kept, whenever
that job ends without deciding the trial: a stale, edge or low-power capture, a capture with
no reference on its port, or a trial capture that is counted but is not the last.

A timer expires in every clock in which it counts and its count is at least its timeout, and it
stops counting there. So a timeout of 0 expires in the first clock the timer counts, and a
timeout written below the clocks already counted expires in the next clock the timer counts.
The Free or Rollback of an expired timer is decided in the first clock from the expiry on in
which the op register is free and no job's op waits, which is the expiry clock itself when the
control has no op in flight. No take happens from the expiry clock to the clock of that op's
answer, so a job never starts on a beam whose timer has expired. Timer ops are decided after
every op of a cleanup, the iteration first and then the trials, chain by chain and beam by beam
in increasing order.

For example, an iteration timer that expires in clock x with no op in flight has its Free
decided in x and answered in x+5, where ``ITER_TIMEOUT_COUNT`` is decided. The beam reads IDLE
from x+6, and a capture at the head of the queue can be taken from x+6.

Abort and chain disable
~~~~~~~~~~~~~~~~~~~~~~~

A write of 1 to ``LOOP_CTRL.ABORT`` in clock Q, and a write that clears ``LOOP_CTRL.ENABLE``,
abort the loop from clock Q+1. The job in flight ends as follows: during a measurement that
accumulates the error stream is dropped, the accumulator is cleared (``ACCUM_STATUS`` reads 0
once the cleanup has ended) and the measurement completes with its results, during a solve the
solver is aborted, during a compile the compiler is aborted and its outstanding store request is
answered first. A kill at another step does not clear the accumulator itself, so after a kill
in the classification or the start clock of a capture that joins an iteration ``ACCUM_STATUS``
keeps the highest index of the iteration's earlier captures until the next iteration opens with
its clear. No further op of the job is sent: an op that the job has decided but not yet
handed to the store port is dropped from clock Q+1 on, and the job ends. An op handed over
before that executes in the store, the control follows its answer so that its records match the
store, and the cleanup below undoes it (the Free of an iteration that its Reserve opened, the
Rollback of a trial that its MapTrial made). A Reserve answered after the kill clears no
accumulator, so ``ACCUM_STATUS`` keeps its value. From clock Q+1 the killed job counts nothing and
sets no interrupt bit. The control sends Free for the TARGET slot of the open iteration and
Rollback for every beam on trial, chain by chain and beam by beam in increasing order, and
returns every beam to IDLE. The Free goes first, except while the killed job still holds it
back (see below), when the Rollbacks of the trials that the job does not hold go ahead of it. These ops wait only for an aborted compile to end, never for a measurement or a
solve of the killed job, whose measurement completes in the background. The job's capture slot
is released when that job ends. Every reference valid bit and every trial record is cleared, and
the datapath keeps running. A capture taken in clock Q is classified in Q+1 by a killed job, so
it counts nothing either, not even as a discard.

Bit 12 of ``LOOP_STATUS`` shows the cleanup, and the take waits for it. We call loop work an open
iteration, a trial of any chain, or a job of the control in flight, a killed one included. The
bit is set in clock Q+1 of an abort, and in every clock in which ``LOOP_CTRL.ENABLE`` is clear
while the control has loop work. It is cleared in the first clock X after that in which the
control has no loop work and no cleanup or timer op is outstanding (from the clock after its
decision to the clock of its answer). It reads each new value from the next clock. No take
happens from Q+1 through X, and the next head can be taken from X+1. With work, X is the clock
after the answer of the last cleanup op, or E+1 for a killed job that ends in E, whichever comes
later. For example, with an iteration open, no job in flight and the op port free, an abort
written in Q has its Free decided in Q+1 and answered in Q+6. Bit 12 reads 1 from Q+2 to Q+7,
and a head can be taken from Q+8. With a killed job measuring, the bit stays 1 until E+1 and the
next take can come in E+2.

With no loop work, an abort still sets the bit for one clock: it reads 1 in Q+2 only, no take
happens in Q+1 or Q+2, and a capture waiting at the head is taken in Q+3 at the earliest. A loop
disable with no loop work sets nothing. Bit 12 stays 0, the take is not held, and a capture taken
in Q+1 or later is measured only. A capture taken in Q itself is a job of the control in Q+1,
where the classification finds the loop disabled and makes it measured only, so bit 12 reads 1
in Q+2. The engine is then measuring that capture, so this costs no take.

A chain whose ``CHAIN_ENABLE`` bit is low gets the same cleanup for its own work only: the job in
flight if it holds a capture of that chain, the open iteration if it is that chain's, and the
trials of that chain, whose records are cleared, and the reference valid bits of its beams are
cleared. The control latches the disable while the chain has such work, and the latch holds
until the chain has no iteration, no trial and no job left. So a disable that lasts a single
clock gets the whole cleanup, also when ``CHAIN_ENABLE`` is set again before the killed job has
ended. For example, with the first capture of beam 1 measured for its new iteration on spare 8,
a disable and an enable 40 clocks later end the job, free slot 8 and make beam 1 IDLE within a
few clocks of the disable, and the measurement then completes unused.

Bit 16+c of ``LOOP_STATUS`` shows the latch of chain c. A ``CHAIN_ENABLE`` write that completes
in clock W (register section) reaches the control at the end of W, so the control sees the new
bit from W+1. The latch is set in every clock in which the chain's bit is low and the chain has
work: an open iteration of the chain, a trial of the chain, or a loop job that holds a capture of
the chain, also a killed job that only completes its measurement or its solve. It is cleared in
the first clock in which the chain has none of that work and no cleanup or timer op of the
control, of any chain, is outstanding (from the clock after its decision to the clock of its
answer), whether the chain's bit is low or high again by then. In both cases the bit reads the
new value from the next clock. For a disable written in W the take is held from W+1, the first
clock in which the control sees it, whenever the chain has work. A chain that has no work while
its bit is low never sets its latch, so its bit of ``LOOP_STATUS`` stays 0. Bit 12 is separate
and shows only the cleanup of an abort or a loop disable.

For example, with an iteration of beam 1 open on spare 8, no job in flight and the op port free,
a disable written in W makes the control decide the Free in W+1, the store answers it in W+6 and
the iteration is gone from W+7. Bit 16 then reads 1 from W+2 to W+7 and 0 from W+8, whatever the
enable does after W. With a job of the chain measuring in W, the bit stays 1 until the clock
after that job has ended, which can be a whole measurement later. A capture of a disabled chain
that is taken in clock T while the latch is clear (it was queued before the disable) is
discarded, and its job sets the bit for clocks T+2 and T+3.

We call Y the first clock in which a job is killed, Q+1 for an abort or a loop disable written
in Q and W+1 for a disable of the job's chain written in W. With no job in flight the cleanup
decides its first op in Q+1 or W+1 when the op port is free, as in the example above. A job in
flight holds back the ops of the work it belongs to (the Free of the open iteration of its chain
and the Rollback of its own beam's trial) until it no longer touches the store. For a job killed
outside its compile, also one killed in a decision clock, they are decided from Y+1. For a job
killed in its compile they are decided in the clock after the first one in which
``compiler_adapt_busy`` is low, so in Y+4 at the earliest, because the compiler gets its abort
from Y+1 (compiler section). For example, an abort written in the decision clock R' of a low-power
capture that opened its iteration kills the job in Y = R'+1, the cleanup decides the Free in
R'+2 and the Free reaches the store in R'+5. A chain disable written in W during a measurement
of the chain's open iteration has its Free decided in W+2. The Rollback of a trial that the job
does not hold is decided from Y, as with no job, also while the Free of the open iteration is
held back, so it goes ahead of that Free.

A job's op whose hand-over clock
(see "Store ops and the store port") is Y or later is dropped. After an abort with Y = T+1, the
Reserve of a capture that would open an iteration is still decided in T+1 and then dropped,
while a loop or chain disable seen in T+1 makes the capture measured only or discarded by the
classification table. Every other op is not decided at all when Y = x. The outcome depends on
the op that is cut off.

.. list-table::
   :header-rows: 1

   * - Op decided and not handed over by Y
     - Outcome
   * - Reserve of a capture that opens an iteration
     - no slot is taken, the beam stays IDLE and the capture is released without a measurement,
       as a declined capture but with ``DECLINE_COUNT`` unchanged
   * - Reserve after an accepted trial
     - the Accept has executed, so the predecessor is FREE and the beam is IDLE on the accepted
       set, and no iteration opens. ``ACCEPT_COUNT`` advanced, because the Accept was answered
       before Y
   * - MapTrial
     - nothing is committed. The cleanup frees the TARGET slot, the beam is IDLE on its old set
       with its generation unchanged, and ``TRIAL_COUNT`` and ``LOOP_TRIAL`` are unchanged
   * - Free of an iteration that its job drops (stale or low-power capture, pivot failure,
       coefficient not finite, compile error, refused MapTrial)
     - the cleanup sends the Free instead and the beam is IDLE. The counter and interrupt bit
       of the cause were decided before Y and are set as usual
   * - Accept or Rollback of a decided trial
     - the beam stays on TRIAL, its record keeps k = K and its final sums, and the cleanup rolls
       it back. ``ACCEPT_COUNT``, ``ROLLBACK_COUNT`` and ``LOOP_ROLLBACK`` are unchanged

A job killed in the decision clock R' of a trial capture, or earlier, does not judge it, so the
record keeps its count and sums until the cleanup rolls the trial back. An op handed over before
Y and answered in Y or later executes, and the control follows its answer without counting it.
An Accept answered in Y or later therefore leaves the predecessor FREE and the beam IDLE on the accepted set with
``ACCEPT_COUNT`` unchanged and no Reserve after it. A Rollback leaves the beam IDLE with
``ROLLBACK_COUNT`` and ``LOOP_ROLLBACK`` unchanged, a MapTrial answered with ``ok`` = 1 puts the
beam on TRIAL for the cleanup to roll back with ``TRIAL_COUNT`` unchanged, and a Reserve answered
with ``ok`` = 1 opens an iteration for the cleanup to free, and a MapTrial answered with
``ok`` = 0 leaves the TARGET slot for the cleanup to free with ``REFUSED_COUNT`` unchanged. The
ops of a cleanup count nothing and set no interrupt bit. A timer op decided before Y is answered
and counted as the timer rules say, and from Y on no timer op is decided for work of a chain
that the kill cleans up, because its cleanup ops come first. In every case each slot of the chain ends FREE, MAPPED or on trial exactly as
the beam states show once the cleanup has ended, and the next capture that the engine takes is
classified against beams that are all IDLE.

The beam store's window lets firmware write every slot of a disabled
chain, so in ``lbg_top`` every window request of chain c is held back while ``CHAIN_ENABLE`` of c
is low and the control still has work on that chain's store: an iteration, a trial, an op, or a
job that has not been killed or is in its compile. A killed job that only completes its
measurement or its solve touches no slot and does not hold the windows. The request is passed on
in the clock after that work has ended, which makes the APB access wait. The wait is bounded by
the compiler abort (at most ``FmaLatency`` + 2 clocks after its store answer) and one op per
spare of the chain, which keeps the access within the register bank's window bound.

Firmware commands
~~~~~~~~~~~~~~~~~

Firmware may REMAP a beam through its beam store only while it is IDLE and outside every job
(``adapt_store_beam_busy`` low), and FORCE a beam on trial only while ``adapt_store_job_idle``
is high. The store executes an accepted REMAP or FORCE in the clock before its window answer, and
the control follows it in the clock of that answer, as it does the answer of an op, so its
records show the change from the clock after the answer. After a FORCE the beam is IDLE, its
trial record is freed with its count and sums, and a rollback advances its tracked generation.
An accepted REMAP advances the generation. Every other REMAP or FORCE is refused by the store
with ``pslverr``.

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
     - the iteration's TARGET slot is freed and the chain's trials are rolled back at once,
       window accesses to the chain wait only for those ops, the measurement completes unused,
       and the capture is released at its end
   * - chain enabled again before the killed job of that chain has ended
     - the cleanup of the disable runs in full, as for a longer disable
   * - abort or chain disable that takes effect before an op the job has decided has left for
       the store port (for example a MapTrial decided in the clock of the write)
     - the op is not sent, the job ends and nothing is counted
   * - FORCE or REMAP and a control op on one clock
     - the window op executes first and the control's op against the new state, an op that
       is then refused leaves the beam IDLE
   * - REMAP while a capture of the beam is measured
     - refused by the store, since the beam is busy from T+1. A REMAP executed in T, after the
       capture was recorded, is followed in T+1, where the classification still reads the old
       generation, so the capture is discarded at its decision. One executed in T-1 or earlier
       is followed in time, and the classification discards the capture
   * - FORCE against a beam in a job, COLLECTING or SOLVING
     - refused, since ``adapt_store_job_idle`` is low or the beam is not on trial
   * - FORCE of a beam on trial executed in the store in clock x-1, x or x+1, where x is the
       expiry clock of its trial timer and the control has no op in flight, so the timer's
       Rollback is decided in x
     - the FORCE is accepted, since ``adapt_store_job_idle`` is still high, and the control
       follows it. The Rollback is then refused, the beam stays IDLE as the FORCE left it, and
       ``TRIAL_TIMEOUT_COUNT`` and ``LOOP_TIMEOUT`` are unchanged. A FORCE executed while a
       cleanup or timer op is in flight (x+2 to the clock after its answer) is refused. A
       cleanup Rollback decided right after the answer of the cleanup's Free in A finds the
       flag low until A+1 and from its decision clock plus 2, so only a FORCE in that clock
       plus 1 is accepted beside it
   * - FORCE executed in the store in clock T, the take of a trial capture of that beam
     - the control classifies the capture before it follows the FORCE, and the capture is
       discarded at its decision (a rollback has also changed the generation)
   * - trial or iteration timer reaching its limit while a job holds its beam
     - cannot happen, the timer is stopped
   * - timer expiry and a queue head on one clock
     - the expiry is handled first and the head is taken later
   * - acceptance when the freed predecessor was taken by a REMAP
     - Reserve takes another FREE slot or fails, and the beam is then IDLE
   * - trial capture on a port with no valid reference
     - discarded and counted in ``TRIAL_NOREF_COUNT``, the trial timer resumes
   * - edge capture that opened an iteration
     - counted in ``EDGE_LAG_COUNT``, the iteration stays open with no capture and its TARGET
       slot, and its timer restarts when the job ends
   * - edge capture of a beam on TRIAL
     - counted in ``EDGE_LAG_COUNT``, not judged, the trial's count and sums unchanged and its
       timer resumes
   * - MapTrial or a compile write refused by the beam store
     - Free of the TARGET slot, beam IDLE on its old slot, ``REFUSED_COUNT`` advances, nothing
       committed
   * - trial timeout, abort or force between the captures of a multi-capture trial
     - decided as for a single-capture trial, and the record's count and sums are cleared
   * - solve with a NaN or infinite coefficient
     - the job ends like a pivot failure with ``LOOP_NONFINITE``, nothing is compiled
   * - loop disabled with work in the engine
     - same as abort

Registers
~~~~~~~~~

The control's registers are in the adaptation range and follow the access rules of the engine
section. Register accesses are answered in clock Q+1, a ``BEAM_STATE`` or ``BEAM_REF`` read in
clock Q+2. The Q8.8 fields (``LOOP_MARGIN``, ``LOOP_ACP_TOL``, ``LOOP_ENERGY_FLOOR``,
``BEAM_REF``) are base-2 logarithms in the units of the quality section, signed except for
``LOOP_MARGIN`` and ``LOOP_ACP_TOL``, which must not be negative, so a write with bit 15 set is
refused with an error and leaves the register as it was. The trial sums are in the same units. Counters are 16
bits, saturate at ``0xFFFF`` and are cleared by ``LOOP_COUNT_CLEAR`` (see "Counter and interrupt
timing" for the clocks). ``LOOP_STATUS`` shows
whether a job is in flight, whether an iteration is open, its chain, beam and captures
accumulated so far (chain, beam and captures read 0 while no iteration is open), whether an
abort or loop-disable cleanup runs (bit 12), and for every chain whether its disable latch holds
(bit 16+c, see "Abort and chain disable"). Beam records are indexed by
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
     - 0 job, 1 open, 3:2 chain, 8:4 beam, 11:9 captures, 12 cleanup, 19:16 chain cleanup (bit
       16+c for chain c, 0 for a chain the build does not have)
   * - ``0x060 + 4*c``
     - ``LOOP_BEAM_ENABLE``
     - RW
     - ``0``
     - 15:0 beams (0 to 3 for c), bit b adapts beam b of chain c
   * - ``0x074``
     - ``LOOP_TRIAL_CAPTURES``
     - RW
     - ``0x00000001``
     - 2:0 count (trial captures per trial, 1 to 4, other values refused)
   * - ``0x078``
     - ``SOLVE_STATUS``
     - RO
     - ``0``
     - 0 pivot, 1 nonfinite (the last solve ended by a pivot failure or by a coefficient that
       is not finite, both cleared when a solve starts)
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
   * - ``0x0A8``
     - ``TRIAL_NOREF_COUNT``
     - RO
     - ``0``
     - 15:0 value (trial captures discarded for want of a reference on their port)
   * - ``0x0AC``
     - ``NONFINITE_COUNT``
     - RO
     - ``0``
     - 15:0 value (solves ended by a coefficient that is not finite)
   * - ``0x0B0``
     - ``EDGE_LAG_COUNT``
     - RO
     - ``0``
     - 15:0 value (captures rejected because their integer lag was 0 or 63)
   * - ``0x0B4``
     - ``REFUSED_COUNT``
     - RO
     - ``0``
     - 15:0 value (iterations ended because the beam store refused a compile write or MapTrial)
   * - ``0x0C0 + 8*j``
     - ``TRIAL_NMSE_SUM``
     - RO
     - ``0``
     - 19:0 ``S_n`` of trial record t of chain c, j = 2*c + t (0 to 7 for j)
   * - ``0x0C4 + 8*j``
     - ``TRIAL_ACP_SUM``
     - RO
     - ``0``
     - 19:0 ``S_a`` of the same record (0 to 7 for j)
   * - ``0x800 + 8*i``
     - ``BEAM_STATE``
     - RO
     - ``0``
     - 1:0 state (0 IDLE, 1 COLLECTING, 2 SOLVING, 3 TRIAL), 7:4 ref valid (bit 4+p for port
       p), 12:8 predecessor (0 unless on TRIAL), 23:16 generation, 26:24 trial captures counted
       (k, 0 unless on TRIAL), 27 trial record t (0 unless on TRIAL) (0 to 63 for i)
   * - ``0xC00 + 16*i + 4*p``
     - ``BEAM_REF``
     - RO
     - undefined
     - 15:0 nmse, 31:16 acp of the reference of port p (0 to 63 for i, 0 to 3 for p)

Chains and beams that the build does not have answer with an error, and so do the offsets
``0x804 + 8*i``. A ``BEAM_REF`` whose valid bit is clear reads whatever its RAM word holds.
Interrupt bits of the control in ``IRQ_STATUS`` (register section) are ``LOOP_ROLLBACK`` (19),
``LOOP_TIMEOUT`` (20), ``LOOP_PIVOT`` (21), ``LOOP_SATURATION`` (22), ``LOOP_TRIAL`` (23) and
``LOOP_NONFINITE`` (24). Each is set by the event
that advances the matching counter.

Counter and interrupt timing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every counter of the control, and its interrupt bit where it has one, follows one event strobe.
The control decides the event in a clock d and registers the strobe once, the counter adds it
at the end of d+1 and reads it from d+2, and the register bank registers the strobe again, so
the ``IRQ_STATUS`` bit is set from d+3 and ``irq`` rises in d+4 when the bit is enabled. The
table gives d. The answer clock A of an op is the clock in which the store's answer reaches the
control (see "Store ops and the store port").

.. list-table::
   :header-rows: 1

   * - Counter
     - Interrupt bit
     - Event decided in clock d
   * - ``DISCARD_COUNT``
     - none
     - T+1 for a capture that the classification discards, R' for one discarded at its decision
   * - ``DECLINE_COUNT``
     - none
     - A of the Reserve answered with ``ok`` = 0
   * - ``LOW_POWER_COUNT``, ``EDGE_LAG_COUNT``, ``TRIAL_NOREF_COUNT``
     - none
     - R'
   * - ``ACCEPT_COUNT``
     - none
     - A of the Accept
   * - ``ROLLBACK_COUNT``
     - ``LOOP_ROLLBACK``
     - A of the Rollback of a judged trial
   * - ``TRIAL_COUNT``
     - ``LOOP_TRIAL``
     - A of the MapTrial answered with ``ok`` = 1
   * - ``REFUSED_COUNT``
     - none
     - A of the MapTrial answered with ``ok`` = 0, or the compiler's done clock of a compile
       error
   * - ``PIVOT_FAIL_COUNT``, ``NONFINITE_COUNT``
     - ``LOOP_PIVOT``, ``LOOP_NONFINITE``
     - the solver's done clock
   * - ``SATURATION_COUNT``
     - ``LOOP_SATURATION``
     - the solver start R'+1 when the accumulator reports saturation, and the compiler's done
       clock of a compile without an error that saturated an entry
   * - ``ITER_TIMEOUT_COUNT``
     - ``LOOP_TIMEOUT``
     - A of the timer's Free
   * - ``TRIAL_TIMEOUT_COUNT``
     - ``LOOP_TIMEOUT``
     - A of the timer's Rollback answered with ``ok`` = 1

An iteration whose accumulator and compile both saturate therefore counts 2. A
``LOOP_COUNT_CLEAR`` write that reaches the window in clock Q (S+1 of its APB transfer, which
completes in S+3) zeroes every counter at the end of Q, and an increment in that clock is lost.
So the events decided up to Q-1 are cleared and those decided from Q on are counted, and a
counter read that arrives in Q returns the events decided up to Q-2. A write-one-to-clear of a
control bit in ``IRQ_STATUS`` takes effect at the end of its completing cycle C, and a set in
that clock wins, so the events decided up to C-3 are cleared and one decided in C-2 or later
leaves its bit set.

For example, a MapTrial answered in A reads in ``TRIAL_COUNT`` from A+2. A ``LOOP_COUNT_CLEAR``
that reaches the window in A or earlier leaves it counted, and one that arrives in A+1 or later
clears it. ``LOOP_TRIAL`` is set from A+3, and an ``IRQ_STATUS`` clear that completes in A+2 or
earlier leaves it set, while one that completes in A+3 or later clears it.
