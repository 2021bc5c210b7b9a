# Mutant 2: word_q is read only together with write_q, and any clock that sets write_q also
# loads word_q. The address and write flops are left unmatched so the proof runs through them;
# from the second clock of any trace they agree wherever a write is decoded.
# Run from the repository root after `python3 scripts/mutants.py run regs` left the copy:
#   eqy -f -j 4 -d build/eqy/2 dv/mutants/eqy/2.eqy

[gold]
read_slang -D SYNTHESIS +incdir+rtl rtl/tic_pkg.sv rtl/tic_reg_pkg.sv rtl/tic_reg_file.sv --top tic_reg_file
prep -top tic_reg_file

[gate]
read_slang -D SYNTHESIS +incdir+rtl rtl/tic_pkg.sv rtl/tic_reg_pkg.sv build/mutants/m2/rtl/tic_reg_file.sv --top tic_reg_file
prep -top tic_reg_file

[match tic_reg_file]
gold-nomatch word_q*
gate-nomatch word_q*
gold-nomatch page_q*
gate-nomatch page_q*
gold-nomatch chan_q*
gate-nomatch chan_q*
gold-nomatch write_q*
gate-nomatch write_q*

[strategy sat]
use sat
depth 3
