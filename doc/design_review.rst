Design review
=============

The plan of the block was reviewed before design work, a second review of the changed plan
added DR-13 to DR-18, a review of the per-port trial decision and the compile range added
DR-19 to DR-23, and a review of the longer Farrow filter and the solver's vector registers
added DR-24 to DR-27, and a review of the error low-pass placement added DR-28 to DR-30. Each
finding below is a failing case worked through the plan, with the
change made to the plan and the test or run that covers it. Where a part of the check has not
been run, the row says so.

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
     - The equalizer is placed before the gain fit. The weight of the first fix multiplied
       ``o/g - x``, which is replaced by the fix of DR-13.
     - the model-level DR-13 tests in ``model_selftest``, its clean-capture test (a delayed,
       scaled observation without distortion measures below -44 dB) and its loop test of a
       distortion-free plant, and the reference model's closed loop (``make closed-loop-model``)
       with weights from 0.81 to 1.57, which reaches the NMSE target, as does the design's own
       loop on the testbench plant (``make closed-loop``, calibrated weights from 0.76 to 1.49,
       every adapted beam of both builds at -41.4 dB or better).
   * - DR-2
     - A trial was judged against the last accepted quality, which does not exist for a beam's first
       set and does not follow drift. After a 1.5 dB drive increase every trial rolled back.
     - high
     - Every used capture of the accepted set stores its quality as the beam's reference, and a trial
       is judged against its predecessor's latest figure.
     - top-level cases ``loop_iteration`` of both builds (the first capture of a beam is its
       baseline, then a gain and drive drift of 1.5 dB between iterations followed by an
       acceptance), ``loop_rollback``, and ``make closed-loop``, whose large-build run accepted 16 and rolled
       back 8 of its 24 trials, at least one on each of its four adapted beams, while the small
       build's run accepted all 12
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
     - top-level cases ``loop_spares`` of both builds (both spares held by trials, a third
       beam's capture declined at once and counted with no results)
   * - DR-5
     - Processing 8,192 samples at lag 63 read about 70 observation and 7 reference addresses
       outside the buffers, and the NMSE stalled near -19.5 dB.
     - high
     - At most 8,064 samples are processed, from 32 samples into the reference buffer (8
       before the error low-pass of DR-24), and the specification states the windows.
     - top-level cases ``adapt_lag62`` of both builds (lag 62 with the fraction near its top
       at N = 8,064, the largest lag that is processed since DR-25, every result register
       against the model), ``unit_align``, which checks every read against the buffer bounds,
       and the bound checker of the capture reader (``lbg_adapt_reader_chk``), which checks
       every pass request of every test against the buffers
   * - DR-6
     - Abort left the predecessors of trial beams HELD, so no spare came back and untested sets stayed
       on air.
     - high
     - Abort rolls back every trial and frees TARGET, reserved and capture slots.
     - top-level cases ``loop_spares`` of both builds (abort with two trials, then a full
       iteration on the same chain read back bit for bit) and ``loop_compile_abort_reset``
       (abort and reset during a compile)
   * - DR-7
     - A firmware remap between the captures of an open iteration, or during a trial, mixed data of
       two sets, and a later rollback freed a slot that another beam now used.
     - high
     - A remap is accepted only for an IDLE beam outside the open iteration and is refused with
       ``pslverr`` otherwise.
     - ``unit_beam`` (remap and force in every slot state), the top-level case
       ``regs_beam_window``, and ``loop_remap_timeouts`` of both builds (REMAP of the beam of
       the open iteration and of a beam on trial refused with ``pslverr``) and
       ``loop_busy_refusals`` (REMAP of a SOLVING beam and FORCE during a job refused)
   * - DR-8
     - An open iteration whose beam was no longer scheduled declined every other capture, and an
       unevaluated trial held its spare for good.
     - high
     - Iteration and trial timeouts drop or roll back and flag. Disabling a chain ends its work.
     - top-level cases ``loop_remap_timeouts`` of both builds (a beam dropped from the schedule
       in an open iteration and on trial, freed by the iteration and trial timeouts with their
       flags)
   * - DR-9
     - Disabling a chain made every slot writable while the compiler still filled its TARGET, and a
       reused slot id passed the staleness check.
     - high
     - Disable aborts the chain's work before its slots become writable, and captures carry the
       beam's mapping generation.
     - ``unit_beam`` checks the generation on every table change, ``unit_capture`` checks that
       the capture record carries it, and the top-level cases ``loop_disable_compile`` (chain
       disabled during a compile, the window write waits until the TARGET slot is freed) and
       ``loop_stale`` (remap and restore while a capture fills, stale capture discarded) of both
       builds
   * - DR-10
     - A refinement residual against the unregularized matrix, or with the diagonal rounded to
       binary32, stalled between -9 and -59 dB instead of reaching -70 dB.
     - high
     - The residual is computed in double binary32 against the regularized matrix, with the
       regularization added to the high and low diagonal parts by an exact two-sum.
     - ``unit_solver`` and ``unit_solver_seed2`` (bit for bit against the softfloatpy model of
       the stated operation order), ``solver_accuracy`` in ``make test`` and ``make
       solver-accuracy`` (worst error per regularized condition from 1 to 1e6 against SciPy)
   * - DR-11
     - A textbook cubic Lagrange Farrow filter has -26.9 dB error at the band edge at half-sample
       delay, which costs about -36 dB of NMSE, most of the -35 dB budget.
     - medium
     - The Farrow coefficients are a least-squares design, and the NMSE budget has a line for
       it. The first design had four taps fitted to the occupied band (about -47 dB worst case),
       which hid the adjacent-channel distortion from the loop, so the filter now has 16 taps
       fitted up to 0.40 of the DPD rate (-69 dB band-averaged and -44.5 dB up to 0.30 at the
       worst delay).
     - ``farrow_coeffs`` (error of every delay over the band and up to 0.30), the model tests
       ``farrow_*`` (identity at f = 0, the one-sample shift at f = 64, the package's table
       against the section's formula), ``unit_align`` (fractions 0, 1/64, 1/2 and 63/64) and
       the top-level cases ``adapt_half_sample`` of both builds. The closed loops of the
       reference model (``make closed-loop-model``) and of the design (``make closed-loop``) at
       a half-sample loop delay bear on the ACLR target (see the known issues).
   * - DR-12
     - The slope of two 16-bit LUT entries needs 17 bits and did not fit the 64-bit working-LUT word,
       so large steps saturated or wrapped.
     - medium
     - The slope is stored halved with rounding, and the reference model does the same.
     - ``unit_gmp`` and the top-level ``gmp_random`` cases of both builds, with random LUT contents
       that include full-scale steps, and ``unit_compiler``, which checks the halved slopes of
       every compiled slot with full-scale steps
   * - DR-13
     - With port signal ``u - 0.12u|u|^2``, main lobe ``u - 0.09u|u|^2`` and w = 0.75, an error
       ``w(o/g - x)`` is zero only at the DPD that linearizes the port. The loop settled there with
       a true main-lobe residual of about -27 dB while the monitor reported almost no error.
     - high
     - The gain is fitted against the actuator output u, and ``e = u + w*(o/g - u) - x``, so w
       scales only the PA distortion. The capture's transmit buffer holds x and u.
     - model-level DR-13 tests in ``model_selftest`` (in float and bit for bit, the error is
       near zero at the main-lobe DPD and about -27.4 dB at unit power at the port DPD), the
       top-level ``adapt_eq_weight`` cases (weight 0.75 at 23 degrees against the model), and
       the capture cases, which check x, u and o of every buffer. The reference model's closed
       loop (``make closed-loop-model``) on a plant with weights from 0.81 to 1.57 reaches the
       NMSE target, and so does the design's own loop on the testbench plant
       (``make closed-loop``), whose calibrated weights run from 0.76 to 1.49.
   * - DR-14
     - A 40-clock DAC stall leaves 40 more beats in the output FIFO, so every later observation
       arrives 80 samples late, past the 64-lag search, and no rejection fires.
     - high
     - The observation window opens CAP_DELAY clocks after the trigger beat's DAC handshake, and
       a capture in which ``m_axis_dac`` misses a beat is rejected with code 7.
     - ``unit_capture``, and the top-level cases ``capture_dac_outside`` (stalls before the
       trigger, aligned as the model says), ``capture_dac_stall`` and ``capture_dac_miss``
       (rejected with code 7 and counted) of both builds
   * - DR-15
     - A spare reserved when an iteration opened stayed FREE until the solve ended, so firmware
       could map another beam to it and the compiler then wrote a mapped slot.
     - high
     - Reserve moves the spare from FREE to TARGET in the same clock, and it stays TARGET until
       MapTrial or Free. A REMAP or window write to a TARGET slot is refused.
     - ``unit_beam`` (Reserve, refused REMAP and window write, Free, accepted REMAP) and the
       top-level cases ``loop_remap_timeouts`` of both builds (REMAP to the TARGET spare of the
       open iteration refused)
   * - DR-16
     - A trial timer expired while the trial's own capture was judged, rolled the beam back, and
       the job then accepted the set and freed the predecessor that was mapped again.
     - high
     - The trial timer stops while a capture of that trial is in a job, and the iteration timer
       while a job of that iteration runs.
     - top-level cases ``loop_trial_timer`` of both builds (the trial timeout falls inside the
       evaluating job, and the set is accepted with no timeout)
   * - DR-17
     - A capture of beam B queued while beam A was on trial was accumulated into the iteration
       that A's accepted capture opened.
     - high
     - At dequeue, while an iteration is open, a capture of another chain or beam is discarded
       and counted before any state changes.
     - top-level cases ``loop_queued`` of both builds (B's capture discarded and counted after
       A's acceptance opens the next iteration, A's next set read back bit for bit)
   * - DR-18
     - A command queued before a chain disable waited after enable for its old sample, about 3 s
       away, and a preload made before the disable put old coefficients on air.
     - medium
     - Disable clears the command queue, any pending switch and both preloaded halves, and
       ``s_axis_beam_tready`` stays low until enable.
     - ``unit_beam`` (commands queued and a preload done, then disable and enable) and the
       top-level cases ``disable_queued`` of both builds
   * - DR-19
     - With two trial captures the first was counted and its job ended, but the trial timer
       resumed only after a rejected capture and so stayed stopped. When the beam left the
       schedule its predecessor stayed HELD, a second such beam took the last spare, and the
       chain stopped adapting without a flag.
     - high
     - The trial timer resumes whenever the job of a trial capture ends without a decision.
     - top-level cases ``loop_trial_counted_timeout`` of both builds (one of two trial captures
       counted, the beam dropped from the schedule, the trial timeout rolls it back and the
       spare serves another beam)
   * - DR-20
     - References carried the beam's generation, but a trial runs under the generation that
       MapTrial advanced, so no reference ever matched and every trial timed out.
     - high
     - The generation tags are gone. A beam's reference valid bits are cleared when its
       iteration opens and set by the captures that iteration uses.
     - top-level cases ``loop_trial_port`` (an iteration on ports 0 and 2, the trial on port 2
       accepted) and ``loop_iteration`` of both builds
   * - DR-21
     - A margin meant as a required improvement of 0.5 dB, with two trial captures 0.4 and
       0.5 dB worse, gave a sum of +0.9 dB that passed a test of at most the count times the
       margin, so a worse set was committed.
     - high
     - A set is accepted when the NMSE sum is at most minus the count times the margin (which
       must not be negative) and the ACP sum at most the count times the tolerance, all in the
       log domain.
     - top-level cases ``loop_margin_one`` and ``loop_margin_four`` of both builds (a worse
       set with the sum at or under K times the margin rolls back, a better set with the sum at
       minus K times the margin is accepted), ``loop_trial_regs`` (a margin with bit 15 set is
       refused) and the model tests ``ctrl_trial_decision_*``
   * - DR-22
     - After firmware reloaded a MAPPED slot with the chain disabled, after a drift with the
       loop off, or from random RAM contents at power-up, a reference whose tag matched had
       measured other coefficients, and a worse set was accepted against it.
     - high
     - The valid bits are reset flops, cleared at iteration open, reset, abort and chain
       disable, so a trial is judged only against figures of its own iteration on its own port.
     - top-level cases ``loop_reload_noref`` of both builds (a slot reloaded while the chain is
       disabled, an iteration on port 1, the trial capture on port 2 discarded and counted,
       the one on port 1 judged), ``loop_port_figures``, and every top-level case run from
       random initial state
   * - DR-23
     - Trial figures stored as the port's reference left the second capture of a 2-capture
       trial on one port without a reference, and a count left over from a timed-out trial let
       a later bad set reach its count with a stale good sum.
     - high
     - Each of the two trials of a chain has its own count and sums, cleared when the beam
       enters TRIAL and whenever the trial ends, and trial figures never become references.
     - top-level cases ``loop_trial_one_port`` of both builds (a 2-capture trial on one port
       accepted, then a timeout after one capture and a worse set rolled back on its own two
       captures)
   * - DR-24
     - At a half-sample delay every FIR falls to zero at 0.5 of the DPD rate (the 16-tap cubic
       design is 3 dB down at 0.45 and 10 dB at 0.48). With w other than 1,
       ``ml = (1 - w) u + w o/g`` mixes an unfiltered and a filtered term near the Nyquist
       frequency, and on a memory-polynomial model the loop ended 0.7 to 4 dB of ACLR worse
       than with an ideal delay (w = 0.75, 0.6 at 17 degrees, 1.2 at -23 degrees).
     - high
     - ml passes a fixed zero-phase low-pass of 37 taps (within 0.05 dB up to 0.40 of the DPD
       rate, at least 30 dB down from 0.46) before e and the quality monitor, with x and u
       delayed to match, and the apply pass delivers the 18 samples either side that it needs.
       The closed-loop figure is taken against the ideal-delay loop with the same low-pass.
       DR-28 later moved the filter onto the raw error ``ml - x``.
     - the model tests ``error_lowpass_hand_cases`` and ``error_lowpass_response_and_tones``
       (the formula on an impulse, a constant, a ramp and full scale, the response of the
       package's coefficients, tones at 0.05, 0.25, 0.39 and 0.47 of the DPD rate),
       ``error_lowpass_coeffs`` (the committed table), ``unit_obs_model`` and
       ``unit_obs_model_seed2`` (the error stage against its formulas, tones through the
       low-pass), the top-level case
       ``adapt_lowpass_tones`` of the small build (a tone at 0.35 of the DPD rate reaches e
       whole and one at 0.47 is more than 30 dB down, every result register against the
       model), every ``adapt_`` and ``loop_`` case of both builds, which the low-pass takes
       part in bit for bit, and the reference model's closed loop at a half-sample delay with w
       of 0.75 and of 1.2 at -23 degrees against the ideal-delay loop (``make
       closed-loop-model``)
   * - DR-25
     - A loop delay just outside the search (63.5 samples, or under 0) puts the correlation
       peak on lag 63 or 0, the refinement stops at the end of its grid, and the capture is
       processed up to half a sample off (about -9 dB of in-band error) with nothing rejecting
       it, so the solve uses it.
     - medium
     - A capture whose search peak lies on the first or the last lag is flagged
       (``RES_STATUS.EDGE``), has no apply pass, and is rejected and counted
       (``EDGE_LAG_COUNT``) before anything of it reaches the accumulator, so the open iteration
       keeps what it holds and a trial capture is not judged.
     - top-level cases ``loop_edge_lags`` of both builds (loop delays of -0.4 and 63.5 samples
       rejected and counted, the iteration they left open completed by captures at lags 62 and
       20 into a set that matches the model bit for bit, a trial capture at lag 0 not judged),
       ``adapt_lag62`` and ``adapt_low_power`` (a silent capture carries the edge flag) of both
       builds, and the model tests ``alignment_finds_known_delays``, ``edge_capture_results``
       and ``ctrl_edge_rejection``
   * - DR-26
     - The accumulator holds 82,560 flops of sums, five times the vector registers that moved
       to RAM.
     - medium
     - No change. Each MAC's bank (about 27 entries of 96 bits) is under the 4,096-bit rule and
       is read and written by its own MAC every 27 clocks, and one wide RAM would need
       alternating single-port banks or 48 register-file macros for no gain in the fake
       macros' area. The unit is laid out through its leaves.
     - none in simulation; the layout of the accumulator's leaves (``make pnr``)
   * - DR-27
     - Had the vector-register wrapper packed two lanes in a 64-bit word, a lane written in a
       clock and its neighbour read in the same clock would meet on one word, which the
       scoreboard, tracking lanes, allows, and the macro's answer is then undefined.
     - low
     - One lane a word, since the macros have no write mask, and the wrapper
       (``lbg_ram_2r1w``) states its read-during-write behaviour.
     - ``unit_solver`` and ``unit_solver_seed2``, whose solves read results in the first clock
       the scoreboard allows through both read ports and as destinations, bit for bit against
       the model, and the wrapper's assertions ``read_a_meets_write`` and
       ``read_b_meets_write`` (``lbg_ram_2r1w_chk``) in every test that runs the solver
   * - DR-28
     - On a distortion-free plant with the actuator at identity, ``e = LP(ml) - x`` is the
       low-pass ripple on x, about -50 dB of the signal in the small build, so the loop moves
       the memory taps away from identity, and the distortion-free model test needed an
       allowance of 96 LSB of update.
     - medium
     - The low-pass filters the raw error, ``e = LP(ml - x)``, with x delayed to the filter
       centre, and the quality monitor's main-lobe signal is ``x + e`` of the same sample. A
       distortion-free observation then leaves only rounding and the alignment's residual in
       e, and the update is bounded by those figures.
     - the model test ``ctrl_distortion_free_plant_gives_no_update`` (every compiled component
       within the bound of the error stage section, which the old placement breaks), the
       top-level cases ``loop_distortion_free`` of both builds (identity set, an exact copy of u
       at 12.5 samples with w of 0.75 at 23 degrees, one iteration on trial, the compiled slot
       bit for bit against the model and within the bound), ``unit_obs_model`` and
       ``unit_obs_model_seed2``, the reference model's loop against the ideal-delay loop
       (``make closed-loop-model``) and ``make closed-loop``
   * - DR-29
     - The monitor's adjacent-channel power was still taken on ml. At a half-sample delay with
       w of 1.2 at -23 degrees, a trial set that cancels the distortion near 0.5 of the DPD rate
       leaves ml about 0.58 of the distortion there (0.19 with w of 0.75), while the reference
       capture shows about none, so the figure rises where the set improved and can roll back a
       good set.
     - medium
     - Adjacent-channel power is taken on ``x + e``.
     - every ``adapt_`` and ``loop_`` case of both builds (the result registers bit for bit
       against the model, which takes the power on ``x + e``), and the reference model's loop
       at a half-sample delay with w of 0.75 and of 1.2 at -23 degrees (``make
       closed-loop-model``)
   * - DR-30
     - The plan allowed a low-pass of about 31 taps in the buffers, but a filter flat within
       0.05 dB to 0.40 of the DPD rate and 30 dB down from 0.46 needs 33 to 39 taps. The
       observation side needs N + 63 + 20 + (T - 1) samples of the 8,192 held, so T can reach
       45 at N = 8,064.
     - low
     - The limit is stated as 45 taps, and the 37-tap filter lies within it.
     - the bound checker of the capture reader (``lbg_adapt_reader_chk``) in every top-level
       case, and ``adapt_lag62`` of both builds (lag 62, the largest that is processed since
       DR-25, at N = 8,064)
