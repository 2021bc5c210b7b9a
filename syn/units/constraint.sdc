current_design $::env(DESIGN_NAME)

# CLOCK
set clk_name core_clock
set clk_period 2083
create_clock -name $clk_name -period $clk_period [get_ports clk_i]
set_clock_uncertainty 25 [get_clocks $clk_name]

# PARENT CLOCK
# In a layout the flops of the unit see the insertion delay of its clock tree, and a port delay
# taken from the ideal edge would fail hold at every registered input. A layout therefore times
# its ports from the clock pin of one of its own flops, which stands for a flop of the parent
# at the same insertion delay, corner by corner. Synthesis runs keep ideal clocks.
set port_reference {}
if {[info exists ::env(UNIT_LAYOUT)] && $::env(UNIT_LAYOUT) ne ""} {
  set port_reference [list -reference_pin [lindex [all_registers -clock_pins] 0]]
}

# I/O BUDGET
set input_delay_max [expr {0.30 * $clk_period}]
set input_delay_min [expr {0.05 * $clk_period}]
set output_delay_max [expr {0.30 * $clk_period}]
set output_delay_min 0

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock $clk_name {*}$port_reference $data_inputs
set_input_delay -min $input_delay_min -clock $clk_name {*}$port_reference $data_inputs
set_output_delay -max $output_delay_max -clock $clk_name {*}$port_reference [all_outputs]
set_output_delay -min $output_delay_min -clock $clk_name {*}$port_reference [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# Inputs that a flop drives directly in the parent get the minimum delay as their maximum,
# because the 30 % budget would charge a whole multiplier input to the parent.
if {[info exists ::env(UNIT_FLOP_INPUTS)] && $::env(UNIT_FLOP_INPUTS) ne ""} {
  foreach port $::env(UNIT_FLOP_INPUTS) {
    set_input_delay -max $input_delay_min -clock $clk_name {*}$port_reference [get_ports $port*]
  }
}

# ASYNCHRONOUS INPUTS
# The interference flag enters through a synchronizer and is never timed. A unit's reset comes
# from a reset synchronizer flop in the parent, and its release is timed (recovery and removal)
# in a layout, which builds the reset tree. Synthesis runs leave it untimed, because the reset
# net is not buffered before placement.
set untimed [get_ports -quiet ext_interf_i]
if {$port_reference eq {}} {
  lappend untimed {*}[get_ports -quiet rst_ni]
}
if {[llength $untimed] > 0} {
  set_false_path -from $untimed
}
