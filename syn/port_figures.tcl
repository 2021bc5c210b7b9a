# Per-port figures of one timed block for the budget check, sourced by block_timing.tcl once its
# own reports are written. Figures are in ps:
#   out  the worst arrival at the driver of a port, from the clock edge that launches it,
#   in   the period minus the worst required time at the loads of a port, which is the path
#        to the capturing flop with its setup time and the clock uncertainty.
# Every block gives "port" lines for its own ports. A block with units or shells under it gives
# "link" lines for every bit that crosses into one of them, and for the bits that leave one
# into logic of the block itself, "unit" lines with the module of each, "glue" lines for the
# bits that cross logic of the block itself from one unit into another, and "through" lines for
# the inputs of a unit that reach its outputs without a flop on a path from another unit.

proc figure_ps {seconds} {
  return [format %.0f [expr {$seconds * 1e12}]]
}

proc pin_vertex {pin} {
  return [lindex [$pin vertices] 0]
}

# Arrival figure and the unit of the startpoint, or "untimed"
proc arrival_figure {pin} {
  set path [sta::vertex_worst_arrival_path [pin_vertex $pin] max]
  if {$path eq "NULL" || $path eq ""} {
    return untimed
  }
  set arrival [$path arrival]
  if {abs($arrival) > 1e-6} {
    return untimed
  }
  return [list [figure_ps $arrival] [start_name [[$path start_path] pin]]]
}

# Unit and pin of a startpoint. A shell flop stands for the output of a module timed on its
# own, so its start names that module, the port and the arrival at the shell output.
proc start_name {pin} {
  set name [pin_name $pin]
  if {![string match */shell_q_*/QN $name]} {
    return "[pin_unit $pin {}]:$name"
  }
  set inst [get_cells -of_objects $pin]
  set box [file dirname [string map {\\/ |} [get_full_name $inst]]]
  set prefix "[string map {| \\/} $box]/"
  foreach other [net_pins $pin] {
    if {![$other is_leaf] && [get_property $other direction] eq "output" && \
      [string first $prefix [get_full_name $other]] == 0} {
      set port [file tail [string map {\\/ |} [get_full_name $other]]]
      set module [string map {\\ ""} [get_property [get_cells [string map {| \\/} $box]] ref_name]]
      set arrival [figure_ps [[sta::vertex_worst_arrival_path [pin_vertex $pin] max] arrival]]
      return "box:$module:[string map {\\ ""} $port]:$arrival"
    }
  }
  return "(shell):$name"
}

# A tie cell, or buffers and inverters after one, has no arrival
proc constant_driver {pin} {
  for {set depth 0} {$depth < 8} {incr depth} {
    set cell [get_lib_cells -quiet -of_objects [get_cells -of_objects $pin]]
    if {$cell eq ""} {
      return 0
    }
    set name [get_name $cell]
    if {[string match TIE* $name]} {
      return 1
    }
    if {![string match BUF* $name] && ![string match INV* $name]} {
      return 0
    }
    set input [get_pins -of_objects [get_cells -of_objects $pin] -filter "direction == input"]
    set driver ""
    foreach other [net_pins $input] {
      if {[$other is_leaf] && [$other is_driver]} {
        set driver $other
      }
    }
    if {$driver eq ""} {
      return 0
    }
    set pin $driver
  }
  return 0
}

# Input figure over a list of load pins, or "untimed" when no load has a required time
proc required_figure {pins period} {
  set worst ""
  foreach pin $pins {
    set path [sta::vertex_worst_slack_path [pin_vertex $pin] max]
    if {$path eq "NULL" || $path eq ""} {
      continue
    }
    # an infinite slack, or a required time of 0, marks a load that reaches no endpoint
    set required [$path required]
    if {abs([$path slack]) > 1e-6 || $required == 0.0} {
      continue
    }
    set figure [expr {$period - [figure_ps $required]}]
    if {$worst eq "" || $figure > $worst} {
      set worst $figure
    }
  }
  return [expr {$worst eq "" ? "untimed" : $worst}]
}

# Loads that are all asynchronous reset or set pins
proc reset_loads {pins} {
  foreach pin $pins {
    if {[lsearch -exact {RESETN SETN} [get_property $pin lib_pin_name]] < 0} {
      return 0
    }
  }
  return [expr {[llength $pins] > 0}]
}

proc block_name {inst} {
  return [string map {\\ ""} [get_full_name $inst]]
}

proc pin_name {pin} {
  return [string map {\\ "" " " ""} [get_full_name $pin]]
}

# Leaf pins and hierarchical pins on the flat net of a pin
proc net_pins {pin} {
  set pins {}
  set iterator [$pin connected_pin_iterator]
  while {[$iterator has_next]} {
    lappend pins [$iterator next]
  }
  $iterator finish
  return $pins
}

# Driver pins reached from a pin through logic without a flop, up to 16 cells deep
proc combinational_fanout {pin} {
  set found {}
  set front [list $pin]
  set seen [dict create]
  for {set depth 0} {$depth < 16 && [llength $front] > 0} {incr depth} {
    set next {}
    foreach driver $front {
      foreach load [net_pins $driver] {
        if {![$load is_leaf] || ![$load is_load]} {
          continue
        }
        set cell [$load instance]
        if {[dict exists $seen [get_full_name $cell]] || \
          [llength [get_pins -quiet -of_objects $cell -filter "name == CLK"]] > 0} {
          continue
        }
        dict set seen [get_full_name $cell] 1
        foreach output [get_pins -of_objects $cell -filter "direction == output"] {
          lappend found $output
          lappend next $output
        }
      }
    }
    set front $next
  }
  return $found
}

# Output pins of a unit reached from one of its input pins through its logic without a flop
proc unit_reach {pin unit} {
  set found {}
  set front [list $pin]
  set seen [dict create]
  for {set depth 0} {$depth < 24 && [llength $front] > 0} {incr depth} {
    set next {}
    foreach driver $front {
      foreach other [net_pins $driver] {
        if {![$other is_leaf]} {
          if {[get_property $other direction] eq "output" && \
            [string match "$unit/*" [pin_name $other]] && ![dict exists $seen $other]} {
            dict set seen $other 1
            lappend found $other
          }
          continue
        }
        if {![$other is_load] || [pin_unit $other {}] ne $unit} {
          continue
        }
        set cell [$other instance]
        if {[dict exists $seen [get_full_name $cell]] || \
          [llength [get_pins -quiet -of_objects $cell -filter "name == CLK"]] > 0} {
          continue
        }
        dict set seen [get_full_name $cell] 1
        lappend next {*}[get_pins -of_objects $cell -filter "direction == output"]
      }
    }
    set front $next
  }
  return $found
}

# Unit input pins reached from the driver of a unit output through logic of the block itself,
# each with the worst arrival at its driver
proc glue_reach {pin} {
  set found {}
  set front [list $pin]
  set seen [dict create]
  for {set depth 0} {$depth < 16 && [llength $front] > 0} {incr depth} {
    set next {}
    foreach driver $front {
      foreach other [net_pins $driver] {
        if {![$other is_leaf]} {
          if {$depth > 0 && ![$other is_top_level_port] && \
            [get_property $other direction] eq "input"} {
            lappend found [list $other [lindex [arrival_figure $driver] 0]]
          }
          continue
        }
        if {![$other is_load] || [pin_unit $other {}] ne "(top)"} {
          continue
        }
        set cell [$other instance]
        if {[dict exists $seen [get_full_name $cell]] || \
          [llength [get_pins -quiet -of_objects $cell -filter "name == CLK"]] > 0} {
          continue
        }
        dict set seen [get_full_name $cell] 1
        lappend next {*}[get_pins -of_objects $cell -filter "direction == output"]
      }
    }
    set front $next
  }
  return $found
}

# Figure of a pin of a shell, taken from the run of its own module
proc box_figure {inst port_pin} {
  set module [string map {\\ ""} [get_property $inst ref_name]]
  set port [string range [pin_name $port_pin] [string length [block_name $inst]/] end]
  return "box:$module:$port"
}

proc write_port_figures {file_name block black_boxes clock_pins reset_flops} {
  set period [figure_ps [expr {[get_property [get_clocks core_clock] period] * 1e-12}]]
  set out [open $file_name w]
  puts $out "block [string map {\\ {}} $block]"
  puts $out "period $period"
  sta::find_requireds
  set box_names [string map {\\ ""} $black_boxes]

  # PORTS OF THE BLOCK
  foreach port [get_ports *] {
    set name [pin_name $port]
    if {[get_full_name $port] eq "clk_i"} {
      continue
    }
    set vertex_pin [sta::get_port_pin $port]
    if {[get_property $port direction] ne "input"} {
      set arrival [arrival_figure $vertex_pin]
      puts $out "port out $name [lindex $arrival 0] [lindex [concat $arrival -] 1]"
      continue
    }
    set arrival [lindex [arrival_figure $vertex_pin] 0]
    set figure [required_figure [list $vertex_pin] $period]
    if {$figure eq "untimed"} {
      set loads 0
      foreach other [net_pins $vertex_pin] {
        if {$other ne $vertex_pin && [$other is_leaf]} {
          incr loads
        }
      }
      if {$loads == 0} {
        set figure unused
      }
    }
    puts $out "port in $name $figure $arrival"

    # An input that reaches a shell without a flop gets, for every shell pin in its fanout,
    # the worst arrival there less its own arrival, which bounds the delay between the two.
    if {$figure ne "untimed" || $arrival eq "untimed"} {
      continue
    }
    foreach fanout [combinational_fanout $vertex_pin] {
      set reach [arrival_figure $fanout]
      if {$reach eq "untimed"} {
        continue
      }
      foreach other [net_pins $fanout] {
        if {[$other is_leaf] || [get_property $other direction] ne "input"} {
          continue
        }
        set box [$other instance]
        if {[lsearch -exact $box_names [string map {\\ ""} [get_property $box ref_name]]] >= 0} {
          puts $out "via $name [box_figure $box $other] [expr {[lindex $reach 0] - $arrival}]"
        }
      }
    }
  }

  # UNITS AND SHELLS
  set units {}
  set box_set [dict create]
  foreach inst [get_cells *] {
    if {![get_property $inst is_hierarchical]} {
      continue
    }
    lappend units $inst
    if {[lsearch -exact $box_names [string map {\\ ""} [get_property $inst ref_name]]] >= 0} {
      dict set box_set [block_name $inst] $inst
    }
  }
  set unit_set [dict create]
  foreach inst $units {
    set module [lindex [split [string map {\\ ""} [get_property $inst ref_name]] "\$"] 0]
    puts $out "unit [block_name $inst] $module"
    dict set unit_set [block_name $inst] 1
  }
  set entries [dict create]
  set crossed [dict create]
  set clock_set [dict create]
  foreach pin $clock_pins {
    dict set clock_set [get_full_name $pin] 1
  }
  set reset_set [dict create]
  foreach inst $reset_flops {
    dict set reset_set [get_full_name $inst] 1
  }

  # CONNECTIONS
  foreach inst $units {
    set unit [block_name $inst]
    set is_box [dict exists $box_set $unit]
    foreach pin [get_pins -of_objects $inst] {
      set name [pin_name $pin]
      set drivers {}
      set inner_loads {}
      set top_loads {}
      set hier {}
      set clock 0
      foreach other [net_pins $pin] {
        set other_name [get_full_name $other]
        if {![$other is_leaf]} {
          lappend hier $other
          continue
        }
        if {[dict exists $clock_set $other_name]} {
          set clock 1
        }
        if {[$other is_driver]} {
          lappend drivers $other
        } elseif {[string first "[get_full_name $inst]/" $other_name] == 0} {
          lappend inner_loads $other
        } elseif {[pin_unit $other {}] eq "(top)" && ![$other is_top_level_port]} {
          lappend top_loads $other
        }
      }
      if {$clock} {
        continue
      }

      if {[get_property $pin direction] ne "output"} {
        # receiver side
        if {$is_box} {
          set receive [box_figure $inst $pin]
        } elseif {[llength $inner_loads] == 0} {
          set receive unused
        } else {
          set receive [required_figure $inner_loads $period]
        }
        # driver side
        set ports [get_ports -quiet -of_objects [get_nets -quiet -of_objects $pin]]
        if {[llength $drivers] == 0 && [llength $ports] > 0} {
          set driver_unit "(port)"
          set driver_port [pin_name [lindex $ports 0]]
          set drive port
        } elseif {[llength $drivers] == 0} {
          set driver_unit "(none)"
          set driver_port const
          set drive const
        } else {
          set driver [lindex $drivers 0]
          set driver_unit [pin_unit $driver {}]
          set driver_port [expr {$driver_unit eq "(top)" ? "(top)" : [pin_name $driver]}]
          set driver_pin ""
          foreach other $hier {
            if {[get_property $other direction] eq "output" && \
              [pin_unit $other {}] eq "(top)" && [string match "$driver_unit/*" [pin_name $other]]} {
              set driver_port [pin_name $other]
              set driver_pin $other
            }
          }
          set driver_inst [get_cells -of_objects $driver]
          if {[dict exists $reset_set [get_full_name $driver_inst]] && \
            ($is_box || [reset_loads $inner_loads])} {
            set drive reset
          } elseif {[dict exists $box_set $driver_unit] && $driver_pin ne ""} {
            set drive [box_figure [dict get $box_set $driver_unit] $driver_pin]
          } elseif {[constant_driver $driver]} {
            set drive const
          } else {
            set drive [join [arrival_figure $driver] ":"]
          }
        }
        puts $out "link $driver_unit $driver_port $drive $unit $name $receive"
        set fields [split $drive ":"]
        if {[llength $fields] == 3 && [lindex $fields 0] ne "box"} {
          dict lappend entries "$unit [lindex $fields 1]" $pin
          if {[lindex $fields 1] ne $driver_unit && [dict exists $unit_set $driver_unit]} {
            dict set crossed "$driver_unit [lindex $fields 1]" 1
          }
        }
      } elseif {[llength $top_loads] > 0} {
        # a unit output into logic of the block itself
        set inner {}
        foreach other $drivers {
          if {[string first "[get_full_name $inst]/" [get_full_name $other]] == 0} {
            lappend inner $other
          }
        }
        if {$is_box} {
          set drive [box_figure $inst $pin]
        } elseif {[llength $inner] == 0 || [constant_driver [lindex $inner 0]]} {
          set drive const
        } else {
          set drive [join [arrival_figure [lindex $inner 0]] ":"]
        }
        puts $out "link $unit $name $drive (top) (top) [required_figure $top_loads $period]"
        if {$is_box || [llength $inner] == 0 || [llength [split $drive ":"]] != 3} {
          continue
        }
        if {[lindex [split $drive ":"] 1] ne $unit} {
          dict set crossed "$unit [lindex [split $drive ":"] 1]" 1
        }
        set arrival [lindex [split $drive ":"] 0]
        foreach reach [glue_reach [lindex $inner 0]] {
          lassign $reach load load_arrival
          if {$load_arrival ne "untimed"} {
            puts $out "glue $name [pin_name $load] [expr {$load_arrival - $arrival}]"
          }
        }
      }
    }
  }

  # CROSSED UNITS
  # The inputs of a unit that a path from another unit crosses, with the outputs of the unit
  # that each of them reaches without a flop
  foreach key [dict keys $crossed] {
    lassign $key unit start
    if {![dict exists $entries $key]} {
      continue
    }
    foreach pin [dict get $entries $key] {
      foreach output [unit_reach $pin $unit] {
        puts $out "through [pin_name $pin] [pin_name $output]"
      }
    }
  }
  close $out
}
