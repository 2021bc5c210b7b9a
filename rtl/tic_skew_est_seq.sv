// Post-batch sequencer of the skew estimator: totals, reference and division requests.
`include "tic_assert.svh"

module tic_skew_est_seq
  import tic_pkg::*;
#(
    parameter  logic [DIV_KIND_W-1:0] DIV_KIND  = DIV_KIND_SKEW,
    localparam int                    SUM_W     = STAT_SKEW_W,
    localparam int                    COUNT_W   = DEPTH_LOG2_MAX + LANE_IDX_W + 1,
    localparam int                    DIV_W     = DIV_OPERAND_W,
    localparam int                    DIV_TAG_W = LANE_IDX_W + DIV_KIND_W
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      start_i,          // bank loads at this edge
    input  logic        [NUM_CHANNELS-1:0][SUM_W-1:0] sums_i,
    input  mode_e                                     mode_i,
    input  logic                                      usable_i,         // no slip, some accepted
    input  logic                                      complete_i,       // nothing skipped
    input  logic        [     COUNT_W-1:0]            accepted_i,
    output logic                                      busy_o,
    output logic                                      result_valid_o,
    output logic                                      result_ok_o,
    output logic                                      ref_update_o,
    output phase_t                                    ref_o,
    output logic                                      div_req_next_o,   // valid next clock
    output logic                                      div_req_valid_o,
    output logic signed [       DIV_W-1:0]            div_num_o,
    output logic        [       DIV_W-1:0]            div_den_o,
    output logic        [   DIV_TAG_W-1:0]            div_tag_o
);

  localparam int STEP_W = 6;
  localparam int SHIFT_W = 5;
  localparam int SUM_USED_W = 36;  // 2^18 clocks of 16-bit differences need 34

  typedef logic signed [DIV_W-1:0] wide_t;
  typedef logic [STEP_W-1:0] step_t;

  // SCHEDULE
  // Step s counts clocks from the bank load. The interval sums are read twice
  // in channel order, first to form S and the sum of the positions, then to
  // form one numerator per clock:
  //   reads        0 .. C-1 and C+2 .. 2C+1
  //   P chain      1 .. C   and C+3 .. 2C+2
  //   sum of P     2 .. C+1
  //   S and ref    C+1
  //   base         C+2
  //   announces    C+3 .. 2C+2
  //   numerators   C+4 .. 2C+3
  logic busy_q;
  step_t step_q;
  step_t count;
  step_t read_index;
  logic read_first;
  logic read_second;
  logic chain_first;
  logic chain_second;
  logic sum_step;
  logic total_step;
  logic base_step;
  logic offset_load;
  logic offset_step;
  logic announce_step;
  logic issue_step;
  step_t issue_index;
  logic [SHIFT_W-1:0] count_log2;

  assign count = (mode_i == MODE_8WAY) ? step_t'(NUM_CHANNELS / 2) : step_t'(NUM_CHANNELS);
  assign count_log2 = (mode_i == MODE_8WAY) ? SHIFT_W'(LANE_IDX_W - 1) : SHIFT_W'(LANE_IDX_W);

  always_comb begin
    read_first = busy_q && (step_q < count);
    read_second = busy_q && (step_q >= count + step_t'(2)) && (step_q < 2 * count + step_t'(2));
    read_index = read_first ? step_q : step_q - count - step_t'(2);
    chain_first = busy_q && (step_q >= step_t'(1)) && (step_q <= count);
    chain_second = busy_q && (step_q >= count + step_t'(3)) && (step_q <= 2 * count + step_t'(2));
    sum_step = busy_q && (step_q >= step_t'(2)) && (step_q <= count + step_t'(1));
    total_step = busy_q && (step_q == count + step_t'(1));
    base_step = busy_q && (step_q == count + step_t'(2));
    offset_load = busy_q && (step_q == count + step_t'(3));
    offset_step = busy_q && (step_q >= count + step_t'(4)) && (step_q <= 2 * count + step_t'(2));
    announce_step = busy_q && (step_q >= count + step_t'(3)) && (step_q <= 2 * count + step_t'(2));
    issue_step = busy_q && (step_q >= count + step_t'(4)) && (step_q <= 2 * count + step_t'(3));
    issue_index = step_q - count - step_t'(4);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      step_q <= '0;
    end else if (start_i) begin
      busy_q <= 1'b1;
      step_q <= '0;
    end else if (busy_q) begin
      busy_q <= step_q != 2 * count + step_t'(3);
      step_q <= step_q + step_t'(1);
    end
  end

  assign busy_o = busy_q;

  // REFERENCE SHIFT
  // The mean interval is S over the accepted count, halved in 8-way mode to
  // give 16-way units. It is formed only for a count that is a power of two,
  // which a complete batch always has.
  logic pow2_q;
  logic [SHIFT_W-1:0] shift_q;

  function automatic logic [SHIFT_W-1:0] top_bit(logic [COUNT_W-1:0] value);
    logic [SHIFT_W-1:0] index;
    index = '0;
    for (int bit_index = 0; bit_index < COUNT_W; bit_index++) begin
      if (value[bit_index]) index = SHIFT_W'(bit_index);
    end
    return index;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pow2_q  <= 1'b0;
      shift_q <= '0;
    end else if (busy_q && step_q == '0) begin
      pow2_q  <= (accepted_i != '0) && ((accepted_i & (accepted_i - COUNT_W'(1))) == '0);
      shift_q <= top_bit(accepted_i) + SHIFT_W'(mode_i == MODE_8WAY);
    end
  end

  // READ
  // In 8-way mode item k is channel 2k.
  logic [LANE_IDX_W-1:0] read_chan;
  wide_t read_q;

  assign read_chan = LANE_IDX_W'(read_index << (mode_i == MODE_8WAY));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= '0;
    end else if (read_first || read_second) begin
      read_q <= wide_t'(sums_i[read_chan]);
    end
  end

  // POSITIONS
  wide_t position_q;  // P, the running sum of interval sums
  wide_t position_sum_q;  // sum of P over the channels
  wide_t total_q;  // S

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      position_q <= '0;
      position_sum_q <= '0;
      total_q <= '0;
    end else begin
      if (start_i || base_step) begin
        position_q <= '0;
      end else if (chain_first || chain_second) begin
        position_q <= position_q + read_q;
      end
      if (start_i) begin
        position_sum_q <= '0;
      end else if (sum_step) begin
        position_sum_q <= position_sum_q + position_q;
      end
      if (total_step) begin
        total_q <= position_q;
      end
    end
  end

  // NUMERATOR TERMS
  // With C active channels the request for item k is
  //   num = 2 (C P_k - sum P) - (2k - C + 1) S
  // which is twice the mean-removed position error P_k C - k S, an integer.
  // The denominator is 2S in 16-way mode and S in 8-way mode, so the quotient
  // is the skew in 16-way sample periods in both modes. The odd factor of S
  // steps by -2S per item and starts from (C - 1) S - 2 sum P.
  wide_t  scaled_total_q;  // (C - 1) S
  wide_t  base_q;
  wide_t  offset_q;
  logic   ok_q;
  logic   ref_update_q;
  phase_t ref_q;
  logic   result_valid_q;
  phase_t mean;

  assign mean = PHASE_W'(position_q >> shift_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scaled_total_q <= '0;
      base_q <= '0;
      offset_q <= '0;
      ok_q <= 1'b0;
      ref_update_q <= 1'b0;
      ref_q <= '0;
      result_valid_q <= 1'b0;
    end else begin
      ref_update_q   <= 1'b0;
      result_valid_q <= 1'b0;
      if (start_i) begin
        ok_q <= 1'b0;
      end
      if (total_step) begin
        scaled_total_q <= (position_q <<< count_log2) - position_q;
        ok_q <= usable_i;
        ref_update_q <= usable_i && complete_i && pow2_q && (mean != '0);
        ref_q <= mean;
      end
      if (base_step) begin
        base_q <= scaled_total_q - (position_sum_q <<< 1);
        result_valid_q <= 1'b1;
      end
      if (offset_load) begin
        offset_q <= base_q;
      end else if (offset_step) begin
        offset_q <= offset_q - (total_q <<< 1);
      end
    end
  end

  assign result_valid_o = result_valid_q;
  assign result_ok_o = ok_q;
  assign ref_update_o = ref_update_q;
  assign ref_o = ref_q;

  // REQUESTS
  // Each request is announced from a flop one clock ahead, so tic_lms can yield the divider
  // from its own registers.
  logic req_next_q;
  logic req_valid_q;
  wide_t num_q;
  wide_t den_q;
  logic [LANE_IDX_W-1:0] tag_chan_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_next_q <= 1'b0;
      req_valid_q <= 1'b0;
      num_q <= '0;
      den_q <= '0;
      tag_chan_q <= '0;
    end else begin
      req_next_q  <= announce_step && ok_q;
      req_valid_q <= req_next_q;
      if (issue_step) begin
        num_q <= (position_q <<< (count_log2 + SHIFT_W'(1))) + offset_q;
        den_q <= (mode_i == MODE_8WAY) ? total_q : (total_q <<< 1);
        tag_chan_q <= LANE_IDX_W'(issue_index << (mode_i == MODE_8WAY));
      end
    end
  end

  assign div_req_next_o = req_next_q;
  assign div_req_valid_o = req_valid_q;
  assign div_num_o = num_q;
  assign div_den_o = den_q;
  assign div_tag_o = {DIV_KIND, tag_chan_q};

  // ASSERTIONS
`ifndef SYNTHESIS
  // disable iff reads the asynchronous reset as a plain signal
  /* verilator lint_off SYNCASYNCNET */
  logic sums_in_range;

  always_comb begin
    sums_in_range = 1'b1;
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      if (sums_i[chan][SUM_W-1:SUM_USED_W] != '0) sums_in_range = 1'b0;
    end
  end

  `TIC_ASSERT(busy_sums_in_range, clk_i, rst_ni, busy_q |-> sums_in_range)
  `TIC_ASSERT(start_idle, clk_i, rst_ni, start_i |-> !busy_q)
  `TIC_ASSERT(step_bound, clk_i, rst_ni, busy_q |-> (step_q <= 2 * count + step_t'(3)))
  `TIC_ASSERT(request_announced, clk_i, rst_ni, req_next_q == (issue_step && ok_q))
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
