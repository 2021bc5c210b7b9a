source [file join [file dirname [info script]] common.tcl]

set report_file $::env(REPORTS_DIR)/synth_timing.rpt
set summary_file $::env(REPORTS_DIR)/synth_summary.txt

# CELLS AND AREA
# The skew corrector is split into its filters, stages and delay lines.
set split_units {u_skewcorr}
set cells [design_cells $split_units]
set flops [llength [all_registers -edge_triggered]]

# ENDPOINTS
# Only flop data pins and outputs are timed. Before placement the reset nets are single
# unbuffered nets with tens of thousands of loads, so their recovery checks mean nothing yet.
set sta_recovery_removal_checks_enabled 0
set data_pins [all_registers -data_pins]
set clock_pins [all_registers -clock_pins]
set endpoints [concat $data_pins [all_outputs]]

set groups [list \
  all [worst_path -to $endpoints] \
  reg_to_reg [worst_path -from $clock_pins -to $data_pins] \
  in_to_reg [worst_path -from [all_inputs] -to $data_pins] \
  reg_to_out [worst_path -from $clock_pins -to [all_outputs]] \
  in_to_out [worst_path -from [all_inputs] -to [all_outputs]]]

proc failing_count {pins} {
  return [llength [find_timing_paths -path_delay max -to $pins -slack_max 0 \
    -group_path_count 1000000 -endpoint_path_count 1]]
}

# WORST PATH PER UNIT
# A path counts for the unit of its end flop.
set unit_pins [dict create]
foreach pin $data_pins {
  dict lappend unit_pins [pin_unit $pin $split_units] $pin
}
set unit_paths [dict create]
dict for {unit pins} $unit_pins {
  dict set unit_paths $unit [list [worst_path -to $pins] [failing_count $pins]]
}

# WORST ENDPOINTS
set worst {}
foreach path [find_timing_paths -path_delay max -to $endpoints -group_path_count 20 \
  -endpoint_path_count 1] {
  lappend worst [path_line $path]
}
set failing [failing_count $endpoints]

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
lassign [dict get $cells all] total_cells total_area
puts $out [format "cells %d" $total_cells]
puts $out [format "flops %d" $flops]
puts $out [format "area %.1f" $total_area]
foreach {group line} $groups {
  puts $out [format "%s %s" $group $line]
}
puts $out [format "failing_endpoints %d" $failing]
puts $out [format "hold %s" $hold]
puts $out "units: cells area failing worst"
foreach unit [lsort [dict keys $cells]] {
  if {$unit eq "all"} {
    continue
  }
  lassign [dict get $cells $unit] unit_cells unit_area
  set path "none"
  set unit_failing 0
  if {[dict exists $unit_paths $unit]} {
    lassign [dict get $unit_paths $unit] path unit_failing
  }
  puts $out [format "  %s %d %.1f %d %s" $unit $unit_cells $unit_area $unit_failing $path]
}
puts $out "worst endpoints"
foreach line $worst {
  puts $out "  $line"
}
close $out
puts "Summary in $summary_file"
