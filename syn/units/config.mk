export PLATFORM = asap7

UNIT ?= tic_gocorr

TIC_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../..)

# UNITS
# A unit is a module synthesized as its own top, read from the file list of tic_top so that
# every unit sees the same sources. tic_capture is not in tic_top yet, so its files are added.
# The skew corrector is too large for one run of its own, so its 61-tap D filter on s3 and its
# step 4 multiply-and-sum are taken as tops with the parameters tic_skewcorr gives them.
top_files   := $(filter-out +incdir+%,$(shell cat $(TIC_ROOT)/rtl/tic_top.f))
extra_files := $(filter-out $(top_files),rtl/tic_capture_pkg.sv rtl/tic_capture.sv)

top_skew_filter_d    := tic_skew_filter
params_skew_filter_d := KIND tic_skew_pkg::FILTER_D IN_W 19 IN_FRAC 2 LEVELS 4

# filt_i, sample_i and valid_i come straight from flops in tic_skewcorr
top_skew_stage_4     := tic_skew_stage
params_skew_stage_4  := PRODUCTS 3 OUT_W 16 OUT_SHIFT 19
flops_skew_stage_4   := filt_i sample_i valid_i

export DESIGN_NAME        = $(or $(top_$(UNIT)),$(UNIT))
export DESIGN_NICKNAME    = $(UNIT)
export VERILOG_FILES      = $(addprefix $(TIC_ROOT)/,$(top_files) $(extra_files))
export VERILOG_INCLUDE_DIRS = $(TIC_ROOT)/rtl
export VERILOG_TOP_PARAMS = $(params_$(UNIT))
export SDC_FILE           = $(TIC_ROOT)/syn/units/constraint.sdc
export UNIT_FLOP_INPUTS   = $(flops_$(UNIT))

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE    :=
export NUM_CORES         := $(or $(JOBS),$(shell nproc))

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef
export ADDITIONAL_LIBS  = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# FLOORPLAN
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.55

# LAYOUT
# Hold is repaired on global route parasitics, and the extracted wires after detailed routing
# moved a flop-to-flop path of tic_ingest by a few ps at BC, so repairs keep 20 ps of hold margin.
export HOLD_SLACK_MARGIN = 20
