// Skew estimator on the oscillator phase sampled at each sub-ADC start edge.
`include "tic_assert.svh"

module tic_skew_est
  import tic_pkg::*;
#(
    parameter int WINDOW_SHIFT = 1,  // half window is the reference >> WINDOW_SHIFT
    parameter int SLIP_RUN_LIMIT = 2,  // slipped batches in a row that drop the reference
    parameter logic [DIV_KIND_W-1:0] DIV_KIND = DIV_KIND_SKEW,  // tag kind of a skew request
    localparam int SUM_W = STAT_SKEW_W,
    localparam int COUNT_W = DEPTH_LOG2_MAX + LANE_IDX_W + 1,
    localparam int SLIP_COUNT_W = DEPTH_LOG2_MAX + 1,
    localparam int DIV_W = DIV_OPERAND_W,
    localparam int DIV_TAG_W = LANE_IDX_W + DIV_KIND_W
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  phase_vec_t                                phase_i,
    input  logic                                      accum_i,
    input  logic                                      batch_last_i,
    input  logic                                      abort_i,
    input  phase_t                                    nominal_min_i,
    input  phase_t                                    nominal_max_i,
    input  logic                                      ref_clear_i,
    output logic                                      slip_o,
    output logic                                      result_valid_o,
    output logic                                      result_ok_o,
    output logic        [NUM_CHANNELS-1:0][SUM_W-1:0] result_sum_o,
    output logic                                      div_req_next_o,
    output logic                                      div_req_valid_o,
    output logic signed [       DIV_W-1:0]            div_num_o,
    output logic        [       DIV_W-1:0]            div_den_o,
    output logic        [   DIV_TAG_W-1:0]            div_tag_o
);

  localparam int BOUND_W = PHASE_W + 2;  // 8-way interval plus the window
  localparam int RUN_W = $clog2(SLIP_RUN_LIMIT + 1);

  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [BOUND_W-1:0] bound_t;
  typedef logic [NUM_CHANNELS-1:0] chan_mask_t;
  typedef sum_t [NUM_CHANNELS-1:0] sums_t;

  function automatic chan_mask_t active_mask(mode_e mode);
    chan_mask_t mask;
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      mask[chan] = (mode == MODE_16WAY) || (chan % 2 == 0);
    end
    return mask;
  endfunction

  function automatic logic [COUNT_W-1:0] active_count(mode_e mode);
    return (mode == MODE_8WAY) ? COUNT_W'(NUM_CHANNELS / 2) : COUNT_W'(NUM_CHANNELS);
  endfunction

  // INPUT STAGE
  phase_vec_t in_vec_q;
  logic in_accum_q;
  logic in_last_q;
  logic in_abort_q;
  phase_t nominal_min_q;
  phase_t nominal_max_q;
  logic prev_valid_q;  // clock before in_vec_q was valid
  phase_t prev_last_q;  // its last active phase
  mode_e prev_mode_q;
  logic mode_change;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_vec_q <= '0;
      in_accum_q <= 1'b0;
      in_last_q <= 1'b0;
      in_abort_q <= 1'b0;
      nominal_min_q <= '0;
      nominal_max_q <= '0;
      prev_valid_q <= 1'b0;
      prev_last_q <= '0;
      prev_mode_q <= MODE_16WAY;
    end else begin
      in_vec_q <= phase_i;
      in_accum_q <= accum_i;
      in_last_q <= batch_last_i;
      in_abort_q <= abort_i;
      nominal_min_q <= nominal_min_i;
      nominal_max_q <= nominal_max_i;
      prev_valid_q <= in_vec_q.valid;
      prev_last_q <= (in_vec_q.mode == MODE_8WAY) ?
          in_vec_q.phase[NUM_CHANNELS-2] : in_vec_q.phase[NUM_CHANNELS-1];
      prev_mode_q <= in_vec_q.mode;
    end
  end

  assign mode_change = in_vec_q.mode != prev_mode_q;

  // DIFFERENCES
  // Each difference is taken modulo 2^16, so a wrap between any two phases
  // needs no special case.
  phase_t [NUM_CHANNELS-1:0] diff_d;
  logic skip_d;

  always_comb begin
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      phase_t pred;
      if (in_vec_q.mode == MODE_8WAY) begin
        pred = (chan < 2) ? prev_last_q : in_vec_q.phase[(chan+NUM_CHANNELS-2)%NUM_CHANNELS];
      end else begin
        pred = (chan < 1) ? prev_last_q : in_vec_q.phase[(chan+NUM_CHANNELS-1)%NUM_CHANNELS];
      end
      diff_d[chan] = in_vec_q.phase[chan] - pred;
    end
    skip_d = !in_vec_q.valid || !prev_valid_q || in_vec_q.first || mode_change;
  end

  // WINDOW
  // A zero reference means none is held. The nominal range stands in for it,
  // and a zero NOMINAL maximum (the register reset value) disables the check
  // so that an unprogrammed part still forms its first reference.
  phase_t ref_q;
  bound_t ref_scaled;
  bound_t ref_half;
  bound_t nominal_lo;
  bound_t nominal_hi;
  bound_t lo_d;
  bound_t hi_d;
  logic   check_d;

  always_comb begin
    ref_scaled = BOUND_W'(ref_q) << (in_vec_q.mode == MODE_8WAY);
    ref_half   = ref_scaled >> WINDOW_SHIFT;
    nominal_lo = BOUND_W'(nominal_min_q) << (in_vec_q.mode == MODE_8WAY);
    nominal_hi = BOUND_W'(nominal_max_q) << (in_vec_q.mode == MODE_8WAY);
    if (ref_q != '0) begin
      lo_d = ref_scaled - ref_half;
      hi_d = ref_scaled + ref_half;
      check_d = 1'b1;
    end else begin
      lo_d = nominal_lo;
      hi_d = nominal_hi;
      check_d = nominal_max_q != '0;
    end
  end

  // DIFFERENCE STAGE
  phase_t [NUM_CHANNELS-1:0] mid_diff_q;
  logic mid_skip_q;
  logic mid_accum_q;
  logic mid_last_q;
  logic mid_abort_q;
  mode_e mid_mode_q;
  bound_t mid_lo_q;
  bound_t mid_hi_q;
  logic mid_check_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mid_diff_q <= '0;
      mid_skip_q <= 1'b1;
      mid_accum_q <= 1'b0;
      mid_last_q <= 1'b0;
      mid_abort_q <= 1'b0;
      mid_mode_q <= MODE_16WAY;
      mid_lo_q <= '0;
      mid_hi_q <= '0;
      mid_check_q <= 1'b0;
    end else begin
      mid_diff_q <= diff_d;
      mid_skip_q <= skip_d;
      mid_accum_q <= in_accum_q;
      mid_last_q <= in_last_q;
      mid_abort_q <= in_abort_q;
      mid_mode_q <= in_vec_q.mode;
      mid_lo_q <= lo_d;
      mid_hi_q <= hi_d;
      mid_check_q <= check_d;
    end
  end

  // SLIP CHECK
  // Any slip or skip rejects the whole clock, so every active channel ends the
  // batch with the same number of differences and the position errors stay
  // unbiased.
  chan_mask_t outside;
  logic slip_any;
  logic counted;

  always_comb begin
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      outside[chan] = (BOUND_W'(mid_diff_q[chan]) < mid_lo_q) ||
          (BOUND_W'(mid_diff_q[chan]) > mid_hi_q);
    end
    slip_any = mid_check_q && ((outside & active_mask(mid_mode_q)) != '0);
    counted  = mid_accum_q && !mid_skip_q;
  end

  // CHECK STAGE
  phase_t [NUM_CHANNELS-1:0] chk_diff_q;
  logic chk_accept_q;
  logic chk_skip_q;
  logic chk_slip_q;
  logic chk_last_q;
  logic chk_abort_q;
  mode_e chk_mode_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_diff_q   <= '0;
      chk_accept_q <= 1'b0;
      chk_skip_q   <= 1'b0;
      chk_slip_q   <= 1'b0;
      chk_last_q   <= 1'b0;
      chk_abort_q  <= 1'b0;
      chk_mode_q   <= MODE_16WAY;
    end else begin
      chk_diff_q   <= mid_diff_q;
      chk_accept_q <= counted && !slip_any;
      chk_skip_q   <= mid_accum_q && mid_skip_q;
      chk_slip_q   <= counted && slip_any;
      chk_last_q   <= mid_last_q;
      chk_abort_q  <= mid_abort_q;
      chk_mode_q   <= mid_mode_q;
    end
  end

  assign slip_o = chk_slip_q;

  // ACCUMULATORS
  sums_t acc_q;
  sums_t acc_d;
  logic [COUNT_W-1:0] accepted_q;
  logic [COUNT_W-1:0] accepted_d;
  logic [COUNT_W-1:0] skipped_q;
  logic [COUNT_W-1:0] skipped_d;
  logic [SLIP_COUNT_W-1:0] slips_q;
  logic [SLIP_COUNT_W-1:0] slips_d;
  logic batch_end;
  logic batch_close;

  always_comb begin
    acc_d = acc_q;
    accepted_d = accepted_q;
    skipped_d = skipped_q;
    slips_d = slips_q;
    if (chk_accept_q) begin
      for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
        if (active_mask(chk_mode_q) [chan]) begin
          acc_d[chan] = acc_q[chan] + SUM_W'(chk_diff_q[chan]);
        end
      end
      accepted_d = accepted_q + active_count(chk_mode_q);
    end
    if (chk_skip_q) begin
      skipped_d = skipped_q + active_count(chk_mode_q);
    end
    if (chk_slip_q) begin
      slips_d = slips_q + SLIP_COUNT_W'(1);
    end
  end

  assign batch_end   = chk_last_q && !chk_abort_q;
  assign batch_close = chk_last_q || chk_abort_q;

  // RESULT BANK
  sums_t bank_sum_q;
  logic [COUNT_W-1:0] bank_accepted_q;
  logic [COUNT_W-1:0] bank_skipped_q;
  logic [SLIP_COUNT_W-1:0] bank_slips_q;
  mode_e bank_mode_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
      accepted_q <= '0;
      skipped_q <= '0;
      slips_q <= '0;
      bank_sum_q <= '0;
      bank_accepted_q <= '0;
      bank_skipped_q <= '0;
      bank_slips_q <= '0;
      bank_mode_q <= MODE_16WAY;
    end else begin
      if (batch_close) begin
        acc_q <= '0;
        accepted_q <= '0;
        skipped_q <= '0;
        slips_q <= '0;
      end else begin
        acc_q <= acc_d;
        accepted_q <= accepted_d;
        skipped_q <= skipped_d;
        slips_q <= slips_d;
      end
      if (batch_end) begin
        bank_sum_q <= acc_d;
        bank_accepted_q <= accepted_d;
        bank_skipped_q <= skipped_d;
        bank_slips_q <= slips_d;
        bank_mode_q <= chk_mode_q;
      end
    end
  end

  // SLIP RUN
  // A batch that closes with a slip, by abort or at its end, extends the run,
  // and a batch that closes without one ends it. A mode change starts a new run.
  logic [RUN_W-1:0] run_q;
  logic batch_slipped;
  logic run_drop;

  assign batch_slipped = (slips_q != '0) || chk_slip_q;
  assign run_drop = batch_close && batch_slipped && (run_q == RUN_W'(SLIP_RUN_LIMIT - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= '0;
    end else if (mode_change) begin
      run_q <= '0;
    end else if (batch_close) begin
      if (run_drop) begin
        run_q <= '0;
      end else if (batch_slipped) begin
        run_q <= run_q + RUN_W'(1);
      end else begin
        run_q <= '0;
      end
    end
  end

  // SEQUENCER
  logic   seq_update;
  phase_t seq_ref;
  logic   seq_busy;

  tic_skew_est_seq #(
      .DIV_KIND(DIV_KIND)
  ) u_seq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (batch_end),
      .sums_i         (bank_sum_q),
      .mode_i         (bank_mode_q),
      .usable_i       ((bank_slips_q == '0) && (bank_accepted_q != '0)),
      .complete_i     (bank_skipped_q == '0),
      .accepted_i     (bank_accepted_q),
      .busy_o         (seq_busy),
      .result_valid_o (result_valid_o),
      .result_ok_o    (result_ok_o),
      .ref_update_o   (seq_update),
      .ref_o          (seq_ref),
      .div_req_next_o (div_req_next_o),
      .div_req_valid_o(div_req_valid_o),
      .div_num_o      (div_num_o),
      .div_den_o      (div_den_o),
      .div_tag_o      (div_tag_o)
  );

  // REFERENCE
  // A clear in the clock of a vector already applies to that vector's window.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_q <= '0;
    end else if (ref_clear_i || mode_change || run_drop) begin
      ref_q <= '0;
    end else if (seq_update) begin
      ref_q <= seq_ref;
    end
  end

  assign result_sum_o = bank_sum_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // disable iff reads the asynchronous reset as a plain signal
  /* verilator lint_off SYNCASYNCNET */
  localparam int ACCUM_CLOCKS_MAX = 1 << DEPTH_LOG2_MAX;
  localparam int REQUEST_CLOCKS_MAX = 2 * NUM_CHANNELS + 8;  // batch_last_i to the last request
  localparam int SINCE_W = $clog2(REQUEST_CLOCKS_MAX + 2);

  logic [SLIP_COUNT_W:0] accum_clocks_q;
  logic [SINCE_W-1:0] since_last_q;  // clocks since batch_last_i, 0 when none
  logic request_in_bound;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accum_clocks_q <= '0;
    end else if (batch_close) begin
      accum_clocks_q <= '0;
    end else if (chk_accept_q || chk_skip_q || chk_slip_q) begin
      accum_clocks_q <= accum_clocks_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_last_q <= '0;
    end else if (batch_last_i && !abort_i) begin
      since_last_q <= SINCE_W'(1);
    end else if (since_last_q != '0 && since_last_q != '1) begin
      since_last_q <= since_last_q + 1'b1;
    end
  end

  assign request_in_bound = (since_last_q != '0) && (since_last_q <= SINCE_W'(REQUEST_CLOCKS_MAX));

  `TIC_ASSERT_INIT(window_shift_range, WINDOW_SHIFT >= 1 && WINDOW_SHIFT < PHASE_W)
  `TIC_ASSERT_INIT(run_limit_range, SLIP_RUN_LIMIT >= 1)
  `TIC_ASSERT(last_in_accum, clk_i, rst_ni, batch_last_i |-> accum_i)
  `TIC_ASSERT(mode_change_idle, clk_i, rst_ni, mode_change |-> !in_accum_q)
  `TIC_ASSERT(depth_bound, clk_i, rst_ni, accum_clocks_q <= (SLIP_COUNT_W + 1)'(ACCUM_CLOCKS_MAX))
  `TIC_ASSERT(sequencer_free, clk_i, rst_ni, batch_end |-> !seq_busy)
  `TIC_ASSERT(request_bound, clk_i, rst_ni, div_req_valid_o |-> request_in_bound)
  `TIC_ASSERT(one_outcome, clk_i, rst_ni, $onehot0({chk_accept_q, chk_skip_q, chk_slip_q}))
  `TIC_ASSERT(outcome_in_accum, clk_i, rst_ni, (chk_accept_q || chk_skip_q || chk_slip_q) |-> $past
                                               (mid_accum_q))
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
