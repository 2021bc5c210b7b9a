# Mutant 35: read_index selects one of 16 channels by its low four bits, and the two
# expressions differ by 2 * count, which is 32 or 16, so those bits never differ. count is
# left unmatched so that it stays tied to the mode inside the proof.
# Run from the repository root after `python3 scripts/mutants.py run skew_est` left the copy:
#   eqy -f -d build/eqy/35 dv/mutants/eqy/35.eqy

[gold]
read_slang -D SYNTHESIS +incdir+rtl rtl/tic_pkg.sv rtl/tic_skew_est_seq.sv --top tic_skew_est_seq
prep -top tic_skew_est_seq

[gate]
read_slang -D SYNTHESIS +incdir+rtl rtl/tic_pkg.sv build/mutants/m35/rtl/tic_skew_est_seq.sv --top tic_skew_est_seq
prep -top tic_skew_est_seq

[match tic_skew_est_seq]
gold-nomatch read_index*
gate-nomatch read_index*
gold-nomatch count*
gate-nomatch count*

[strategy sat]
use sat
depth 5
