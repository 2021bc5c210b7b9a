export PLATFORM = asap7

UNIT ?= tic_gocorr

TIC_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../..)

# UNITS
# A unit is a module synthesized as its own top, read from the file list of tic_top so that
# every unit sees the same sources. tic_top delays the corrected beat into tic_capture by the
# gocorr and skewcorr latencies only (5 + 45 clocks), not the default of the whole core.
top_files := $(filter-out +incdir+%,$(shell cat $(TIC_ROOT)/rtl/tic_top.f))

params_tic_capture       := CORR_DELAY 50
params_tic_qual_flags    := DELAY 3

# the lane squares and their beat come straight from flops in tic_qual
flops_tic_gain_est       := side_i diff_sq_i

# SKEW CORRECTOR
# The corrector is too large for one run of its own. Each of its shared filters and stages is a
# unit with the parameters tic_skewcorr gives it (SIG_W 19, SIG_FRAC 2, PROD_FRAC 19, tree levels
# 3, 3, 4 and 4 in steps 1 to 4). The E2 filters of steps 3 and 4 and the stages of steps 2 and
# 3 have equal parameters and are one unit each.
top_skew_filter_d1       := tic_skew_filter
params_skew_filter_d1    := KIND tic_skew_pkg::FILTER_D1 IN_W 16 IN_FRAC 0 LEVELS 3
top_skew_filter_d2       := tic_skew_filter
params_skew_filter_d2    := KIND tic_skew_pkg::FILTER_D2 IN_W 19 IN_FRAC 2 LEVELS 3
top_skew_filter_e2_s1    := tic_skew_filter
params_skew_filter_e2_s1 := KIND tic_skew_pkg::FILTER_E2 IN_W 19 IN_FRAC 2 LEVELS 3
top_skew_filter_d3       := tic_skew_filter
params_skew_filter_d3    := KIND tic_skew_pkg::FILTER_D3 IN_W 19 IN_FRAC 2 LEVELS 4
top_skew_filter_e2       := tic_skew_filter
params_skew_filter_e2    := KIND tic_skew_pkg::FILTER_E2 IN_W 19 IN_FRAC 2 LEVELS 4
top_skew_filter_d        := tic_skew_filter
params_skew_filter_d     := KIND tic_skew_pkg::FILTER_D IN_W 19 IN_FRAC 2 LEVELS 4
top_skew_filter_e3       := tic_skew_filter
params_skew_filter_e3    := KIND tic_skew_pkg::FILTER_E3 IN_W 19 IN_FRAC 2 LEVELS 4

# filt_i, sample_i and valid_i of a stage come straight from flops in tic_skewcorr
top_skew_stage_1         := tic_skew_stage
params_skew_stage_1      := PRODUCTS 1 OUT_W 19 OUT_SHIFT 17
flops_skew_stage_1       := filt_i sample_i valid_i
top_skew_stage_2         := tic_skew_stage
params_skew_stage_2      := PRODUCTS 2 OUT_W 19 OUT_SHIFT 17
flops_skew_stage_2       := filt_i sample_i valid_i
top_skew_stage_4         := tic_skew_stage
params_skew_stage_4      := PRODUCTS 3 OUT_W 16 OUT_SHIFT 19
flops_skew_stage_4       := filt_i sample_i valid_i

# The windows of s1 and s2 have equal parameters. Their mode and their delay line taps come
# straight from flops in tic_skewcorr.
top_skew_window_x        := tic_skew_window
params_skew_window_x     := WIDTH 16 REACH 1
flops_skew_window_x      := mode_i line_i
top_skew_window_s        := tic_skew_window
params_skew_window_s     := WIDTH 19 REACH 1
flops_skew_window_s      := mode_i line_i
top_skew_window_s3       := tic_skew_window
params_skew_window_s3    := WIDTH 19 REACH 2
flops_skew_window_s3     := mode_i line_i

# A window has two to four thousand pins on about two hundred um2 of muxes, and at 40 % the
# die edge holds only a quarter of its pins, so its die is sized for the pins instead.
utilization_skew_window_x  := 3
utilization_skew_window_s  := 3
utilization_skew_window_s3 := 2

# The RAMs of tic_capture are placed by hand in one column on the west edge, so that the clock
# tree of its registers does not run around them. The die is as tall as that column with its
# gaps, and as wide as its 3,539 pins need on the other three edges (494 um of edge), which
# leaves a region of 62 um beside the RAMs for about 1,000 um2 of cells. No pin goes on the
# west edge, which the RAMs block up to M4.
die_tic_capture          := 0 0 104.76 285.12
core_tic_capture         := 2.16 2.16 102.6 282.96
macros_tic_capture       := $(TIC_ROOT)/syn/units/capture_macros.tcl
pins_tic_capture         := -exclude left:*

export DESIGN_NAME        = $(or $(top_$(UNIT)),$(UNIT))
export DESIGN_NICKNAME    = $(UNIT)
export VERILOG_FILES      = $(addprefix $(TIC_ROOT)/,$(top_files))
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
# With a 2 um halo the RAMs of tic_capture were placed 4 um apart, and the power grid left a
# channel of rows beside one of them unconnected (PDN-0179). The platform's 10 um leaves the
# three RAMs no tiling on the die, so the halo is 5 um.
export MACRO_PLACE_HALO = 5 5
export MACRO_PLACEMENT_TCL = $(macros_$(UNIT))
export PLACE_PINS_ARGS  = $(pins_$(UNIT))

# FLOORPLAN
export DIE_AREA         = $(die_$(UNIT))
export CORE_AREA        = $(core_$(UNIT))
export CORE_UTILIZATION = $(if $(die_$(UNIT)),,$(or $(utilization_$(UNIT)),40))
export PLACE_DENSITY    = 0.55

# LAYOUT
# Hold is repaired on global route parasitics, and the extracted wires after detailed routing
# moved a flop-to-flop path of tic_ingest by a few ps at BC, so repairs keep 20 ps of hold margin.
# At the data pins of the RAMs of tic_capture the routed clock and wires took 30 ps more of hold
# at BC than the estimate, so that block keeps 50 ps.
hold_margin_tic_capture  := 50
export HOLD_SLACK_MARGIN = $(or $(hold_margin_$(UNIT)),20)
# Global route estimated every slew of tic_capture within the 320 ps limit, but the routed tree
# of bank_sel_i (77 loads) came out 9 ps over it, so that block's repairs aim 20 % under the limit.
slew_margin_tic_capture := 20
ifneq ($(slew_margin_$(UNIT)),)
export SLEW_MARGIN = $(slew_margin_$(UNIT))
endif
export PRE_CTS_TCL          = $(TIC_ROOT)/syn/units/repair_limit.tcl
export PRE_GLOBAL_ROUTE_TCL = $(TIC_ROOT)/syn/units/repair_limit.tcl
