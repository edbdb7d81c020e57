Test plan
=========

The block is checked at three levels. The hardest units have testbenches of their own, each
against an independent model (softfloatpy for the FMA, the softfloatpy models of the solver,
accumulator and compiler, injected delays and gains for the alignment). The top-level testbench
runs ``lbg_top`` of both builds against vectors from the NumPy reference model, and bound
checkers watch every handshake, queue and invariant in all of them. ``dv/tests.py`` lists every
test, and each top-level case below runs in both builds.

``make test`` runs the CI suite, which is every test but the long runs below. They run with
``make test-long``, outside CI, so that CI stays within its time on two cores. Each has a twin
of the same case in the small build, which ``make test`` runs.

- ``closed_loop_smoke_large``
- ``top_large_loop_trial_one_port``, ``top_large_loop_spares``, ``top_large_loop_spares_init2``,
  ``top_large_loop_margin_four``, ``top_large_loop_margin_one``,
  ``top_large_loop_compile_abort_reset``, ``top_large_loop_compile_abort_reset_init2``,
  ``top_large_loop_trial_counted_timeout``, ``top_large_loop_remap_timeouts``,
  ``top_large_loop_reload_noref``, ``top_large_loop_queued``, ``top_large_loop_port_figures``,
  ``top_large_loop_busy_refusals``, ``top_large_loop_nonfinite``, ``top_large_loop_force``,
  ``top_large_loop_edge_lags``, ``top_large_loop_trial_port``,
  ``top_large_loop_timeout_lowered``, ``top_large_loop_trial_timer``,
  ``top_large_loop_iteration_traffic``, ``top_large_loop_rejects``,
  ``top_large_loop_low_power_pivot``, ``top_large_loop_compile_saturation``,
  ``top_large_loop_obs_watchdog``, ``top_large_loop_stale``, ``top_large_loop_rollback``,
  ``top_large_loop_held_compile`` and ``top_large_loop_distortion_free``

The large build keeps in CI its register, datapath, capture and engine cases and the loop cases
``loop_iteration``, ``loop_switch_commit`` and its two neighbours, ``loop_disable_compile``,
``loop_solve_abort_reset``, ``loop_measure_abort``, ``loop_disable_pulse``,
``loop_disable_window`` and the register scripts of the loop.

Capture engine
--------------

The reference model's README lists every capture case. The two below place a rejection on a
given clock of a capture, counted from h_t, the clock in which the trigger beat is accepted on
``m_axis_dac``. The slot sees that handshake in h_t + 3 and the first observation beat in
h_t + CAP_DELAY + 3, and a slot rejected in clock d is IDLE from d + 1, so it must not open its
DAC window or record the port after d. The DAC takes a beat on every clock and the observation
carries a beat of the chain on port 2 in every clock. The watchdogs are set with ``wrlat`` from
the measured latency. The TX-off command and the late input beat are placed for a DAC that is
always ready, so that every beat is taken 4 clocks after it is on the tap (h_t = c_t + 4), as
the chain timing of the interface specification gives. The cases do not check that latency
themselves. Codes, counters and record words come from the capture section.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Case
     - Stimulus and expected outcome
   * - ``capture_reject_before_window``
     - CAP_DELAY = 20, so the slot sees its first observation beat in h_t + 23. Watchdogs that
       expire in h_t + 22 and h_t + 21 reject with code 6 and leave the port of
       ``CAP_SLOT_RECORD`` at 0, ones that expire in h_t + 23 and h_t + 30 record port 2, and a
       missing handshake in h_t + 19 rejects with code 7 in h_t + 22 and leaves the port at 0.
       Chain, beam, slot and trigger are those of each allocation, and the counters show four
       rejections with code 6 and one with code 7
   * - ``capture_reject_before_handshake``
     - rejections decided in h_t + 2, the clock before the slot sees its trigger handshake: the
       watchdog with CAP_DELAY = 20 (code 6), and with CAP_DELAY = 0, where the first
       observation beat comes with the handshake, a TX-off command 36 beats after the trigger
       beat (code 1), an input beat one input period late so that the tap has no beat in h_t
       (code 2), and a ``CHAIN_ENABLE`` write with its setup cycle in h_t - 2 (``pulsedac``,
       code 2). Each slot reads IDLE with its code and a record with port 0, and the slot's
       bound checker (``dac_trigger_filling``) allows the DAC window to open only while the
       slot fills. The counters show one rejection each with codes 1 and 6 and two with code
       2, and a reset ends the case, because the disabled chain holds its feed

Adaptation engine
-----------------

The ``adapt_`` cases run with the loop off, so the engine measures every capture and firmware
reads the figures. The reference model's README lists them all, and the table below gives those
that bear on a finding.

.. list-table::
   :header-rows: 1
   :widths: 24 54 22

   * - Case
     - Stimulus and expected outcome
     - Finding
   * - ``adapt_lag62``
     - a loop delay just under 62.5 samples at N = 8,064, the largest lag that is processed
       now that a search peak on lag 63 is rejected; every result register against the model
       and every buffer word read back, with the capture reader's bound checker watching each
       pass
     - DR-5, DR-25
   * - ``adapt_half_sample``
     - half-sample delays at N = 8,064 and N = 1,024
     - DR-11
   * - ``adapt_eq_weight``
     - a coupler filter undone by the equalizer and weights other than one
     - DR-13
   * - ``adapt_low_power``
     - a silent observation, whose correlations are all zero, so it carries the no-peak,
       no-gain and edge flags with zero figures, and one at about 3 LSB rms
     - DR-25
   * - ``adapt_lowpass_tones`` (small build only)
     - with identity LUTs and no distortion, a tone 6 dB under the observation at 0.35 of the
       DPD rate reaches e whole, and one at 0.47 comes out more than 30 dB down; both captures
       sit at an integer lag, where the Farrow filter is the identity, so only the error
       low-pass acts on the tones
     - DR-24

The engine's bound checker (``lbg_adapt_chk``) checks the end of every apply pass against the
clock count of the engine section. The last apply beat must come exactly at the clock given
there when no firmware buffer read and no beat held by the error stage delays the pass, and
never sooner otherwise. In the small build the measured captures of the ``adapt_``
cases and the trial captures of the ``loop_`` cases meet the exact count, and the accumulated
captures, whose beats the error stage holds, meet the bound.

Adaptation loop
---------------

.. list-table::
   :header-rows: 1
   :widths: 24 54 22

   * - Case
     - Stimulus and expected outcome
     - Finding
   * - ``loop_iteration``
     - the first capture of a beam is the reference of its port, one iteration compiles a
       TARGET slot that matches the model bit for bit and puts the beam on trial, and after a
       gain and drive drift the next capture on that port accepts the set, which opens the next
       iteration with no capture accumulated
     - DR-2, DR-13, DR-20
   * - ``loop_rollback``
     - the same with a margin that the set cannot reach, so the trial rolls back
     - DR-2
   * - ``loop_spares``
     - two trials hold both spares and a third beam's capture is declined at once; abort with
       two trials, then a full iteration on the same chain
     - DR-4, DR-6
   * - ``loop_remap_timeouts``
     - REMAP of the open iteration's beam, of a beam on trial and to the TARGET spare refused;
       iteration and trial timeouts of a beam dropped from the schedule
     - DR-7, DR-8, DR-15
   * - ``loop_queued``
     - a capture of beam B queued while A is on trial is discarded after A's acceptance opens
       an iteration, and A's next set matches the model
     - DR-17
   * - ``loop_trial_timer``
     - the trial timeout falls inside the job that judges the trial (about 13,000 clocks, since
       a trial capture is not accumulated), and the set is accepted
     - DR-16
   * - ``loop_disable_compile``, ``loop_stale``
     - a chain disable during a compile, and a remap and restore while a capture fills
     - DR-9
   * - ``loop_low_power_pivot``, ``loop_solve_abort_reset``, ``loop_rejects``, ``loop_force``
     - the low-power floor and, without it, a pivot failure that writes no slot; abort and reset
       during a solve; saturated, TDD-truncated and stalled captures with the loop on; firmware
       force accept and rollback
     - requirements' corner cases
   * - ``loop_switch_commit``, ``loop_switch_commit_m1`` to ``_m4``, ``loop_switch_commit_p1``
       to ``_p4``
     - a beam switch decided on the clock of the beam's MapTrial and on each of the four clocks
       either side, placed by the job clock count of the adaptation control section; the switch
       uses the half already preloaded and the next dwell the trial set (the large build runs
       the commit clock and one clock either side)
     - requirements' corner case
   * - ``loop_busy_refusals``
     - REMAP of a SOLVING beam and FORCE while a job is in flight refused with ``pslverr``
     - DR-7
   * - ``loop_compile_abort_reset``
     - abort and reset during a compile free the TARGET slot and leave the table as it was
     - DR-6
   * - ``loop_maptrial_refused`` (small build only, from ``dv/model/gen_refusal_case.py``)
     - the testbench forces the beam store's decision low for the MapTrial of a compiled set, so the
       store answers it with ``ok`` = 0 (``dv/tb/lbg_tb_force.sv``, whose force a reset releases).
       The TARGET slot is freed with the compiled words in it and the beam is IDLE on its old set,
       which stays on air. ``REFUSED_COUNT`` advances, no interrupt bit is set, nothing is committed
       and no trial starts. The next iteration then puts its set on trial in the same spare
     - DR-15
   * - ``loop_compile_refused`` (small build only, from ``dv/model/gen_refusal_case.py``)
     - the same force refuses the compile write of entry 40 of the first set, with the spare
       loaded with known words first. The compile stops there, and the TARGET slot is freed
       holding the compiled entries 0 to 39 and its old entries 40 to 63 (read back bit for
       bit). The beam is IDLE on its old set, which stays on air, with its generation and its
       reference unchanged, ``LOOP_STATUS`` reads 0, ``REFUSED_COUNT`` advances and no other
       counter, no interrupt bit is set and nothing is committed. The next iteration then
       compiles a whole set into the same spare and puts it on trial
     - DR-15
   * - ``loop_compile_refused_saturation`` (small build only, from
       ``dv/model/gen_refusal_case.py``)
     - the same force refuses the compile write of entry 28 of a compile with a step size of
       512, after entries from about 21 on have been written with saturated components
       (h = 31). The
       TARGET slot is freed holding entries 0 to 27 of the compile and its old words above, and
       ``SATURATION_COUNT`` and ``LOOP_SATURATION`` stay clear, because the control ignores the
       count of a compile that ends with an error. The next iteration's saturating compile is
       counted and flagged and goes on trial
     - DR-15
   * - ``loop_kill_open_abort`` (small build only, from ``dv/model/gen_kill_cases.py``, like
       every ``loop_kill_`` case)
     - beam 2 on trial with two trial captures, then its first trial capture and a capture of
       beam 1 queued behind it. An abort arrives the clock after beam 1's take (``wrat release
       2``), so the Reserve decided in T+1 is dropped at its hand-over in T+2: no Reserve
       reaches the store, beam 1 stays IDLE and its capture is released without a measurement,
       and the cleanup rolls beam 2's trial back with one Rollback, with nothing counted. The
       next iteration of beam 1 goes on trial
     -
   * - ``loop_kill_reopen_disable``
     - a trial accepted by its only capture, and a chain disable that completes in R+7, the
       clock of the Accept's answer, so the kill starts in R+8 where the Reserve behind the
       Accept would be handed over. The Accept is counted, no Reserve reaches the store, the
       accepted set stays mapped with its predecessor FREE and no iteration open. After the
       enable the next iteration reserves the old predecessor and goes on trial
     -
   * - ``loop_kill_maptrial_loop_off``
     - a loop disable that arrives in the compiler's done clock (``wrat compile 5146``, which
       also checks the compile's length), so the MapTrial decided there is dropped. No MapTrial
       reaches the store, the cleanup's Free leaves the TARGET slot FREE with the compiled
       words (read back), the beam stays on its set with its generation unchanged, and
       ``TRIAL_COUNT`` and ``LOOP_TRIAL`` stay clear. The loop is enabled again and the next
       iteration goes on trial
     -
   * - ``loop_kill_drop_abort``
     - a capture under the energy floor opens an iteration, and an abort arrives in its
       decision clock, two clocks after the accumulator's done pulse, so the Free of the drop is
       left to the cleanup. ``LOW_POWER_COUNT`` advances, exactly one Free reaches the store,
       four clocks or more after the abort arrived (``opsafter``), where the drop's Free would
       have taken three, and the spare is FREE. The next iteration goes on trial
     -
   * - ``loop_kill_open_held``
     - the testbench holds the Reserve of an opening capture at the store-port arbiter for 40
       clocks (``hold``), after its hand-over, and the loop is disabled meanwhile. The Reserve
       then executes, the cleanup frees the spare, nothing is measured or counted, and the next
       iteration goes on trial
     -
   * - ``loop_kill_maptrial_held``
     - the same hold on the MapTrial of a compiled set and a chain disable meanwhile.
       ``LOOP_STATUS`` bit 16 reads 1 while the MapTrial waits. The MapTrial then executes
       uncounted and the cleanup rolls the set back: the beam is IDLE on its old slot with its
       generation advanced by 2, the spare FREE with the compiled words, ``TRIAL_COUNT`` 0. After
       the enable the next iteration goes on trial
     -
   * - ``loop_kill_timeout_held``
     - an iteration of two captures holds one, its timer is written below the clocks waited,
       and the timer's Free is held at the store port while the loop is disabled. The Free
       executes and is counted in ``ITER_TIMEOUT_COUNT`` with ``LOOP_TIMEOUT``, it is the only
       Free that reaches the store, the spare ends FREE, and the next iteration goes on trial
     -
   * - ``loop_kill_accept_decision``, ``loop_kill_rollback_decision``
     - aborts, and loop disables, against the decision of a trial's only capture, on a trial
       that the model accepts and on one that it rolls back. The first kill is written in the
       decision clock R' = R+2 (``wrat quality 2``), so the decided Accept or Rollback is
       dropped. The second is written in R'-1 against the capture's last beat into the quality
       monitor (``wrat qlast 26``, with its done pulse checked 25 clocks later), so the job is
       killed in R' and does not judge the capture. Each time ``ACCEPT_COUNT``,
       ``ROLLBACK_COUNT`` and ``LOOP_ROLLBACK`` stay clear, no Accept or Reserve and only the
       cleanup's Rollback reach the store, the Rollback four clocks or more after the kill
       arrived, and the beam is IDLE on its old slot. The next iteration goes on trial
     -
   * - ``loop_kill_accum_abort``
     - a capture opens an iteration with N = 1,024, and an abort arrives while its processed
       samples enter the accumulator, placed against the accumulator's first history beat
       (``wrat xe``) so that the kill starts 14 clocks after the take of sample 512, which is
       checked 14,013 clocks after that beat, while ready is low and the next beat waits on the
       port. The accumulator is cleared (``ACCUM_STATUS`` reads 0 after the cleanup, where the
       samples taken before the kill reach index 36), the measurement completes with the
       model's results, exactly one Free reaches the store, in Y+4, the spare is FREE, the beam
       IDLE on its set and nothing is counted. The next iteration goes on trial on the same
       spare
     -
   * - ``loop_kill_accum_loop_off``
     - the same kill by a loop disable (``LOOP_CTRL`` = 0), with the same checks (here the
       samples before the kill reach index 31), then the loop is enabled again and the next
       iteration goes on trial
     -
   * - ``loop_kill_accum_disable``
     - the same kill by a chain disable, and an enable that the engine sees 30 clocks after the
       disable, while the killed job still measures. ``LOOP_STATUS`` bit 16 reads 1 then, the
       Free reaches the store in W+5, and the checks are those of the abort (index 32 before
       the kill). After the enable the next iteration goes on trial
     -
   * - ``loop_kill_solve_start_saturated`` (small build only, from
       ``dv/model/gen_saturation_kill_cases.py``, like ``loop_kill_solve_saturated``)
     - a capture that completes its iteration with a column shift of 2 on order 1, so the
       accumulator clips basis values, and an abort written in its decision clock R' = R_a + 2
       (``wrat accum 2``), so the job is killed from the solver start clock R'+1. The killed job
       counts nothing, so ``SATURATION_COUNT`` stays 0 and ``LOOP_SATURATION`` clear, and
       ``SOLVE_STATUS`` reads 0. The cleanup frees the spare and the beam is IDLE on its old
       slot. The next iteration clips too, counts and flags its saturation and goes on trial
     -
   * - ``loop_kill_solve_saturated``
     - the same capture and an abort written in the solver start clock (``wrat accum 3``, with
       the solver start checked there), so the kill starts a clock later and the saturation is
       counted and flagged before it. The end state is that of the case before, and the next
       iteration brings ``SATURATION_COUNT`` to 2
     -
   * - ``loop_cleanup_trial_first_measure`` (small build only, from
       ``dv/model/gen_cleanup_cases.py``, like every ``loop_cleanup_`` case)
     - beam 1 on trial on spare 8, then a capture of beam 2 opens an iteration on spare 9 and
       an abort arrives 2,000 clocks after its take, while it is measured. The killed job holds
       back the Free of its iteration to Y+1, so the cleanup's Rollback of beam 1 goes first:
       it is decided in Y, reaches the store in Y+3 and is answered in Y+5, and the Free is
       decided in Y+6, reaches the store in Y+9 and is answered in Y+11 (``opsat``, ``evat
       answer``, ``opsorder``). The measurement completes with its results, both beams are IDLE
       on their old slots, both spares FREE, the counters as before the abort, ``LOOP_STATUS``
       0 and no loop interrupt bit. The next iteration of beam 1 goes on trial
     -
   * - ``loop_cleanup_trial_first_compile``
     - the same with the abort 2,453 clocks after the compile start of beam 2's iteration, 50
       clocks into the span of entry 30, where the compiler has no store request out. The
       Rollback is decided in Y as above, and the Free in the clock after the compiler's first
       idle clock (``opsfrom`` against ``compileidle``), not before Y+4 or the clock after the
       Rollback's answer
     -
   * - ``loop_cleanup_free_first_idle``
     - beam 1 on trial on spare 8 and beam 2's iteration of two captures open on spare 9 with
       one capture, and an abort 200 clocks after that capture's release, with no job in
       flight. The cleanup decides the Free in Y and the Rollback in Y+6, each reaching the
       store 3 clocks and answered 5 clocks after its decision, with the same end state. The
       next iteration goes on trial
     -
   * - ``loop_cleanup_first_op``
     - an iteration of two captures open on spare 8, aborted once with no job in flight, whose
       Free is decided in Y (at the store in Y+3), and, opened again, once while its second
       capture is measured, whose Free the job holds back to Y+1 (at the store in Y+4), both
       checked exactly with ``opsat``. Each time nothing is counted and the spare is FREE. The
       next iteration goes on trial
     -
   * - ``loop_cleanup_first_op_disable``
     - the same two kills by chain disables, the second 8,000 clocks after the take, once the
       part has left the DAC. With no job in flight the Free is decided in W+1 (at the store in
       W+4), and with the job of the chain's open iteration measuring in W+2 (at the store in
       W+5). After each disable the chain is enabled again, and the next iteration goes on trial
     -
   * - ``loop_force_timer_m1``, ``loop_force_timer``, ``loop_force_timer_p1``,
       ``loop_force_timer_p2`` (small build only, from ``dv/model/gen_force_cases.py``)
     - a set on trial with ``LOOP_TRIAL_TIMEOUT`` at 100 clocks. The MapTrial is answered 5
       clocks after the compiler's done pulse d and its job ends in d+6, so the timer counts
       from d+7, expires in x = d+107 and decides its Rollback there, which is answered in
       x+5. Both answers are checked (``evat answer``). A FORCE written with ``wrat
       compiledone`` executes in the beam store in x-1 (accept), x (rollback) and x+1
       (accept): it completes without ``pslverr``, the Rollback still reaches the store and is
       refused, the beam is IDLE as the FORCE left it and every counter but ``TRIAL_COUNT``
       stays 0, with ``LOOP_TIMEOUT`` clear. A FORCE accept that executes in x+2 is refused
       with ``pslverr``, and the Rollback rolls the trial back with ``TRIAL_TIMEOUT_COUNT``
       and ``LOOP_TIMEOUT``. That FORCE follows a timed write of ``LOOP_MARGIN`` with the
       value it holds, because a timed write expects no ``pslverr``. Each time the next
       iteration goes on trial. ``winat`` checks that the FORCE's window request reached the
       beam store in S+1 (x-2 to x+1 after the same pulse) and that its access completed in S+4,
       so the store executed it in S+2 as the register section gives
     -
   * - ``loop_force_cleanup_m1``, ``loop_force_cleanup``, ``loop_force_cleanup_p1``,
       ``loop_force_cleanup_p2`` (small build only, from ``dv/model/gen_force_cases.py``)
     - beam 1 on trial on spare 8 and beam 2's iteration of two captures open on spare 9 with
       one capture, as in ``loop_cleanup_free_first_idle``, and an abort arriving in Q, 200
       clocks after that capture's release (``pulse release`` and ``wrfrom``). The cleanup
       decides the Free in Q+1, which is answered in Q+6, and the trial's Rollback in x = Q+7,
       answered in x+5, both checked with ``opsat`` and ``evat``. A FORCE follows the abort
       with ``wrfrom`` and executes in x-1 (accept), x (rollback), x+1 (accept) and x+2
       (accept), with its window request at the store and its completion checked by
       ``winat``. Because ``adapt_store_job_idle`` is low from Q+3 to Q+7 and again from Q+9,
       the FORCEs of x-1, x and x+2 are refused with ``pslverr`` and the cleanup rolls the
       trial back. The FORCE of x+1 is accepted, the Rollback still reaches the store and is
       refused, and beam 1 stays IDLE on spare 8 with its predecessor FREE. In every case spare
       9 is FREE, nothing is counted and no interrupt bit is set. Then the next iteration goes
       on trial. A FORCE in x-2 or earlier would need its setup in Q+3, the clock after the
       abort completes, which the testbench's APB driver leaves idle
     -
   * - ``loop_obs_watchdog``, ``loop_iteration_traffic``
     - a stalled observation ended by the capture watchdog with the loop on, and an iteration
       with DAC backpressure and input gaps outside the capture windows
     -
   * - ``loop_measure_abort``
     - abort while the capture that opened an iteration is measured; the measurement completes
       with its results, the spare is freed, the beam is IDLE with no reference and
       ``LOOP_STATUS`` reads 0 with its cleanup bit and latches clear
     -
   * - ``loop_disable_pulse``
     - the chain is disabled while the capture that opened an iteration is measured and enabled
       again 40 clocks later; ``LOOP_STATUS`` bit 16 still reads 1 while the killed job
       measures and 0 after it, and the latched cleanup frees the spare and makes the beam IDLE
     -
   * - ``loop_disable_window``
     - the chain is disabled while the capture that opened an iteration is measured, and a slot
       write, its read-back and table reads of the chain are answered within the window bound
       (``lbg_apb_chk``) while the killed job still measures, with the values of the model;
       ``LOOP_STATUS`` bit 16 reads 1 then and 0 once the job is over
     -
   * - ``loop_timeout_lowered``
     - ``LOOP_ITER_TIMEOUT`` and then ``LOOP_TRIAL_TIMEOUT`` written below the clocks the open
       iteration or the trial has already waited; each expires at once
     -
   * - ``loop_compile_saturation``
     - a step size of 512 saturates the compiled entries, ``SATURATION_COUNT`` counts it and
       the set still goes on trial, matching the model bit for bit
     -
   * - ``loop_trial_counted_timeout``
     - a 2-capture trial counts one capture and its beam leaves the schedule; the trial timer
       runs on after that job, rolls the beam back, and the spare serves the next beam
     - DR-19
   * - ``loop_trial_port``
     - an iteration of captures on ports 0 and 2 sets both references, and the trial capture on
       port 2 is judged against port 2 and accepted
     - DR-20
   * - ``loop_margin_one``, ``loop_margin_four``
     - on 1 and on 4 trial captures, a set worse than its references, with a margin at which
       a test of the sum against plus K times the margin would pass, rolls back, and a better
       set is accepted with the margin picked from the model so that the NMSE sum is at
       -K times the margin (exactly for K = 1, within 3 LSB for K = 4)
     - DR-21
   * - ``loop_reload_noref``
     - a beam on trial with a reference on port 2, a chain disable that rolls it back and clears
       its valid bits, a reload of its mapped slot, an iteration on port 1, a trial capture on
       port 2 discarded and counted in ``TRIAL_NOREF_COUNT``, and one on port 1 judged
     - DR-22
   * - ``loop_trial_one_port``
     - a 2-capture trial on one port accepted, as the second capture still finds the port's
       reference; a trial timed out after one counted capture; then a worse set that counts
       its own two captures from zero and rolls back
     - DR-23
   * - ``loop_port_figures``
     - captures fitted to the per-port figures of two sets of the model's closed loop
       (``dv/tests/cases/loop_port_figures.csv``), an iteration over ports 0 to 3 and a trial
       on port 2, better there in NMSE and within the tolerance in ACP but worse in ACP than
       the iteration's last capture on port 3; the set is accepted
     - DR-20, DR-22
   * - ``loop_held_compile``
     - captures of a -26 dBFS signal reach only the lower part of the LUT (``k_max`` below
       31), ``ACCUM_STATUS`` reads that ``k_max``, and the compiled slot, read back bit for
       bit, holds the update of entry ``k_max + 1`` above it
     -
   * - ``loop_nonfinite``
     - ``SOLVE_STEP`` 0x7F7FFFFF overflows the scaled coefficients, the job ends with
       ``NONFINITE_COUNT``, ``LOOP_NONFINITE`` (``irq``) and ``SOLVE_STATUS``, the spare is
       untouched, and the next solve with step 1 clears ``SOLVE_STATUS`` and goes on trial
     -
   * - ``loop_edge_lags``
     - loop delays of -0.4 and 63.5 samples put the search peak on lag 0 and lag 63; both
       captures are rejected and counted in ``EDGE_LAG_COUNT`` with ``RES_STATUS.EDGE`` and
       zero figures, the one at lag 0 leaves the iteration it opened empty but open, a capture
       at lag 62 and one at lag 20 complete it, and the set matches the model bit for bit; a
       trial capture at lag 0 is not judged, and ``LOOP_COUNT_CLEAR`` clears the counters
     - DR-25
   * - ``loop_distortion_free`` (tests ``top_small_loop_distortion_free`` and
       ``top_large_loop_distortion_free``)
     - an identity set observed as an exact delayed and scaled copy of u (12.5 samples, no
       distortion or noise) with a weight of 0.75 at 23 degrees; one iteration compiles a set
       that matches the model bit for bit, and the generator checks that every LUT component
       of its update lies within the error stage section's distortion-free bound (the model's
       ``ctrl_distortion_free_plant_gives_no_update`` checks the same bound at 12.25 samples)
     - DR-28
   * - ``loop_trial_regs``
     - reset values of the trial, compile and solve registers and of ``EDGE_LAG_COUNT`` and
       ``REFUSED_COUNT``, the beam record layout with ``BEAM_REF`` in its own range, and
       refused writes: ``LOOP_TRIAL_CAPTURES`` 0, 5 and 7,
       ``LOOP_MARGIN`` and ``LOOP_ACP_TOL`` with bit 15 set, ``SOLVE_STEP`` NaN, infinite or
       negative (-0 taken)
     -
   * - ``regs_adapt_reserved``
     - ``ADAPT_COUNT``, ``LOOP_CAPTURES``, ``LOOP_TRIAL_CAPTURES``, ``LOOP_MARGIN`` and
       ``LOOP_ACP_TOL`` take a valid field with reserved bits set (``0x00000103`` reads 3 in
       ``LOOP_CAPTURES``, ``0x10000400`` reads 1,024 in ``ADAPT_COUNT``) and read it back with
       them zero, and refuse an invalid field whatever the reserved bits hold (counts 0, 5 and
       7, a sample count outside 1,024 to 8,064 with bit 13 part of it, bit 15 of the margin
       and tolerance), keeping the value; ``SOLVE_STEP`` has no reserved bit
     -
   * - ``regs_adapt_readonly``
     - a write to each read-only register of the engine and control is refused with an error,
       and the registers read back after the writes hold their reset values: ``ADAPT_STATUS``,
       ``ACCUM_STATUS``, the results of both slots, ``LOOP_STATUS`` (all ones, zero, bit 12
       alone, bits 19:16), ``SOLVE_STATUS`` and the 14 counters, and the trial sums,
       ``BEAM_STATE`` and ``BEAM_REF`` of the first and last chain and beam of the build;
       ``LOOP_CTRL``, ``LOOP_BEAM_ENABLE`` and ``LOOP_COUNT_CLEAR`` beside them still take a
       write
     -
   * - ``regs_enable_unaligned``
     - ``CHAIN_ENABLE`` written at ``0x00011`` enables every chain, which carries its
       transmit feed to the DAC under backpressure, and a write of zero at ``0x00013`` disables
       them again; ``lbg_top_chk`` must follow both writes
     -
   * - ``regs_reset_apb``
     - reset inside register and window transfers
     -

Before ``dv/model/gen_cases.py`` writes a loop case, it checks that the control model's own run
reaches every outcome of the control that the case names, such as a trial's decision, a timer
expiry, a decline or discard, or the iteration and trial that an abort or a chain disable
drops. A case whose stimulus has drifted to another outcome therefore fails at generation
instead of passing without testing what it names. The script of the case then reads back the
counters, beam states and slot states that show that outcome in the design. The capture
rejections of ``loop_rejects`` and ``loop_obs_watchdog`` and the refusal of FORCE while a job is
in flight (``loop_busy_refusals``) are not outcomes of the control model, so they are expected
from the fault or the state that the case sets up.

The generators of the refusal, kill, FORCE and error cases (``gen_refusal_case.py``,
``gen_kill_cases.py``, ``gen_saturation_kill_cases.py``, ``gen_force_cases.py`` and
``gen_error_cases.py`` in ``dv/model``) check their loop cases in the same way. After each
timer, abort, disable, FORCE, REMAP or refused op that a case runs on the control model, the
generator asserts the beam state, table, slot states and counts that the case names. After an
abort or a disable with no iteration or trial left to drop, it checks that the chain's
reference valid bits and trial records were cleared. The clock in which a kill or a FORCE
lands and the ops that reach the store port are not in the control model, so only the script
of the case checks them. For the ``loop_force_cleanup`` cases the generator derives from the
flag rule of the store-port section whether the FORCE is accepted and asserts that this is the
outcome the case names.

Refusals and collisions
-----------------------

The cases below come from ``dv/model/gen_error_cases.py`` and run in the small build only (tests
``top_small_<case>``), except ``slot_write_preloads``, which comes from ``dv/model/gen_cases.py``
and runs in both builds. Each one places a refused access, or two requests that meet on one slot,
register or job, where the specification gives the outcome, and checks it at the ports and
registers. The loop cases hold a control op at the store port with the testbench's ``hold``
operation, and the ``adapt_`` cases place their writes against the engine's unit pulses with
``wrat`` and check the pulse spacing they rely on with ``evat``. Expected figures, compiled sets
and DAC beats come from the reference model, and the refusals from the register map.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Case
     - Stimulus and expected outcome
   * - ``cfr_pulse_gate``
     - pulse reads and writes against ``CFR_CTRL``: a shadow with stage 1 set and not committed
       leaves the window open, the active copy with stage 1 or stage 0 alone closes it (taps 10,
       126 and 127 refused, chain disabled or enabled), a shadow cleared and not committed keeps
       it closed, and every refused write leaves the taps as they were
   * - ``window_align``
     - unaligned addresses: the bank ignores bits 1:0 (``SCRATCH``, ``IRQ_ENABLE``), while the
       beam registers, the slot window, the capture and adaptation registers and the equalizer,
       filter and weight windows refuse them, and a refused REMAP, slot, ``CAP_WATCHDOG``,
       ``ADAPT_COUNT``, ``LOOP_CTRL``, tap, coefficient or weight write changes nothing;
       ``LOOP_BEAM_ENABLE`` of chains 1 to 3 is refused and that of chain 0 keeps only the
       build's 8 beam bits
   * - ``commit_streaming``
     - branch delays and then DPD bypass committed while samples flow under input gaps and DAC
       backpressure; the output switches from the model's run with the old settings to the run
       with the new ones on one sample, so every branch takes the new delays together
   * - ``beam_start_wrap``
     - starts of 2^24 + 301, 2^32 + 301 and 2^47 + 301 never switch after a switch at 301, a
       start of 2^48 - 700 has passed and switches late within the late bound, and a first
       command 2^47 + 1000 ahead of sample 0 has passed and switches late on the first beat,
       with the chain disabled between the schedules; ``SWITCH_COUNT``, ``LATE_COUNT`` and
       ``STATUS`` after each
   * - ``remap_preload``
     - REMAP of beam 0 to a spare while the preload reads slot 0: slot 0 reads FREE and locked, a
       REMAP to it is refused, a slot write to its entry 63 waits for the preload and is then
       taken, the switch uses the latched slot 0 and the next dwell of beam 0 the spare (DAC
       beats from the model); then a chain disable in the middle of a preload releases the lock
       at once and leaves the chain in TX off with ``s_axis_beam_tready`` low
   * - ``slot_write_preloads``
     - late beam commands, so a preload is taken every 67 clocks, and a slot write to a FREE
       spare whose request arrives in the clock of a take (placed against the ``preload``
       event); the write waits for that preload and the next (checked with ``evat``), is
       answered 134 clocks after its request and completes with 135 wait states (``winat``),
       within the register section's 257, then the written branch and its neighbour in the
       same word read back and every command has switched late
   * - ``adapt_release_edge``
     - a firmware release that arrives in R-1 of a measurement is checked in R, while the slot
       is busy, and has no effect, and one that arrives in R is checked in R+1 and releases the
       slot, whose results stay valid; equalizer taps and channel-filter coefficients written
       during the first measurement are used from the second capture on (results of both from
       the model)
   * - ``adapt_weight_take``
     - a capture completes while the one before it is measured and is taken in R+1; a weight
       written so that it arrives in that take clock T is used by the capture, and one that
       arrives in T+1, the clock in which the engine reads its weight, only by the next one
   * - ``loop_busy_held_reserve``
     - the Reserve of an opening capture held at the store port: the beam reads IDLE and busy,
       ``LOOP_STATUS`` shows a job and no iteration, a REMAP of the beam is refused, a REMAP of
       an idle beam to the lowest spare is taken, and the Reserve then takes the slot that REMAP
       freed, where the set is compiled and goes on trial (read back bit for bit)
   * - ``loop_accept_remap_held``
     - a trial accepted by its capture, and the Reserve behind the Accept held at the store
       port: the predecessor reads FREE, the beam IDLE with its reference still valid, and a
       REMAP maps an idle beam to the freed predecessor, so the Reserve takes the slot that
       REMAP freed, where the next set is compiled (read back bit for bit) and goes on trial
   * - ``loop_compile_window_traffic``
     - from the compile start on, back-to-back slot window writes to the FREE spare and reads of
       the beam's source slot share the slot RAM with the compiler for most of the compile;
       every read returns the source word, the spare keeps the last write of each word, and the
       compiled TARGET slot matches the model bit for bit
   * - ``loop_trials_timeout_together``
     - two trials in both spares and a ``LOOP_TRIAL_TIMEOUT`` below both counts, so both timers
       expire on one clock; both roll back and count, and the next iteration takes the lowest
       spare
   * - ``loop_off_trial``
     - ``LOOP_CTRL.ENABLE`` cleared with a beam on trial and no job: the cleanup rolls the
       trial back and counts nothing, a capture with the loop off is measured only and stays
       for firmware, and with the loop on again the next capture opens an iteration in the
       first spare
   * - ``loop_force_counted``
     - two-capture trials with one capture counted (``BEAM_STATE`` k = 1 and the record's sums
       from the model): FORCE accept and, on the next set, FORCE rollback each clear the record,
       and the trial in between counts its own capture from zero
   * - ``loop_margin_clock``
     - a ``LOOP_MARGIN`` that would roll a better set back, written so that it arrives in R of
       the trial capture (``wrat qlast 25``), is not used and the set is accepted; on the next
       set such a margin arriving in R-1 is used and the set rolls back
   * - ``loop_force_held_rollback``
     - the Rollback of an expired trial held at the store port, with no job in flight: FORCE
       accept and FORCE rollback of the beam are refused, and the Rollback then executes and is
       counted as the timer's
   * - ``loop_refused_tracking``
     - REMAP and FORCE writes of an IDLE beam that the store refuses (a MAPPED slot, a slot or
       beam id past the build, an unaligned address, no trial) leave the control's generation
       alone, so the next capture of the beam is used; after a FORCE rollback the next capture
       is used as well
   * - ``loop_request_decline``
     - while beam 1's iteration is open a request of adapting beam 2 is declined at the request
       and one of beam 4, which does not adapt, is served and measured only; while beam 1 is
       SOLVING its own request and beam 2's are declined, and ``CAP_DECLINE_COUNT`` counts all
       three
   * - ``loop_solve_busy``
     - the slot of a capture that completes its iteration, read while the solver runs:
       ``CAP_SLOT_STATUS`` shows it COMPLETE and busy and ``RES_STATUS`` valid and busy, since
       both busy bits are ``adapt_capture_busy`` of the slot, which the control's job holds
       until it releases the slot. Once the beam is on trial ``RES_STATUS`` reads valid and not
       busy

The cases below come from ``dv/model/gen_collision_cases.py``, also in the small build only. Each
places a write on the take clock T of a capture that waits at the queue head behind a
measurement, where an idle engine takes it in R+1, 26 clocks after the last beat of that
measurement into the quality monitor. ``wrat`` puts the write there, and ``evat`` checks the
done pulse R and the take (or, for the timers, the op's answer and the later take). The
``loop_`` cases queue the capture of beam 1 behind a capture of beam 4, which the loop does not
adapt and which is measured only and left for firmware.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Case
     - Stimulus and expected outcome
   * - ``adapt_measure_take_m1``, ``adapt_measure_take``, ``adapt_measure_take_p1``
     - with the loop off, ``ADAPT_CTRL.MEASURE`` cleared by a write arriving in T-1, T and T+1
       of the queued capture. From T-1 the capture is not taken, waits COMPLETE at the queue
       head with no results, and is measured once ``MEASURE`` is set again. From T and T+1 it is
       taken in T and measured with the settings of its take
   * - ``loop_off_take_m1``, ``loop_off_take``, ``loop_off_take_p1``
     - ``LOOP_CTRL.ENABLE`` cleared by a write arriving in T-1, T and T+1 of a capture that would
       open an iteration. From T-1 and T the capture is classified with the loop off and is
       measured only and left COMPLETE. From T+1 it is classified with the loop on, its Reserve
       is dropped before the store port, and it is released without a measurement. No Reserve
       or Free reaches the store and nothing is counted
   * - ``loop_on_take_m1``, ``loop_on_take``
     - ``LOOP_CTRL.ENABLE`` set by a write arriving in T-1 and T of a capture queued behind a
       measured-only capture, with the loop off before. From T-1 the loop is on in the take
       clock and in T+1, so the capture opens an iteration as a job of the loop: ``LOOP_STATUS``
       shows the job and the open iteration, the slot stays busy until its release, and an abort
       during the measurement kills the job, frees the spare and clears the accumulator
       (``ACCUM_STATUS`` reads 0 after the cleanup). From T the loop is still off in the take
       clock, so the capture is measured only and left COMPLETE although the loop is on from
       T+1, and nothing opens
   * - ``loop_force_take``, ``loop_force_take_rollback``
     - FORCE accept and FORCE rollback of the beam on trial executed in the store in T of its
       trial capture, which is accepted because ``adapt_store_job_idle`` is still high. The
       control classifies the capture as a trial capture first, so the capture is measured and
       discarded at its decision (``DISCARD_COUNT``), no Accept, Rollback or Reserve is sent
       and the beam is IDLE on the slot that the FORCE left. ``winat`` checks that the FORCE
       reached the store in T-1 and completed in T+2, so it executed in T
   * - ``loop_force_take_m1``, ``loop_force_take_p1``
     - FORCE accept of the beam on trial executed in T-1 and in T+1. In T-1 it is accepted and
       followed in T, so the capture is classified against the accepted set, opens the beam's
       next iteration in the freed predecessor and goes on trial. In T+1 it is refused with
       ``pslverr``, because ``adapt_store_job_idle`` is low from T+1, and the trial capture is
       judged as usual. ``winat`` checks the FORCE's arrival and completion in both
   * - ``loop_iter_timeout_take``
     - an open iteration of two captures holding one, and ``LOOP_ITER_TIMEOUT`` lowered below
       its count by a write arriving in T-1, so the timer expires in T. The Free is answered in
       T+5, the capture is taken in T+6 and opens a new iteration in the freed spare, and
       ``ITER_TIMEOUT_COUNT`` advances
   * - ``loop_trial_timeout_take``
     - the same against a beam on trial with ``LOOP_TRIAL_TIMEOUT``. The Rollback is answered in
       T+5, and the trial capture, taken in T+6, is discarded for its generation with no
       results. ``TRIAL_TIMEOUT_COUNT`` and ``DISCARD_COUNT`` advance
   * - ``cfr_threshold_commit``
     - a ``COMMIT`` that moves CFR stage 0 from ``0x7FFF`` to 12000 and stage 1 from 12000 to
       ``0x7FFF`` while samples flow, over low noise with isolated peaks of 20000. The testbench
       has no timed write against the transmit stream, so the commit follows ``waitin`` and a
       ``SAMPLE_LO`` read, which must return sample 1912 or 1913. By the register and CFR
       sections the first sample that stage 0 tests with the new threshold is then 1996 or
       1997, and that of stage 1 lies 39 samples earlier. Peaks whose test beats lie two samples
       before and after these bounds in each stage must be kept or cut accordingly, and every
       DAC beat must match the model. A first new sample two samples before or after that pair,
       or a stage 1 that switches with stage 0 or 4 samples off its rule, changes the DAC beats

Cover points
------------

Every cover point below is a ``cover property`` named ``cov_*`` in a bound checker, in the
``lbg_cover_*`` modules of ``dv/chk`` (bound in ``lbg_cover_binds.sv``) and in the CFR checker.
``make coverage`` adds up the hits of each point over all its tests, builds and instances, and
prints every count with the tests that hit it most. It fails when a point has no hit, when the
tests named for a point ran and none of them hit it, when a named test does not exist, and when
a checker holds a ``cov_*`` point that this table lacks. ``dv/coverage.py`` reads the table, so
it is the one list of cover points. The unit testbenches of the beam store, capture engine,
register bank, accumulator, solver, compiler and actuator compile the same cover modules, so
their points count there too.

We take a switch at its decision clock (two clocks after its beat reaches the actuator), which
is the clock that ``loop_switch_commit`` places on the MapTrial. The other points of the sweep,
one to four clocks either side, do not hit ``cov_switch_on_commit``.

.. list-table::
   :header-rows: 1
   :widths: 30 46 24

   * - Cover point
     - Hit when
     - Test
   * - ``cov_slot_free_target``
     - a FREE slot becomes TARGET (Reserve)
     - ``unit_beam``, ``top_small_loop_iteration``
   * - ``cov_slot_target_free``
     - a TARGET slot becomes FREE (Free after a failed job, a timeout or an abort)
     - ``unit_beam``, ``top_small_loop_low_power_pivot``
   * - ``cov_slot_target_mapped``
     - a TARGET slot is mapped by MapTrial
     - ``unit_beam``, ``top_small_loop_iteration``
   * - ``cov_slot_mapped_held``
     - the old slot of a beam becomes its HELD predecessor (MapTrial)
     - ``unit_beam``, ``top_small_loop_iteration``
   * - ``cov_slot_held_free``
     - a predecessor becomes FREE (Accept or FORCE accept)
     - ``unit_beam``, ``top_small_loop_iteration``
   * - ``cov_slot_held_mapped``
     - a predecessor is mapped again (Rollback or FORCE rollback)
     - ``unit_beam``, ``top_small_loop_rollback``
   * - ``cov_slot_mapped_free``
     - a MAPPED slot becomes FREE (the trial slot of a rollback, the old slot of a REMAP)
     - ``unit_beam``, ``top_small_loop_rollback``
   * - ``cov_slot_free_mapped``
     - a REMAP maps a FREE slot
     - ``unit_beam``, ``top_small_regs_beam_window``
   * - ``cov_op_reserve``
     - Reserve answered with ``ok`` = 1
     - ``unit_beam``, ``top_small_loop_iteration``
   * - ``cov_op_free``
     - Free answered with ``ok`` = 1
     - ``unit_beam``, ``top_small_loop_low_power_pivot``
   * - ``cov_op_read``
     - Read answered
     - ``unit_beam``, ``top_small_loop_iteration``
   * - ``cov_op_write``
     - Write answered with ``ok`` = 1
     - ``unit_beam``, ``top_small_loop_iteration``
   * - ``cov_op_map_trial``
     - MapTrial answered with ``ok`` = 1
     - ``unit_beam``, ``top_small_loop_iteration``
   * - ``cov_op_accept``
     - Accept answered with ``ok`` = 1
     - ``unit_beam``, ``top_small_loop_iteration``
   * - ``cov_op_rollback``
     - Rollback answered with ``ok`` = 1
     - ``unit_beam``, ``top_small_loop_rollback``
   * - ``cov_op_refused``
     - an adaptation op answered with ``ok`` = 0, such as a Reserve with no spare
     - ``unit_beam``, ``top_small_loop_spares``, ``top_small_loop_maptrial_refused``,
       ``top_small_loop_compile_refused``
   * - ``cov_force_accept``
     - a FORCE accept executes
     - ``unit_beam``, ``top_small_loop_force``
   * - ``cov_force_rollback``
     - a FORCE rollback executes
     - ``unit_beam``, ``top_small_loop_force``
   * - ``cov_switch_half0``
     - a beam command switches to half 0
     - ``unit_beam``, ``top_small_gmp_random``
   * - ``cov_switch_half1``
     - a beam command switches to half 1
     - ``unit_beam``, ``top_small_gmp_random``
   * - ``cov_switch_tx_off``
     - a TX-off command switches
     - ``unit_beam``, ``top_small_tx_off_edges``
   * - ``cov_switch_late``
     - a command switches late
     - ``unit_beam``, ``top_small_late_switch``
   * - ``cov_beam_invalid``
     - a command with an invalid beam id is dropped
     - ``unit_beam``, ``top_small_regs_counters_irq``
   * - ``cov_beam_queue_full``
     - the command queue holds 8 commands
     - ``unit_beam``, ``top_small_gmp_random_heavy``
   * - ``cov_switch_on_commit``
     - the switch decision of a beam falls on the clock in which its store executes a MapTrial or
       Rollback of that beam
     - ``top_small_loop_switch_commit``
   * - ``cov_reject_next_command``
     - a capture is rejected by the next command (reason 1)
     - ``unit_capture``, ``top_small_capture_reject_next``
   * - ``cov_reject_ref_missing``
     - a capture is rejected for a missing reference beat or a disabled chain (reason 2)
     - ``unit_capture``, ``top_small_capture_reject_gap``
   * - ``cov_reject_obs_missing``
     - a capture is rejected for a missing or foreign observation beat (reason 3)
     - ``unit_capture``, ``top_small_capture_reject_miss``
   * - ``cov_reject_port_change``
     - a capture is rejected for a port change (reason 4)
     - ``unit_capture``, ``top_small_capture_reject_port``
   * - ``cov_reject_saturation``
     - a capture is rejected for the over-range flag or a full-scale code (reason 5)
     - ``unit_capture``, ``top_small_capture_reject_ovr``
   * - ``cov_reject_watchdog``
     - a capture is rejected by its watchdog (reason 6)
     - ``unit_capture``, ``top_small_capture_reject_watchdog``
   * - ``cov_reject_dac_miss``
     - a capture is rejected for a clock without a DAC handshake (reason 7)
     - ``unit_capture``, ``top_small_capture_dac_miss``
   * - ``cov_capture_both_busy``
     - a capture request finds both capture slots busy and is declined
     - ``unit_capture``, ``top_small_capture_decline``
   * - ``cov_capture_queue_full``
     - both capture slots are complete and wait in the completion queue
     - ``unit_capture``, ``top_small_capture_dwell``
   * - ``cov_capture_obs_stall``
     - a clock of an observation window has no observation beat at all
     - ``unit_capture``, ``top_small_capture_obs_stall``
   * - ``cov_capture_dac_stall``
     - the DAC holds ``tready`` low while a capture of its chain fills
     - ``top_small_capture_dac_stall``
   * - ``cov_loop_measured_only``
     - a capture is taken with the loop or the beam's adaptation disabled
     - ``top_small_adapt_lag62``
   * - ``cov_loop_discard``
     - a capture is discarded (stale generation, another iteration open, chain disabled)
     - ``top_small_loop_queued``, ``top_small_loop_stale``
   * - ``cov_loop_decline``
     - a capture is declined at dequeue for lack of a spare
     - ``top_small_loop_spares``
   * - ``cov_loop_open``
     - a capture of an IDLE beam opens an iteration
     - ``top_small_loop_iteration``
   * - ``cov_loop_join``
     - a capture of a COLLECTING beam joins the open iteration
     - ``top_small_loop_queued``
   * - ``cov_loop_trial``
     - a new set is put on trial
     - ``top_small_loop_iteration``
   * - ``cov_loop_accept``
     - a trial is accepted by judgment
     - ``top_small_loop_iteration``
   * - ``cov_loop_rollback``
     - a trial is rolled back by judgment
     - ``top_small_loop_rollback``
   * - ``cov_loop_trial_decide_k1``
     - a trial is decided on its capture with ``LOOP_TRIAL_CAPTURES`` = 1
     - ``top_small_loop_iteration``
   * - ``cov_loop_trial_decide_k4``
     - a trial is decided on its fourth capture with ``LOOP_TRIAL_CAPTURES`` = 4
     - ``top_small_loop_margin_four``
   * - ``cov_loop_trial_counted``
     - a trial capture is counted into its record and is not the last
     - ``top_small_loop_trial_counted_timeout``
   * - ``cov_loop_trial_noref``
     - a trial capture is discarded because its port has no valid reference
     - ``top_small_loop_reload_noref``
   * - ``cov_loop_nonfinite``
     - a solve of the loop ends on a coefficient that is not finite
     - ``top_small_loop_nonfinite``
   * - ``cov_loop_low_power``
     - a capture is rejected as low power
     - ``top_small_loop_low_power_pivot``
   * - ``cov_loop_pivot_fail``
     - a solve of the loop ends with a pivot failure
     - ``top_small_loop_low_power_pivot``
   * - ``cov_loop_saturation``
     - the control counts a saturated accumulator or compile
     - ``top_small_loop_compile_saturation``
   * - ``cov_loop_iteration_timeout``
     - an open iteration is dropped by its timer
     - ``top_small_loop_remap_timeouts``
   * - ``cov_loop_trial_timeout``
     - a trial is rolled back by its timer
     - ``top_small_loop_remap_timeouts``
   * - ``cov_loop_abort_measure``
     - a measurement ends with its job killed by an abort or a chain disable
     - ``top_small_loop_measure_abort``
   * - ``cov_loop_abort_solve``
     - the solver is aborted
     - ``top_small_loop_solve_abort_reset``
   * - ``cov_loop_abort_compile``
     - the compiler is aborted
     - ``top_small_loop_compile_abort_reset``, ``top_small_loop_disable_compile``
   * - ``cov_accum_saturation``
     - the accumulator reports saturation
     - ``unit_accum``
   * - ``cov_solver_pivot_fail``
     - the solver ends with a pivot failure
     - ``unit_solver``, ``top_small_loop_low_power_pivot``
   * - ``cov_compiler_saturation``
     - a compile ends with saturated entries
     - ``unit_compiler``, ``top_small_loop_compile_saturation``
   * - ``cov_compiler_held``
     - a compile ends with entries held above h = min(k_max + 1, 63)
     - ``unit_compiler``
   * - ``cov_solver_nonfinite``
     - a solve ends with a non-finite coefficient
     - ``unit_solver``
   * - ``cov_actuator_saturation``
     - the actuator saturates an output sample
     - ``unit_gmp``, ``top_small_gmp_random``
   * - ``cov_cfr_all_busy``
     - a peak finds every CPG of its stage busy
     - ``unit_cfr``, ``top_small_cfr_stress``
   * - ``cov_apb_error``
     - an APB transfer is answered with ``pslverr``
     - ``unit_regs``, ``top_small_regs_unmapped``
   * - ``cov_apb_reset_in_transfer``
     - reset is asserted while an APB transfer is open
     - ``unit_regs``, ``top_small_regs_reset_apb``

Coverage
--------

The unit testbenches of both builds and the small build's top-level testbench are built with
line, branch and user coverage (Verilator ``--coverage-line --coverage-user``), and these are the
binaries that ``make test`` runs, with every assertion on. ``dv/coverage.vlt`` leaves the line
and branch points of ``dv/`` out, because the figures count ``rtl/`` only and those points cost
run time. Each run writes its own data file into ``build/cov_data/<test>/``. ``make coverage``
runs ``make test`` first and then only merges that data, so no simulation runs twice. It fails
under 90% of the lines or of the branches of ``rtl/``, on an exclusion in
``dv/coverage_exclusions.txt`` without a reason or matching nothing, on every cover point check
above, and when a test of those builds did not pass in that run or left no data file. A run of
``dv/run_tests.py -k`` replaces the data of the tests it selects, so ``dv/coverage.py`` on its
own merges the latest run of each test.

The large build's top-level testbench is built without coverage in ``make test``, because its
coverage build alone takes several minutes. ``make coverage-large`` runs ``make test`` and
``make test-long`` with that testbench built with coverage as well and then merges the data of
every test, outside CI. The
mutant copies of ``make mutants`` and both testbenches of ``make closed-loop`` are built without
coverage.

Formal proofs
-------------

``make formal`` runs the SymbiYosys tasks below, three at a time, and then drives the same
harnesses with random stimulus in Verilator (``make formal-sim``), where every property runs again
as a concurrent assertion. The beam proofs run at 2 beams, 4 slots (2 spares), 4-entry LUTs, a
2-deep command queue and an 8-bit sample count, with both lanes of the large build. The switcher's
harness replaces the store by a model with the store's preload timing whose words carry the
preload's beam, its number and the entry, and the schedule checker ``lbg_beam_switch_chk`` keeps
its own model of the queue, the take rules and the half that every lane reads. The same checker
is bound to every switcher in the unit and top-level testbenches at full size.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Task
     - Properties
     - Engine and result
   * - ``beam_store prove``
     - no RAM write to a MAPPED or HELD slot while the chain is enabled, to a locked slot, or to
       the slot a preload reads, whatever the window and adaptation traffic; the window writes
       only FREE slots and the adaptation port only TARGET slots; the table points only at
       MAPPED slots and every trial's predecessor is HELD; a preload reads its slot in clocks
       D+2 to D+5 and presents word k in D+4+k, from the slot the table held at its start; one
       answer per request
     - abc pdr, full proof
   * - ``beam_switch sched``
     - every take and drop on exactly the clock the take rules give, the preload request with
       the head's beam, ``invalid_beam``, ``s_axis_beam_tready`` and the status fields; the
       pending register holds the oldest accepted command from its take to its switch, so
       commands execute in order and none is lost or repeated
     - abc pdr, full proof
   * - ``beam_switch preload``
     - a beam take writes every entry of the idle half once, in order, entry k in D+7+k, so the
       preload ends D+EntryCount+6 clocks after the take (70 at full size) and no other write
       reaches the working LUTs; each write carries word k of that preload
     - abc pdr, full proof, with the ``sched`` properties assumed
   * - ``beam_switch switch``
     - the execution record names the oldest command with its start, or the lane-0 sample of
       the switch beat when late, and ``late`` is raised exactly when the start has passed; the
       switch comes on exactly the first eligible beat whose last lane reaches the start
     - abc bmc3, bounded at 28 clocks, with ``sched`` and ``preload`` assumed
   * - ``beam_switch select``
     - each lane of the switch beat takes the new half exactly when its sample has reached the
       start, other beats keep the active setting; every sample that is not blanked reads a half
       whose every entry, as seen by a read two clocks after its write, came from the preload of
       the command active for that sample
     - abc bmc3, bounded at 50 clocks, with ``sched`` and ``preload`` assumed
   * - ``chain_stream large``, ``small``, ``large_d3``, ``small_d3``
     - ``lbg_chain_credit`` at FIFO depths 4 and 3 with one and two output beats per input beat,
       behind an in-order datapath of any latency: the credits plus the beats owed by the
       datapath and the beats queued always make the depth, ``s_axis_tx_tready`` follows the
       credit rule, no push or DAC beat comes without one owed, a freely chosen pushed beat
       reaches ``m_axis_dac`` unchanged and in its place, and with the DAC ready a queued beat
       leaves within 4 clocks and, once the datapath owes nothing, an offered input beat is
       accepted within 5 clocks
     - abc pdr, full proof
   * - ``beam_switch reach``, ``beam_store reach``
     - cover traces: a split switch on an odd start (step 7), a late switch, the switches of the
       second (step 26) and third (step 45) preloads; window and adaptation slot writes beside a preload
     - smtbmc, every cover reached

The bounds are chosen from the switcher's timing at these sizes. The second beam switch is
reached at step 26, so 28 clocks cover a take, a preload, an on-time and a late switch, and the
spacing before the next take. 50 clocks reach the reads of the second switch beat, which read the
old half 2 clocks before the third preload's first write into it, the closest a write comes to a
read. Four planted faults were run against copies: switching every lane of the switch beat
(caught by ``f_lane_select``), a retake 15 instead of 17 clocks after a switch (caught by
``sched``), window writes to any slot in range (caught by ``f_slot_writer_legal``), and a store
with no slot lock, which ``beam_store prove`` still passes because the preload owns the RAM port
in every clock that it reads.

The chain stream harness keeps the real credit gate, FIFO and output register and lets the
datapath push each owed beat at any clock, so the chain's fixed latency is one case among those
proven. The checker ``lbg_chain_stream_chk`` of the proof is bound to every chain in the
top-level testbench at full size, where it also checks that each push comes exactly 126 clocks
after its acceptance (the small build's second beat one clock later) and that an offered input
beat with the DAC ready is accepted within 131 clocks (132 in the small build). That bound holds
only with the fixed latency, so it is checked in simulation and not proven. Four planted faults
were run against copies of the harness, and each was caught: credits starting at depth plus one
(``f_credit_balance``), a FIFO pop that ignores the output register (``f_queue_balance``), an
output register that skips its spare beat (``f_tracked_order``) and a small build that accepts
on consecutive clocks (``f_admission``). With a DAC bound of 3 clocks instead of 4,
``f_dac_progress`` fails, so that bound is exact.

Mutants
-------

``make mutants`` checks the tests rather than the design. It plants 30 one-line faults in copies
of the repository and runs against each the test of ``dv/tests.py`` that should catch it, a unit
test wherever one builds the line. The lines were drawn with a seeded ``shuf`` from the logic of
``rtl/``, each folder getting a share in proportion to its logic lines and half of the rows
falling in control logic, in a second draw that replaced the first table. Two rows of that first
table are restored beside the 30 and proved equivalent. The faults, how their lines were drawn,
the catching tests and the outcome of each are in ``dv/mutants/mutants.rst``, where two rows are
waived with their reasons.

Closed loop
-----------

``make closed-loop`` (outside CI) closes the design's own loop on the SystemVerilog plant of the
testbench, with N = 8,064, four captures an iteration and four trial captures, on the team's
200 MHz and 400 MHz OFDM. The small build adapts beams 0 (untapered) and 1 (tapered) of its
chain. The large build runs all four chains in one simulation and adapts one beam a chain,
beam 0 on chains 0 and 2 and beam 1 on chains 1 and 3. Every chain runs a back-to-back schedule
of its two beams, and the plant's phase shifters follow the commands on
``s_axis_beam``. The testbench firmware (``lbg_tb_firmware``) takes command starts from
``SAMPLE_LO`` and ``SAMPLE_HI``, calibrates the receiver gains, CAP_DELAY, the equalizers and
the weights from firmware-mode captures and loads them through APB. It then sets
``LOOP_CTRL.ENABLE`` and asks for every capture on its beam's next dwell. The design measures,
accumulates, solves, compiles, puts each set on trial and judges it over one trial capture per
port against the references of its own iteration, so both acceptance and rollback occur.
``dv/model/closed_loop_tb.py`` measures the main-lobe NMSE against the reference model's
actuator input after the best delay and gain, and the ACLR of the far-field combiner's output,
over a measured dwell of one feed period after each iteration. It fails when the set on air
after six iterations misses -35 dB or -40 dBc, or when two measured dwells of that set differ by
more than 0.1 dB in ACLR. The findings it bears on are DR-1, DR-11, DR-13 and DR-20 to DR-23.

The CI tests ``closed_loop_smoke_small`` and ``closed_loop_smoke_large`` calibrate one beam and
run one iteration of one capture and a trial of one capture with N = 1,024. They check that the beam reaches TRIAL, that
the engine's NMSE and adjacent-channel words of both captures equal the reference model's on the
same buffers, and that the trial is accepted or rolled back as the model decides. The plant
itself is checked against the reference model's Python plant by ``plant_check_large`` and
``plant_check_small``.
