# Lint, elaboration and synthesis of tic_top.

TOP       := tic_top
FILE_LIST := rtl/tic_top.f
BUILD     := build/top
WAIVERS   := syn/verilator_waivers.vlt

.PHONY: lint lint-verilator lint-slang elab synth clean

# LINT
lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall $(WAIVERS) -f $(FILE_LIST) --top-module $(TOP)

# The two extra warnings catch undriven variables, which the elaboration sees only as X.
lint-slang:
	slang -f $(FILE_LIST) --top $(TOP) -Wunassigned-variable -Wundriven-net -Werror

# ELABORATION
# Front end only, about 40 s. Fails on latches outside the clock gate, logic loops, and
# undriven or multiply driven nets.
elab:
	mkdir -p $(BUILD)
	FILE_LIST=$(FILE_LIST) yosys -q -l $(BUILD)/elab.log -c syn/elab.tcl

# SYNTHESIS
# Runs only the synthesis step of the OpenROAD flow, results in $(BUILD)/orfs.
synth:
	mkdir -p $(BUILD)/orfs
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(CURDIR)/$(BUILD)/orfs synth

clean:
	rm -rf $(BUILD)
