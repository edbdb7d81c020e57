Synthesis and layout
====================

The block is synthesized and laid out with the stock OpenROAD flow scripts on the ASAP7 PDK.
Yosys reads the SystemVerilog through its slang frontend, OpenSTA times the netlist, and
OpenROAD places, builds the clock tree and routes. One design config (``syn/config.mk``) and
one constraint file (``syn/constraint.sdc``) serve every run, whether its top is ``lbg_top``
of either build or a single unit.

Flow
----

``syn/prepare.py`` expands a build's file list (``rtl/lbg_large.f`` or ``rtl/lbg_small.f``)
into the flow's source list and defines, and copies the sources into the run folder. The flow
therefore works on a snapshot, and edits in the tree during a long run cannot reach it.
Every run starts from an empty folder under ``build/``, and nothing it writes is committed.

Synthesis keeps the hierarchy. The slang frontend is run with instance caching, so it emits
one module per distinct body, and the four chains of the large build and the 16 CPGs of a
chain are each mapped once. Modules under about 1,000 gate equivalents are flattened into
their parent, which is the platform default.

After synthesis, ``syn/sta.tcl`` loads the netlist into OpenSTA at both corners and writes
``lbg_sta_summary.txt`` into the run's report folder (``reports/asap7/lbg/base``). It gives the
cell and macro count, and for setup and hold at each corner the worst and total negative
slack, the number of failing endpoints and the ten worst paths with their start, end, slack
and logic depth (cell outputs between the launching flop and the endpoint). Full path reports
of the same paths are written beside it. After a layout run the same script reads the routed
and extracted design, counts the signal nets that connect two or more pins and carry no wire,
and counts the violations in the detailed router's report (``5_route_drc.rpt``). A missing
router report counts as a violation.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - Item
     - Value
     - Reason
   * - ``clk``
     - 2,034 ps (491.52 MHz)
     - the block's only clock
   * - clock uncertainty
     - 30 ps for setup, 10 ps for hold
     - jitter, and the skew between this clock tree and the one the block is placed on
   * - input delay, every input
     - 407 ps late (20 % of the period), 0 ps early
     - the late edge is the budget of the driving logic outside the block, ``rst_n``
       included. The early edge is the clock edge, because a neighbour's flop can drive an
       input through a wire alone.
   * - output delay, every output
     - 407 ps late (20 % of the period), 0 ps early
     - the late edge is the budget of the receiving logic outside the block. The early edge
       lets an output go straight into a neighbour's flop.
   * - driving cell of every input
     - ``BUFx2_ASAP7_75t_R``
     - a small buffer of the neighbour
   * - load of every output
     - 2.0 fF
     - a neighbour's input pin and a short wire
   * - false path from ``rst_n``
     - ``lbg_top`` only
     - the port only clears the flops of ``lbg_reset_sync`` asynchronously
   * - false path to ``RESETN`` and ``SETN`` pins
     - only where ``LBG_RESET_UNTIMED`` is set, which ``make synth`` does
     - the synchronized reset net is not buffered before placement

Every reset pin is timed unless a run sets ``LBG_RESET_UNTIMED``, so the layout runs and any
other use of the file check recovery and removal on the buffered reset tree. Only ``make
synth`` sets it. In a unit run ``rst_n`` stands for the synchronized reset that the unit
receives from its parent, which is a flop output, so it carries the port delays like any other
input and its tree is timed from the port. The file names its design from ``DESIGN_NAME``,
which the flow sets, and takes ``lbg_top`` where that is not set.

Because the early edges are at the clock edge while the clock inside the block arrives later
through its tree, a flop that an input reaches through a few cells needs hold delay, and the
flow's hold repair adds buffers on such paths. An output meets its early edge by the clock
tree and the flop's clock-to-output delay alone.

Synthesis uses the slow corner (``WC``, SS at 0.63 V and 100 C). The layout flow times the
slow and the fast corner (``BC``, FF at 0.77 V and 25 C) together, and ``syn/sta.tcl`` checks
setup and hold at each of them.

The flow's hold repair works to a margin of 15 ps (``HOLD_SLACK_MARGIN`` in ``syn/config.mk``)
rather than to zero, because a flop that drives a macro pin directly has no cell between them
and ``lbg_solver_issue`` missed hold at the fast corner by 2.7 ps on such a pin without it. The
margin only makes repair stricter, and every unit's check is still against zero slack. The
hold repair after the clock tree and after global routing may also add up to 100 % new cells
(``syn/hold_repair.tcl``, against the flow's default of 20 %), because the early input edges
need delay buffers on most inputs of a unit, and in a small unit with wide ports, such as the
store arbiter, these come near its own cell count.

Memories
--------

The RAM wrappers map every array of 4,096 bits or more to a platform macro, and smaller arrays
stay as flops.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Macro
     - Used for
   * - ``lbg_ram_1rw``, width above 64
     - ``fakeram7_256x256``
     - slot store, capture buffers
   * - ``lbg_ram_1rw``, width 33 to 64
     - ``fakeram7_128x64``
     - solver factor
   * - ``lbg_ram_1rw``, width 32 or less
     - ``fakeram7_256x32``
     - narrow tables
   * - ``lbg_ram_1r1w``, depth 64 or less
     - ``fakeregfile_64x64``
     - working LUTs, CFR pulse copies
   * - ``lbg_ram_1r1w``, depth above 64
     - ``fakeregfile_128x64``
     - output FIFO
   * - ``lbg_ram_2r1w``, two ``lbg_ram_1r1w`` copies
     - ``fakeregfile_128x64``, 5 a copy for 640 words of 32 bits
     - solver vector registers

The register-file macros that the wrappers use are 64 bits wide, and a word of a narrower
wrapper leaves its upper bits unused. The macros have no write mask, so the solver keeps one
32-bit lane a word. Each read port of ``lbg_ram_2r1w`` reads its own copy, and a read of the
word that the same clock writes is not allowed, because the macros do not define its result (a
bound assertion checks it).

The flow refuses any inferred memory above ``SYNTH_MEMORY_MAX_BITS``. We raise that limit to
16,384 bits because two constant tables are inferred as ROMs, which map to logic, not to
flops: the seed tables of ``lbg_recip`` (512 by 15) and the phase table of ``lbg_farrow`` (64
phases of 16 taps, 15,552 bits once Yosys has dropped its constant bits). The macro libraries have a single corner, so the macros
show the same timing at both corners.

Running
-------

.. list-table::
   :header-rows: 1

   * - Command
     - What it does
     - Results in
   * - ``make synth``
     - synthesizes and times the large build
     - ``build/synth/large_lbg_top``
   * - ``make synth BUILD=small``
     - the same for the small build
     - ``build/synth/small_lbg_top``
   * - ``make synth BUILD=small SYN_TOP=lbg_chain``
     - one unit as the top
     - ``build/synth/small_lbg_chain``
   * - ``make pnr``
     - layout of every unit in ``PNR_UNITS``, small build, then the results table
     - ``build/pnr/small_<unit>``
   * - ``make pnr-lbg_regs``
     - layout of one unit
     - ``build/pnr/small_lbg_regs``
   * - ``make pnr-table``
     - the results table of the layouts in ``build/pnr`` (``syn/pnr_table.py``)
     - standard output
   * - ``make netlist-x``
     - the synthesized small build in Icarus from unknown state, through reset
     - ``build/netlist_x``
   * - ``make netlist-test``
     - a top-level case on the synthesized small build, in Icarus
     - ``build/netlist_test``

``FLOW_HOME`` must point to the flow scripts. ``NUM_CORES`` (default 2) sets the threads that
OpenROAD uses. ``SYN_PARAMS`` and ``PNR_PARAMS_<unit>`` set top-level parameters of a unit as
name and value pairs. ``make pnr`` fails when a unit has a negative setup or hold slack at
either corner, an unrouted net or a detailed-route violation, and ``syn/pnr_table.py`` fails on
a missing summary, a line it cannot read or a unit that has not passed. ``make synth`` fails
only when synthesis or timing cannot run, and it reports a negative slack without failing,
because figures before placement are estimates. None of these targets is part of CI.

Layout units
------------

The whole small build is far past what the flow routes in reasonable time, so the layout runs
unit by unit (``PNR_UNITS``), each unit taking its sources from the small build's list and its
constraints from the same config and SDC. A unit of more than about 60,000 cells is laid out
through its leaf modules, and the quality monitor, which has no leaves, at a reduced filter
size. ``lbg_neq_basis`` (63,220 cells) has no leaves either, so ``make pnr`` takes it with 2
of its 8 branches (``Branches = 2``, 25,855 cells), because a layout of the whole unit would
need about 19 GB. ``lbg_obs_model`` is laid out through its four leaves, the equalizer, the
error stage, the error low-pass and the output stage with the accumulator queue. The table
gives the choice for every unit of the unit list.

.. list-table::
   :header-rows: 1

   * - Unit
     - Laid out as
     - Cells before placement
   * - ``lbg_regs``, ``lbg_hb_interp``, ``lbg_cfr_detect``, ``lbg_cfr_cpg``, ``lbg_magnitude``,
       ``lbg_recip``, ``lbg_gmp_branch``, ``lbg_beam_store``, ``lbg_beam_switcher``,
       ``lbg_chain_credit``
     - whole
     - 3,704 to 31,058 (``lbg_chain_credit`` 1,002 with its 2 FIFO macros)
   * - ``lbg_capture``
     - whole, with its 24 buffer macros, at 25 % utilization and with 7 um macro halos
       (``PNR_FLOW_lbg_capture``), which leave room for the wire buffers between the macros
     - 28,969
   * - ``lbg_adapt_reader``, ``lbg_farrow``, ``lbg_fp32_fma``, ``lbg_lut_compiler``
     - whole
     - 13,250 to 28,257
   * - ``lbg_obs_model``
     - ``lbg_obs_equalizer``, ``lbg_obs_error``, ``lbg_obs_lowpass`` and ``lbg_obs_output``
     - 120,065 (``lbg_obs_equalizer`` 38,515, ``lbg_obs_error`` 19,981, ``lbg_obs_lowpass``
       48,126, ``lbg_obs_output`` 14,836)
   * - ``lbg_align``
     - ``lbg_align_mac`` (one of the correlator's MACs), ``lbg_align_gain``,
       ``lbg_align_select`` and ``lbg_farrow``
     - 247,271 (``lbg_align_corr`` alone 169,172)
   * - ``lbg_quality``
     - whole, with ``Taps = 2`` (2 of the 32 unique filter coefficients)
     - 188,222 (48,884 at ``Taps = 4``)
   * - ``lbg_neq_accum``
     - ``lbg_neq_basis`` with ``Branches = 2`` (2 of its 8 branch datapaths) and one
       ``lbg_neq_mac``
     - 837,224 (``lbg_neq_basis`` 63,220 and 25,855 at ``Branches = 2``, one ``lbg_neq_mac``
       23,750)
   * - ``lbg_solver``
     - ``lbg_solver_conv``, ``lbg_solver_decode``, ``lbg_solver_seq``, ``lbg_solver_issue``
       and ``lbg_fp32_fma``
     - 61,940 (``lbg_solver_issue`` 17,701 and ten register-file macros, the other three 1,134
       to 2,310)
   * - ``lbg_adapt_ctrl`` (with its table and background leaves), ``lbg_adapt_ctrl_regs``,
       ``lbg_adapt_regs``, ``lbg_adapt_store_arb``
     - whole
     - 2,358 to 17,688 (``lbg_adapt_ctrl`` 11,520)

The logic that a parent keeps between its children is not laid out on its own. That is the
case for ``lbg_top``, ``lbg_chain``, ``lbg_cfr``, ``lbg_cfr_stage``, ``lbg_gmp_actuator``,
``lbg_adapt``, ``lbg_align``, ``lbg_align_corr``, ``lbg_neq_accum`` and ``lbg_solver``.
``lbg_obs_model`` keeps no logic of its own, only the connections of its four leaves.
Note that ``Taps`` of ``lbg_quality`` only sets the length of the channel filter
(``2 * Taps - 1`` taps), so the energy sums, the logarithms and their pipeline are laid out
at full size. In the same way ``Branches`` of ``lbg_neq_basis`` sets only the number of branch
datapaths (the delayed-sample select, the multiplier pair, the rounding and the operand
buffer of each), so its magnitude unit, power multiplier and history are laid out at full
size. The accumulator instantiates it with all 8 branches.

Results
-------

The figures below were measured with the targets named in the first column. Before placement
the clock is ideal and nets carry no wire load, so the synthesis slacks are optimistic. After
routing the clock is propagated and the parasitics are extracted. The run times were taken on
a shared 8-core machine under load. The runs of the two builds were timed under earlier
constraints, which put one delay of 407 ps on both edges of every port and had no clock
uncertainty, driving cell or output load, so that a hold check from or to a port passed by about
407 ps whatever the logic. They have not been repeated under the present constraints. The runs
of ``lbg_chain`` and ``lbg_regs`` are of commit 83f78c7 under the present constraints.

.. list-table:: Synthesis, slow corner setup and fast corner hold
   :header-rows: 1

   * - Target
     - Top
     - Cells
     - Macros
     - Area (um2)
     - Setup slack (ps)
     - Hold slack (ps)
     - Synthesis time
   * - ``make synth``
     - ``lbg_top``, large
     - 4,452,518
     - 263
     - 757,414
     - +253.3
     - -1.7
     - 1 h 55 min
   * - ``make synth BUILD=small``
     - ``lbg_top``, small
     - 2,060,666
     - 78
     - 357,887
     - +259.3
     - +1.1
     - 3 h 3 min
   * - ``make synth BUILD=small SYN_TOP=lbg_chain``
     - ``lbg_chain``, small
     - 403,823
     - 37
     - 69,798
     - +552.0
     - -17.9
     - 7 min
   * - ``make synth BUILD=small SYN_TOP=lbg_regs``
     - ``lbg_regs``, small
     - 3,916
     - 0
     - 549
     - +1,160.8
     - -18.6
     - 24 s

No setup endpoint fails at either corner in any of these runs. Both builds' runs contain every
unit, the 16-tap Farrow filters and the error low-pass included. In the large build's run the ten
worst setup paths are the first adder stage of the quality monitor's filter tree (``pre_q_q2``,
``pre_i_q2`` and ``taps_q2`` to ``sum_q_q`` and ``sum_i_q``, 36 to 37 cells deep, +253.3 ps). At
the fast corner 32 hold endpoints of the large build fail by up to 1.7 ps (-51.8 ps in all): the
write-data pins of the reference-figure RAM of the adaptation control (``u_refs``, a
``fakeram7_256x32``, which the small build keeps in flops), each driven straight from a flop
(``write_figures_q``) with the ideal clock of synthesis. A flop that drives a macro pin directly
leaves nothing in the RTL to change. The layout flow repairs hold once the clock tree is built, but
the large build's control has not been laid out, so these endpoints are listed in the known issues.
The timing step of this run was ended twice by the machine running out of memory, at 13.4 and 12.6
GB beside other runs, and then repeated on the synthesized netlist with more memory free, which
took 10 minutes and 19.6 GB. The small build's run holds every unit too. It synthesized the RTL of
commit 71edc5a, with the error low-pass on the raw error and the present adaptation control except
for two later changes of ``lbg_adapt_ctrl`` (a killed job counts no accumulator saturation in the
clock of its solver start, and the background unit drives no output that repeats another), which
have not been synthesized. Its ten worst setup paths are the same first adder stage of the quality
monitor (``taps_q2`` and ``pre_q_q2`` to ``sum_q_q`` and ``sum_i_q``, 36 to 38 cells deep, +259.3
ps), and at the fast corner setup keeps +1,189.4 ps and hold +1.1 ps, from the actuator's delayed
magnitudes (``tap_mag_s24``) straight into the read address of a LUT macro. It took 3 h 3 min
beside layouts and a CI run, about 2 h 55 min of it in Yosys at 3.3 GB, and the flow's last
synthesis step peaked at 5.1 GB. The large build's run synthesized the RTL of commit e694e5b,
before the adaptation control latched a chain disable and let its timers expire at or past their
timeouts, and before the error low-pass took the raw error, and the present RTL of the large build
has not been synthesized.

The runs of ``lbg_chain`` and ``lbg_regs`` synthesized the present RTL under the present
constraints. In the chain each of the ten worst setup paths is a multiplier stage, the gain
products of the GMP branches (``gain_s28`` to ``product_s29``, 29 cells deep, +552.0 ps), and in
``lbg_regs`` it runs from ``paddr`` into the access select (8 cells deep). Both fail hold at the
fast corner before placement, by up to 17.9 ps (1,546 endpoints) and 18.6 ps (84 endpoints), and at
the slow corner by up to 24.1 and 24.7 ps, at inputs that reach a flop with no cell between them,
such as ``regs_chain_enable`` into ``chain_enable_q``: with the ideal clock of synthesis such an
input meets its early edge at the clock edge only with the delay that the layout's hold repair
adds, and the layout of ``lbg_regs`` below passes with it. The chain's worst fast-corner hold
endpoint behind a flop, -8.9 ps, runs from the actuator's delayed magnitudes (``tap_mag_s24``)
straight into the read address of a LUT macro, which the hold uncertainty of 10 ps reaches before
the clock tree is built.

A CPG of the large build has about 17,000 cells, so the 64 CPGs of the four chains take about
1.09 million of the 4.45 million cells. The adaptation engine takes most of the 1.69 million
cells that the capture and adaptation RTL added, its accumulator alone about 837,000. The
synthesis of the large build spends about 70 minutes in ABC, about half of it on the accumulator's
32 MACs, which are mapped one by one.

Layouts under the present constraints
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Layout under the present constraints, routed and extracted
   :header-rows: 1

   * - Target
     - Unit
     - Cells
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - Route violations
     - Flow time
     - Status
   * - ``make pnr-lbg_regs``
     - ``lbg_regs``
     - 5,479
     - +802.8
     - +59.7
     - +1,255.3
     - +21.3
     - 0
     - 53 min
     - passed
   * - ``make pnr-lbg_hb_interp``
     - ``lbg_hb_interp``
     - 26,996
     - +589.7
     - +78.7
     - +1,146.9
     - +30.8
     - 0
     - 1 h 26 min
     - passed
   * - ``make pnr-lbg_cfr_detect``
     - ``lbg_cfr_detect``
     - 31,842
     - -73.3
     - +67.3
     - +861.8
     - +24.3
     - 0
     - 30 min
     - failed
   * - ``make pnr-lbg_cfr_cpg``
     - ``lbg_cfr_cpg``
     - 10,775 and 1 macro
     - +377.3
     - +64.4
     - +1,237.5
     - +22.7
     - 0
     - 46 min
     - passed
   * - ``make pnr-lbg_magnitude``
     - ``lbg_magnitude``
     - 7,296
     - +531.2
     - +90.4
     - +1,277.8
     - +31.7
     - 0
     - 29 min
     - passed
   * - ``make pnr-lbg_recip``
     - ``lbg_recip``
     - 8,370
     - +322.8
     - +90.8
     - +1,198.5
     - +36.4
     - 0
     - 1 h 7 min
     - passed
   * - ``make pnr-lbg_gmp_branch``
     - ``lbg_gmp_branch``
     - 12,445 and 2 macros
     - +374.1
     - +55.6
     - +1,235.1
     - +21.2
     - 0
     - 45 min
     - passed
   * - ``make pnr-lbg_beam_switcher``
     - ``lbg_beam_switcher``
     - 17,779
     - +455.7
     - +58.2
     - +911.9
     - +20.7
     - 0
     - 48 min
     - passed
   * - ``make pnr-lbg_chain_credit``
     - ``lbg_chain_credit``
     - 1,422 and 2 macros
     - +965.8
     - +80.0
     - +1,084.8
     - +10.2
     - 0
     - 11 min
     - passed
   * - ``make pnr-lbg_adapt_reader``
     - ``lbg_adapt_reader``
     - 36,266
     - +270.7
     - +61.2
     - +1,021.8
     - +21.6
     - 0
     - 36 min
     - passed
   * - ``make pnr-lbg_align_mac``
     - ``lbg_align_mac``
     - 10,686
     - +349.3
     - +93.7
     - +1,230.9
     - +34.4
     - 0
     - 43 min
     - passed
   * - ``make pnr-lbg_align_gain``
     - ``lbg_align_gain``
     - 17,760
     - +491.1
     - +50.2
     - +1,273.0
     - +20.1
     - 0
     - 1 h 1 min
     - passed
   * - ``make pnr-lbg_align_select``
     - ``lbg_align_select``
     - 13,704
     - +338.0
     - +54.2
     - +1,238.2
     - +17.9
     - 0
     - 48 min
     - passed
   * - ``make pnr-lbg_obs_error``
     - ``lbg_obs_error``
     - 21,569
     - +43.6
     - +65.9
     - +898.9
     - +22.4
     - 0
     - 18 min
     - passed
   * - ``make pnr-lbg_obs_output``
     - ``lbg_obs_output``
     - 15,661
     - +727.3
     - +91.9
     - +1,214.0
     - +37.3
     - 0
     - 40 min
     - passed
   * - ``make pnr-lbg_fp32_fma``
     - ``lbg_fp32_fma``
     - 14,082
     - +676.6
     - +64.8
     - +1,359.7
     - +25.6
     - 0
     - 1 h 31 min
     - passed
   * - ``make pnr-lbg_solver_conv``
     - ``lbg_solver_conv``
     - 2,248
     - +1,313.4
     - +48.4
     - +1,459.8
     - +18.7
     - 0
     - 15 min
     - passed
   * - ``make pnr-lbg_solver_decode``
     - ``lbg_solver_decode``
     - 1,152
     - +322.2
     - +104.9
     - +799.7
     - +43.7
     - 0
     - 7 min
     - passed
   * - ``make pnr-lbg_solver_seq``
     - ``lbg_solver_seq``
     - 2,307
     - +707.4
     - +63.7
     - +1,288.8
     - +22.2
     - 0
     - 30 min
     - passed
   * - ``make pnr-lbg_solver_issue``
     - ``lbg_solver_issue``
     - 25,423 and 10 macros
     - +0.3
     - +49.7
     - +611.3
     - +6.5
     - 0
     - 51 min
     - passed
   * - ``make pnr-lbg_lut_compiler``
     - ``lbg_lut_compiler``
     - 25,579
     - +433.2
     - +73.9
     - +1,082.8
     - +24.5
     - 0
     - 1 h 10 min
     - passed
   * - ``make pnr-lbg_adapt_ctrl``
     - ``lbg_adapt_ctrl``
     - 14,042
     - +363.1
     - +65.0
     - +810.3
     - +22.2
     - 0
     - 1 h 40 min
     - passed
   * - ``make pnr-lbg_adapt_ctrl_regs``
     - ``lbg_adapt_ctrl_regs``
     - 4,468
     - +667.0
     - +58.9
     - +992.2
     - +20.3
     - 0
     - 41 min
     - passed
   * - ``make pnr-lbg_adapt_regs``
     - ``lbg_adapt_regs``
     - 20,769
     - +321.2
     - +83.5
     - +1,040.6
     - +31.9
     - 0
     - 1 h 30 min
     - passed
   * - ``make pnr-lbg_adapt_store_arb``
     - ``lbg_adapt_store_arb``
     - 5,138
     - +849.2
     - +25.1
     - +1,034.9
     - +9.5
     - 0
     - 52 min
     - passed

``syn/pnr_table.py`` writes the layout tables from the run folders (``make pnr-table``). Its
flow time adds up the wall time of the flow's steps from their logs, without the final timing by
``syn/sta.tcl``. The rows above were made with the flow calls of ``make pnr-<unit>`` on the present
RTL and the constraints of this document, two to seven layouts at a time on the shared 8-core
machine beside test runs, so their flow times were taken under load. Most ran as ``make pnr-<unit>
NUM_CORES=2``. ``lbg_align_select`` and ``lbg_align_gain`` ran the same flow calls in two parts, to
the global route and then on, and so did ``lbg_lut_compiler``, whose second part ran with
``NUM_CORES=6``, ``lbg_solver_issue``, with ``NUM_CORES=3`` and then 4, ``lbg_obs_output``, with 2
in both parts, ``lbg_obs_error`` and ``lbg_cfr_detect``, with 4 in both, and ``lbg_adapt_reader``,
with 2 and then 7. ``lbg_beam_switcher``, ``lbg_adapt_regs`` and ``lbg_cfr_cpg`` went on from the
global route of a run of ``make pnr-<unit>`` that had been stopped in detailed routing. Their flow
time adds the steps of the first run up to its global route and those of the second, and not the
time of the stopped route. The largest process of a run peaked at 1.2 GB (``lbg_solver_decode``) to
13.3 GB (``lbg_adapt_reader``, in detailed routing). No unit in the table has an unrouted net or a
router violation, and no endpoint fails at either corner but five setup endpoints of
``lbg_cfr_detect`` at the slow corner.

In the units with a multiplier the worst setup path at the slow corner is a multiplier stage: the
gain products of ``lbg_gmp_branch`` (``x_s28`` to ``product_s29``, 30 cells deep) and of
``lbg_align_gain`` (``factor_a0_q`` to ``product_0_q``, 27 cells deep), the correlation products of
``lbg_align_mac`` (``b_i_s1`` to ``product_ii_s2``, 30 cells deep), the squares of
``lbg_align_select`` (``im_s2`` to ``square_im_s3``, 28 cells deep), of ``lbg_magnitude``
(``in_data_q1`` to ``square_q_q2``, 25 cells deep) and of the seed in ``lbg_recip`` (``seed_q5`` to
``square_q6``, 28 cells deep), the 12x12 partial products of the FMA's sum (``mant_a_high_q3`` to
``part_hl_q4``, 22 cells deep) and the pulse products of ``lbg_cfr_cpg`` (``pulse_q32`` to
``product_ii_q33``, 29 cells deep). In ``lbg_hb_interp`` it is the first adder level of the filter
(``pre_q`` to ``high_tree``, 22 cells deep), in ``lbg_lut_compiler`` the issue chain into the FMA
request register (``issue_chain_q`` to ``compiler_fma_req``, 22 cells deep), in ``lbg_solver_seq``
the phase decode into the column counter (16 cells deep) and in ``lbg_solver_conv`` a flop that
drives an output port. In the other units it starts at an input port: ``paddr`` into the window
address of ``lbg_regs`` (21 cells deep), ``cfr_act_valid`` into the upper half of the sample
counter of ``lbg_beam_switcher`` (25 cells deep), the window request into a counter of
``lbg_adapt_ctrl_regs`` (16 cells deep) and into the step register of ``lbg_adapt_regs`` (39 cells
deep, 30 of them hold buffers, +321.2 ps), the read request into the words-left counter of
``lbg_adapt_reader`` (43 cells deep, 27 of them hold buffers with about 860 ps, +270.7 ps), the
error weight into the weight products of ``lbg_obs_error`` (40 cells deep, 11 of them hold buffers
with about 390 ps, +43.6 ps), the accumulator's ready into the read data of a beat queue of
``lbg_obs_output`` (19 cells deep), and the settings port of ``lbg_adapt_ctrl`` into the engine's
take gate, an output (23 cells deep). In ``lbg_chain_credit`` (the chain enable into
``s_axis_tx_tready``, 7 cells deep) and ``lbg_adapt_store_arb`` (``ctrl_arb_op`` into
``arb_ctrl_taken``, 8 cells deep) it runs from an input to an output under both port budgets, and
so it does in ``lbg_solver_decode``, which has no flop of its own: from its column input to its
stream output through 15 cells (+322.2 ps). The least setup slack of the table, +0.3 ps, is such a
path of ``lbg_solver_issue``: from the head of the issue queue, an input, to its pop, an output,
through 21 cells, three of them hold buffers on the input (about 150 ps). In ``lbg_cfr_detect`` the
worst path runs from the window input (``stage_detect_window_q1``) into the pair products
(``pair_inner_i_q2``) through 52 cells, 34 of them hold buffers with about 1,080 ps, and misses
setup at the slow corner by 73.3 ps at 5 endpoints: the buffers that the hold repair put on the
window input for its short paths lie on this long one too. This first layout of the unit stands as
a miss in ``doc/known_issues.rst``.

The early edges of the ports set the hold repair of these units. An input that reaches a flop
through fewer cells than the clock tree's insertion delay needs delay buffers, and the table below
gives the buffers that the repair added after the clock tree and after global routing. In
``lbg_adapt_store_arb``, whose wide request and answer ports pass through a few cells, they
outnumber the unit's own cells, and in ``lbg_beam_switcher`` they add 4,713 to its 12,344.
``lbg_solver_decode`` has no flop, so it needs none. The worst hold path at the fast corner, +6.5
ps in ``lbg_solver_issue``, runs from a flop of its flight queue (``flight_q[1][179]``) straight
into the write address of a register-file macro (``waddr_in[3]``), the kind of pin that the
repair's 15 ps margin is for: the repair after global routing met the margin there, and the routed
and extracted design keeps 6.5 ps of it. In ``lbg_adapt_store_arb`` (+9.5 ps) it runs from the
input ``store_arb_rsp[75]`` through one cell to the output ``arb_compiler_rsp[75]``, in
``lbg_chain_credit`` (+10.2 ps) from a FIFO address flop straight into the write address of its
register-file macro, in ``lbg_adapt_ctrl_regs``, ``lbg_align_mac``, ``lbg_magnitude``,
``lbg_obs_error`` and ``lbg_recip`` from an input through 8 to 11 cells, most of them the repair's
buffers, in ``lbg_solver_seq`` from an input through an input buffer and five gates, in
``lbg_solver_decode`` from an input to an output through 4 cells, and in the other units between
two flops through at most two cells. The reset tree, timed from the port, is part of these checks.

Most counts in the table are the totals that the repair reported (``Inserted N hold buffers``). For
``lbg_solver_issue``, ``lbg_obs_error`` and ``lbg_cfr_detect`` they are the instances that the
repair named ``hold`` in the layout, because the reports do not match them. In ``lbg_solver_issue``
the repair after the clock tree stopped without a total (RSZ-0064) and the layout holds 3,360 such
instances after it, and the repair after global routing reported 588 for 1,318 more. In
``lbg_obs_error`` the repair after the clock tree also stopped with RSZ-0064 and reported 1 for
1,947, and the one after global routing reported 6 while the named count stayed the same. In
``lbg_cfr_detect`` the two repairs, the first again ending with RSZ-0064, reported 1 and 218 for
2,165 named in the routed layout. In the first attempt at ``lbg_beam_store``
(``doc/known_issues.rst``) the total after the clock tree matches the named instances and the one
after global routing reports 34 for 1,788. In ``lbg_obs_output`` and ``lbg_adapt_reader`` the
reports and the names agree. The other rows, taken from the reports, may therefore be off.

.. list-table:: Hold buffers of the layouts under the present constraints
   :header-rows: 1

   * - Unit
     - Cells after synthesis
     - Hold buffers added
   * - ``lbg_regs``
     - 3,918
     - 1,321
   * - ``lbg_hb_interp``
     - 28,190
     - 598
   * - ``lbg_cfr_detect``
     - 31,060
     - 2,165
   * - ``lbg_cfr_cpg``
     - 8,890
     - 1,934
   * - ``lbg_magnitude``
     - 7,216
     - 264
   * - ``lbg_recip``
     - 8,486
     - 282
   * - ``lbg_gmp_branch``
     - 10,535
     - 1,923
   * - ``lbg_beam_switcher``
     - 12,344
     - 4,713
   * - ``lbg_chain_credit``
     - 1,002
     - 354
   * - ``lbg_adapt_reader``
     - 28,261
     - 8,699
   * - ``lbg_align_mac``
     - 10,377
     - 641
   * - ``lbg_align_gain``
     - 16,599
     - 1,760
   * - ``lbg_align_select``
     - 11,469
     - 1,342
   * - ``lbg_obs_error``
     - 19,982
     - 1,947
   * - ``lbg_obs_output``
     - 14,837
     - 1,371
   * - ``lbg_fp32_fma``
     - 13,330
     - 1,288
   * - ``lbg_solver_conv``
     - 1,708
     - 461
   * - ``lbg_solver_decode``
     - 1,135
     - 0
   * - ``lbg_solver_seq``
     - 2,312
     - 37
   * - ``lbg_solver_issue``
     - 17,706
     - 4,678
   * - ``lbg_lut_compiler``
     - 17,974
     - 5,687
   * - ``lbg_adapt_ctrl``
     - 11,949
     - 2,326
   * - ``lbg_adapt_ctrl_regs``
     - 2,912
     - 1,120
   * - ``lbg_adapt_regs``
     - 17,696
     - 2,702
   * - ``lbg_adapt_store_arb``
     - 2,359
     - 2,775

``lbg_beam_store`` under the present and the earlier constraints
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``lbg_beam_store`` has no finished layout under the present constraints after two attempts, at the
flow's 30 % utilization and at 20 %. The hold buffers on its store request inputs crowd the die
edge beside its three slot RAM macros: the first attempt's detailed route left 941 violations there
when it was stopped, and the second stopped in detailed placement. The store stands as a miss in
``doc/known_issues.rst``, which describes both attempts.

Its only routed layout is one under the earlier constraints, which put one delay of 407 ps on both
edges of every port and had no clock uncertainty, driving cell or output load, so that a hold check
from or to a port passed by about 407 ps whatever the logic and the removal of the unit's ``rst_n``
could not fail. That layout, from commit bf012d3 with ``NUM_CORES=2``, beside other layouts and
test runs, is not signed off under the present constraints.

.. list-table:: Layout of ``lbg_beam_store`` under the earlier constraints, routed and extracted
   :header-rows: 1

   * - Target
     - Unit
     - Cells
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - Route violations
     - Flow time
     - Status
   * - ``make pnr-lbg_beam_store``
     - ``lbg_beam_store``
     - 12,668 and 3 macros
     - +652.1
     - +63.2
     - +1,175.3
     - -4.7
     - 0
     - 3 h 24 min
     - failed

Its detailed routing took five router passes (about 1.3 hours, up to 9.6 GB). It misses hold at the
fast corner by 4.7 ps at one endpoint, a flop of the adaptation request (``adapt_req_q[123]``) into
the write data of a slot RAM macro through 5 cells, with the flow's 15 ps hold margin in place.

The following units of ``PNR_UNITS`` have no layout at all.

- ``lbg_capture`` has no finished layout after two attempts. In the second, at 25 %
  utilization and 7 um macro halos (``PNR_FLOW_lbg_capture``), the hold repair after the clock
  tree ended at -780.1 ps worst, so the unit stands as a miss with that figure in
  ``doc/known_issues.rst``, which describes both attempts.
- ``lbg_obs_lowpass``, ``lbg_neq_mac``, ``lbg_quality`` (``Taps = 2``) and ``lbg_farrow`` have no
  finished layout. A unit of 12,000 to 28,000 cells takes half an hour to two hours of detailed
  routing on the shared machine and 6 to 13 GB, and the machine routes two or three of them at a
  time beside other work. A run of ``lbg_farrow`` stopped in synthesis, because its phase table
  was above the flow's memory limit of the time, which has since been raised, and a second run
  was stopped in its first router pass to leave memory to a testbench build.
- ``lbg_neq_basis`` has no layout. Whole (63,220 cells) it would need about 19 GB, more than the
  shared machine leaves free, so it is set up to be laid out with ``Branches = 2``
  (``PNR_PARAMS_lbg_neq_basis``), at which it synthesizes to 25,855 cells.
- ``lbg_obs_equalizer``, which holds the equalizer of ``lbg_obs_model``, is in ``PNR_UNITS`` but
  has not been laid out yet. Its figures before placement are in the table below.

.. list-table:: Adaptation units alone, slow corner setup and fast corner hold, before placement
   :header-rows: 1

   * - Target
     - Cells
     - Macros
     - Setup slack (ps)
     - Hold slack (ps)
   * - ``make synth BUILD=small SYN_TOP=lbg_fp32_fma``
     - 13,250
     - 0
     - +836.3
     - +34.1
   * - ``make synth BUILD=small SYN_TOP=lbg_align``
     - 247,271
     - 0
     - +541.6
     - +32.6
   * - ``make synth BUILD=small SYN_TOP=lbg_quality``
     - 188,222
     - 0
     - +287.2
     - +30.8
   * - ``make synth BUILD=small SYN_TOP=lbg_lut_compiler``
     - 17,917
     - 0
     - +1,113.9
     - +37.2
   * - ``make synth BUILD=small SYN_TOP=lbg_neq_accum``
     - 837,224
     - 0
     - +386.0
     - +32.6
   * - ``make synth BUILD=small SYN_TOP=lbg_neq_basis``
     - 63,220
     - 0
     - +393.5
     - +32.6
   * - ``make synth BUILD=small SYN_TOP=lbg_neq_basis SYN_PARAMS="Branches 2"``
     - 25,855
     - 0
     - +517.1
     - +32.6
   * - ``make synth BUILD=small SYN_TOP=lbg_solver``
     - 169,922
     - 7
     - +362.9
     - +16.4
   * - ``make synth BUILD=small SYN_TOP=lbg_adapt_reader``
     - 28,257
     - 0
     - +809.6
     - +30.8
   * - ``make synth BUILD=small SYN_TOP=lbg_obs_model``
     - 120,065
     - 0
     - +109.0
     - +30.8
   * - ``make synth BUILD=small SYN_TOP=lbg_obs_equalizer``
     - 38,515
     - 0
     - +202.5
     - +30.8
   * - ``make synth BUILD=small SYN_TOP=lbg_obs_error``
     - 19,981
     - 0
     - +219.6
     - +41.0
   * - ``make synth BUILD=small SYN_TOP=lbg_obs_output``
     - 14,836
     - 0
     - +1,089.6
     - +46.7

None of these units depends on the build's chain, beam or lane counts, so the small build's list
serves both. Their worst setup paths are the multiplier stages (the FMA's 12x12 partial
products, the 18x16 correlation products of the alignment, the 17x18 channel-filter products of
the quality monitor, the accumulator's 16x16 MAC products), the solver's issue check through its
queue pop, and the compiler's FMA result split. The worst paths of ``lbg_obs_model`` start at
its equalizer-tap and reader ports and end in the equalizer's first multiplier stage, and
``lbg_obs_equalizer`` alone has the same paths. In ``lbg_obs_error`` the worst path runs from
the weight port into the weight products, and in ``lbg_obs_output`` from the accumulator's ready
through the queue's pop into the read register of its RAM (13 cells deep). A unit run delays
every input by 20 % of the period, while in the block ``lbg_adapt_regs`` drives the tap and
weight ports straight from its job-settings flops, so the block's paths are flop-to-multiplier
stages like the others. The three leaves were synthesized from the split RTL and
``lbg_obs_model`` from the RTL before the split, which has the same logic. The worst paths of
``lbg_neq_basis`` at both sizes run from its ``order_shift`` port through the selected rounding
constant into a branch's rounding add (30 to 31 cells deep with 8 branches, 24 to 26 with 2),
and in the block that port is driven by the accumulator's sampled shifts, which are flops. In
the synthesis of the large build no path of ``lbg_obs_model`` is among the ten worst, whose
slack is +253.3 ps or more. The accumulator's cells are mostly its 83,000 flops of sums and
their read multiplexers.

Netlist simulation
------------------

``make netlist-x`` and ``make netlist-test`` simulate a netlist of ``make synth BUILD=small``
(``1_2_yosys.v``) in Icarus. ``NETLIST_TOP`` names its top, ``lbg_top`` by default, and the
netlist is read from ``build/synth/small_<top>`` unless ``NETLIST`` points to another. The
standard cells are simulated with lean models made from the PDK's own (see below) and the
macros with the models of ``rtl/macro_models``. Icarus starts every flop and macro output at
X, which is what ``make netlist-x`` relies on. On ``lbg_top`` it holds every input idle and
known, applies reset for 8 clocks and fails when any ``tvalid``, ``tready``, ``pready``,
``pslverr`` or ``irq`` is unknown at the end of reset, in the 64 clocks after it, or in any
clock of one APB read. ``make netlist-test`` plays the generated case ``tx_off_edges``
(``NETLIST_CASES``) on ``lbg_top``, which loads the LUTs of two beams through APB, runs 2,000
input samples through the chain across five switches between TX off and two beams, and
compares all 4,000 DAC beats and the chain counters with the reference model. The player is
described in ``dv/tb/README.rst``. The bound checkers are left out, because they reach into
the RTL hierarchy.

Two units have a ``make netlist-x`` testbench of their own, so that the flow can be run on
netlists that synthesize in minutes. ``NETLIST_TOP=lbg_regs`` drives the register block with
200 random APB transfers near the bases of the register map, under random status, events and
window responses, and fails when ``pready``, ``pslverr`` or ``irq`` is unknown in any clock
from the end of reset on. Half of the transfers fall in the first 16 words of a base, where
the control and commit registers are. ``NETLIST_TOP=lbg_chain`` resets the chain with idle inputs and
checks its ``s_axis_tx_tready``, ``s_axis_beam_tready`` and ``m_axis_dac_tvalid`` as on
``lbg_top``. Note that Icarus 13 gives a wrong ``$isunknown`` of a concatenation, so the
testbenches test a vector that holds the control outputs.

Verilator would run the top-level testbench itself, but building the 29,000-cell netlist of
``lbg_capture`` already took 9 minutes on the shared machine, so the whole small build would
take many hours.

Cell models
~~~~~~~~~~~

The PDK's Verilog models of the cells (``asap7sc7p5t_*.v`` in the flow's platform folder) give
every cell a specify block, a notifier register and a set of gates that only compute the
conditions of its timing checks, and each cell instance is a module scope of its own. With
them Icarus needs far more memory than our machine has for the small build, so
``dv/netlist/lean_cells.py`` makes lean models from the function part of the same files and
drops the rest.

- Each combinational output becomes a UDP whose table is the PDK's gate network evaluated for
  every combination of 0, 1 and x at its inputs. It therefore gives the PDK's result for
  unknown inputs too, pessimism included.
- Each flop and latch keeps the PDK's own UDP tables. The inverters on their inputs are folded
  into the table columns, and the notifier column is dropped, because without timing checks
  the notifier never changes. A flop starts at X and holds it until its reset or a known
  value is clocked in, as with the PDK's models.
- Each cell instance of the netlist is replaced by the UDP instances of its model, in a copy
  of the netlist (``build/netlist/<top>_lean.v``, made by ``make netlist-lean``, which the
  other targets call). The synthesized netlist is left as it is.

Nothing that the script writes is committed. Two targets check the lean models against the
PDK's, and both fail on any difference (``!==``).

- ``make netlist-cells-check`` simulates each of the 202 cells of the PDK's files in both
  versions side by side. A combinational cell gets every input combination of 0, 1, x and z,
  and a cell with state 20,000 random changes of one input, a quarter of them to x or z.
- ``make netlist-compare NETLIST_TOP=lbg_regs`` runs the ``lbg_regs`` testbench on the
  synthesized netlist with the PDK's models and on the lean copy, with 2,000 transfers
  (``NETLIST_TRANSFERS``, seed ``NETLIST_SEED``), and compares every output in every clock.

Memory
~~~~~~

The table gives the peak memory of ``iverilog -g2012`` (compile) and ``vvp -n`` (run) per
cell instance, measured with ``/usr/bin/time`` on a top that instantiates the netlist of
``make synth BUILD=small SYN_TOP=lbg_regs`` (3,918 cells) twenty times, less the figures of
one copy.

.. list-table:: Icarus memory per cell instance, ``lbg_regs`` netlist
   :header-rows: 1

   * - Cell models
     - Compile (kB)
     - Run (kB)
   * - PDK's models
     - 12.7
     - 5.5
   * - PDK's models without their specify blocks and timing-check gates
     - 10.2
     - 4.5
   * - a module with the cell's ports and no contents
     - 6.2
     - 2.3
   * - lean models as one module a cell
     - 7.0
     - 2.8
   * - lean models inlined into the netlist (``make netlist-x``)
     - 2.7
     - 0.95

The second and third rows are copies of the models cut down for this measurement only. On the
small build's netlist (2,060,714 cells) ``make netlist-x`` peaked at 5.4 GB, as the last row
predicts, and took 3 minutes from the lean copy to its result. It passed: every control
output was known from the end of reset through the 68 clocks it checks. ``make netlist-test``
on the same netlist passed too: ``tx_off_edges`` ran its 13,892 clocks in 1 h 25 min at the
same 5.4 GB, with all 4,000 DAC beats and the chain counters equal to the model's. That
netlist was synthesized from commit e694e5b, before the present error low-pass and
adaptation control. The netlist of commit 71edc5a (2,060,666 cells) passes ``make netlist-x``
as well, in 3 minutes (its memory was not measured), and ``make netlist-test`` has not been
run on it.
Icarus ignores specify blocks unless ``-gspecify`` is given, so removing them alone saves
nothing. The timing-check gates cost about 15 kB a flop (``DFFASRHQNx1``, the flop with
asynchronous reset, has eleven of them), and the module scope of a cell instance with its port
nets costs 6.2 kB on its own, which is why the lean models are inlined. The number of cell
types does not matter (46 in ``lbg_regs``, 58 in ``lbg_chain``), because each type is compiled
once.

Results
~~~~~~~

The runs below were made on the shared machine under load. The time of a ``make netlist-x``
run includes making the lean copy of the netlist and compiling it.

.. list-table::
   :header-rows: 1

   * - Target
     - Netlist
     - Time
     - Result
   * - ``make netlist-cells-check``
     - the 202 cells of the PDK's files
     - 3 min 27 s
     - passed
   * - ``make netlist-compare NETLIST_TOP=lbg_regs``
     - ``lbg_regs``, 3,918 cells
     - 1 min 44 s
     - passed, the same outputs in 11,664 clocks
   * - ``make netlist-x NETLIST_TOP=lbg_regs``
     - ``lbg_regs``, 3,918 cells
     - 4 s
     - passed, 1,328 clocks
   * - ``make netlist-x NETLIST_TOP=lbg_chain``
     - ``lbg_chain``, 403,823 cells and 37 macros
     - 1 min 23 s
     - passed, 64 clocks after reset

On the netlist of ``make synth BUILD=small SYN_TOP=lbg_chain`` the PDK's models take 4.03 GB
to compile and 1.63 GB to run the chain's testbench, and the lean models 1.03 GB and 0.32 GB,
which is 2.5 kB and 0.8 kB per cell. The netlist of the present small build, of about
2.0 million cells, should therefore compile in about 5.5 GB and run in about 2 GB, well within
the machine's 23 GB. Neither ``make netlist-x`` nor ``make netlist-test`` has been run on it
yet, because its synthesis (``make synth BUILD=small``) takes about 3.5 hours and has not been
repeated since the lean models were added. With samples flowing the chain's netlist runs at about
0.22 s a clock, and ``tx_off_edges`` needs roughly 8,000 clocks (1,026 APB writes and 4,000
DAC beats), so the case should take one to a few hours on the whole build.

Caveats
-------

- The slow and fast standard-cell libraries of the platform do not carry the same timing arcs
  for some XOR, XNOR and half-adder cells, and OpenSTA warns about every such cell when it
  links the fast corner. The slow corner, which sets every setup figure above, is not affected.
- Before placement the flow reports slew and capacitance violations on the unbuffered reset
  net and on the start tap that ``lbg_cfr_stage`` sends to its eight CPGs. The start tap and
  the take and switch enables of ``lbg_beam_switcher`` now come from flops. The figures above
  were measured before that change and have not been repeated on it. The resizer buffers both nets after placement.
- Instance caching in the slang frontend is still marked experimental by its authors. The
  check that it changes nothing is ``make netlist-test`` on the synthesized netlist.
- A routed unit is timed with its ports late at 20 % of the period and early at the clock
  edge. The true budget at a unit boundary is set by its neighbours, so a unit result says
  nothing about paths that cross units. The early edge ignores that a neighbour's flop sits on
  the same clock tree as the unit's own, so the hold buffers on the inputs of a unit are more
  than the block would need.
