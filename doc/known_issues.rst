Known issues
============

This is the one list of what does not work yet, what misses its target and what is not built.
Each line has a reason. The test runner reads the rows of kind "failing test" and reports those
tests as known failures without failing the run.

.. list-table::
   :header-rows: 1
   :widths: 28 14 58

   * - Item
     - Kind
     - Reason
   * - closed-loop ACLR
     - missed target
     - In the design's closed loop on the testbench plant (``make closed-loop``, N = 8,064,
       trials of four captures, small build) the untapered beam 0 ends at -39.12 dBc after six
       iterations against -40 dBc, while its NMSE meets -35 dB (-39.29 dB) and the tapered beam
       1 meets both targets (-43.49 dB, -42.72 dBc). Beam 0's ACLR stays within 0.1 dB of
       -39.15 dBc over its last three iterations, and its sixth set rolled back. The large
       build's four-chain run has not been made. The reference model's loop (``make closed-loop-model``) misses the same way, at
       -39.5 dBc and -37.5 dBc. Two fixes were tried on the model. A wider fit of the Farrow
       filter (to 0.30 or 0.35 of the DPD rate) changes ACLR by 0.1 dB at most, because at a
       half sample the four symmetric taps have no gain at half the DPD rate, and the error that
       costs ACLR lies above 0.30 of it. With the plant's own main-lobe error as the observation
       the loop still ends near -41.0 dBc (large) and -40.2 dBc (small), and the
       adjacent-channel power beyond half the DPD rate, which no predistorter at this rate
       reaches, rises to -44 to -45.5 dBc a side once the loop has adapted.
   * - trial decision noise
     - weakness
     - A trial is judged over one capture per port, each against the same port's capture of its
       own iteration, with a margin of 0 and a tolerance of 0.5 dB a capture. The engine's
       figures for one set still spread by up to 4.8 dB (NMSE) and 6.9 dB (adjacent-channel
       power) over the four ports in the small build's ``make closed-loop`` run, and 3 of its 12
       trials rolled back. Whether those sets were worse on the main lobe is not known, because
       a measured dwell carries only the set that an iteration leaves on the air.
   * - populated range of delayed magnitudes
     - weakness
     - The accumulator's ``k_max`` takes the LUT index of samples only. A branch with a magnitude
       delay e_b also fits its polynomial at the magnitudes of up to e_b history beats of each
       capture, which can lie above ``k_max``, so the compiler then holds its update constant
       from a lower entry than the data reach. The effect is conservative, and it needs the top
       magnitudes of an iteration to fall only among its seven history beats per capture.
   * - closed-loop testbench
     - weakness
     - ``make closed-loop`` feeds a transmit input that repeats every 70,144 DPD samples, and a
       measured dwell is one such period, so every ACLR figure comes from the same stretch of
       signal. On the model's plant with a signal that never repeats, dwells of 131,072 samples
       still scatter by up to 0.3 dB in ACLR (``closed_loop_tb.py --aclr-dwell``). The firmware
       fits the equalizers and weights against the plant's own main lobe, which stands in for a
       far-field calibration. The iteration and trial timeouts are never reached, and the CI
       smoke tests (``closed_loop_smoke_large``, ``closed_loop_smoke_small``) judge a trial of
       one capture.
   * - mutant equivalence
     - weakness
     - Two of the 30 rows of ``dv/mutants/mutants.rst`` are shown equivalent by a Yosys miter
       solved with ABC from a common all-zero state, not by eqy or mcy as the requirements name
       them, because eqy compares from every matched state and these faults are equivalent only
       from reset. Two more rows are waived, the most the requirements allow: row 3, whose proof
       gave no answer in 39 minutes, and row 10, which is invisible at the ports of ``lbg_top``
       by reasoning only. The draw holds no line of ``rtl/chain``, ``rtl/common``, ``rtl/gmp``,
       ``rtl/hb``, ``rtl/regs`` or ``rtl/top``.
   * - formal proofs of the beam store and switch
     - partly bounded
     - At 2 beams, 4 slots and 4-entry LUTs ``make formal`` proves in full the store's write and
       preload rules and the switcher's take rules, command order and preload schedule. The
       rules that each lane switches on its scheduled sample and that every sample reads a
       complete half of its own beam are bounded, at 28 clocks for the switch timing and 50
       clocks for the lane selects and reads, because abc pdr does not converge on them in
       minutes. The switcher proofs run at an 8-bit sample count and a 2-deep queue, so the
       48-bit wrap and a full queue of 8 are not proven, and at 4 entries a beam command is
       eligible one clock after its take, so the 48-clock arm wait of the full size is bounded
       only by the 80-clock run of ``lbg_beam_switcher.sby``. The store words of the switcher
       harness carry a tag and no data, so the slope arithmetic is checked in simulation only.
   * - coverage of the large build
     - partly run
     - ``make coverage`` runs the unit tests of both builds and the top-level cases of the small
       build only, to keep its run time down. The large build's top-level cases alone
       (``top_large_*`` and ``metrics_large``, 78 tests on the coverage build of
       ``dv/coverage.py --large``) reach 92.7% of the lines and 94.2% of the branches of
       ``rtl/``, measured once. ``make coverage-large``, which runs them together with the CI
       run's tests, has not been run as a whole. Verilator also counts no hit on functions that
       are evaluated only at elaboration and on some ``return`` lines, so its line figures are
       pessimistic.
   * - layout
     - not run
     - Only ``lbg_regs`` and ``lbg_gmp_branch`` have been routed (``make pnr-<unit>``). The
       other units of ``PNR_UNITS`` have not been laid out, and neither build has been laid out
       whole, because both are far past the size the flow routes in reasonable time. The netlist
       top-level test and the netlist run from unknown state, which would also confirm the
       synthesis frontend's instance caching, have not been run.
   * - CPG area
     - weakness
     - A CPG of the large build synthesizes to about 17,100 cells, so the 64 CPGs hold 1.09 of the
       4.43 million cells of the large build (``make synth``).
   * - reciprocal seed table
     - weakness
     - The 512-entry reciprocal-square-root seed table costs about 7,300 generic cells per
       ``lbg_recip`` instance, one per CFR stage. A smaller table with a linear seed would cut it.
   * - unit testbench independence
     - weakness
     - The beam store, capture, alignment, quality and capture-reader unit testbenches were
       written together with their RTL, so their models are not independent. The alignment
       testbench checks against the injected delays and gains, and every one of these units is
       also checked at the top level against the reference model.
   * - alignment at low signal
     - weakness
     - At about 31 LSB rms of observation or 10 dB SNR the fractional delay can be 2/64 of a
       sample off (3/64 seen once in ``unit_align``), and a 1/64 error costs about -39 dB of
       NMSE. The integer-lag search compares at 18-bit precision with a new shift per pass, so
       near-ties across passes are not an exact global maximum.
   * - adjacent-channel estimate
     - weakness
     - The quality monitor splits the band from 0.1934 to 0.25 of the DPD rate between inside
       and outside by its filter's transition, and the first 62 samples of a capture count
       toward neither, so its adjacent-channel figure is an estimate for comparing trials, not
       an ACLR measurement. In the model's closed loop it reads 3 to 5 dB below the true ACLR
       once the loop has converged.
   * - adaptation engine area
     - weakness
     - The accumulator holds about 83,000 flops of sums, the solver's register file 16,640
       flops with two 520-way read ports (about 170,000 cells in all), and the quality monitor
       64 multipliers, because each runs at the throughput that the architecture gives it.
   * - capture read port
     - weakness
     - ``capture_adapt_rd_ready`` is low for every firmware buffer read, also of the other
       slot, so firmware reads slow the engine a little more than they need to.
   * - solver special values
     - weakness
     - Only pivots are checked, so a NaN or infinite step size gives unusable coefficients
       without a flag.
   * - job clock count
     - weakness
     - The control section gives no clock count from a take to MapTrial, because the alignment
       and solve times depend on the settings, so ``loop_switch_commit`` places its switch by an
       offset of 103,720 beats after the capture completes that was found on the design. The
       expected values of the case come from the model, but an error in the preload latch on
       that clock would be built into the offset and not caught, and a change of the job's
       timing by more than about 80 clocks needs the offset found again.
   * - adaptation control size
     - weakness
     - ``lbg_adapt_ctrl`` keeps one table op in flight for all chains, and the engine stays busy
       through the solve and the compile, so no other capture is measured then. A MapTrial that
       the store refuses is handled by a Free, but no test makes the store refuse it.
   * - trial cover points
     - not covered
     - ``cov_loop_trial_decide_k4``, ``cov_loop_trial_counted``, ``cov_loop_trial_noref`` and
       ``cov_loop_nonfinite`` name no test in the test plan, because no loop case sets
       ``LOOP_TRIAL_CAPTURES`` above 1, captures a trial on an unmeasured port or drives a
       non-finite solve yet, so ``make coverage`` reports them until those cases exist.
   * - test-only model repair
     - weakness
     - The reference model has no operation for an abort during a measurement, so the case
       ``loop_measure_abort`` puts the model's reference quality back by hand after the
       interrupted job.
   * - compiled LUT saturation
     - weakness
     - In the model's closed loop 18 to 36 LUT components saturate on every iteration, so
       ``LOOP_SATURATION`` is set on nearly every compile and says little. Which entries they
       are has not been looked at.
   * - solver regularization margin
     - weakness
     - At a regularization of 1e-8 of the order-1 diagonal the binary32 solve fails a pivot in
       column 20 on the first iteration of the model's loop, so the 1e-6 used there has about
       two decades of margin.
