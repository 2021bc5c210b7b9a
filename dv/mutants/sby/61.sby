# Mutant 61: switch_rollback_q is read only in a mode switch, which needs switch_wait_q, and
# switch_wait_q is set only in the clock of a mode change, which also loads switch_rollback_q.
# Its reset value is therefore never seen. The miter starts both copies from the same state and
# lets the reset come at any clock, so the reset value of every flop takes part.
# scorr merges the registers that the two copies share before pdr.
# Run from the repository root after `python3 scripts/mutants.py run regs` left the copy:
#   sby -f -d build/sby/61 dv/mutants/sby/61.sby

[options]
mode prove

[engines]
abc scorr; pdr

[script]
read_slang -D SYNTHESIS +incdir+rtl rtl/tic_pkg.sv rtl/tic_reg_pkg.sv rtl/tic_qual_pkg.sv rtl/tic_capture_pkg.sv gold/tic_core_ctrl.sv --top tic_core_ctrl
rename tic_core_ctrl gold
read_slang -D SYNTHESIS +incdir+rtl rtl/tic_pkg.sv rtl/tic_reg_pkg.sv rtl/tic_qual_pkg.sv rtl/tic_capture_pkg.sv gate/tic_core_ctrl.sv --top tic_core_ctrl
rename tic_core_ctrl gate
proc
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -zero -init miter

[files]
rtl/tic_pkg.sv rtl/tic_pkg.sv
rtl/tic_reg_pkg.sv rtl/tic_reg_pkg.sv
rtl/tic_qual_pkg.sv rtl/tic_qual_pkg.sv
rtl/tic_capture_pkg.sv rtl/tic_capture_pkg.sv
rtl/tic_assert.svh rtl/tic_assert.svh
gold/tic_core_ctrl.sv rtl/tic_core_ctrl.sv
gate/tic_core_ctrl.sv build/mutants/m61/rtl/tic_core_ctrl.sv
