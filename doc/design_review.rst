Design review
=============

The plan of the block was reviewed before design work. Each finding below is a failing case
worked through the plan, with the change made to the plan and the test or run that covers it. A
finding whose test does not exist yet says so, because the unit it concerns is not built yet.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - The complex gain was fitted before the observation model, so a main-lobe weight w left
       ``e = (w-1)x + w*d``. At w = 0.9 and 5 degrees the NMSE could not pass -17.7 dB and the
       linear taps grew on every iteration.
     - high
     - The equalizer is placed before the gain fit and the weight multiplies the port error
       ``e_p = o/g - x``, which has no linear part.
     - not yet covered: the adaptation engine is not built
   * - DR-2
     - A trial was judged against the last accepted quality, which does not exist for a beam's first
       set and does not follow drift. After a 1.5 dB drive increase every trial rolled back.
     - high
     - Every used capture of the accepted set stores its quality as the beam's reference, and a trial
       is judged against its predecessor's latest figure.
     - not yet covered: the adaptation engine is not built
   * - DR-3
     - After enable, samples ahead of the first switch read a working-LUT half that no preload had
       written, and unknown history reached the CPG allocation.
     - high
     - A chain starts in TX off with no active half and stays blanked until its first beam command
       switches. Control history is reset or masked until it fills.
     - top-level cases ``hb_passthrough``, ``gmp_random`` and ``tx_off_edges`` of both builds,
       which expect zeros until the first switch, every top-level case run from random initial
       state, and the CFR unit testbench from random initial state (``make test``). The netlist
       run from unknown values is not done yet.
   * - DR-4
     - With both spares held by trials, every other beam's capture was aligned and accumulated for
       450 microseconds before failing for lack of a spare.
     - medium
     - A spare is reserved when an iteration opens, and a capture that finds none is declined before
       any work is done.
     - not yet covered: the adaptation engine is not built
   * - DR-5
     - Processing 8,192 samples at lag 63 read about 70 observation and 7 reference addresses
       outside the buffers, and the NMSE stalled near -19.5 dB.
     - high
     - At most 8,064 samples are processed, from 8 samples into the reference buffer, and the
       specification states the windows.
     - the processing windows are stated in the capture section of the interface
       specification. The test at lag 63 and the maximum count needs the alignment unit and is
       not written yet.
   * - DR-6
     - Abort left the predecessors of trial beams HELD, so no spare came back and untested sets stayed
       on air.
     - high
     - Abort rolls back every trial and frees TARGET, reserved and capture slots.
     - not yet covered: the adaptation engine is not built
   * - DR-7
     - A firmware remap between the captures of an open iteration, or during a trial, mixed data of
       two sets, and a later rollback freed a slot that another beam now used.
     - high
     - A remap is accepted only for an IDLE beam outside the open iteration and is refused with
       ``pslverr`` otherwise.
     - ``unit_beam`` (remap and force in every slot state) and the top-level case
       ``regs_beam_window``. The open-iteration half of the rule needs the adaptation engine.
   * - DR-8
     - An open iteration whose beam was no longer scheduled declined every other capture, and an
       unevaluated trial held its spare for good.
     - high
     - Iteration and trial timeouts drop or roll back and flag. Disabling a chain ends its work.
     - not yet covered: the adaptation engine is not built
   * - DR-9
     - Disabling a chain made every slot writable while the compiler still filled its TARGET, and a
       reused slot id passed the staleness check.
     - high
     - Disable aborts the chain's work before its slots become writable, and captures carry the
       beam's mapping generation.
     - ``unit_beam`` checks the generation on every table change and ``unit_capture`` checks that
       the capture record carries it. Disable during a compile needs the adaptation engine and is
       not covered yet.
   * - DR-10
     - A refinement residual against the unregularized matrix, or with the diagonal rounded to
       binary32, stalled between -9 and -59 dB instead of reaching -70 dB.
     - high
     - The residual is computed in double binary32 against the regularized matrix, with the
       regularization added to the high and low diagonal parts by an exact two-sum.
     - not yet covered: the solver is not built
   * - DR-11
     - A textbook cubic Lagrange Farrow filter has -26.9 dB error at the band edge at half-sample
       delay, which costs about -36 dB of NMSE, most of the -35 dB budget.
     - medium
     - The Farrow coefficients are a least-squares design over the occupied band (about -47 dB worst
       case with four taps), and the NMSE budget has a line for it.
     - not yet covered: the alignment unit is not built
   * - DR-12
     - The slope of two 16-bit LUT entries needs 17 bits and did not fit the 64-bit working-LUT word,
       so large steps saturated or wrapped.
     - medium
     - The slope is stored halved with rounding, and the reference model does the same.
     - ``unit_gmp`` and the top-level ``gmp_random`` cases of both builds, with random LUT contents
       that include full-scale steps
