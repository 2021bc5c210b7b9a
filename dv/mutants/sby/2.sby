# Mutant 2: word_q is read only together with write_q, and every clock that sets write_q also
# loads word_q, so its reset value is never seen. The two copies hold different values of word_q
# until the first setup phase after a reset, which may never come, so the proof is an induction
# instead of a convergence: every other register is equal in the two copies, and word_q is equal
# whenever write_q is set. `expose -dff` turns every register but word_q into an output of the
# miter, and converge.v asserts both in every clock. Both copies start from reset, and
# 3-induction covers every clock after it.
# Run from the repository root after `python3 scripts/mutants.py run regs` left the copy:
#   sby -f -d build/sby/2 dv/mutants/sby/2.sby

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS +incdir+rtl rtl/tic_pkg.sv rtl/tic_reg_pkg.sv rtl/tic_qual_pkg.sv rtl/tic_capture_pkg.sv gold/tic_reg_file.sv --top tic_reg_file
rename tic_reg_file gold
read_slang -D SYNTHESIS +incdir+rtl rtl/tic_pkg.sv rtl/tic_reg_pkg.sv rtl/tic_qual_pkg.sv rtl/tic_capture_pkg.sv gate/tic_reg_file.sv --top tic_reg_file
rename tic_reg_file gate
proc
opt_clean
expose -dff gold/w:* gold/w:word_q %d gate/w:* gate/w:word_q %d
miter -equiv -flatten -make_outputs gold gate miter
expose miter/w:gold.word_q miter/w:gate.word_q
read_verilog -formal converge.v
hierarchy -top converge
proc
flatten
setundef -undriven -anyseq

[file converge.v]
module converge (
    input clk_i,
    input rst_ni
);
  reg        reset_done = 1'b0;
  wire       trigger;
  wire       write;
  wire [9:0] gold_word;  // WORD_W bits of tic_reg_file
  wire [9:0] gate_word;

  miter u_miter (
      .in_clk_i(clk_i),
      .in_rst_ni(rst_ni),
      .trigger(trigger),
      .gold_write_q(write),
      .\gold.word_q (gold_word),
      .\gate.word_q (gate_word)
  );

  // RESET IN THE FIRST CLOCK
  always @(posedge clk_i) reset_done <= 1'b1;

  always @* begin
    if (!reset_done) assume (!rst_ni);
    assert (!trigger);
    if (write) assert (gold_word == gate_word);
  end
endmodule

[files]
rtl/tic_pkg.sv rtl/tic_pkg.sv
rtl/tic_reg_pkg.sv rtl/tic_reg_pkg.sv
rtl/tic_qual_pkg.sv rtl/tic_qual_pkg.sv
rtl/tic_capture_pkg.sv rtl/tic_capture_pkg.sv
rtl/tic_assert.svh rtl/tic_assert.svh
gold/tic_reg_file.sv rtl/tic_reg_file.sv
gate/tic_reg_file.sv build/mutants/m2/rtl/tic_reg_file.sv
