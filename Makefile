# Lint, elaboration, simulation and test entry points, run from the repository root

SHELL := /bin/bash
.DEFAULT_GOAL := test

JOBS ?= $(shell nproc)
BUILD_DIR ?= build
BUILDS ?= large small
TOP ?= lbg_top
LIST_large ?= rtl/lbg_large.f
LIST_small ?= rtl/lbg_small.f
MODELS ?= rtl/lbg_sim_models.f
STUBS ?= syn/macro_stubs.v
WAIVERS ?= rtl/lint_waivers.vlt

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3

# Checkers go into every simulation, their binds last
CHECKERS := $(filter-out dv/chk/lbg_binds.sv,$(sort $(wildcard dv/chk/*.sv))) dv/chk/lbg_binds.sv

# Warnings are fatal in lint only, and X and initial values are randomized from the run-time
# seed (+verilator+seed+N +verilator+rand+reset+2)
VERILATOR_SIM_FLAGS ?= --binary -j $(JOBS) --assert --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style

# Top-level testbench
SIM_BUILD ?= large
TB_TOP ?= lbg_tb
TB_FILES ?= dv/tb/lbg_tb_plant_pkg.sv dv/tb/lbg_tb_force_pkg.sv dv/tb/lbg_tb_pkg.sv \
	dv/tb/lbg_tb_if.sv dv/tb/lbg_tb.sv dv/tb/lbg_tb_force.sv
SIM_FLAGS ?=

.PHONY: lint elab test sim help

help:
	@echo "make lint | elab | test | sim [SIM_BUILD=large|small] | unit-<name>[-small] | solver-accuracy | closed-loop-model | closed-loop | coverage | coverage-large | formal | mutants"

# Lint
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) $(WAIVERS) -f $(LIST_$*) -f $(MODELS)
	$(SLANG) -q -Werror --top $(TOP) -f $(LIST_$*) -f $(MODELS)
	@echo "lint $*: clean under verilator -Wall and slang"

# Elaboration
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	@LBG_FLIST=$(LIST_$*) LBG_TOP=$(TOP) LBG_STUBS=$(STUBS) LBG_STAT=$(BUILD_DIR)/elab/$*.stat \
	  TMPDIR=/tmp $(YOSYS) -q -l $(BUILD_DIR)/elab/$*.log -c syn/elab.tcl \
	  || { echo "elab $*: FAIL, see $(BUILD_DIR)/elab/$*.log"; exit 1; }
	@echo "elab $*: $(TOP) read, no latch, loop, undriven or multiply driven net," \
	  "$$(grep -E '^ +[0-9]+ +cells$$' $(BUILD_DIR)/elab/$*.stat | tail -1 | xargs)"

# Coverage builds: every unit testbench, and the top-level testbench of the builds in
# COVERAGE_TOP, carry line, branch and user coverage, so make coverage merges what make test
# wrote. dv/coverage.vlt leaves the line and branch points out of dv/, which only slow the runs.
# Such a build links V*.real and puts dv/coverage_wrapper.sh in the binary's place, which gives
# each run its own data file in LBG_COV_DIR. COVERAGE_FLAGS= builds without coverage.
COVERAGE_FLAGS ?= --coverage-line --coverage-user dv/coverage.vlt
COVERAGE_TOP ?= small

# $(call verilate,MDIR,BINARY,COVERED,ARGUMENTS): a plain build removes what a coverage build left
verilate = mkdir -p $(1) && $(if $(and $(COVERAGE_FLAGS),$(3)), \
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) $(COVERAGE_FLAGS) --Mdir $(1) -o $(2).real $(4) \
	  && install -m 755 dv/coverage_wrapper.sh $(1)/$(2), \
	if [ -e $(1)/$(2).real ]; then rm -f $(1)/$(2) $(1)/$(2).real; fi; \
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --Mdir $(1) -o $(2) $(4))

# Top-level testbench against one build
sim:
	$(call verilate,$(BUILD_DIR)/sim_$(SIM_BUILD),V$(TB_TOP),$(filter $(SIM_BUILD),$(COVERAGE_TOP)), \
	  --top-module $(TB_TOP) $(SIM_FLAGS) +incdir+dv/tb -f $(LIST_$(SIM_BUILD)) -f $(MODELS) \
	  $(CHECKERS) $(TB_FILES))

# Unit testbenches: dv/unit/<name>/files.f lists everything, the top is tb_<name>
unit-%-small:
	$(call verilate,$(BUILD_DIR)/unit_$*_small,Vtb,unit,+define+LBG_SMALL --top-module tb_$* \
	  -f dv/unit/$*/files.f)

unit-%:
	$(call verilate,$(BUILD_DIR)/unit_$*,Vtb,unit,--top-module tb_$* -f dv/unit/$*/files.f)

# Tests. make test runs the CI suite of dv/tests.py and make test-long, outside CI, the long
# runs of the large build that have their twins in the small build.
.PHONY: test-long
test:
	$(PYTHON) dv/run_tests.py -j $(JOBS)

test-long:
	$(PYTHON) dv/run_tests.py --suite long -j $(JOBS)

# Solver accuracy against SciPy over the whole condition sweep, with the coefficients from the
# solver unit testbench (make test runs a shorter sweep)
.PHONY: solver-accuracy
solver-accuracy: unit-solver
	$(PYTHON) dv/model/solver_accuracy.py --per-condition 10 --seed 2 \
	  --rtl $(BUILD_DIR)/unit_solver/Vtb --out $(BUILD_DIR)/solver_accuracy

# Closed loop of the reference model against the testbench plant, both builds, outside CI. It
# fails when a beam misses the NMSE or ACLR target after its six iterations. The figures do
# not depend on JOBS, which only spreads the measurement streams of a set over processes.
.PHONY: closed-loop-model
closed-loop-model:
	$(PYTHON) dv/model/closed_loop.py --build large --beams 2 --iterations 6 --seed 1 --jobs $(JOBS)
	$(PYTHON) dv/model/closed_loop.py --build small --beams 2 --iterations 6 --seed 1 --jobs $(JOBS)

# Synthesis and layout on ASAP7 with OpenROAD-flow-scripts in FLOW_HOME. SYN_TOP picks a unit
# as the top, SYN_PARAMS sets its parameters (NAME VALUE pairs) and SYN_EXCLUDE drops sources
# from the list for such a run.
BUILD ?= large
SYN_TOP ?= lbg_top
SYN_PARAMS ?=
SYN_EXCLUDE ?=
PNR_BUILD ?= small
NUM_CORES ?= 2

SYN_WORK = $(abspath $(BUILD_DIR)/synth/$(BUILD)_$(SYN_TOP))
SYN_ARGS = WORK_HOME=$(SYN_WORK) LBG_TOP=$(SYN_TOP) LBG_SOURCES=$(SYN_WORK)/sources.mk \
	LBG_RESET_UNTIMED=1
ORFS = env -u MAKEFLAGS -u MFLAGS TMPDIR=/tmp $(MAKE) --no-print-directory \
	-f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk NUM_CORES=$(NUM_CORES)

.PHONY: synth pnr flow-check

flow-check:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" \
	  || { echo "FLOW_HOME does not point to OpenROAD-flow-scripts"; exit 1; }

synth: flow-check
	rm -rf $(SYN_WORK)
	@mkdir -p $(SYN_WORK)
	$(PYTHON) syn/prepare.py $(LIST_$(BUILD)) $(SYN_WORK) --exclude $(SYN_EXCLUDE) \
	  --params "$(SYN_PARAMS)"
	$(ORFS) $(SYN_ARGS) synth
	$(ORFS) $(SYN_ARGS) LBG_STA_STAGE=1_synth run RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=lbg_sta
	@cat $(SYN_WORK)/reports/asap7/lbg/base/lbg_sta_summary.txt

# Layout unit by unit on the small build, because the whole small build is past what the
# flow routes in reasonable time. Each unit goes to a routed, extracted design and is timed
# at both corners with the reset tree timed. Units past about 60,000 cells are laid out
# through their leaves, lbg_quality at a reduced filter size and lbg_neq_basis with two of its
# eight branches (PNR_PARAMS_<unit>). Runs outside CI and takes hours.
PNR_DATAPATH = lbg_regs lbg_hb_interp lbg_cfr_detect lbg_cfr_cpg lbg_magnitude lbg_recip \
	lbg_gmp_branch lbg_beam_store lbg_beam_switcher lbg_chain_credit
PNR_CAPTURE = lbg_capture
PNR_ADAPT = lbg_adapt_reader lbg_farrow lbg_align_mac lbg_align_gain \
	lbg_align_select lbg_obs_equalizer lbg_obs_error lbg_obs_lowpass lbg_obs_output \
	lbg_quality lbg_neq_basis lbg_neq_mac lbg_fp32_fma lbg_solver_conv lbg_solver_decode \
	lbg_solver_seq lbg_solver_issue lbg_lut_compiler lbg_adapt_ctrl lbg_adapt_ctrl_regs \
	lbg_adapt_regs lbg_adapt_store_arb
PNR_UNITS ?= $(PNR_DATAPATH) $(PNR_CAPTURE) $(PNR_ADAPT)
PNR_PARAMS_lbg_quality = Taps 2
PNR_PARAMS_lbg_neq_basis = Branches 2
# Flow settings of single units. The 24 buffer macros of lbg_capture leave channels too narrow
# for the wire buffers between them at the default halo and utilization.
PNR_FLOW_lbg_capture = CORE_UTILIZATION=25 MACRO_PLACE_HALO="7 7"

pnr: $(addprefix pnr-,$(PNR_UNITS))
	$(PYTHON) syn/pnr_table.py $(addprefix $(BUILD_DIR)/pnr/$(PNR_BUILD)_,$(PNR_UNITS))

# Results table of the layouts in build/pnr, failing on a missing or unreadable report
.PHONY: pnr-table
pnr-table:
	$(PYTHON) syn/pnr_table.py $(addprefix $(BUILD_DIR)/pnr/$(PNR_BUILD)_,$(PNR_UNITS))

pnr-%: flow-check
	rm -rf $(BUILD_DIR)/pnr/$(PNR_BUILD)_$*
	@mkdir -p $(BUILD_DIR)/pnr/$(PNR_BUILD)_$*
	$(PYTHON) syn/prepare.py $(LIST_$(PNR_BUILD)) $(BUILD_DIR)/pnr/$(PNR_BUILD)_$* \
	  --exclude $(SYN_EXCLUDE) --params "$(PNR_PARAMS_$*)"
	$(ORFS) $(call PNR_ARGS,$*) finish
	$(ORFS) $(call PNR_ARGS,$*) LBG_STA_STAGE=6_final LBG_STA_STRICT=1 \
	  run RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=lbg_sta
	@cat $(BUILD_DIR)/pnr/$(PNR_BUILD)_$*/reports/asap7/lbg/base/lbg_sta_summary.txt

PNR_ARGS = WORK_HOME=$(abspath $(BUILD_DIR)/pnr/$(PNR_BUILD)_$(1)) LBG_TOP=$(1) \
	LBG_SOURCES=$(abspath $(BUILD_DIR)/pnr/$(PNR_BUILD)_$(1))/sources.mk $(PNR_FLOW_$(1))

# Simulation of a synthesized netlist of the small build in Icarus, outside CI. NETLIST_TOP
# picks the top (lbg_top, or lbg_regs or lbg_chain for the unit runs of netlist-x) and NETLIST
# its netlist. dv/netlist/lean_cells.py inlines lean models of the PDK's cells into a copy of
# the netlist, because the PDK's own models need more memory than our machine has for the
# whole build. netlist-x starts the netlist from unknown state and checks every control output
# from reset on.
# netlist-test plays top-level cases on lbg_top with the script operations that need no
# testbench class, against the model's vectors. netlist-cells-check compares every lean cell
# with the PDK's model, and netlist-compare runs lbg_regs on both and compares its outputs. The
# bound checkers reach into the RTL hierarchy and are left out. Verilator is not used here,
# because it needs hours to build a netlist of this size.
NETLIST_TOP ?= lbg_top
NETLIST ?= $(abspath $(BUILD_DIR)/synth/small_$(NETLIST_TOP)/results/asap7/lbg/base/1_2_yosys.v)
NETLIST_CELLS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*.v))
NETLIST_MACROS = $(shell grep -v '^//' $(MODELS))
NETLIST_PACKAGES = rtl/common/lbg_pkg.sv rtl/regs/lbg_reg_pkg.sv
NETLIST_LEAN = $(BUILD_DIR)/netlist/$(NETLIST_TOP)_lean.v
NETLIST_X_TB_lbg_top = lbg_netlist_x_tb
NETLIST_X_TB_lbg_regs = lbg_netlist_regs_tb
NETLIST_X_TB_lbg_chain = lbg_netlist_chain_tb
NETLIST_X_TB = $(NETLIST_X_TB_$(NETLIST_TOP))
NETLIST_CASES ?= tx_off_edges
NETLIST_SEED ?= 1
NETLIST_TRANSFERS ?= 2000
IVERILOG ?= iverilog
VVP ?= vvp
NETLIST_COMPILE = $(IVERILOG) -g2012 -DLBG_SMALL $(NETLIST_PACKAGES) $(NETLIST_MACROS)

.PHONY: netlist-check netlist-lean netlist-x netlist-test netlist-cells-check netlist-compare
netlist-check: flow-check
	@test -f $(NETLIST) || { echo "no netlist $(NETLIST), run make synth BUILD=small" \
	  "SYN_TOP=$(NETLIST_TOP)"; exit 1; }
	@test -n "$(NETLIST_CELLS)" || { echo "no ASAP7 cell models in $(FLOW_HOME)"; exit 1; }

netlist-lean: netlist-check
	$(PYTHON) dv/netlist/lean_cells.py $(NETLIST_CELLS) --netlist $(NETLIST) --out $(NETLIST_LEAN)

netlist-x: netlist-lean
	@test -n "$(NETLIST_X_TB)" || { echo "no netlist-x testbench for $(NETLIST_TOP)"; exit 1; }
	@mkdir -p $(BUILD_DIR)/netlist_x
	$(NETLIST_COMPILE) -s $(NETLIST_X_TB) -o $(BUILD_DIR)/netlist_x/$(NETLIST_TOP)_sim \
	  $(NETLIST_LEAN) dv/netlist/$(NETLIST_X_TB).sv
	$(VVP) -n $(BUILD_DIR)/netlist_x/$(NETLIST_TOP)_sim | tee $(BUILD_DIR)/netlist_x/$(NETLIST_TOP).log
	@grep -q '^PASS' $(BUILD_DIR)/netlist_x/$(NETLIST_TOP).log

netlist-test: netlist-lean
	@test "$(NETLIST_TOP)" = lbg_top || { echo "netlist-test plays lbg_top cases only"; exit 1; }
	@mkdir -p $(BUILD_DIR)/netlist_test
	$(NETLIST_COMPILE) -s lbg_netlist_tb -o $(BUILD_DIR)/netlist_test/sim \
	  $(NETLIST_LEAN) dv/netlist/lbg_netlist_tb.sv
	$(PYTHON) dv/model/gen_cases.py --build small --out $(BUILD_DIR)/cases \
	  $(addprefix --case ,$(NETLIST_CASES))
	for c in $(NETLIST_CASES); do \
	  $(VVP) -n $(BUILD_DIR)/netlist_test/sim +case=$(BUILD_DIR)/cases/small/$$c \
	    | tee $(BUILD_DIR)/netlist_test/$$c.log; \
	  grep -q '^PASS' $(BUILD_DIR)/netlist_test/$$c.log || exit 1; \
	done

# Line and branch coverage of rtl/ from the data that make test wrote on the coverage builds of
# the unit testbenches and the small build's top-level testbench. It fails under 90% of lines or
# branches, when a cover point of doc/test_plan.rst has no hit, and when a test of those builds
# failed or left no data file.
.PHONY: coverage coverage-large
coverage: test
	$(PYTHON) dv/coverage.py --out $(BUILD_DIR)/cov

# The same with the top-level cases of the large build as well, outside CI. It runs make test
# and make test-long again with the large build's top-level testbench built with coverage.
coverage-large:
	$(MAKE) --no-print-directory test test-long COVERAGE_TOP="small large"
	$(PYTHON) dv/coverage.py --out $(BUILD_DIR)/cov_large --large

# SymbiYosys proofs and the random run of their concurrent forms. The FIFO, skid and switcher
# queue properties are full proofs (abc pdr), and so are the beam store's write and preload rules
# and the switcher's take rules at 2 beams and 4-entry LUTs. The switcher's LUT and preload
# properties at full size and its switch, lane and read properties at 2 beams are bounded at the
# depths in lbg_beam_switcher.sby and lbg_beam_switch.sby, and cover runs show what lies inside
# those depths. The chain stream properties are full proofs at FIFO depths 4 and 3 with one and
# two beats per input beat. A failed, undecided or timed-out proof fails the target.
FORMAL_DIR = $(abspath $(BUILD_DIR))/formal
SBY ?= sby
FORMAL_TIMEOUT ?= 600
FORMAL_PROOFS = formal-beam_switcher-lut formal-beam_switch-select formal-beam_switch-switch \
	formal-beam_switcher-reach formal-beam_switch-preload formal-beam_switch-sched \
	formal-beam_switch-reach formal-beam_store-prove formal-beam_store-reach \
	formal-beam_switcher-queue formal-fifo-prove_d4 formal-fifo-prove_d3 formal-skid-prove \
	formal-chain_stream-large formal-chain_stream-small formal-chain_stream-large_d3 \
	formal-chain_stream-small_d3
FORMAL_SIM_FILES = rtl/common/lbg_pkg.sv rtl/common/lbg_ram_1r1w.sv rtl/common/lbg_ram_1rw.sv \
	rtl/macro_models/fakeram7_256x256.sv rtl/common/lbg_fifo.sv rtl/common/lbg_skid.sv \
	rtl/chain/lbg_chain_credit.sv dv/chk/lbg_chain_stream_chk.sv dv/formal/lbg_chain_stream_formal.sv \
	rtl/beam/lbg_beam_store.sv rtl/beam/lbg_beam_switcher.sv dv/chk/lbg_beam_switch_chk.sv \
	dv/chk/lbg_beam_store_chk.sv dv/formal/lbg_fifo_formal.sv dv/formal/lbg_skid_formal.sv \
	dv/formal/lbg_beam_switch_formal.sv dv/formal/lbg_beam_store_formal.sv dv/formal/tb_formal.sv

.PHONY: formal formal-sim $(FORMAL_PROOFS)

# The proofs run FORMAL_JOBS at a time, because the beam proofs are each a minute or two
FORMAL_JOBS ?= 3

formal:
	@$(MAKE) --no-print-directory -j $(FORMAL_JOBS) $(FORMAL_PROOFS) BUILD_DIR=$(BUILD_DIR)
	@$(MAKE) --no-print-directory formal-sim BUILD_DIR=$(BUILD_DIR)
	@echo "formal: every proof passed, see $(FORMAL_DIR)"

$(FORMAL_PROOFS): formal-%:
	@mkdir -p $(FORMAL_DIR)
	@unit=$(word 1,$(subst -, ,$*)); task=$(word 2,$(subst -, ,$*)); \
	  cd dv/formal && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) $(SBY) -f \
	  -d $(FORMAL_DIR)/$${unit}_$${task} lbg_$${unit}.sby $${task} > $(FORMAL_DIR)/$${unit}_$${task}.log 2>&1; \
	  rc=$$?; grep -E "summary: (engine|Elapsed clock)|DONE" $(FORMAL_DIR)/$${unit}_$${task}.log \
	  | sed "s/^SBY *[0-9:]* //"; \
	  if [ $$rc -ne 0 ]; then echo "ERROR: formal $${unit} $${task} failed (rc $$rc)"; exit 1; fi

formal-sim:
	@mkdir -p $(FORMAL_DIR)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -j 2 --top-module tb_formal -Mdir $(FORMAL_DIR)/sim \
	  -o Vtb $(FORMAL_SIM_FILES) > $(FORMAL_DIR)/sim_build.log 2>&1 \
	  || { echo "ERROR: formal-sim build failed, see $(FORMAL_DIR)/sim_build.log"; exit 1; }
	$(FORMAL_DIR)/sim/Vtb +verilator+seed+1 +verilator+rand+reset+2

# Closed loop of the design on the testbench plant, calibrated and scheduled by the testbench
# firmware, outside CI, each build in one simulation with N = 8,064. The small build adapts both
# beams of its chain. The large build runs all four chains together, each with two beams
# back-to-back, and adapts one beam a chain (CLOSED_LOOP_LARGE): beam 0 on chains 0 and 2 and
# beam 1 on chains 1 and 3. Adapting all eight was estimated at 5 hours at the CI smoke run's
# speed and one a chain at 2.5 hours (dv/tb/README.rst, run time). The simulators are make sim's,
# without coverage, because -O2 and four threads both ran slower than its -Os and one thread. It
# fails when a beam misses a target after its six iterations or a run does not complete.
CLOSED_LOOP = $(PYTHON) dv/model/closed_loop_tb.py --beams 2 --iterations 6 --seed 1 \
	--count 8064 --captures 4 --trial-captures 4 --out $(BUILD_DIR)/closed_loop_tb
CLOSED_LOOP_LARGE ?= --one-beam

.PHONY: closed-loop
closed-loop:
	$(MAKE) sim SIM_BUILD=small BUILD_DIR=$(BUILD_DIR) COVERAGE_TOP=
	$(MAKE) sim SIM_BUILD=large BUILD_DIR=$(BUILD_DIR) COVERAGE_TOP=
	@status=0; \
	$(CLOSED_LOOP) --build small --sim $(BUILD_DIR)/sim_small/V$(TB_TOP) || status=1; \
	$(CLOSED_LOOP) --build large $(CLOSED_LOOP_LARGE) --sim $(BUILD_DIR)/sim_large/V$(TB_TOP) \
	  || status=1; \
	exit $$status

# Planted one-line RTL faults of dv/mutants/mutants.rst, each built and run against its test in
# its own copy under BUILD_DIR/mutants, or proved equivalent again where the table says so. It
# fails when a mutant survives that the table does not waive or prove equivalent, when a proof
# fails, or when a mutant cannot be built or run. The copies build without coverage, which
# would only slow their builds and runs.
.PHONY: mutants
mutants:
	COVERAGE_FLAGS= $(PYTHON) dv/mutants.py --work $(BUILD_DIR)/mutants -j $(JOBS)
