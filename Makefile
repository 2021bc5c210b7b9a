# Lint, elaboration and synthesis of tic_top.

TOP       := tic_top
FILE_LIST := rtl/tic_top.f
BUILD     := build/top
WAIVERS   := syn/verilator_waivers.vlt

.PHONY: lint lint-verilator lint-slang elab test test-units test-top coverage spur calmodel converge \
  bwmodel filters mutants synth clean

# LINT
lint: lint-verilator lint-slang lint-format

lint-verilator:
	verilator --lint-only -Wall $(WAIVERS) -f $(FILE_LIST) --top-module $(TOP)

# The two extra warnings catch undriven variables, which the elaboration sees only as X.
lint-slang:
	slang -f $(FILE_LIST) --top $(TOP) -Wunassigned-variable -Wundriven-net -Werror

# Verible layout of every RTL file. To reformat, run
#   verible-verilog-format --flagfile=syn/verible.flags --inplace <files>
# The syntax pass is needed because --verify passes a file that does not parse. The formatter
# takes several files only with --inplace, which writes nothing under --verify.
VERIBLE_FLAGS := syn/verible.flags
RTL_SOURCES   := $(sort $(wildcard rtl/*.sv rtl/*.svh rtl/lib/*.sv rtl/lib/*.svh))

.PHONY: lint-format
lint-format:
	verible-verilog-syntax $(RTL_SOURCES)
	verible-verilog-format --flagfile=$(VERIBLE_FLAGS) --verify --inplace $(RTL_SOURCES)

# ELABORATION
# The Yosys front end fails on latches outside the clock gate, logic loops, and undriven or
# multiply driven nets. Three constraint checks follow, which need no synthesis:
# every line of syn/constraint.sdc that can change a hold check must be one of its clock, port
# delays and asynchronous inputs, every synchronous input of tic_top must reach a setup and a
# hold check in the logic of tic_top with its units as shells, timed with that SDC, and the hold
# checks of the unit SDC must compose across every connection between units with the skew
# allowance.
GLUE_DIR       := $(BUILD)/glue
GLUE_UNITS     := tic_ingest tic_gocorr tic_skewcorr tic_core_cfg tic_qual tic_batch_align \
  tic_gain_est tic_off_est tic_skew_est tic_div tic_lms tic_coef tic_capture tic_reg_file \
  tic_core_ctrl
# Skew between the clocks of two units at BC that every connection must tolerate, with the
# clock uncertainty of the assembled core still charged at the receiving flop.
SKEW_ALLOWANCE := 25

elab:
	mkdir -p $(GLUE_DIR)
	FILE_LIST=$(FILE_LIST) yosys -q -l $(BUILD)/elab.log -c syn/elab.tcl
	FILE_LIST=$(FILE_LIST) GLUE_DIR=$(GLUE_DIR) GLUE_UNITS="$(GLUE_UNITS)" \
	  yosys -q -l $(GLUE_DIR)/glue.log -c syn/top_glue.tcl
	syn/budget_check.py --hold-top syn/constraint.sdc
	GLUE_DIR=$(GLUE_DIR) GLUE_UNITS="$(GLUE_UNITS)" SDC_FILE=syn/constraint.sdc \
	  sta -no_init -exit syn/top_inputs.tcl > $(GLUE_DIR)/inputs.log 2>&1; \
	  status=$$?; grep -E "^(pass|FAIL|Error|top inputs)" $(GLUE_DIR)/inputs.log; \
	  [ $$status -eq 0 ] && grep -q "^top inputs: .*, 0 checks missing$$" $(GLUE_DIR)/inputs.log
	syn/budget_check.py --hold $(SKEW_ALLOWANCE) syn/units/constraint.sdc

# TESTS
# Unit testbenches and generated-file checks run beside the top-level build and tests, and their
# report is printed after the top-level one. Each script prints its own summary line, and the
# target fails when either has a failure.
test:
	@mkdir -p build; status=0; \
	dv/run_units.sh > build/test-units.log 2>&1 & units=$$!; \
	dv/run_tests.sh || status=1; \
	wait $$units || status=1; \
	cat build/test-units.log; \
	exit $$status

test-units:
	dv/run_units.sh

test-top:
	dv/run_tests.sh

# COVERAGE
# The top-level tests are built with cover point counters, and with line and branch counters in
# rtl/ (dv/coverage.vlt), unless COVERAGE=0 is given. make coverage merges and counts the data of
# the last make test with verilator_coverage and fails when a run left none.
test test-top: export COVERAGE ?= 1

coverage:
	python3 scripts/coverage.py --build build/tb

# Float and bit-accurate spur sweep of the skew cascade
spur:
	python3 scripts/cascade_model.py

# Float model of the whole calibration loop from reset, about a minute
calmodel:
	python3 scripts/calibration_model.py

# Convergence sweep from reset, not run in CI: every tone and skew pattern in both modes, and
# the skew estimate error on every pattern. About 40 s a run.
converge:
	BUILD=build/converge LIST=dv/tests/sweep.txt dv/run_tests.sh

# Float model of the bandwidth-mismatch loop: detector gain, the tone sweep from reset with the
# equalizer automatic and in bypass, and the noise runs to 2^23 samples per channel. Not run in
# CI, two worker processes.
bwmodel:
	OMP_NUM_THREADS=1 OPENBLAS_NUM_THREADS=1 python3 scripts/bweq_model.py --noise

# Regenerates rtl/tic_filter_pkg.sv and rtl/tic_bweq_pkg.sv
filters:
	python3 scripts/design_filters.py
	python3 scripts/design_bweq.py

# MUTANTS
# Deliberate one-line faults from dv/mutants/mutants.tsv, each run on a copy of the RTL
# against its unit test, or against a short top-level test for tic_top, tic_core_cfg and
# tic_batch_align, which have no testbench of their own. Only units whose tests pass are listed.
MUTANT_UNITS := ingest framer gocorr coef skewcorr regs qual lib div gain_est off_est skew_est lms \
  capture top core_cfg batch_align

mutants:
	python3 scripts/mutants.py run $(MUTANT_UNITS)

# FORMAL
# SymbiYosys proofs of dv/formal. Each prints PASS or FAIL, logs in build/formal.
.PHONY: formal
formal:
	dv/formal/run.sh

# SYNTHESIS
# make synth runs the synthesis step of the OpenROAD flow on $(SYNTH_TOP) up to the netlist,
# results in $(BUILD)/orfs, then times the netlist block by block with OpenSTA, summaries in
# $(BUILD)/timing, and checks every connection between blocks against one period less the
# wire allowance (budget.txt there). make synth-flat loads the whole netlist into OpenROAD
# instead and times it flat with syn/report.tcl, which needs more memory than a shared machine
# has. Every synthesis run is held to 9 GB of address space.
SYNTH_TOP      ?= tic_top
SYNTH_MEMORY   := 9000000000
SYNTH_LIMIT    := prlimit --as=$(SYNTH_MEMORY)
SYNTH_FLOW     := $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  SYNTH_TOP=$(SYNTH_TOP) WORK_HOME=$(CURDIR)/$(BUILD)/orfs
SYNTH_NETLIST  := $(CURDIR)/$(BUILD)/orfs/results/asap7/$(SYNTH_TOP)/base/1_2_yosys.v
WIRE_ALLOWANCE := 300

.PHONY: synth-flat synth-timing gatesim gatesim-x
synth:
	mkdir -p $(BUILD)/orfs
	$(SYNTH_LIMIT) $(SYNTH_FLOW) $(SYNTH_NETLIST)
	$(MAKE) synth-timing

# timing and budget check of the netlist of the last make synth
synth-timing:
	status=0; \
	syn/time_blocks.sh $(SYNTH_NETLIST) $(BUILD)/timing || status=1; \
	syn/budget_check.py $(BUILD)/timing $(WIRE_ALLOWANCE) syn/units/constraint.sdc \
	  syn/units/config.mk \
	  > $(BUILD)/timing/budget.txt || status=1; \
	grep -v "^pass" $(BUILD)/timing/budget.txt; \
	exit $$status

synth-flat:
	mkdir -p $(BUILD)/orfs
	$(SYNTH_LIMIT) $(SYNTH_FLOW) synth

# GATE-LEVEL SIMULATION
# Both run on the netlist of the last make synth. make gatesim runs one top-level test with
# Verilator through the ports of tic_top, each process held to 6 GB of address space, and
# make gatesim-x starts the netlist from X in Icarus, held to 10 GB, and checks that it leaves
# every reset with known control outputs. GATE_RTL names units that make gatesim takes from
# their RTL instead of the netlist (GATE_RTL=tic_skewcorr), and GATE_WORD the shared modules of
# the skew corrector that make gatesim-x takes at word level (the filters and stages by default).
GATE_LIMIT   := prlimit --as=6000000000
GATE_X_LIMIT := prlimit --as=10000000000
GATE_TEST    ?= bypass
GATE_SEED    ?= 41
GATE_RTL     ?=

gatesim:
	GATE_RTL="$(GATE_RTL)" $(GATE_LIMIT) dv/gate/gatesim.sh build/gate/sim $(GATE_TEST) \
	  $(GATE_SEED) $(SYNTH_NETLIST)

gatesim-x:
	$(GATE_X_LIMIT) dv/gate/gatesim_x.sh build/gate/x $(SYNTH_NETLIST)

gate-equiv:
	dv/gate/ingest_eq.sh build/gate/equiv $(SYNTH_NETLIST)

clean:
	rm -rf $(BUILD)

# UNIT SYNTHESIS
# Every unit synthesized as its own top at the slow corner, then timed with OpenSTA on the
# netlist. Three runs at a time, results in build/synth/<unit>, timing in doc/timing.rst.
SYNTH_UNITS := tic_gocorr tic_coef tic_ingest tic_reg_file tic_core_ctrl tic_qual tic_div \
  tic_gain_est tic_off_est tic_skew_est tic_lms tic_capture skew_filter_d skew_stage_4 \
  tic_core_cfg tic_batch_align

.PHONY: synth-units
synth-units:
	$(MAKE) -j3 -k $(addprefix synth-unit-,$(SYNTH_UNITS))
	@cat $(foreach unit,$(SYNTH_UNITS),build/synth/$(unit)/summary.txt)

synth-unit-%:
	rm -f build/synth/$*/summary.txt
	mkdir -p build/synth/$*
	$(SYNTH_LIMIT) $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/units/config.mk UNIT=$* \
	  WORK_HOME=$(CURDIR)/build/synth/$* synth > build/synth/$*/flow.log 2>&1
	$(SYNTH_LIMIT) $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/units/config.mk UNIT=$* \
	  WORK_HOME=$(CURDIR)/build/synth/$* RUN_SCRIPT=$(CURDIR)/syn/units/report.tcl \
	  RUN_LOG_NAME_STEM=unit_timing run >> build/synth/$*/flow.log 2>&1

# LAYOUT
# make pnr-unit-<unit> takes one unit through the OpenROAD flow to a routed block, with the
# config and SDC of the unit runs, then times it at both corners and writes
# build/pnr/<unit>/summary.txt. One layout at a time, three threads, 14 GB of address space.
# Detailed routing of skew_filter_d needs 7.5 GB of resident memory and more address space,
# so the former 8 GB limit stopped it.
# Units past 40,000 cells are taken by their parts, and the parts of tic_skewcorr are its
# shared filters, stages and windows (syn/units/config.mk).
PNR_SKEWCORR := skew_filter_d1 skew_filter_d2 skew_filter_e2_s1 skew_filter_d3 skew_filter_e2 \
  skew_filter_d skew_filter_e3 skew_stage_1 skew_stage_2 skew_stage_4 skew_window_x skew_window_s \
  skew_window_s3
PNR_QUAL     := tic_qual_flags tic_qual_power tic_qual_reject
PNR_COEF     := tic_coef_builder
PNR_UNITS    := tic_core_ctrl tic_ingest tic_gocorr $(PNR_SKEWCORR) tic_core_cfg $(PNR_QUAL) \
  tic_batch_align tic_gain_est tic_off_est tic_skew_est tic_div tic_lms $(PNR_COEF) tic_capture \
  tic_reg_file
PNR_CORES    ?= 3
PNR_LIMIT    := prlimit --as=14000000000
PNR_FLOW      = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/units/config.mk UNIT=$* \
  WORK_HOME=$(CURDIR)/build/pnr/$* NUM_CORES=$(PNR_CORES) UNIT_LAYOUT=1

.PHONY: pnr
pnr:
	status=0; \
	for unit in $(PNR_UNITS); do $(MAKE) pnr-unit-$$unit || status=1; done; \
	grep -H "^result" $(foreach unit,$(PNR_UNITS),build/pnr/$(unit)/summary.txt); \
	exit $$status

# The summary is written even when the flow stops, and then names what is missing.
pnr-unit-%:
	rm -rf build/pnr/$*
	mkdir -p build/pnr/$*
	status=0; \
	$(PNR_LIMIT) $(PNR_FLOW) finish > build/pnr/$*/flow.log 2>&1 && \
	$(PNR_LIMIT) $(PNR_FLOW) RUN_SCRIPT=$(CURDIR)/syn/pnr/corners.tcl \
	  RUN_LOG_NAME_STEM=pnr_corners run >> build/pnr/$*/flow.log 2>&1 || status=1; \
	python3 syn/pnr/summary.py build/pnr/$* $* build/pnr/$*/summary.txt || status=1; \
	exit $$status
