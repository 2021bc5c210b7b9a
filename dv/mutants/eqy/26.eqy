# Mutant 26: in_ovr_q is read only through chan_clip, which also needs in_valid_q, and
# in_valid_q resets to 0 in the same flops. The two capture flops (and mid_phase_d, whose
# valid bit aliases in_valid_q) are left unmatched so the proof runs through them; from the
# second clock of any trace they hold the same data.
# Run from the repository root after `python3 scripts/mutants.py run ingest` left the copy:
#   eqy -f -j 4 -d build/eqy/26 dv/mutants/eqy/26.eqy

[gold]
read_slang -D SYNTHESIS +incdir+rtl rtl/tic_pkg.sv rtl/lib/tic_sync2.sv rtl/tic_framer.sv rtl/tic_ingest.sv --top tic_ingest
prep -top tic_ingest

[gate]
read_slang -D SYNTHESIS +incdir+rtl rtl/tic_pkg.sv rtl/lib/tic_sync2.sv rtl/tic_framer.sv build/mutants/m26/rtl/tic_ingest.sv --top tic_ingest
prep -top tic_ingest

[match tic_ingest]
gold-nomatch in_ovr_q*
gate-nomatch in_ovr_q*
gold-nomatch in_valid_q*
gate-nomatch in_valid_q*
gold-nomatch mid_phase_d*
gate-nomatch mid_phase_d*

[strategy sat]
use sat
depth 3
