source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# Parasitics come from the extraction of the final step, so the slack is that of the routed
# wires and not of an estimate.
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "no extracted parasitics in $spef"
}
read_spef $spef

set report_file $::env(REPORTS_DIR)/pnr_corners.rpt
set out [open $report_file w]

proc section {out title} {
  puts $out "\n=== $title"
}

# CELLS
# Fillers, taps and other cells without logic are counted apart from the standard cells.
set block [ord::get_db_block]
set logic 0
set physical 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP" || [$master isEndCap]} {
    incr physical
  } else {
    incr logic
  }
}
section $out "cells"
puts $out "logic $logic"
puts $out "physical $physical"

# ROUTING
# A net with two or more pins and no wire is open. Every net but power and ground is counted,
# because global routing and clock tree synthesis mark the clock nets CLOCK.
set open_nets 0
set signal_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr open_nets
  }
}
section $out "routing"
puts $out "signal_nets $signal_nets"
puts $out "open_nets $open_nets"

# TIMING PER CORNER
proc corner_slack {corner delay} {
  set paths [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1 \
    -sort_by_slack]
  if {[llength $paths] == 0} {
    error "no constrained path at corner $corner"
  }
  set path [lindex $paths 0]
  return [list [get_property $path slack] [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]]]
}

foreach corner $::env(CORNERS) {
  section $out "corner $corner"
  foreach {name delay} {setup max hold min} {
    lassign [corner_slack $corner $delay] slack from to
    puts $out [format "%s %.1f %s %s" $name $slack $from $to]
  }
}

# DESIGN RULES
section $out "electrical"
puts $out "max_slew [sta::max_slew_violation_count]"
puts $out "max_capacitance [sta::max_capacitance_violation_count]"

# PATHS
set path_file $::env(REPORTS_DIR)/pnr_paths.rpt
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -path_delay $delay -scenes $corner -group_path_count 3 \
      -format full_clock_expanded -fields {slew cap input fanout} -digits 1 >> $path_file
  }
}
report_design_area

# END
# The summary takes a report without this section for one from a step that stopped.
section $out "end"
close $out
