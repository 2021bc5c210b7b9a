source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [info script]] .. common.tcl]
load_design 1_2_yosys.v 1_synth.sdc

set report_file $::env(REPORTS_DIR)/unit_timing.rpt
set summary_file $::env(WORK_HOME)/summary.txt

# CELLS AND AREA
lassign [dict get [design_cells] all] cells area

# PATH GROUPS
set groups [list \
  all [worst_path] \
  reg_to_reg [worst_path -from [all_registers -clock_pins] -to [all_registers -data_pins]] \
  in_to_reg [worst_path -from [all_inputs] -to [all_registers -data_pins]] \
  reg_to_out [worst_path -from [all_registers -clock_pins] -to [all_outputs]] \
  in_to_out [worst_path -from [all_inputs] -to [all_outputs]]]

# REPORTS
report_checks -path_delay max -group_path_count 5 -format full_clock_expanded \
  -fields {slew cap input fanout} -digits 1 > $report_file
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -format full_clock_expanded -fields {slew cap input fanout} -digits 1 >> $report_file
report_checks -path_delay min -format full_clock_expanded -digits 1 >> $report_file

set hold [format %.1f [sta::time_sta_ui [sta::worst_slack_cmd min]]]
set out [open $summary_file w]
puts $out [format "unit %s" $::env(DESIGN_NICKNAME)]
puts $out [format "top %s" $::env(DESIGN_NAME)]
puts $out [format "cells %d" $cells]
puts $out [format "area %.1f" $area]
foreach {group line} $groups {
  puts $out [format "%s %s" $group $line]
}
puts $out [format "hold %s" $hold]
close $out
