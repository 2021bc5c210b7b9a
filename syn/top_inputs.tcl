source [file join [file dirname [info script]] common.tcl]
set out $::env(GLUE_DIR)
set units $::env(GLUE_UNITS)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# UNIT SHELLS
# Every unit becomes a shell that captures each input bit in a flop and drives each output bit
# from one. A unit input counts as checked, because the unit SDC times every unit input but
# these, which the shell leaves open.
set unit_untimed {clk_i rst_ni ext_interf_i}

set in [open $out/boxes.v r]
set text [read $in]
close $in
set shells {}
foreach unit $units {
  set start [string first "\nmodule $unit\(" $text]
  if {$start < 0} {
    error "unit $unit is not in $out/boxes.v"
  }
  set header_end [expr {[string first ");\n" $text $start] + 2}]
  set end [string first "endmodule" $text $start]
  lappend shells [shell_module [string range $text [expr {$start + 1}] \
    [expr {$header_end - 1}]] [string range $text $header_end [expr {$end - 1}]] 1 $unit_untimed]
}
set file [open $out/shells.v w]
puts $file [join $shells "\n\n"]
close $file

# The Verilog reader of OpenSTA takes no parameter values, which the shells do not need.
set in [open $out/glue.v r]
set text [read $in]
close $in
set file [open $out/glue_sta.v w]
puts -nonewline $file [regsub -all {#\((\n    \.[^\n]*)+\n  \) } $text ""]
close $file

# DESIGN
foreach lib {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
} {
  read_liberty $lib_dir/$lib
}
read_verilog $out/glue_sta.v
read_verilog $out/shells.v
link_design tic_top
set ::env(DESIGN_NAME) tic_top
read_sdc $::env(SDC_FILE)

# CHECKS
# The reset pins and ext_interf_i enter through synchronizers. Every other input bit must have
# a constrained path for setup and for hold, and test_mode_i its checks at the SE pin of the
# estimator clock gate.
set asynchronous {rst_ni presetn_i ext_interf_i}
set gates [get_cells -hierarchical -filter "ref_name == ICGx1_ASAP7_75t_R"]
if {[llength $gates] != 1} {
  error "expected one clock gate, found [llength $gates]"
}
set gate_pin [get_full_name [lindex $gates 0]]/SE

proc worst_path {pin delay} {
  set paths [find_timing_paths -from $pin -path_delay $delay -group_path_count 1 \
    -endpoint_path_count 1]
  if {[llength $paths] == 0} {
    return ""
  }
  set path [lindex $paths 0]
  set endpoint [get_full_name [get_property $path endpoint]]
  return [list [format %.1f [get_property $path slack]] $endpoint]
}

# A port held constant by set_case_analysis or set_logic_zero keeps a finite slack but starts
# no path, so every bit must be the start point of a constrained path instead.
set synchronous {}
foreach port [get_ports [all_inputs -no_clocks]] {
  if {[lsearch -exact $asynchronous [regsub {\[\d+\]$} [get_full_name $port] ""]] < 0} {
    lappend synchronous $port
  }
}
set checked [llength $synchronous]
if {$checked == 0} {
  error "no synchronous input found"
}
set missing 0
foreach delay {max min} check {setup hold} {
  set starts [dict create]
  foreach path [find_timing_paths -from $synchronous -path_delay $delay \
    -group_path_count 1000000 -endpoint_path_count [expr {2 * $checked}]] {
    dict set starts [get_full_name [get_property $path startpoint]] {}
  }
  foreach port $synchronous {
    if {![dict exists $starts [get_full_name $port]]} {
      puts "FAIL [get_full_name $port] has no $check check"
      incr missing
    }
  }
}

foreach delay {max min} check {setup hold} {
  set worst [worst_path [get_ports test_mode_i] $delay]
  lassign $worst slack endpoint
  if {$worst ne "" && $endpoint eq $gate_pin} {
    puts "pass test_mode_i $check at $endpoint, slack $slack ps"
  } else {
    puts "FAIL test_mode_i has no $check check at $gate_pin"
    incr missing
  }
}

puts "top inputs: $checked synchronous input bits, $missing checks missing"
if {$missing > 0} {
  exit 1
}
