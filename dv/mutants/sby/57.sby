# Mutant 57: the reset value of reject_q reaches update_reject_o, but tic_lms reads reject_i
# only into send_q as its candidate stream starts, and it starts the stream only while
# update_live of tic_core_ctrl is high. update_live is set only by a batch's last beat, which
# also clears reject_q in both copies, so the reset value is never taken.
# The miter holds tic_batch_align, tic_lms and tic_core_ctrl, wired as in tic_top, with every
# other input free. Both copies start from one state and the reset may come at any clock.
# cand_en_o is send_q, so it is the one output of tic_lms compared. The results of tic_lms that
# tic_core_ctrl reads are free inputs shared by both copies. They depend on the rejects only
# through send_q, so a difference there shows first at cand_en_o. That keeps the datapath of
# tic_lms out of the miter. With it, the same proof took 8.5 minutes of CPU time.
# tic_lms runs on the gated estimator clock in tic_top. The gate only drops edges, and tic_lms
# leaves LMS_IDLE only on statistics, so it is clocked on every edge here.
# scorr merges the registers that the two copies share before pdr.
# Run from the repository root after `python3 scripts/mutants.py run batch_align` left the copy:
#   sby -f -d build/sby/57 dv/mutants/sby/57.sby

[options]
mode prove

[engines]
abc scorr; pdr

[script]
read_slang -D SYNTHESIS +incdir+rtl rtl/tic_pkg.sv rtl/tic_reg_pkg.sv rtl/tic_qual_pkg.sv rtl/tic_capture_pkg.sv rtl/tic_core_ctrl.sv rtl/tic_lms_step.sv rtl/tic_lms.sv gold/tic_batch_align.sv reject_path.sv --top reject_path
hierarchy -top reject_path
flatten
rename reject_path gold
design -stash gold
read_slang -D SYNTHESIS +incdir+rtl rtl/tic_pkg.sv rtl/tic_reg_pkg.sv rtl/tic_qual_pkg.sv rtl/tic_capture_pkg.sv rtl/tic_core_ctrl.sv rtl/tic_lms_step.sv rtl/tic_lms.sv gate/tic_batch_align.sv reject_path.sv --top reject_path
hierarchy -top reject_path
flatten
rename reject_path gate
design -copy-from gold -as gold gold
proc
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -zero -init miter

[files]
rtl/tic_pkg.sv rtl/tic_pkg.sv
rtl/tic_reg_pkg.sv rtl/tic_reg_pkg.sv
rtl/tic_qual_pkg.sv rtl/tic_qual_pkg.sv
rtl/tic_capture_pkg.sv rtl/tic_capture_pkg.sv
rtl/tic_core_ctrl.sv rtl/tic_core_ctrl.sv
rtl/tic_assert.svh rtl/tic_assert.svh
rtl/tic_lms_step.sv rtl/tic_lms_step.sv
rtl/tic_lms.sv rtl/tic_lms.sv
reject_path.sv dv/mutants/sby/reject_path.sv
gold/tic_batch_align.sv rtl/tic_batch_align.sv
gate/tic_batch_align.sv build/mutants/m57/rtl/tic_batch_align.sv
