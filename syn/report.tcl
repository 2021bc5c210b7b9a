set report_file $::env(REPORTS_DIR)/synth_timing.rpt
set summary_file $::env(REPORTS_DIR)/synth_summary.txt

# CELLS AND AREA
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
set flops [llength [all_registers -edge_triggered]]

# ENDPOINTS
# Only flop data pins and outputs are timed. Before placement the reset nets are single
# unbuffered nets with tens of thousands of loads, so their recovery checks mean nothing yet.
set data_pins [all_registers -data_pins]
set clock_pins [all_registers -clock_pins]
set endpoints [concat $data_pins [all_outputs]]

proc path_line {path} {
  return [format "%.1f %s %s" [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}

proc worst_path {args} {
  set paths [find_timing_paths -path_delay max -group_path_count 1 {*}$args]
  if {[llength $paths] == 0} {
    return "none"
  }
  return [path_line [lindex $paths 0]]
}

set groups [list \
  all [worst_path -to $endpoints] \
  reg_to_reg [worst_path -from $clock_pins -to $data_pins] \
  in_to_reg [worst_path -from [all_inputs] -to $data_pins] \
  reg_to_out [worst_path -from $clock_pins -to [all_outputs]] \
  in_to_out [worst_path -from [all_inputs] -to [all_outputs]]]

# WORST ENDPOINTS
# A path list is valid only until the next search, so each one is turned into text at once.
set worst {}
foreach path [find_timing_paths -path_delay max -to $endpoints -group_path_count 20 \
  -endpoint_path_count 1] {
  lappend worst [path_line $path]
}
set failing [llength [find_timing_paths -path_delay max -to $endpoints -slack_max 0 \
  -group_path_count 100000 -endpoint_path_count 1]]

set hold_paths [find_timing_paths -path_delay min -to $endpoints -group_path_count 1]
set hold none
if {[llength $hold_paths] > 0} {
  set hold [format %.1f [get_property [lindex $hold_paths 0] slack]]
}

# REPORTS
report_checks -path_delay max -to $endpoints -group_path_count 5 -endpoint_path_count 1 \
  -format full_clock_expanded -fields {slew cap input fanout} -digits 1 > $report_file
report_checks -path_delay max -from $clock_pins -to $data_pins -group_path_count 5 \
  -endpoint_path_count 1 -format full_clock_expanded -fields {slew cap input fanout} \
  -digits 1 >> $report_file
report_checks -path_delay min -to $endpoints -format full_clock_expanded -digits 1 >> $report_file

set out [open $summary_file w]
puts $out [format "top %s" $::env(DESIGN_NAME)]
puts $out [format "cells %d" $cells]
puts $out [format "flops %d" $flops]
puts $out [format "area %.1f" $area]
foreach {group line} $groups {
  puts $out [format "%s %s" $group $line]
}
puts $out [format "failing_endpoints %d" $failing]
puts $out [format "hold %s" $hold]
puts $out "worst endpoints"
foreach line $worst {
  puts $out "  $line"
}
close $out
puts "Summary in $summary_file"
