yosys -import

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set seq_lib $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
set logic_libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
set file_list [expr {[info exists ::env(FILE_LIST)] ? $::env(FILE_LIST) : "rtl/tic_top.f"}]
set out $::env(GLUE_DIR)

# DESIGN
# Every unit is a black box, which syn/top_inputs.tcl replaces by a shell.
read_liberty -lib $seq_lib
read_liberty -lib $lib_dir/fakeram7_256x256.lib
set boxes {}
foreach unit $::env(GLUE_UNITS) {
  lappend boxes --blackboxed-module $unit
}
read_slang -D SYNTHESIS -f $file_list --top tic_top {*}$boxes
hierarchy -check -top tic_top
write_verilog -noattr -blackboxes $out/boxes.v

# MAPPING
synth -top tic_top -flatten -run begin:fine
opt -full
techmap
opt -fast
dfflegalize -cell {$_DFF_P_} 01
dfflibmap -liberty $seq_lib
set abc_libs {}
foreach lib $logic_libs {
  lappend abc_libs -liberty $lib
}
abc {*}$abc_libs
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean -purge
write_verilog -noattr -noexpr $out/glue.v
