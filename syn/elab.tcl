# Yosys front-end elaboration with structural checks, run from the repository root.
yosys -import

set platform $::env(FLOW_HOME)/platforms/asap7
set liberty_files [list \
  $platform/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $platform/lib/NLDM/fakeram7_256x256.lib]
set file_list [expr {[info exists ::env(FILE_LIST)] ? $::env(FILE_LIST) : "rtl/tic_top.f"}]

proc read_cells {files} {
  foreach file $files {
    read_liberty -lib $file
  }
}

# Latches are allowed only in the clock-gate wrapper, whose synthesis view is the ICG cell.
proc check_latches {} {
  select -assert-none t:\$dlatch t:\$adlatch %u t:\$dlatchsr %u tic_clock_gate* %d
}

proc check_design {top} {
  hierarchy -check -top $top
  yosys proc
  opt_clean
  check -assert
  check_latches
}

proc elapsed {start what} {
  puts [format "ELAB %s took %d s" $what [expr {[clock seconds] - $start}]]
}

# LIBRARY WRAPPERS
set start [clock seconds]
foreach top {tic_clock_gate tic_ram_sp tic_rst_sync} {
  read_cells $liberty_files
  read_slang -D SYNTHESIS --keep-hierarchy +incdir+rtl rtl/lib/$top.sv --top $top
  check_design $top
  design -stash $top
}
design -load tic_clock_gate
select -assert-count 1 tic_clock_gate/t:ICGx1_ASAP7_75t_R
design -load tic_ram_sp
select -assert-count 1 tic_ram_sp/t:fakeram7_256x256
design -reset
elapsed $start "library"

# FULL DESIGN
set start [clock seconds]
read_cells $liberty_files
read_slang -D SYNTHESIS --keep-hierarchy -f $file_list --top tic_top
elapsed $start "read_slang"
check_design tic_top
stat
elapsed $start "full design"
