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
   * - closed-loop margin and the large build's beams
     - weakness
     - The design's closed loop (``make closed-loop``, N = 8,064, trials of four captures)
       meets both targets on every adapted beam after six iterations, but the untapered beam 0
       does so with little ACLR margin. The small build's run on commit 7c08063, where the
       error low-pass takes the raw error, ends at -42.22 dB and -40.20 dBc on beam 0 and
       -47.00 dB and -43.13 dBc on beam 1, with 11 of its 12 trials accepted (the sixth trial of
       beam 0 rolled back, so its fifth set stayed on the air), in 21,079,301 clocks and 45
       minutes. The RTL of that commit differs from the present RTL only in the kill,
       chain-disable and compile-error paths of the adaptation control, which the loop does not
       use, and in the clock at which the compiler counts a saturated entry, which gives the
       same count for a compile that ends without an error. The large build's run on the same
       commit ends at -41.85 dB and -41.04 dBc on chain 0 and -41.48 dB and -40.27 dBc on chain 2
       (beam 0), and at -47.94 dB and -44.19 dBc on chain 1 and -48.66 dB and -44.51 dBc on
       chain 3 (beam 1), with 16 of its 24 trials accepted, in 38,933,741 clocks and 3 h 18 min
       on a core of its own of the loaded machine. The large build's run
       puts all four chains in one simulation through the one observation receiver, every
       chain transmitting beams 0 and 1 back-to-back, but adapts one beam a chain
       (``closed_loop_tb.py --one-beam``: beam 0 on chains 0 and 2, beam 1 on chains 1 and 3),
       because adapting both beams of every chain needs about 84 million clocks, twice the 38.9
       million (2 h 36 min) that the one-beam run took. So the large build's beam 0 is not
       adapted on chains 1 and 3, nor beam 1 on chains 0 and 2. On chain 2 the trials of
       iterations 5 and 6 rolled back, so set 4 stayed on the air, 0.7 dB of ACLR above the
       -41.01 dBc that the model's loop reaches on the plant's own main-lobe error (below). The
       reference model's loop (``make closed-loop-model``, the engine's formats bit for bit,
       run on commit 05af6d4, where the low-pass filters the raw error and the monitor takes x
       + e) meets both targets on both builds: beam 0 -42.31 dB and -41.24 dBc (large) and
       -42.18 dB and -40.11 dBc (small), beam 1 -48.04 dB and -44.55 dBc (large) and -47.80 dB
       and -43.22 dBc (small), with 1 of 12 trials rolled back in the large build and 2 of 12
       in the small one. The same loop with an ideal fractional delay at the engine's 1/64
       position and the same low-pass ends within 0.04 dB of ACLR of it (-41.28 and -40.15 dBc
       for beam 0). With the plant's own main-lobe error as the observation the loop ends at
       -41.01 dBc (large) and -40.06 dBc (small), so the small build's untapered beam sits on
       the floor of its actuator and plant, with about 0.1 dB of margin. At a half-sample loop
       delay with the weight forced to 0.75 (large build, beam 0, four measure streams) the
       loop ends at -35.87 dB and -40.28 dBc, against -40.32 dBc with the ideal delay. Forced
       to 1.2 at -23 degrees, a weight far from the calibrated ones, every trial after the
       first rolls back and the set on air stays at -34.38 dBc, against -34.41 dBc with the
       ideal delay. The rolled-back sets are worse on the main lobe too (-32.5 to -32.6 dBc),
       so the monitor's adjacent-channel power on x + e judges them rightly. The model runs
       were ``dv/model/closed_loop.py --build B --beams 2 --iterations 6 --seed 1 --jobs 2``,
       with ``--float farrow`` for the ideal delay and ``--float oracle`` (one beam) for the
       floor, and ``--build large --beams 1 --measure-streams 4 --loop-delay 227.5 --weight
       0.75`` or ``--weight 1.2,-23`` for the weights, all on commit 05af6d4. With the low-pass
       bypassed (``--build large --beams 1 --seed 1 --lowpass-bypass``) beam 0 ends at -41.14
       dBc against -41.24 dBc with it, so the low-pass gains 0.10 dB at the end, while the
       first three sets without it are 0.1 to 0.5 dB better. The floor splits into three parts
       of about the same size: the transmit signal's own leakage (-47.4 dBc large, -44.6 dBc
       small, because the unwindowed 200 MHz carrier has half the subcarriers), the distortion
       below half the DPD rate and the distortion beyond it, which the loop can neither observe
       nor drive. Other branch delays, column shifts, a regularization of 1e-4, two captures an
       iteration and a step of 0.7 moved the small build's oracle floor by 0.11 dB at most, so
       the firmware defaults stay (``dv/model/README.rst``, closed-loop section).
   * - trial decision noise
     - weakness
     - A trial is judged over one capture per port, each against the same port's capture of its
       own iteration, with a margin of 0 and a tolerance of 0.5 dB a capture. The engine's
       figures for one set spread by up to 6.9 dB (NMSE) and 7.2 dB (adjacent-channel power)
       over its eight captures, the four ports of its iteration and of its trial, in the small
       build's ``make closed-loop`` run before the error low-pass took the raw error. That run
       accepted all 12 of its trials, the run on the raw-error low-pass 11 of 12, and an earlier
       run of the same loop, with the firmware's weight fit from reference sample 8, rolled 3 of
       12 back. Whether such sets were worse on the main lobe is not known, because a measured
       dwell carries only the set that an iteration leaves on the air.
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
   * - mutant equivalence and waivers
     - weakness
     - Rows 31 and 32 of ``dv/mutants/mutants.rst``, restored from the first table, are proved
       equivalent by a Yosys miter solved with ABC from a common all-zero state, not by eqy or
       mcy as the requirements name them, because eqy compares from every matched state and
       such faults are equivalent only from reset. Their miters cut datapath modules and every
       register but the named ones, which is sound, and ``make mutants`` repeats only their
       proofs, so their tests and the checkers bound inside the design are not run on them. The
       table was drawn twice, while the requirements ask for one draw; the table gives both
       draws. Rows 16 and 25 are waived, the most the requirements allow. Row 16 changes only
       ``prdata`` of an engine read that answers ``pslverr``, which the specification leaves
       open. Row 25 (a CPG that reads its pulse RAM in clocks without a walking beat) is waived
       by reasoning, because the extra reads are never used, while the module miter sees the
       RAM's read enable and read data differ, and a miter of ``lbg_cfr`` with the same kind of
       cuts was not built within the 600 s a proof may take. The shares in proportion to the
       logic lines give ``rtl/chain``, ``rtl/hb`` and ``rtl/top`` no row.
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
   * - chain stream progress bound
     - partly proven
     - ``make formal`` proves at FIFO depths 4 and 3 that, with the DAC ready, an offered input
       beat is accepted within 5 clocks once the datapath owes no beat. The bound counted from
       the offer itself, 131 clocks (132 in the small build), also rests on the datapath's fixed
       latency of 126 clocks, which the proof leaves free, so ``lbg_chain_stream_chk`` checks it
       in the top-level simulations only.
   * - coverage of the large build
     - outside CI
     - ``make coverage`` in CI merges the unit tests of both builds and the top-level cases of
       the small build only, to keep its run time down. ``make coverage-large``, which builds
       the large build's top-level testbench with coverage as well and merges every test, was
       run once as a whole: 96.7% of the lines and 98.4% of the branches of ``rtl/``, 66 of 66
       cover points. Verilator also counts no hit on functions that are evaluated only at
       elaboration and on some ``return`` lines, so its line figures are pessimistic.
   * - CI run time on two cores
     - over its aim
     - The requirements aim CI at half an hour. A clean ``.ci/run`` of commit a2dd602 (304 tests) on
       two cores (``taskset -c 6,7``, a clean clone, an empty HOME, the other six cores of the
       machine nearly idle) passed in 2,232 s (37 minutes), of which ``make lint`` and ``make
       test`` took about 26 minutes (read from the time of its test summary). The commits after it
       change only documents and one comment line of a register script. That is within CI's limit of 120 minutes and under the 100 that we
       keep as a bound, but over the aim. To keep it there, the large build's closed-loop smoke run
       and its 28 longest loop cases, each with a twin of the same case in the small build, run in
       ``make test-long`` outside CI, and the test plan names them.
   * - layout
     - partly run
     - ``make pnr`` lays out the units of ``PNR_UNITS`` one by one (``doc/synthesis.rst`` gives the
       list and which large units go through their leaves or at a reduced size). Under the present
       constraints, whose input and output delays have an early edge at the clock edge beside the
       late budget of 20 % of the period, a clock uncertainty, a driving cell and an output load, 24
       units have been routed and pass at both corners: ``lbg_regs``, ``lbg_hb_interp``,
       ``lbg_cfr_cpg``, ``lbg_lut_compiler``, ``lbg_magnitude``, ``lbg_recip``, ``lbg_gmp_branch``,
       ``lbg_beam_switcher``, ``lbg_chain_credit``, ``lbg_adapt_reader``, ``lbg_align_mac``,
       ``lbg_align_gain``, ``lbg_align_select``, ``lbg_obs_error``, ``lbg_obs_output``,
       ``lbg_fp32_fma``, ``lbg_solver_conv``, ``lbg_solver_decode``, ``lbg_solver_seq``,
       ``lbg_solver_issue``, ``lbg_adapt_ctrl``, ``lbg_adapt_ctrl_regs``, ``lbg_adapt_regs`` and
       ``lbg_adapt_store_arb``. ``lbg_solver_issue`` passes setup at the slow corner by only 0.3 ps,
       on a path from its issue-queue head input to its pop output through 21 cells, three of them
       hold buffers, so it has no margin left within its port budgets. ``lbg_beam_store``,
       ``lbg_capture`` and ``lbg_cfr_detect`` are misses (their rows). ``lbg_obs_lowpass``,
       ``lbg_neq_mac``, ``lbg_quality``, ``lbg_farrow``, ``lbg_neq_basis`` (to be laid out with 2 of
       its 8 branches, 25,855 cells) and the observation model's equalizer ``lbg_obs_equalizer``
       (38,515 cells in ``make synth BUILD=small``) have never been laid out, because a unit of
       12,000 to 28,000 cells takes half an hour to two hours of detailed routing and 6 to 13 GB on
       the shared machine. Neither build has been laid out whole, because both are far past the size
       the flow routes in reasonable time.
   * - ``lbg_capture`` layout
     - missed target
     - ``make pnr-lbg_capture`` (28,969 cells and 24 buffer macros) has no finished layout.
       Its first layout under the present constraints, at the flow's 30 % utilization and 2 um
       macro halos, stopped in detailed placement, which could not place 517 wire buffers
       between the buffer macros. The second, at 25 % utilization and 7 um halos on a 535 um
       die (``PNR_FLOW_lbg_capture``), placed and built the clock tree, whose paths to the
       flops are 7 to 8 buffers deep with 369 ps of skew. After the clock tree 2,725 endpoints
       failed hold, by up to 962.8 ps at the removal checks of the slots' reset pins, and the
       flow's repair ended at -780.1 ps worst and -209 ns in total with placement parasitics
       (509 endpoints, the worst at ``dac_valid_q[1]``, an input register). The input paths
       fail by about the clock tree's insertion delay, because the early input edge is the
       clock edge. The run was stopped in its global route, which was still removing overflow
       after 30 minutes, to leave the machine to the other layouts. After these two attempts
       the unit stands as a miss with the -780.1 ps figure, and the capture slot, whose window
       progress stops in the deciding clock, has no layout either.
   * - ``lbg_cfr_detect`` setup at the slow corner
     - missed target
     - ``make pnr-lbg_cfr_detect`` (31,060 cells after synthesis, 31,842 routed) routes every net
       with no violation and meets hold at both corners and setup at the fast one (+861.8 ps), but
       misses setup at the slow corner by 73.3 ps at 5 endpoints (-174.2 ps in all): from the window
       input ``stage_detect_window_q1[32]`` into the pair products ``pair_inner_i_q2`` through 52
       cells, 34 of them hold buffers with about 1,080 ps. The hold repair, which delays the window
       input for its short paths under the early input edge at the clock edge, put those buffers
       where the long path shares them (see the hold-buffer row). This was the unit's first layout,
       and a second has not been run.
   * - hold buffers on the inputs of a unit
     - weakness
     - A unit's layout times its inputs against an early edge at the clock edge, while its flops see
       the clock later through the unit's own tree, and a neighbour's flop that drives the input in
       the block would sit on the same tree. The hold repair therefore delays nearly every input by
       about the tree's insertion delay: it added 2,775 buffers to the 2,359 cells of
       ``lbg_adapt_store_arb``, 4,713 to the 12,344 of ``lbg_beam_switcher``, 1,321 to the 3,918 of
       ``lbg_regs`` and, up to its global route, 11,681 to the 9,955 of ``lbg_beam_store``, whose
       detailed route could not converge among them (its row), and in ``lbg_capture``, whose tree is
       several hundred picoseconds deep, it could not close (its row). The buffers cost area and
       setup slack on input paths: the worst setup path of ``lbg_adapt_regs`` (+321.2 ps at the slow
       corner) runs from its window request port through 30 hold buffers and 9 other cells, that of
       ``lbg_adapt_reader`` (+270.7 ps) carries 27 of them with about 860 ps, and that of
       ``lbg_solver_issue`` (+0.3 ps) about 150 ps of them. A layout of the block with its whole
       clock tree would not need them. Most buffer counts in ``doc/synthesis.rst`` are the totals
       that the repair reported, which did not match the buffers in the layout where both were
       counted (``doc/synthesis.rst`` gives the figures), so the counts of the units not recounted
       by name may be off.
   * - ``lbg_beam_store`` layout
     - missed target
     - ``make pnr-lbg_beam_store`` (9,955 cells and 3 slot RAM macros after synthesis) has no
       finished layout under the present constraints after two attempts, each run as the flow calls
       of ``make pnr-lbg_beam_store`` in two parts on the present RTL. In the first, at the flow's
       30 % utilization, the layout after global routing holds 11,681 instances that the hold repair
       named ``hold`` (9,893 after the clock tree, as the repair reported, and 1,788 after global
       routing, for which it reported 34), 4,891 of them in an area of 40 by 20 um at the lower die
       edge, right of the macros, where 157 pins of ``adapt_store_req`` lie: about 31 buffers on
       each of those inputs. The detailed route did not converge there: it left 941 violations after
       14 router passes (1 h 35 min, up to 13.0 GB with ``NUM_CORES=5``), mostly end-of-line
       keep-out and shorts on M2 to M5, when it was stopped (the router's report after its sixth
       pass places all of its 1,718 violations in that area). The second, at 20 % utilization
       (``CORE_UTILIZATION=20``), placed and buffered (9,010 hold buffers after the clock tree), but
       the hold repair after global routing could not place 12 of its buffers at the slot RAM's
       pins, and the flow stopped in detailed placement (DPL-0036). The store therefore stands as a
       miss with the first attempt's 941 violations. Its one routed layout, under the earlier
       constraints (commit bf012d3, 12,668 cells, ``doc/synthesis.rst``), checked no hold path from
       or to a port and missed hold at the fast corner by 4.7 ps at one flop-to-macro endpoint
       (``adapt_req_q[123]`` into a slot RAM's write data). Wider macro halos or a layout inside its
       parent with the real input timing are the next steps, not tried.
   * - netlist runs
     - partly run
     - ``make netlist-x`` passes on the netlist of ``make synth BUILD=small`` (2,060,714
       cells): with the lean cell models of ``dv/netlist/lean_cells.py`` Icarus compiled it in
       5.4 GB, and every control output was known from the end of reset through 68 clocks and
       an APB read. That netlist was synthesized from commit e694e5b. The netlist of commit
       71edc5a (2,060,666 cells, the present error low-pass and adaptation control but for its
       last two changes) passes ``make netlist-x`` too, in 3 minutes. ``make netlist-test``
       passes on the netlist of e694e5b, and has not been run on that of 71edc5a: ``tx_off_edges`` ran 13,892 clocks through the chain across its
       switches between TX off and two beams, and all 4,000 DAC beats and the chain counters
       equal the model's (1 h 25 min in Icarus, 5.4 GB). No adaptation iteration has been run on
       a netlist, because at that speed, about 3 clocks a second, one iteration of N = 1,024
       would take more than a day.
   * - hold before placement in the large build
     - weakness
     - ``make synth`` of the large build fails hold at the fast corner on 32 endpoints, by up to
       1.7 ps (-51.8 ps in all), before the clock tree is built: the write-data pins of the
       adaptation control's reference-figure RAM (a ``fakeram7_256x32`` in the large build
       only), each driven straight from a flop. The layout flow repairs hold after the clock
       tree, but the large build's control has not been laid out, so the repair is not shown.
   * - CPG area
     - weakness
     - A CPG of the large build synthesizes to about 17,100 cells, so the 64 CPGs hold 1.09 of the
       4.45 million cells of the large build (``make synth``).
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
     - The accumulator holds about 83,000 flops of sums, the quality monitor 64 multipliers, the
       two 16-tap Farrow filters 64 and the error low-pass 38 constant multipliers, because each
       runs at the throughput that the architecture gives it. ``lbg_obs_model`` with its
       low-pass synthesizes to about 102,600 generic cells, against 63,700 without it.
   * - adders beside a compare or another adder in one stage
     - weakness
     - A few stages of the front end keep more than one carry chain, against the rule of one
       adder level a stage: the high half of the correlator MAC's sum adds four operands
       (``lbg_align_mac``), the gain fit sums five and six 10-bit exponents into ``gain_q``
       (``lbg_align_gain``), the alignment sequencer adds the step to the position, compares
       the lag and adds into its request and beat counts in one clock (``lbg_align``), and the
       equalizer and error stage add and then saturate y, d and v in one clock
       (``lbg_obs_model``). They meet timing before placement (``make synth BUILD=small``,
       ``lbg_obs_model`` alone +109 ps), and ``lbg_align_mac`` passes its layout, but the others
       have no layout of their own yet.
   * - capture read port
     - weakness
     - ``capture_adapt_rd_ready`` is low for every firmware buffer read, also of the other
       slot, so firmware reads slow the engine a little more than they need to.
   * - cleanup after a killed job
     - weakness
     - A job killed outside its compile holds back the cleanup's Free of its iteration and
       Rollback of its own trial for one clock more than it needs to: ``job_live`` in
       ``lbg_adapt_ctrl`` follows the registered kill, so those ops are decided in Y+1, although
       the job already sends nothing from Y. The specification gives Y+1, and the
       ``loop_cleanup_`` cases check it, so removing the clock changes both.
   * - adaptation control size
     - weakness
     - ``lbg_adapt_ctrl`` keeps one table op in flight for all chains, and the engine stays busy
       through the solve and the compile, so no other capture is measured then. A MapTrial or
       compile write that the store refuses is handled by a Free and counted in
       ``REFUSED_COUNT``. By reasoning it cannot happen: the TARGET slot is moved back only by
       the control's own Free, the store sets a beam on trial only on the control's MapTrial,
       and REMAP and FORCE are refused while the job runs. This is not proven, so the path
       stays. A job taken in the clock in which the loop was enabled reached it once, because
       its kill was missed, until the job took its loop flag from the take clock
       (``loop_on_take``). Two top-level cases of the small build make the store refuse an op by a force in
       the testbench. ``loop_maptrial_refused`` refuses one MapTrial, and
       ``loop_compile_refused`` the compile write of entry 40, so the compile ends with an
       error. Both check against the reference model the Free, the TARGET slot
       FREE with what the compile wrote (entries 0 to 39 and the old words above in the
       second case), the beam IDLE on its old set, ``LOOP_STATUS``, ``REFUSED_COUNT``, no
       interrupt bit and that nothing is committed, and then that the next iteration goes on
       trial. Both pass, and ``make coverage`` now hits the control's branch for a compile that
       ends with an error. ``loop_compile_refused_saturation`` refuses entry 28 of a compile
       that has written saturated entries, which the control must not count. The ``loop_kill_``
       cases of the small build place a kill by a timed write on the clock in which a job's
       Reserve (of an opening capture or after an acceptance), MapTrial or drop Free would be
       handed over to the store port, and in and one clock before the decision clock of an
       accepted and of a rolled-back trial, or hold a Reserve, a MapTrial or a timer's Free at the store-port
       arbiter after its hand-over while the kill comes. Each checks the slot states, beams,
       counters, ``LOOP_STATUS``, the table ops that reach the store and the next iteration
       against the model. The timed writes rely on the clock counts of the specification, which
       the testbench checks where the case depends on them (the take after a release, the
       Accept's answer, the compile's length). A drop's Free that escaped the kill would
       leave the same single Free and FREE spare as one the cleanup sends, so
       ``loop_kill_drop_abort`` tells them apart by the clock at which the Free reaches the
       store, at least one clock later for the cleanup's, and the decision cases time their
       Rollback the same way. In ``loop_kill_timeout_held`` the timer's held Free and a Free of
       the cleanup would both reach the store when the hold ends, so that case checks only that
       exactly one Free arrives.
       The cover points ``kill_drop_*`` and ``kill_decide_*`` of ``lbg_cover_ctrl``, which are
       not in the test plan, show in the coverage report whether a run reaches them, and
       ``make coverage`` was not run on these cases.
   * - sampled values in generate loops
     - weakness
     - Verilator 5.052 gets the previous value of a net declared inside a generate loop of
       several instances wrong when the net is used in ``$past``, ``$rose``, ``$fell`` or the
       antecedent of ``|=>``, so such an assertion can fail on a correct design or never fire
       in the large build.
       The same functions on a module-level signal indexed by the loop variable work. The
       chain-disable latch assertions of ``lbg_adapt_ctrl_chk`` therefore keep the previous
       clock in flops. A scripted search of the other checkers found the pattern only in
       ``a_tx_interval`` of ``lbg_top_chk``, which is built only in the small build with its
       one chain. No lint rule catches it, so a new checker can bring it back.
   * - edge lags
     - weakness
     - A capture whose integer lag lies on lag 0 or 63 of the search is rejected, so a true
       loop delay within about half a sample of either end of the search is rejected too.
       Firmware keeps the loop delay between about 0.5 and 62.5 samples of the search with
       ``CAP_DELAY``. A capture whose correlations are all zero ends on lag 0 and so carries the
       edge flag together with the no-peak flag.
   * - distortion-free residual
     - weakness
     - The error low-pass filters the raw error ``ml - x``, so its ripple no longer reaches e,
       where it used to limit a distortion-free observation to about -50 dB of the signal. Such
       an observation now leaves in e the rounding, about -78 dB of the signal, and the Farrow
       filter's error at the capture's phase scaled by w. At a half-sample delay with w = 0.75
       at 23 degrees and N = 1,024 (case ``loop_distortion_free``) the engine measures an NMSE
       of -71.2 dB in both builds. The loop fits that residual into its taps: the update of an
       identity set from that capture reaches 9 LSB in the small build and 10 LSB in the large
       one, against a unit gain of 16,384 and within the error stage section's bound (15.8 and
       17.0 LSB at most). ``make test`` measures it in ``top_small_loop_distortion_free`` and
       ``top_large_loop_distortion_free``, and ``model_selftest``
       (``ctrl_distortion_free_plant_gives_no_update``, 12.25 samples, w = 1) checks the same
       bound at -71.3 dB and 11 LSB.
   * - trial decision boundaries
     - weakness
     - The sum of four measured trial captures cannot be chosen, so ``loop_margin_four`` puts
       the accepted set's NMSE sum exactly at -4 times the margin only in the large build, and 3
       LSB under it in the small build. The ACP side of the decision meets its boundary only in
       the model tests (``ctrl_trial_decision_needs_the_improvement``), since the loop cases
       allow a wide tolerance or come out well inside it.
   * - compiled LUT saturation
     - weakness
     - Without the held compile, up to 37 LUT components a compile saturated in the model's
       closed loop (both builds, two beams, six iterations, seed 1), all in entries 43 to 63 of
       branches 0 and 6, at least 11 entries above ``k_max + 1`` (``k_max`` was 30 or 31 on
       every compile). So ``LOOP_SATURATION`` was set on nearly every compile and said little.
       With ``k_max`` passed to the compile, the same runs saturated no component of any entry
       on any of their 24 compiles, and ``make closed-loop-model`` reported none either. At or
       below ``k_max + 1`` the largest component was 20,219 (branch 0) and at most 3,333 in the
       other branches, so the Q2.14 format has range where the signal is. With the held
       compile the design's loop of the small build (``make closed-loop``) counted no
       saturated compile in its 12 compiles.
   * - counter saturation
     - weakness
     - The register bank's 32-bit counters are driven to ``0xFFFFFFFF`` in ``unit_regs``, but no
       test saturates the capture engine's 32-bit counters or the adaptation control's 16-bit
       counters. They would need 2^32 capture events or 65,535 loop events, far more than a test
       can run, and the capture engine's unit testbench and the top-level testbench have no way
       to preset a counter.
   * - refused writes to read-only registers
     - weakness
     - The top-level cases write a sample of the read-only registers and expect an error, not
       every one. None writes ``CAP_SLOT_STATUS``, ``CAP_SLOT_RECORD``, ``CAP_SLOT_TRIGGER_LO``,
       ``CAP_SLOT_TRIGGER_HI``, ``CAP_DECLINE_COUNT``, the ``CAP_REJECT_COUNT`` words other
       than the DAC miss, the status and counters of chains 1 to 3, or the ``MAP``,
       ``SLOT_STATE`` and ``TRIAL`` words above index 0. The capture engine, the register bank
       and the adaptation engine refuse a write by default and list the writable registers.
       The beam store refuses a write to each of its three read-only groups in one line for
       every word of the group, and ``regs_beam_window`` writes word 0 of each. The adaptation
       control refuses each of its read-only groups on a line of its own, and
       ``regs_adapt_readonly`` writes every one of them.
   * - REMAP rule of the reference model
     - weakness
     - ``Control.remap`` of ``dv/model/lbg_model/adapt_ctrl.py`` judges a REMAP against the beam
       state alone. The beam store section also refuses a REMAP of a beam whose capture a job
       holds, which the model cannot see because it runs a job in one step. Every case asks it
       between jobs only, and ``loop_busy_held_reserve`` writes the refusal inside a job from
       the beam store section.
   * - solver regularization margin
     - weakness
     - At a regularization of 1e-8 of the order-1 diagonal the binary32 solve fails a pivot in
       column 20 on the first iteration of the model's loop, so the 1e-6 used there has about
       two decades of margin.
   * - FORCE beside a timer's Rollback
     - weakness
     - ``loop_force_timer_m1`` to ``_p2`` place a FORCE by its APB setup cycle S and check with
       ``winat`` that its window request reached the beam store in S+1 and that its access
       completed in S+4, against the same compiler done pulse as the MapTrial's and the timer
       Rollback's answers. The execution in S+2 itself is not seen at any port. It follows from
       the register section, which puts the store's answer in S+3, and from the outcome, which
       changes between x+1 and x+2.
   * - FORCE beside the take of a trial capture
     - weakness
     - ``loop_force_take`` and its variants check the FORCE's arrival in S+1 and completion in
       S+4 in the same way, beside the clocks of the quality monitor's done pulse and of the
       take, so here too the execution clock is inferred and not observed.
       ``loop_force_take_p1`` follows its FORCE after a timed write of ``LOOP_MARGIN``, because
       a refused FORCE cannot be a timed write.
   * - CFR threshold commit against the transmit stream
     - weakness
     - The testbench has no timed write against the transmit input, and ``waitin`` sees an
       accepted beat either on the falling edge after it or one edge later. So
       ``cfr_threshold_commit`` checks with a ``SAMPLE_LO`` read just before its ``COMMIT``
       that the read found sample 1912 or 1913 at the actuator input, and accepts a first new
       stage 0 sample of 1996 or 1997. Any first new sample from 1995 to 1998 gives the same DAC
       beats, so the case catches a rule only when it puts that sample outside this range. Probe
       peaks one sample outside the pair would lie three samples apart and merge.
   * - FORCE beside a cleanup Rollback
     - weakness
     - ``loop_force_cleanup_m1`` to ``_p2`` abort with no job in flight, an iteration open and a
       beam on trial, so the cleanup's Free is answered in Q+6 and its Rollback decided in
       x = Q+7, and place a FORCE of the trial beam in x-1, x, x+1 and x+2, each checked with
       ``winat``. The FORCEs of x-1, x and x+2 are refused, the one of x+1 is accepted and the
       Rollback is then refused, as the collision row says. A FORCE in x-2 would need its setup
       in the clock after the abort completes, which the testbench's APB driver always leaves
       idle, so that point is not run (the flag rule makes it a refusal too). Not placed at
       all: a FORCE beside a cleanup whose Rollback is its first op, decided in Y, because APB
       has one access in flight and a FORCE then executes 6 clocks or more after the abort
       reaches the engine, so Y-1 to Y+1 cannot be reached. A FORCE beside the second of two
       Rollbacks has no case either. The cleanup of a chain disable cannot meet a FORCE of its
       own chain, because ``lbg_top`` holds the chain's window requests back until that
       cleanup has ended.
