Test plan
=========

The block is checked at three levels. The hardest units have testbenches of their own, each
against an independent model (softfloatpy for the FMA, the softfloatpy models of the solver,
accumulator and compiler, injected delays and gains for the alignment). The top-level testbench
runs ``lbg_top`` of both builds against vectors from the NumPy reference model, and bound
checkers watch every handshake, queue and invariant in all of them. ``dv/tests.py`` lists every
test that ``make test`` runs, and each top-level case below runs in both builds.

Adaptation loop
---------------

.. list-table::
   :header-rows: 1
   :widths: 24 54 22

   * - Case
     - Stimulus and expected outcome
     - Finding
   * - ``loop_iteration``
     - the first capture of a beam is its baseline, one iteration compiles a TARGET slot that
       matches the model bit for bit and puts the beam on trial, and after a gain and drive
       drift the next capture accepts the set
     - DR-2, DR-13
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
     - the trial timeout falls inside the job that judges the trial, and the set is accepted
     - DR-16
   * - ``loop_disable_compile``, ``loop_stale``
     - a chain disable during a compile, and a remap and restore while a capture fills
     - DR-9
   * - ``loop_low_power_pivot``, ``loop_solve_abort_reset``, ``loop_rejects``, ``loop_force``
     - the low-power floor and, without it, a pivot failure that writes no slot; abort and reset
       during a solve; saturated, TDD-truncated and stalled captures with the loop on; firmware
       force accept and rollback
     - requirements' corner cases
   * - ``loop_switch_commit``, ``loop_switch_commit_early``, ``loop_switch_commit_late``
     - a beam switch on the clock of the beam's MapTrial and one clock either side; the switch
       uses the half already preloaded and the next dwell the trial set
     - requirements' corner case
   * - ``loop_busy_refusals``
     - REMAP of a SOLVING beam and FORCE while a job is in flight refused with ``pslverr``
     - DR-7
   * - ``loop_compile_abort_reset``
     - abort and reset during a compile free the TARGET slot and leave the table as it was
     - DR-6
   * - ``loop_obs_watchdog``, ``loop_iteration_traffic``
     - a stalled observation ended by the capture watchdog with the loop on, and an iteration
       with DAC backpressure and input gaps outside the capture windows
     -
   * - ``regs_reset_apb``
     - reset inside register and window transfers
     -

Planned
-------

These checks are not written yet.

.. list-table::
   :header-rows: 1
   :widths: 24 54 22

   * - Case
     - Stimulus and expected outcome
     - Finding
   * - closed loop (``make closed-loop``, outside CI)
     - six iterations per beam, two beams per build with different plants, on subarray,
       combiner and coupler models in the testbench, calibrated through APB as firmware
       would; main-lobe NMSE of -35 dB or better and ACLR of -40 dBc or better on the far-field
       combiner's output
     - DR-1, DR-11, DR-13
   * - formal proofs
     - the SymbiYosys proofs of the requirements at small sizes
     -
   * - coverage
     - 90% of the RTL's lines and branches over ``make test``
     -
