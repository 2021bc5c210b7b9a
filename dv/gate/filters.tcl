# Word-level netlists of the skew filters under the names of the shared filter modules of the
# synthesized tic_top, for a gate-level run that cannot hold the filters as cells.
yosys -import

read_slang -D SYNTHESIS --keep-hierarchy +incdir+rtl rtl/tic_pkg.sv rtl/tic_filter_pkg.sv rtl/tic_skew_pkg.sv \
  rtl/tic_skew_line.sv rtl/tic_skew_window.sv rtl/tic_skew_tree.sv rtl/tic_skew_filter.sv \
  rtl/tic_skew_stage.sv rtl/tic_skewcorr.sv --top tic_skewcorr

# Lane 0 of the corrector holds the same filters as the modules that the netlist shares,
# because those were merged into their first instance. The adder trees are flattened into
# the filters, as in synthesis. Brackets select characters in a Yosys pattern, so the
# selection matches them as any character.
set patterns {}
foreach name $::env(FILTER_MODULES) {
  yosys rename [string map {tic_top.u_skewcorr tic_skewcorr} $name] $name
  lappend patterns [string map {[ ? ] ?} $name]
}
select {*}$patterns
yosys proc
flatten
opt_clean
write_verilog -noattr -selected $::env(FILTER_NETLIST)
