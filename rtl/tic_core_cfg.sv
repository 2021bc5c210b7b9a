// Register-file settings that the core takes outside the commit path.
`include "tic_assert.svh"

module tic_core_cfg
  import tic_pkg::*;
  import tic_qual_pkg::qual_cfg_t;
  import tic_reg_pkg::BATCH_CFG_RESET;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       regs_iso_i,     // register file in reset
    input  qual_cfg_t  qual_cfg_i,     // QUAL_* fields
    input  nominal_t   nominal_i,      // NOMINAL fields
    input  batch_cfg_t batch_cfg_i,    // BATCH, MU, LEAK and CONV fields
    input  logic       guard_start_i,
    input  logic       cal_en_i,       // applied calibration enable
    input  logic       drain_i,
    input  logic       hold_i,         // qualification hold
    output qual_cfg_t  qual_cfg_o,
    output nominal_t   nominal_o,
    output batch_cfg_t batch_cfg_o     // to the framer
);

  // QUALIFICATION SETTINGS
  // QUAL_* is taken in the clock in which the framer latches the other batch settings, one
  // clock before its guard_start pulse, and followed while no batch can start.
  qual_cfg_t qual_prev_q;
  qual_cfg_t qual_q;
  logic      qual_take;

  assign qual_take = guard_start_i || !cal_en_i || drain_i || hold_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qual_prev_q <= '0;
      qual_q <= '0;
    end else begin
      if (!regs_iso_i) begin
        qual_prev_q <= qual_cfg_i;
      end
      if (qual_take) begin
        qual_q <= qual_prev_q;
      end
    end
  end

  // HOLD IN A REGISTER-FILE RESET
  // NOMINAL and the batch settings keep their last value while the register file is isolated,
  // so skew_est and the framer never sample them mid-reset. The framer latches the batch
  // settings at a guard start without a register stage, so a write still takes the next guard.
  // They reset to the register file's reset values, because a core reset that ends inside a
  // register-file reset runs on the held values until the register file returns.
  nominal_t   nominal_q;
  batch_cfg_t batch_cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nominal_q   <= '0;
      batch_cfg_q <= BATCH_CFG_RESET;
    end else if (!regs_iso_i) begin
      nominal_q   <= nominal_i;
      batch_cfg_q <= batch_cfg_i;
    end
  end

  assign qual_cfg_o  = qual_q;
  assign nominal_o   = nominal_q;
  assign batch_cfg_o = regs_iso_i ? batch_cfg_q : batch_cfg_i;

  // CHECKS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // the assertion macro reads the reset as data
  `TIC_ASSERT(qual_held_in_batch, clk_i, rst_ni, !qual_take |=> $stable(qual_cfg_o))
  `TIC_ASSERT(nominal_held_in_iso, clk_i, rst_ni, regs_iso_i |=> $stable(nominal_o))
  `TIC_ASSERT(batch_held_in_iso, clk_i, rst_ni, regs_iso_i && $past(regs_iso_i) |-> $stable
                                                (batch_cfg_o))
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
