# Mutant 29: saturate_skew(value) at value == SKEW_MIN returns SKEW_MIN either way.
# Run from the repository root after `python3 scripts/mutants.py run coef` left the copy:
#   eqy -f -d build/eqy/29 dv/mutants/eqy/29.eqy

[gold]
read_slang -D SYNTHESIS +incdir+rtl rtl/tic_pkg.sv rtl/tic_coef_builder.sv --top tic_coef_builder
prep -top tic_coef_builder

[gate]
read_slang -D SYNTHESIS +incdir+rtl rtl/tic_pkg.sv build/mutants/m29/rtl/tic_coef_builder.sv --top tic_coef_builder
prep -top tic_coef_builder

[strategy sat]
use sat
depth 5
