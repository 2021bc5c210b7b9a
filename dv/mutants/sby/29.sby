# Mutant 29: saturate_skew(value) at value == SKEW_MIN returns SKEW_MIN either way.
# The miter starts both copies from one state and lets the reset come at any clock, and scorr
# merges the registers that the two copies share before pdr. The eqy partitions of the same
# proof took about four minutes of CPU time, this miter one.
# Run from the repository root after `python3 scripts/mutants.py run coef` left the copy:
#   sby -f -d build/sby/29 dv/mutants/sby/29.sby

[options]
mode prove

[engines]
abc scorr; pdr

[script]
read_slang -D SYNTHESIS +incdir+rtl rtl/tic_pkg.sv gold/tic_coef_builder.sv --top tic_coef_builder
rename tic_coef_builder gold
read_slang -D SYNTHESIS +incdir+rtl rtl/tic_pkg.sv gate/tic_coef_builder.sv --top tic_coef_builder
rename tic_coef_builder gate
proc
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -zero -init miter

[files]
rtl/tic_pkg.sv rtl/tic_pkg.sv
rtl/tic_assert.svh rtl/tic_assert.svh
gold/tic_coef_builder.sv rtl/tic_coef_builder.sv
gate/tic_coef_builder.sv build/mutants/m29/rtl/tic_coef_builder.sv
