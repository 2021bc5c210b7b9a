export PLATFORM         = asap7
export DESIGN_NAME      = tic_top
export DESIGN_NICKNAME  = tic_top

TIC_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

# SOURCES
export VERILOG_FILES        = $(addprefix $(TIC_ROOT)/,$(filter-out +incdir+%,$(shell cat $(TIC_ROOT)/rtl/tic_top.f)))
export VERILOG_INCLUDE_DIRS = $(TIC_ROOT)/rtl
export SDC_FILE             = $(TIC_ROOT)/syn/constraint.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE    :=
export NUM_CORES         := $(shell nproc)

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
