# Mutant 74: the extra pass of the product loop has lane equal to NUM_LANES, so it writes
# past the last element of prod_q and bias_q, which changes nothing.
# Run from the repository root after `python3 scripts/mutants.py run gocorr` left the copy:
#   eqy -f -d build/eqy/74 dv/mutants/eqy/74.eqy

[gold]
read_slang -D SYNTHESIS +incdir+rtl rtl/tic_pkg.sv rtl/tic_gocorr.sv --top tic_gocorr
prep -top tic_gocorr

[gate]
read_slang -D SYNTHESIS +incdir+rtl rtl/tic_pkg.sv build/mutants/m74/rtl/tic_gocorr.sv --top tic_gocorr
prep -top tic_gocorr

[strategy sat]
use sat
depth 5
