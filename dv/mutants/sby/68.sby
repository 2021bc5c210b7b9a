# Mutant 68: with open_q at 1 after a reset, tic_batch_align sends tic_skew_est one abort in
# clock 1 (clock 0 is the first after the reset). The beats and phase vectors of clocks 0 and 1
# come from tic_ingest flops that reset to zero, so no batch is open and the abort finds the
# accumulators of tic_skew_est empty.
# Both copies start from reset with the same free inputs. When every register of the two copies
# that reaches an output is equal at clock 5, they run the same logic on the same inputs from then
# on and stay equal. Every flop of the three units has a reset, so a later reset starts the same
# case. The bounded check therefore needs depth 7, the reset clock and clocks 0 to 5. converge.v
# compares the outputs in every clock, and from clock 5 also every register, which `expose -dff`
# turns into an output of the second miter. Each miter has free inputs of its own.
# Run from the repository root after `python3 scripts/mutants.py run batch_align` left the copy:
#   sby -f -d build/sby/68 dv/mutants/sby/68.sby

[options]
mode bmc
depth 7

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS +incdir+rtl rtl/tic_pkg.sv rtl/tic_reg_pkg.sv rtl/tic_qual_pkg.sv rtl/tic_sync2.sv rtl/tic_framer.sv rtl/tic_ingest.sv rtl/tic_skew_est_seq.sv rtl/tic_skew_est.sv gold/tic_batch_align.sv abort_path.sv --top abort_path
hierarchy -top abort_path
proc
flatten
rename abort_path gold
design -stash gold
read_slang -D SYNTHESIS +incdir+rtl rtl/tic_pkg.sv rtl/tic_reg_pkg.sv rtl/tic_qual_pkg.sv rtl/tic_sync2.sv rtl/tic_framer.sv rtl/tic_ingest.sv rtl/tic_skew_est_seq.sv rtl/tic_skew_est.sv gate/tic_batch_align.sv abort_path.sv --top abort_path
hierarchy -top abort_path
proc
flatten
rename abort_path gate
design -copy-from gold -as gold gold
opt_clean
copy gold gold_state
copy gate gate_state
expose -dff gold_state gate_state
miter -equiv -flatten -make_assert gold gate outputs
miter -equiv -flatten -make_outputs gold_state gate_state state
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
  reg  reset_done = 1'b0;
  wire settled;
  wire trigger;

  outputs u_outputs (
      .in_clk_i(clk_i),
      .in_rst_ni(rst_ni)
  );

  state u_state (
      .in_clk_i(clk_i),
      .in_rst_ni(rst_ni),
      .gold_settled_o(settled),
      .trigger(trigger)
  );

  // RESET IN THE FIRST CLOCK
  always @(posedge clk_i) reset_done <= 1'b1;

  always @* begin
    if (!reset_done) assume (!rst_ni);
    if (settled) assert (!trigger);
  end
endmodule

[files]
rtl/tic_pkg.sv rtl/tic_pkg.sv
rtl/tic_reg_pkg.sv rtl/tic_reg_pkg.sv
rtl/tic_qual_pkg.sv rtl/tic_qual_pkg.sv
rtl/tic_sync2.sv rtl/lib/tic_sync2.sv
rtl/tic_framer.sv rtl/tic_framer.sv
rtl/tic_ingest.sv rtl/tic_ingest.sv
rtl/tic_skew_est_seq.sv rtl/tic_skew_est_seq.sv
rtl/tic_skew_est.sv rtl/tic_skew_est.sv
rtl/tic_assert.svh rtl/tic_assert.svh
abort_path.sv dv/mutants/sby/abort_path.sv
gold/tic_batch_align.sv rtl/tic_batch_align.sv
gate/tic_batch_align.sv build/mutants/m68/rtl/tic_batch_align.sv
