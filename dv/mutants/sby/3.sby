# Mutant 3: accum_last_q is read only in the accumulate state, and the framer loads it in every
# clock before it enters that state, so its reset value is never seen. The miter starts both
# copies from the same state and lets the reset come at any clock, so the reset value of every
# flop takes part.
# scorr merges the registers that the two copies share before pdr, which takes the proof from
# about six minutes of CPU time to seconds.
# Run from the repository root after `python3 scripts/mutants.py run framer` left the copy:
#   sby -f -d build/sby/3 dv/mutants/sby/3.sby

[options]
mode prove

[engines]
abc scorr; pdr

[script]
read_slang -D SYNTHESIS +incdir+rtl rtl/tic_pkg.sv gold/tic_framer.sv --top tic_framer
rename tic_framer gold
read_slang -D SYNTHESIS +incdir+rtl rtl/tic_pkg.sv gate/tic_framer.sv --top tic_framer
rename tic_framer gate
proc
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -zero -init miter

[files]
rtl/tic_pkg.sv rtl/tic_pkg.sv
rtl/tic_assert.svh rtl/tic_assert.svh
gold/tic_framer.sv rtl/tic_framer.sv
gate/tic_framer.sv build/mutants/m3/rtl/tic_framer.sv
