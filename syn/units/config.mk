export PLATFORM = asap7

UNIT ?= tic_gocorr

TIC_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../..)

# UNITS
# A unit is a module synthesized as its own top. The skew corrector is too large for one run,
# so its 61-tap D filter on s3 and its step 4 multiply-and-sum are taken as tops with the
# parameters tic_skewcorr gives them.
PACKAGES := tic_pkg.sv tic_filter_pkg.sv tic_reg_pkg.sv tic_skew_pkg.sv

files_tic_gocorr     := tic_gocorr.sv
files_tic_coef       := tic_coef_builder.sv tic_coef.sv
files_tic_ingest     := lib/tic_sync2.sv tic_framer.sv tic_ingest.sv
files_tic_reg_file   := tic_reg_file.sv
files_tic_core_ctrl  := tic_core_ctrl.sv
files_tic_qual       := tic_qual.sv
files_tic_div        := tic_div.sv
files_tic_gain_est   := tic_gain_est.sv
files_tic_off_est    := tic_off_est.sv
files_tic_skew_est   := tic_skew_est_seq.sv tic_skew_est.sv
files_tic_lms        := tic_lms_step.sv tic_lms.sv

top_skew_filter_d    := tic_skew_filter
files_skew_filter_d  := tic_skew_tree.sv tic_skew_filter.sv
params_skew_filter_d := KIND tic_skew_pkg::FILTER_D IN_W 19 IN_FRAC 2 LEVELS 4

# filt_i, sample_i and valid_i come straight from flops in tic_skewcorr
top_skew_stage_4     := tic_skew_stage
files_skew_stage_4   := tic_skew_stage.sv
params_skew_stage_4  := PRODUCTS 3 OUT_W 16 OUT_SHIFT 19
flops_skew_stage_4   := filt_i sample_i valid_i

export DESIGN_NAME        = $(or $(top_$(UNIT)),$(UNIT))
export DESIGN_NICKNAME    = $(UNIT)
export VERILOG_FILES      = $(addprefix $(TIC_ROOT)/rtl/,$(PACKAGES) $(files_$(UNIT)))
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

# FLOORPLAN
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.55
