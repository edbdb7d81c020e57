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
   * - closed loop of the design
     - partly run
     - The plant model of the subarray, combiner and coupler network is the reference model's
       Python plant (``dv/model/lbg_model/plant.py``), not a SystemVerilog model inside the
       testbench, and firmware calibration is done by the script, not through a capture run.
       ``dv/model/closed_loop_rtl.py`` runs one simulation per iteration and beam with the
       design's own new slot read back each time (every slot matched the model bit for bit),
       at N = 2,048 instead of 8,064. It was run on one beam of the large build and two of the
       small build, and ``make closed-loop`` (both builds, two beams, about an hour) was not run
       as a whole. Every run starts from reset, so the trial decision is never exercised there.
   * - whole-block synthesis with the engine
     - not run
     - ``make synth`` of the large build has not been run with the adaptation engine in, so the
       block's figures in ``doc/synthesis.rst`` are from before it, and the engine's units have
       been timed one by one only.
   * - closed-loop ACLR
     - missed target
     - In the reference model's closed loop (``make closed-loop-model``) the untapered beams end
       at -39.5 dBc (large) and -37.5 dBc (small) after six iterations against -40 dBc, while
       NMSE meets -35 dB on every beam and the tapered beams meet both targets. The Farrow filter
       is fitted over the occupied band only, and at a half-sample loop delay its error at 0.25
       to 0.30 of the DPD rate, where the adjacent-channel distortion lies, is -23 to -15 dB.
       With an ideal delay or an integer loop delay the large beam meets both targets. The
       plant's own floor with a perfect observation is near -41 dBc. The design's coefficients
       in the same loop miss in the same way: -39.2 dBc (large) and -37.4 dBc (small) on beam 0.
   * - trial judged across ports
     - weakness
     - The reference quality of a beam is one figure, but the captures of one set come from
       different coupler ports, whose adjacent-channel estimates differ by up to 10 dB. In the
       model's loop four of five trials of one beam would roll back although the main lobe
       improved. The control keeps one reference per beam, and it needs one per beam and port.
   * - mutants
     - not run
     - The table of 30 planted one-line RTL faults and its make target do not exist yet.
   * - formal proofs of the beam store and switch
     - not proven
     - ``make formal`` proves the FIFO, the skid buffer and the switcher's queue invariants in
       full, and bounds the switcher's preload and LUT invariants at 80 clocks, which reaches the
       first switch but not a second preload. The rule that every sample switches on its
       scheduled sample, the bound on a requested swap and the store's rule that no slot is
       written while active or preloading are not written as proofs, because the switcher and
       the store take their sizes from the package and have no parameters for 2 beams and
       4-entry LUTs. The same rules are checked in simulation by the beam checkers.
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
       2.74 million cells of the large build.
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
