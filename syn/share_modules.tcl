# MODULE SHARING
# read_slang elaborates one module per instance, so the 16 lanes of the skew corrector come out
# as 16 copies of every filter and stage. Copies whose RTLIL is the same apart from the module
# name are merged into the first one, children before parents, and every module in
# SHARED_KEEP that is still instantiated more than once keeps its hierarchy. Synthesis then
# maps each filter once instead of sixteen times, and the link in OpenROAD flattens the
# netlist, so timing still sees every lane.

proc module_names {} {
  set names {}
  set in_list 0
  foreach line [split [tee -q -s result.string ls] "\n"] {
    if {[regexp {^\d+ modules:} [string trim $line]]} {
      set in_list 1
      continue
    }
    if {$in_list && [string trim $line] ne ""} {
      lappend names [string trim $line]
    }
  }
  return $names
}

# Body of a module without the counter and the module name, which differ between copies
proc module_body {name} {
  set text [tee -q -s result.string dump $name]
  set start [string first "\nmodule " $text]
  set start [string first "\n" $text [expr {$start + 1}]]
  return [string range $text $start end]
}

proc share_pass {} {
  set first [dict create]
  set merged 0
  foreach name [module_names] {
    set body [module_body $name]
    if {[dict exists $first $body]} {
      set keep [dict get $first $body]
      chtype -map $name $keep
      delete $name
      incr merged
    } else {
      dict set first $body $name
    }
  }
  return $merged
}

set total 0
while {1} {
  set merged [share_pass]
  puts "SHARE merged $merged modules"
  if {$merged == 0} {
    break
  }
  incr total $merged
}
puts "SHARE merged $total modules in all"

# KEPT HIERARCHY
# The units under the top keep their hierarchy too, so that the netlist gives the cells of each
# unit. This gives up optimization across unit ports, which a layout by units gives up anyway.
proc instance_count {scope name} {
  set cells [string trim [tee -q -s result.string select -list "$scope/t:$name"]]
  if {$cells eq ""} {
    return 0
  }
  return [llength [split $cells "\n"]]
}

set top $::env(DESIGN_NAME)
set keep_bases [expr {[info exists ::env(SHARED_KEEP)] ? $::env(SHARED_KEEP) : ""}]
foreach name [module_names] {
  set base [lindex [split $name "\$"] 0]
  set shared [expr {[lsearch -exact $keep_bases $base] >= 0 && [instance_count * $name] > 1}]
  set unit [expr {[instance_count $top $name] > 0}]
  if {$shared || $unit} {
    setattr -mod -set keep_hierarchy 1 $name
    puts "SHARE keep $name, [instance_count * $name] instances"
  }
}
