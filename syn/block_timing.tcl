# Slow-corner timing of one block of the synthesized tic_top netlist, run by OpenSTA.
source [file join [file dirname [info script]] common.tcl]
source [file join [file dirname [info script]] port_figures.tcl]

set netlist $::env(NETLIST)
set top $::env(TIMING_TOP)
set black_boxes [expr {[info exists ::env(BLACK_BOXES)] ? $::env(BLACK_BOXES) : ""}]
set summary_file $::env(SUMMARY)
set report_file $::env(REPORT)

# NETLIST
# A block that is too large to load whole is timed with the modules in BLACK_BOXES replaced by
# shells, which keep the ports and drive every output bit from a flop of their own. Paths into
# a shell are not timed here, and paths out of it start at a clock edge, as from a registered
# output. The port figures of the module's own run stand in for both in the budget check.
if {[llength $black_boxes] > 0} {
  set in [open $netlist r]
  set text [read $in]
  close $in
  foreach module $black_boxes {
    set start [string first "module \\$module " $text]
    if {$start < 0} {
      error "module $module is not in $netlist"
    }
    set header_end [string first "\n" $text $start]
    set end [expr {[string first "endmodule" $text $start] + [string length "endmodule"] - 1}]
    set shell [shell_module [string range $text $start [expr {$header_end - 1}]] \
      [string range $text $header_end $end]]
    set text [string replace $text $start $end $shell]
  }
  set netlist [file rootname $summary_file].v
  set out [open $netlist w]
  puts -nonewline $out $text
  close $out
  unset text
}

# DESIGN
foreach lib $::env(TIMING_LIBS) {
  read_liberty $lib
}
read_verilog $netlist
# the Verilog reader keeps the brackets of an escaped module name escaped
set link_name [string map {[ \\[ ] \\]} $top]
link_design $link_name
set ::env(DESIGN_NAME) $link_name
read_sdc $::env(SDC_FILE)

# ENDPOINTS
# Flop data pins and outputs only, because the resets are single unbuffered nets before
# placement and their recovery checks mean nothing yet.
set sta_recovery_removal_checks_enabled 0
proc without_shells {pins} {
  set kept {}
  foreach pin $pins {
    if {![string match *shell_q_* [get_full_name $pin]]} {
      lappend kept $pin
    }
  }
  return $kept
}

set data_pins [without_shells [all_registers -data_pins]]
set clock_pins [without_shells [all_registers -clock_pins]]
set endpoints [concat $data_pins [all_outputs]]

# RESET SYNCHRONIZERS
# The paths that start in tic_rst_sync are also reported as a group of their own. Its rst_q
# flop drives only reset pins, which are not timed here, and its other flops feed logic like
# any other flop.
set reset_flops {}
foreach pin $clock_pins {
  if {[string match *rst_sync* [pin_unit $pin {}]]} {
    lappend reset_flops [get_cells -of_objects $pin]
  }
}

proc failing_count {pins args} {
  return [llength [find_timing_paths -path_delay max {*}$args -to $pins -slack_max 0 \
    -group_path_count 1000000 -endpoint_path_count 1]]
}

set reset_group {}
if {[llength $reset_flops] > 0} {
  set reset_group [list [worst_path -from $reset_flops -to $endpoints] \
    [failing_count $endpoints -from $reset_flops]]
  report_checks -path_delay max -from $reset_flops -to $endpoints -group_path_count 2 \
    -endpoint_path_count 1 -format full_clock_expanded -fields {slew cap input fanout} \
    -digits 1 > [file rootname $report_file]_reset.rpt
}

# The last flop of each synchronizer (rst_q, named after rst_no when yosys takes the port name)
# is the root of a reset tree. Its net is followed through buffers and inverters, and every load
# it reaches must be the reset or set pin of a flop. A timing path would also count the clear
# arcs of the flops it resets, so the check is on the netlist instead.
proc reset_tree_loads {flop} {
  set loads {}
  set resets 0
  set front [get_pins -of_objects $flop -filter "direction == output"]
  set seen [dict create]
  while {[llength $front] > 0} {
    set next {}
    foreach driver $front {
      foreach pin [net_pins $driver] {
        if {[$pin is_top_level_port]} {
          lappend loads [get_full_name $pin]
          continue
        }
        if {![$pin is_leaf] || ![$pin is_load]} {
          continue
        }
        set cell [$pin instance]
        if {[llength [get_pins -quiet -of_objects $cell -filter "name == CLK"]] > 0} {
          if {[lsearch -exact {RESETN SETN} [get_property $pin lib_pin_name]] < 0} {
            lappend loads [get_full_name $pin]
          } else {
            incr resets
          }
        } elseif {![dict exists $seen [get_full_name $cell]]} {
          dict set seen [get_full_name $cell] 1
          lappend next {*}[get_pins -of_objects $cell -filter "direction == output"]
        }
      }
    }
    set front $next
  }
  return [list $loads $resets]
}

set tree_flops {}
foreach cell $reset_flops {
  if {[string match *rst_q* [get_full_name $cell]] || [string match *rst_no* [get_full_name $cell]]} {
    lappend tree_flops $cell
  }
}
set tree_loads {}
set tree_resets 0
foreach flop $tree_flops {
  lassign [reset_tree_loads $flop] loads resets
  lappend tree_loads {*}$loads
  incr tree_resets $resets
}
if {[llength $reset_flops] > 0 && $tree_resets == 0} {
  error "the reset synchronizers reach no reset pin"
}

set groups [list \
  all [worst_path -to $endpoints] \
  reg_to_reg [worst_path -from $clock_pins -to $data_pins] \
  in_to_reg [worst_path -from [all_inputs] -to $data_pins] \
  reg_to_out [worst_path -from $clock_pins -to [all_outputs]] \
  in_to_out [worst_path -from [all_inputs] -to [all_outputs]]]

# WORST PATH PER UNIT
# Only a block with units under it has a breakdown, and a path counts for the unit of its end
# flop.
set unit_pins [dict create]
if {[info exists ::env(PER_UNIT)] && $::env(PER_UNIT)} {
  foreach pin $data_pins {
    dict lappend unit_pins [pin_unit $pin {}] $pin
  }
}

set worst {}
foreach path [find_timing_paths -path_delay max -to $endpoints -group_path_count 10 \
  -endpoint_path_count 1] {
  lappend worst [path_line $path]
}

set hold none
set hold_paths [find_timing_paths -path_delay min -to $endpoints -group_path_count 1]
if {[llength $hold_paths] > 0} {
  set hold [format %.1f [get_property [lindex $hold_paths 0] slack]]
}

# REPORTS
report_checks -path_delay max -to $endpoints -group_path_count 5 -endpoint_path_count 1 \
  -format full_clock_expanded -fields {slew cap input fanout} -digits 1 > $report_file

set out [open $summary_file w]
puts $out [format "block %s" $top]
puts $out [format "black_boxes %s" $black_boxes]
puts $out [format "flops %d" [llength $clock_pins]]
foreach {group line} $groups {
  puts $out [format "%s %s" $group $line]
}
puts $out [format "failing_endpoints %d" [failing_count $endpoints]]
if {[llength $reset_group] > 0} {
  lassign $reset_group line count
  puts $out [format "reset_sync %s" $line]
  puts $out [format "failing_endpoints_from_reset_sync %d" $count]
  puts $out [format "reset_tree_flops %d reset_pins %d" [llength $tree_flops] $tree_resets]
  puts $out [format "data_loads_of_reset_tree %d %s" [llength $tree_loads] \
    [lrange $tree_loads 0 4]]
}
puts $out [format "hold %s" $hold]
puts $out "units: failing worst"
foreach unit [lsort [dict keys $unit_pins]] {
  set pins [dict get $unit_pins $unit]
  puts $out [format "  %s %d %s" $unit [failing_count $pins] [worst_path -to $pins]]
}
puts $out "worst endpoints"
foreach line $worst {
  puts $out "  $line"
}
close $out

# PORT FIGURES
write_port_figures [file rootname $summary_file].ports $top $black_boxes $clock_pins $reset_flops
