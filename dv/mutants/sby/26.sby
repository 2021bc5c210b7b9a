# Mutant 26: in_ovr_q is read only through chan_clip, which also needs in_valid_q, and
# in_valid_q resets to 0 in the same flops, so the reset value of in_ovr_q is never seen.
# The miter starts both copies from one state and lets the reset come at any clock. The eqy
# proof of dv/mutants/eqy/26.eqy does not see reset values.
# scorr merges the registers that the two copies share before pdr, which takes the proof from
# about six minutes of CPU time to seconds.
# Run from the repository root after `python3 scripts/mutants.py run ingest` left the copy:
#   sby -f -d build/sby/26 dv/mutants/sby/26.sby

[options]
mode prove

[engines]
abc scorr; pdr

[script]
read_slang -D SYNTHESIS +incdir+rtl rtl/tic_pkg.sv rtl/tic_sync2.sv rtl/tic_framer.sv gold/tic_ingest.sv --top tic_ingest
hierarchy -top tic_ingest
flatten
rename tic_ingest gold
design -stash gold
read_slang -D SYNTHESIS +incdir+rtl rtl/tic_pkg.sv rtl/tic_sync2.sv rtl/tic_framer.sv gate/tic_ingest.sv --top tic_ingest
hierarchy -top tic_ingest
flatten
rename tic_ingest gate
design -copy-from gold -as gold gold
proc
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -zero -init miter

[files]
rtl/tic_pkg.sv rtl/tic_pkg.sv
rtl/tic_sync2.sv rtl/lib/tic_sync2.sv
rtl/tic_framer.sv rtl/tic_framer.sv
rtl/tic_assert.svh rtl/tic_assert.svh
gold/tic_ingest.sv rtl/tic_ingest.sv
gate/tic_ingest.sv build/mutants/m26/rtl/tic_ingest.sv
