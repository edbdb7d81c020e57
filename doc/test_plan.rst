Test plan
=========

The block is checked at three levels. The hardest units have testbenches of their own, each
against an independent model (softfloatpy for the FMA, the softfloatpy models of the solver,
accumulator and compiler, injected delays and gains for the alignment). The top-level testbench
runs ``lbg_top`` of both builds against vectors from the NumPy reference model, and bound
checkers watch every handshake, queue and invariant in all of them. ``dv/tests.py`` lists every
test that ``make test`` runs.

The tests below are planned and not written yet, because the adaptation control that they
exercise is not built. Each is a top-level case of both builds against the reference model
unless it says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 22 56 22

   * - Case
     - Stimulus and expected outcome
     - Finding
   * - one iteration end to end
     - adaptation enabled, one capture of a beam whose observation is a delayed, scaled and
       mildly distorted copy of u; the TARGET slot read back through the slot window matches
       the model bit for bit, the beam is on TRIAL, and the next capture accepts or rolls back
       as the model says
     - DR-13
   * - first iteration and drift
     - the first iteration of a beam has a baseline from its first used capture; a plant gain
       step between iterations is followed by an acceptance
     - DR-2
   * - both spares on trial
     - two beams on TRIAL hold both spares, a third beam's capture is declined at once and
       counted, with no alignment started
     - DR-4
   * - abort with trials
     - abort with two beams on trial restores both predecessors and frees every spare, then a
       full iteration runs on the same chain
     - DR-6
   * - remap during an iteration
     - REMAP of the beam of the open iteration, of a beam on trial, and to the TARGET spare of
       the open iteration, each refused with ``pslverr``
     - DR-7, DR-15
   * - beam dropped from the schedule
     - a beam stops being scheduled in the middle of an iteration and while on trial; the
       timeouts free its slots and raise their flags
     - DR-8
   * - disable during a compile
     - a chain disable while the compiler fills its TARGET slot; no window write reaches the
       slot before the control has freed it
     - DR-9
   * - timer inside the deciding job
     - the trial timer is set to expire while the trial's own capture is in a job; no rollback
       happens during the job, and the set is judged by the job
     - DR-16
   * - capture queued before an iteration opens
     - a capture of beam B is queued while beam A is on trial; A's acceptance opens an
       iteration, B's capture is discarded and counted at dequeue, and A's solution matches the
       model without B's samples
     - DR-17
   * - corner cases of the requirements
     - a beam switch on the same sample as a commit, a saturated capture, a TDD-truncated
       capture, a low-power capture declined by the floor and, with the floor at zero, a pivot
       failure that writes no slot, back-to-back beams, reset and abort during a solve, DAC and
       observation stalls during adaptation ending in rejections under the cycle watchdog
     - DR-6, DR-9
   * - reset inside an APB transfer
     - ``rst_n`` asserted between the setup and access phases of a register and of a window
       access; the block leaves reset with every register at its reset value
     -
   * - closed loop (``make closed-loop``, outside CI)
     - six iterations per beam, two beams per build with different plants, on the testbench's
       subarray, combiner and coupler models; main-lobe NMSE of -35 dB or better and ACLR of
       -40 dBc or better on the far-field combiner's output
     - DR-1, DR-11, DR-13
