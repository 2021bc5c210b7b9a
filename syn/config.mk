export PLATFORM = asap7

TIC_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

# TOP
# SYNTH_TOP selects the top. tic_skewcorr is read from its own files, so that a run on it does
# not depend on units that are being changed.
SYNTH_TOP ?= tic_top

files_tic_top      := $(filter-out +incdir+%,$(shell cat $(TIC_ROOT)/rtl/tic_top.f))
files_tic_skewcorr := $(addprefix rtl/,tic_pkg.sv tic_filter_pkg.sv tic_skew_pkg.sv \
  tic_skew_line.sv tic_skew_window.sv tic_skew_tree.sv tic_skew_filter.sv tic_skew_stage.sv \
  tic_skewcorr.sv)

ifeq ($(files_$(SYNTH_TOP)),)
$(error SYNTH_TOP must be tic_top or tic_skewcorr)
endif

export DESIGN_NAME     = $(SYNTH_TOP)
export DESIGN_NICKNAME = $(SYNTH_TOP)

# SOURCES
export VERILOG_FILES        = $(addprefix $(TIC_ROOT)/,$(files_$(SYNTH_TOP)))
export VERILOG_INCLUDE_DIRS = $(TIC_ROOT)/rtl
export SDC_FILE             = $(TIC_ROOT)/syn/constraint.sdc

# SYNTHESIS
# The run takes JOBS cores, four if unset, because the machine is shared with simulation runs.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE    :=
export NUM_CORES         := $(or $(JOBS),4)

# The lanes of the skew corrector share their filter and stage modules, which keep their
# hierarchy, so each is mapped once. Everything else is flattened.
export SYNTH_CANONICALIZE_TCL = $(TIC_ROOT)/syn/share_modules.tcl
export SHARED_KEEP            = tic_skew_filter tic_skew_stage

# The summary and the path reports are written when the netlist is loaded at the end of
# synthesis.
export POST_SYNTH_TCL = $(TIC_ROOT)/syn/report.tcl

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef
export ADDITIONAL_LIBS  = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# FLOORPLAN
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.55
