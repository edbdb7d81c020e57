# Lubango-DPD

Lubango-DPD is a beam-oriented digital predistortion and crest-factor-reduction block for
hybrid-beamforming mmWave radios, written in SystemVerilog for a single 491.52 MHz clock on
ASAP7. Each transmit chain interpolates its carrier by two, clips it with two stages of
peak-cancellation CFR and predistorts it with a LUT-based GMP actuator whose coefficients switch
with the beam schedule on the exact scheduled sample. A shared capture engine records a chain's
actuator input and output beside a coupler observation. The adaptation engine aligns every
capture, maps it onto the main lobe and measures its quality, and with the loop enabled it
accumulates the normal equations, solves them on a binary32 FMA, compiles a new coefficient set
into a spare slot and puts it on trial against its predecessor. The top-level adaptation cases
check the engine's results and compiled sets against the reference model bit for bit. The
testbench closes the loop on its own model of the 64-element subarray, the far-field combiner
and the coupler network, calibrated through APB as firmware would. There both builds' loops meet
the NMSE and ACLR targets on every adapted beam, the small build's untapered beam by 0.2 dB of
ACLR and the large build's untapered beam on chain 2 by 0.3 dB (see
[known issues](doc/known_issues.rst)).

```
                 +----------------------------- lbg_chain x NumChains ------------------------------+
 s_axis_tx  ---->| credit | half-band | CFR     | CFR     | GMP actuator | blank | output  |-------> m_axis_dac
 (32 bit)        |  gate  |  x2       | stage 0 | stage 1 | 8 branches   |       | FIFO    |         (32 bit x lanes)
                 +--------+-----------+---------+---------+-----^--------+-------+---------+
 s_axis_beam --->| beam switcher: 8-deep queue, preload, per-lane select | beam store: slots, table |
                 +--------------------------------------------+----------------------------------+
                                                              | tap and command records
 s_axis_obs ------------------------------------------> lbg_capture: 2 slots x (8,192 x,u + 8,192 obs)
                                                              | completion queue, read port
                                                              v
                 lbg_adapt: reader + equalizer -> lbg_align (64 lags, Farrow) -> lbg_obs_model -> lbg_quality
                            -> lbg_neq_accum -> lbg_solver on lbg_fp32_fma -> lbg_lut_compiler -> beam stores
                            lbg_adapt_ctrl: iterations, spares, trials, rollback, timeouts
 APB4 <-----> lbg_regs: shadows and commit, status, counters, irq, window bus to every unit
```

## Builds

One source gives both builds. The small build is selected by the `LBG_SMALL` define in its file
list.

| | large (`rtl/lbg_large.f`) | small (`rtl/lbg_small.f`) |
| --- | --- | --- |
| chains | 4 | 1 |
| carrier, input rate | 400 MHz, 491.52 Msps | 200 MHz, 245.76 Msps |
| DPD rate, samples per clock | 983.04 Msps, 2 | 491.52 Msps, 1 |
| beams, coefficient slots per chain | 16, 18 | 8, 10 |
| `m_axis_dac` and `s_axis_obs` tdata | 64 bits | 32 bits |

## Features

- AXI4-Stream transmit input with credit admission, so a stalled DAC never stalls the datapath
  inside and never loses or repeats a sample.
- Polyphase half-band interpolator, 20 odd-phase taps of 18 bits from a generated table.
- Two CFR stages, each with 8 cancellation-pulse generators, peak detection on the samples and the
  midpoints between them, a programmable 127-tap complex pulse and a per-stage threshold.
- GMP actuator with 8 branches (4 main taps, 2 lagging and 2 leading cross terms), each a
  64-entry complex LUT with linear interpolation, saturating output.
- Beam coefficient store with an indirection table and slot states, ping-pong working LUTs
  preloaded in 70 clocks, switches resolved per lane, TX-off blanking, late and invalid command
  flags, and an adaptation port for the engine's reservations, compile writes, commits,
  rollbacks and releases.
- Capture engine with two slots of paired 8,192-sample buffers holding the actuator input x and
  output u beside the observation, triggers aligned to the beam schedule, the observation window
  timed from the DAC handshake, and rejection on a beam switch, TX off, a missing beat, a DAC
  miss, a port change, ADC over-range or a watchdog.
- Adaptation front end that measures every completed capture: cross-correlation over 64 lags on
  16 complex MACs, refinement to 1/64 sample on a 16-tap least-squares cubic Farrow filter
  designed up to 0.40 of the DPD rate, a least-squares complex gain, a per-port 5-tap equalizer
  and per-beam, per-port main-lobe weight (`ml = u + w(o/g - u)`), a fixed 37-tap zero-phase
  low-pass on the raw error (`e = LP(ml - x)`), and NMSE, adjacent-channel power and reference
  energy as base-2 logarithms, in 27,288 to 27,294 clocks for 8,064 samples. A capture whose
  correlation peak lies on the first or last lag of the search ends at once with its own reason
  and counter, before anything of it reaches the accumulator. Results stay readable per capture
  slot.
- Adaptation back end: the normal-equation accumulator (40 basis functions, 861 complex
  products a sample on 32 MACs at 27 clocks a sample, 48-bit saturating sums), a pipelined
  binary32 FMA (13 clocks, bit exact to SoftFloat), an LDL^H solver with two double-binary32
  refinement steps on that FMA (175,785 clocks, 96% FMA use, its vector registers in
  register-file RAM) and the LUT compiler (about 5,100 clocks a slot), which holds the update
  constant above the highest LUT index the captures reached. A solve with a coefficient that is
  not finite ends like a pivot failure.
- Adaptation control, off after reset: 1 to 4 captures per iteration of one beam, a spare
  reserved as TARGET when an iteration opens, references per beam and coupler port from the
  iteration's own captures, a trial judged over 1 to 4 captures, each against the reference of
  its port, with summed differences against a programmable NMSE margin and adjacent-channel
  tolerance, rollback, iteration and trial timeouts that stop while a job holds their beam,
  abort, chain disable, firmware force and remap rules, counters (edge-lag rejections and
  refused store ops among them) and sticky interrupts.
- APB4 register bank with shadow registers and a per-chain atomic commit, sticky interrupts, and
  memory windows for the slots, the CFR pulse and the capture buffers. The C header is
  `sw/include/lbg_regs.h`.

## Measured results

| Figure | Target | Large | Small | Measured by |
| --- | --- | --- | --- | --- |
| interpolator passband ripple, quantized table | within ±0.01 dB | 0.0013 dB | 0.0013 dB | `make test` (`hb_coeffs`, `metrics_model`) |
| interpolator image rejection, quantized table | 70 dB or more | 76.8 dB | 76.8 dB | `make test` (`hb_coeffs`, `metrics_model`) |
| interpolator ripple and rejection, tones at the top level | as above | 0.0013 dB, 76.9 dB | 0.0013 dB, 76.9 dB | `make test` (`metrics_large`, `metrics_small`) |
| CFR PAPR at 1e-4 CCDF, from unclipped OFDM (about 9.4 dB) | 8.0 dB | 7.73 dB | 7.73 dB | `make test` (`metrics_large`, `metrics_small`) |
| CFR EVM, demodulated against the unclipped signal | 3% or less | 1.99% | 2.08% | `make test` (`metrics_large`, `metrics_small`) |
| fixed-point actuator error against float64 GMP, -32 to -12 dBFS rms | -60 dB or less | -67.2 dB | -67.2 dB | `make test` (`metrics_model`); the top-level cases check the design against the fixed-point model bit for bit |
| line and branch coverage of `rtl/`, unit tests of both builds and top-level cases of the small build | 90% or more | in the unit tests only | 96.8% lines, 98.5% branches | `make coverage` |
| line and branch coverage of `rtl/`, every test of both builds, the large build's top-level cases included | 90% or more | 96.7% lines, 98.4% branches, merged with the small build | the same run | `make coverage-large`, run once |
| cover points of the test plan, hit at least once | every point | 66 of 66 | 66 of 66 | `make coverage`, `make coverage-large` |
| solver coefficients against SciPy, worst over 10 matrices per regularized condition up to 1e6 | -70 dB or less | -116.3 dB at 1e6, -150.1 dB or better up to 1e5 | the same unit | `make solver-accuracy` (`make test` runs 3 matrices per condition as `solver_accuracy`) |
| Farrow filter, worst band-averaged error in the occupied band over the 64 delays | -46.0 dB or less (alignment section) | -69.4 dB | -69.4 dB | `make test` (`farrow_coeffs`) |
| Farrow filter, worst error at any frequency up to 0.30 of the DPD rate over the 64 delays | -40.0 dB or less (alignment section) | -44.5 dB (-32.8 dB at 0.40) | the same filter | `make test` (`farrow_coeffs`) |
| error low-pass, gain up to 0.40 of the DPD rate and from 0.46 to 0.50 | within ±0.05 dB, 30 dB down or more (error stage section) | -0.040 to +0.040 dB, -32.8 dB | the same filter | `make test` (`error_lowpass_coeffs`; `unit_obs_model` on tones: +0.040 dB at 0.30, -33.3 dB at 0.47) |
| closed-loop main-lobe NMSE and ACLR within 6 iterations, design's own loop on the testbench plant, N = 8,064, trials of four captures, beams 0 (untapered) and 1 (tapered) of every chain on back-to-back schedules, set on air after the sixth iteration, over one feed period | -35 dB, -40 dBc | all four chains in one simulation, one adapted beam a chain: beam 0 -41.9 dB, -41.0 dBc (chain 0) and -41.5 dB, -40.3 dBc (chain 2); beam 1 -47.9 dB, -44.2 dBc (chain 1) and -48.7 dB, -44.5 dBc (chain 3) | beam 0 -42.2 dB, -40.2 dBc; beam 1 -47.0 dB, -43.1 dBc | `make closed-loop`, both on commit 7c08063 (error low-pass on the raw error, before the last adaptation-control change, which the loop does not use) |
| the same, reference model with the engine's formats bit for bit on the testbench plant, N = 8,064, four captures an iteration, trials judged per port over four captures, every set measured on the same eight streams of 76,800 samples, beam 0 (untapered) and beam 1 (tapered) | -35 dB, -40 dBc | -42.3 dB, -41.2 dBc; -48.0 dB, -44.6 dBc | -42.2 dB, -40.1 dBc; -47.8 dB, -43.2 dBc | `make closed-loop-model`, on commit 05af6d4 (error low-pass on the raw error) |
| worst setup slack at 491.52 MHz, slow corner, before placement, under the earlier constraints (one port delay for both edges, no clock uncertainty) | 0 or more | +253.3 ps (4.45 M cells; 32 hold endpoints at flop-to-macro pins fail by up to 1.7 ps at the fast corner before the clock tree) | +259.3 ps (2.06 M cells, hold met) | `make synth` on commit e694e5b, before the present error low-pass and adaptation control; `make synth BUILD=small` on commit 71edc5a, before the last two changes to the adaptation control |
| planted one-line RTL faults caught | 30, at most 2 waived | 28 of the 30 drawn rows killed, 2 waived; the 2 rows restored from the first table proved equivalent in both builds by a Yosys miter from a common all-zero state, not by eqy or mcy | the same run | `make mutants` |
| routed units of the small build under the present constraints (port delays with early and late edges, clock uncertainty, driving cell, load), worst setup and hold slack over both corners, route violations | 0 or more, none | not run | 24 units routed and passing, none with a route violation: worst +0.3 ps setup (`lbg_solver_issue`, an input-to-output path) and +6.5 ps hold (`lbg_solver_issue`); `lbg_beam_store` misses after two attempts (941 route violations left when its detailed route was stopped, a listed miss); `lbg_capture` misses hold by 780.1 ps after its clock tree in its second layout (a listed miss); `lbg_cfr_detect` misses setup by 73.3 ps at the slow corner in its first layout, on an input path through 34 hold buffers (a listed miss); 6 units never laid out | `make pnr-<unit>` for `lbg_regs`, `lbg_hb_interp`, `lbg_cfr_detect`, `lbg_cfr_cpg`, `lbg_lut_compiler`, `lbg_magnitude`, `lbg_recip`, `lbg_gmp_branch`, `lbg_beam_switcher`, `lbg_chain_credit`, `lbg_adapt_reader`, `lbg_align_mac`, `lbg_align_gain`, `lbg_align_select`, `lbg_obs_error`, `lbg_obs_output`, `lbg_fp32_fma`, `lbg_solver_conv`, `lbg_solver_decode`, `lbg_solver_seq`, `lbg_solver_issue`, `lbg_adapt_ctrl`, `lbg_adapt_ctrl_regs`, `lbg_adapt_regs`, `lbg_adapt_store_arb` and `lbg_beam_store`; `make pnr-table` |
| synthesized netlist from X in Icarus, every tvalid, tready, pready, pslverr and irq known after reset | every control output known | not applicable | passes on the small build's `lbg_top` (2,060,666 cells, 68 clocks from reset, 3 minutes) on commit 71edc5a, before the last two changes to the adaptation control, and on the netlists of `lbg_regs` (3,918 cells, 200 random APB transfers) and `lbg_chain` (403,823 cells) | `make netlist-x`, `make netlist-x NETLIST_TOP=lbg_regs`, `make netlist-x NETLIST_TOP=lbg_chain` |
| synthesized netlist, one top-level case with beam switches (`tx_off_edges`) | passes | not applicable | passes on the small build's `lbg_top`: 13,892 clocks, all 4,000 DAC beats and the chain counters equal to the model's (1 h 25 min in Icarus, 5.4 GB), on the netlist of commit e694e5b, before the present error low-pass and adaptation control; not run on the netlist of 71edc5a | `make netlist-test` |

The CFR figures come from the design's DAC output in simulation, on 15 OFDM symbols (large) and 31
(small) of the team's own generated signals. The solver figure comes from the solver's unit
testbench, whose coefficients match the softfloatpy model bit for bit, on random Hermitian matrices
of regularized conditions 1 to 1e6. The closed-loop figures are measured on the testbench plant's
far-field main lobe, not on the engine's own estimate. Both builds' syntheses contain every unit
(see `doc/synthesis.rst`). Neither build has been laid out as a whole, because at 4.45 million cells
(large) both are far past what the flow routes in reasonable time. `make pnr` therefore lays out the
units of its `PNR_UNITS` variable one by one on the small build, from one config and one SDC. Units
past about 60,000 cells go through their leaf modules: `lbg_align` through `lbg_align_mac` (one MAC
of its correlator), `lbg_align_gain`, `lbg_align_select` and `lbg_farrow`, `lbg_neq_accum` through
`lbg_neq_basis` (63,220 cells, laid out with 2 of its 8 branches, 25,855 cells) and one
`lbg_neq_mac`, and `lbg_solver` (61,940 cells) through its leaves, among them `lbg_solver_issue`
(17,701 cells, its vector registers in ten register-file macros) and `lbg_fp32_fma`. `lbg_quality`,
which has no leaves, is laid out with 2 of its 32 filter coefficients (`Taps = 2`), and
`lbg_obs_model` (120,065 cells) through its equalizer, error stage, error low-pass and output stage
(`lbg_obs_equalizer`, `lbg_obs_error`, `lbg_obs_lowpass` and `lbg_obs_output`, 14,836 to 48,126
cells). Under the present constraints, whose port delays have an early edge at the clock edge beside
the late budget, 24 units have been routed and pass at both corners: `lbg_regs`, `lbg_hb_interp`,
`lbg_cfr_cpg`, `lbg_lut_compiler`, `lbg_magnitude`, `lbg_recip`, `lbg_gmp_branch`,
`lbg_beam_switcher`, `lbg_chain_credit`, `lbg_adapt_reader`, `lbg_align_mac`, `lbg_align_gain`,
`lbg_align_select`, `lbg_obs_error`, `lbg_obs_output`, `lbg_fp32_fma`, `lbg_solver_conv`,
`lbg_solver_decode`, `lbg_solver_seq`, `lbg_solver_issue`, `lbg_adapt_ctrl`, `lbg_adapt_ctrl_regs`,
`lbg_adapt_regs` and `lbg_adapt_store_arb`. `lbg_beam_store` has no finished layout under them after
two attempts: the hold buffers on its store request inputs crowd a stretch of the die edge, where
the detailed route did not converge (941 violations when it was stopped), and at a lower utilization
the flow could not place them all. Its one routed layout is under earlier constraints that checked
no hold path from or to a port. `lbg_capture` has no finished layout after two attempts,
`lbg_cfr_detect` misses setup at the slow corner by 73.3 ps in its first layout, and the other units
have never been laid out (`doc/known_issues.rst`). `doc/synthesis.rst` gives the flow, the
constraints and every figure.

## Running

```
make lint test elab coverage formal mutants   # what CI runs (.ci/run installs SciPy and softfloatpy first)
make test-long   # the long runs of the large build, outside CI
make sim SIM_BUILD=small   # top-level testbench, then build/sim_small/Vlbg_tb +case=...
python3 dv/run_tests.py -k 'top_small_*'   # a subset of the tests
```

A clean `.ci/run` of commit a2dd602 (304 tests) passed in 37 minutes on two cores (`taskset -c 6,7`,
a clean clone, an empty HOME, the other six cores of the machine nearly idle), of which `make lint`
and `make test` took about 26 minutes. That is within CI's limit of 120 minutes and under the
100 that we keep as a bound. The large build's 28 longest loop cases and its closed-loop smoke run,
each with a twin in the small build, run in `make test-long`, outside CI (`doc/test_plan.rst` names
them).

`make lint` runs Verilator `-Wall` and slang on both builds, `make elab` reads both builds into
Yosys and fails on a latch, a combinational loop, an undriven or a multiply driven net, and
`make test` runs the unit testbenches, the top-level cases of both builds against the NumPy
reference model, and the measurements above. The unit testbenches and the small build's
top-level testbench that `make test` runs are built with line, branch and user coverage, and
each run writes its own data file. `make coverage` runs `make test` and then only merges that
data. It fails under 90% of the RTL's lines or branches, when a cover point of the test plan
has no hit, or when a test of those builds failed or wrote no data (`make coverage-large`
builds the large build's top-level testbench with coverage as well and merges every test,
outside CI). `make formal`
runs the SymbiYosys proofs of the FIFO, the skid buffer, and the beam store and switcher at
2 beams and 4-entry LUTs (full proofs, except the switch timing and lane selects, bounded at 28
and 50 clocks, and the full-size switcher's preload and LUT invariants, bounded at 80), a full
proof at FIFO depths 4 and 3, with one and two beats per input beat, that the chain's credit
gate and output queue lose and repeat no beat from `s_axis_tx` to `m_axis_dac` and keep moving
while the DAC is ready, and the simulation of their concurrent forms. `make mutants` plants
the 32 faults of `dv/mutants/mutants.rst` in copies (30 drawn by unit of `rtl/` with a seeded
`shuf` and 2 restored from the first table), runs each against its test or repeats its
equivalence proof, and prints the counts of each unit. It all needs Verilator 5, slang, Yosys with `read_slang`,
SymbiYosys, Python 3 with NumPy, SciPy and softfloatpy. `make solver-accuracy` runs the full
solver accuracy sweep, `make closed-loop-model` the reference model's closed loop (about 22
minutes of processor time per build), and `make closed-loop` the design's closed loop on both builds:
the small build with both beams and the large build with one adapted beam a chain (beam 0 on
chains 0 and 2, beam 1 on chains 1 and 3), all four chains transmitting both beams, on
`make sim`'s simulators. `make netlist-x` and `make netlist-test` simulate a synthesized
netlist in Icarus on lean models of the PDK's cells (`doc/synthesis.rst`).

## Layout

| Folder | Content |
| --- | --- |
| `rtl/` | RTL by unit, file lists, macro simulation models |
| `dv/` | reference model, top-level testbench, unit testbenches, bound checkers, test cases |
| `doc/` | interface specification, design description, design review, test plan, known issues |
| `syn/` | elaboration and synthesis scripts |
| `sw/include/` | C register header |
