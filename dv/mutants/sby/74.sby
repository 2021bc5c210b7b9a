# Mutant 74: the extra pass of the product loop has lane equal to NUM_LANES, so it writes
# past the last element of prod_q and bias_q, which changes nothing.
# The miter starts both copies from one state and lets the reset come at any clock, and scorr
# merges the registers that the two copies share before pdr.
# Run from the repository root after `python3 scripts/mutants.py run gocorr` left the copy:
#   sby -f -d build/sby/74 dv/mutants/sby/74.sby

[options]
mode prove

[engines]
abc scorr; pdr

[script]
read_slang -D SYNTHESIS +incdir+rtl rtl/tic_pkg.sv gold/tic_gocorr.sv --top tic_gocorr
rename tic_gocorr gold
read_slang -D SYNTHESIS +incdir+rtl rtl/tic_pkg.sv gate/tic_gocorr.sv --top tic_gocorr
rename tic_gocorr gate
proc
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -zero -init miter

[files]
rtl/tic_pkg.sv rtl/tic_pkg.sv
rtl/tic_assert.svh rtl/tic_assert.svh
gold/tic_gocorr.sv rtl/tic_gocorr.sv
gate/tic_gocorr.sv build/mutants/m74/rtl/tic_gocorr.sv
