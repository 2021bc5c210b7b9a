current_design $::env(DESIGN_NAME)

# CLOCK
# 480 MHz, in ps as the ASAP7 libraries use
set clk_name core_clock
set clk_period 2083
create_clock -name $clk_name -period $clk_period [get_ports clk_i]
set_clock_uncertainty 25 [get_clocks $clk_name]

# I/O BUDGET
set input_delay_max [expr {0.30 * $clk_period}]
set input_delay_min [expr {0.05 * $clk_period}]
set output_delay_max [expr {0.30 * $clk_period}]
set output_delay_min 0

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock $clk_name $data_inputs
set_input_delay -min $input_delay_min -clock $clk_name $data_inputs
set_output_delay -max $output_delay_max -clock $clk_name [all_outputs]
set_output_delay -min $output_delay_min -clock $clk_name [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# ASYNCHRONOUS INPUTS
# The reset pins and the interference flag enter through synchronizer flops and are never
# timed. test_mode_i is synchronous to clk_i and may change in any clock, so it keeps the input
# delays of the other ports and is checked at the SE pin of the estimator clock gate.
# tic_skewcorr has only rst_ni of these.
set untimed [get_ports -quiet {rst_ni presetn_i ext_interf_i}]
if {[llength $untimed] > 0} {
  set_false_path -from $untimed
}
