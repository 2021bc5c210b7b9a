# Cell counts and path summaries shared by the top and unit reports, sourced after the netlist
# is loaded.

# CELLS AND AREA
# Returns a dict of cells and area in um2 for every unit, keyed by the first level of the
# instance name, and the totals under the key "all". Cells of the top itself count under
# "(top)". A unit listed in split_units is counted per second level as "unit/child", with the
# lane scope dropped, so that the 16 lanes of a filter share one entry.
proc unit_of {name split_units} {
  set parts [split [string map {\\ ""} $name] "/"]
  if {[llength $parts] < 2} {
    return "(top)"
  }
  set unit [lindex $parts 0]
  if {[lsearch -exact $split_units $unit] < 0 || [llength $parts] < 3} {
    return $unit
  }
  regsub {^g_lane\[\d+\]\.} [lindex $parts 1] "" child
  return "$unit/$child"
}

# unit of the cell that a pin belongs to
proc pin_unit {pin split_units} {
  set cell [file dirname [string map {\\/ |} [get_full_name $pin]]]
  return [unit_of [string map {| /} $cell] $split_units]
}

proc design_cells {{split_units {}}} {
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set totals [dict create all [list 0 0.0]]
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
    foreach key [list all [unit_of [$inst getName] $split_units]] {
      if {![dict exists $totals $key]} {
        dict set totals $key [list 0 0.0]
      }
      lassign [dict get $totals $key] cells sum
      dict set totals $key [list [expr {$cells + 1}] [expr {$sum + $area}]]
    }
  }
  return $totals
}

# PATHS
proc path_line {path} {
  return [format "%.1f %s %s" [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}

# A path list is valid only until the next search, so the path is turned into text at once.
proc worst_path {args} {
  set paths [find_timing_paths -path_delay max -group_path_count 1 {*}$args]
  if {[llength $paths] == 0} {
    return "none"
  }
  return [path_line [lindex $paths 0]]
}

# UNIT SHELLS
# A module reduced to its ports, whose output bits are driven from flops. With capture_inputs
# set, every input bit but those named in untimed is also captured in a flop, so that a path
# into the module ends at a timing check.
proc shell_module {header body {capture_inputs 0} {untimed {}}} {
  set lines [list $header "  wire shell_low;" "  TIELOx1_ASAP7_75t_R shell_tie (.L(shell_low));"]
  set bit 0
  foreach {match direction range high low port} [regexp -all -inline \
    {\n  (input|output) (\[(\d+):(\d+)\] )?([^ ;]+);} $body] {
    lappend lines "  $direction $range$port;"
    if {$direction eq "input" && (!$capture_inputs || [lsearch -exact $untimed $port] >= 0)} {
      continue
    }
    set indices [expr {$range eq "" ? [list ""] : {}}]
    if {$range ne ""} {
      for {set index $low} {$index <= $high} {incr index} {
        lappend indices "\[$index\]"
      }
    }
    foreach index $indices {
      set pins ".D($port$index), .QN()"
      if {$direction eq "output"} {
        set pins ".D(shell_low), .QN($port$index)"
      }
      lappend lines "  DFFHQNx1_ASAP7_75t_R shell_q_$bit (.CLK(clk_i), $pins);"
      incr bit
    }
  }
  if {$bit == 0} {
    error "shell of [lindex $header 1] has no flop"
  }
  lappend lines "endmodule"
  return [join $lines "\n"]
}
