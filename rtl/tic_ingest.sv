// Input capture, conversion, lane gearbox and batch framing of the converter stream.
`include "tic_assert.svh"

module tic_ingest
  import tic_pkg::*;
#(
    localparam int COUNT_W = $clog2(NUM_CHANNELS + 1)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          adc_valid_i,
    input  codes_t                        adc_code_i,
    input  logic       [NUM_CHANNELS-1:0] adc_ovr_i,
    input  phases_t                       osc_phase_i,
    input  logic                          ext_interf_i,
    input  mode_e                         mode_i,
    input  logic                          drain_i,
    input  logic                          cal_en_i,
    input  batch_cfg_t                    batch_cfg_i,
    input  logic                          hold_i,
    input  logic                          abort_i,
    input  logic                          retry_i,
    output beat_t                         beat_o,
    output phase_vec_t                    phase_o,        // same delay as beat_o
    output logic                          guard_start_o,
    output batch_cfg_t                    batch_cfg_o,
    output logic                          est_en_o,
    output logic       [     COUNT_W-1:0] clip_count_o    // same delay as beat_o
);

  typedef logic [NUM_CHANNELS-1:0] chan_mask_t;
  typedef sample_t [NUM_CHANNELS-1:0] chan_samples_t;

  // CAPTURE STAGE
  logic in_live_q;  // stage holds a captured clock
  logic in_valid_q;
  codes_t in_code_q;
  chan_mask_t in_ovr_q;
  phases_t in_phase_q;
  logic in_interf_q;
  logic in_drain_q;
  mode_e in_mode_q;
  logic in_second_q;  // second clock of an 8-way pair
  logic in_first_q;  // first clock after reset or drain
  logic pair_open_q;  // next 8-way clock completes a pair
  logic interf_sync;
  logic restart;
  logic pair_second;

  // CONVERSION STAGE
  chan_samples_t chan_sample;
  chan_mask_t chan_clip;
  chan_mask_t chan_used;
  logic lower_write;
  logic upper_write;
  beat_t mid_q;
  beat_t mid_d;
  logic mid_drain_q;
  phase_vec_t mid_phase_q;
  phase_vec_t mid_phase_d;

  // OUTPUT STAGE
  phase_vec_t out_phase_q;
  logic [COUNT_W-1:0] clip_count_q;
  logic [COUNT_W-1:0] clip_count_d;

  // INTERFERENCE SYNCHRONIZER
  tic_sync2 u_interf_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (ext_interf_i),
      .q_o   (interf_sync)
  );

  // PAIRING
  assign restart = !in_live_q || (in_drain_q && !drain_i);
  assign pair_second = (mode_i == MODE_8WAY) && pair_open_q && !restart;

  // CAPTURE REGISTERS
  // The synchronizer output is captured with the codes, so a level seen at
  // edge t flags the samples captured at edge t + 2.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_live_q <= 1'b0;
      in_valid_q <= 1'b0;
      in_code_q <= '0;
      in_ovr_q <= '0;
      in_phase_q <= '0;
      in_interf_q <= 1'b0;
      in_drain_q <= 1'b0;
      in_mode_q <= MODE_16WAY;
      in_second_q <= 1'b0;
      in_first_q <= 1'b0;
      pair_open_q <= 1'b0;
    end else begin
      in_live_q <= 1'b1;
      in_valid_q <= adc_valid_i;
      in_code_q <= adc_code_i;
      in_ovr_q <= adc_ovr_i;
      in_phase_q <= osc_phase_i;
      in_interf_q <= interf_sync;
      in_drain_q <= drain_i;
      in_mode_q <= mode_i;
      in_second_q <= pair_second;
      in_first_q <= restart;
      pair_open_q <= (mode_i == MODE_8WAY) && !pair_second;
    end
  end

  // CONVERSION
  // Offset binary to two's complement is an inverted MSB, and the shift
  // places the code at the top of the sample.
  always_comb begin
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      chan_sample[chan] = in_valid_q ?
          sample_t'({~in_code_q[chan][CODE_W-1], in_code_q[chan][CODE_W-2:0], CODE_SHIFT'(0)}) :
          sample_t'(0);
      chan_clip[chan] = in_valid_q &&
          (in_ovr_q[chan] || (in_code_q[chan] == '0) || (in_code_q[chan] == '1));
      chan_used[chan] = (in_mode_q == MODE_16WAY) || (chan % 2 == 0);
    end
  end

  // GEARBOX
  // In 8-way mode the lower half is written by the first clock of a pair and
  // held while the second clock writes the upper half.
  assign lower_write = (in_mode_q == MODE_16WAY) || !in_second_q;
  assign upper_write = (in_mode_q == MODE_16WAY) || in_second_q;

  always_comb begin
    mid_d = mid_q;

    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if ((lane < NUM_LANES / 2) ? lower_write : upper_write) begin
        mid_d.data[lane] = chan_sample[lane_channel(in_mode_q, lane)];
        mid_d.side.clip[lane] = chan_clip[lane_channel(in_mode_q, lane)];
        mid_d.side.invalid[lane] = !in_valid_q;
        mid_d.side.interf[lane] = in_interf_q;
      end
    end

    mid_d.side.slot = in_live_q && upper_write;
    mid_d.side.valid = in_live_q && upper_write && !in_drain_q;
    mid_d.side.mode = in_mode_q;
    mid_d.side.bank_sel = 1'b0;
    mid_d.side.epoch = '0;
    mid_d.side.coef_ok = 1'b0;
    mid_d.side.guard = 1'b0;
    mid_d.side.batch_first = 1'b0;
    mid_d.side.batch_last = 1'b0;
  end

  // PHASE VECTOR
  // Odd channels read as zero in 8-way mode.
  always_comb begin
    mid_phase_d.valid = in_valid_q;
    mid_phase_d.mode  = in_mode_q;
    mid_phase_d.first = in_first_q;
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      mid_phase_d.phase[chan] = chan_used[chan] ? in_phase_q[chan] : phase_t'(0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mid_q <= '0;
      mid_drain_q <= 1'b0;
      mid_phase_q <= '0;
    end else begin
      mid_q <= mid_d;
      mid_drain_q <= in_live_q && in_drain_q;
      mid_phase_q <= mid_phase_d;
    end
  end

  // FRAMER
  tic_framer u_framer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .beat_i       (mid_q),
      .drain_i      (mid_drain_q),
      .cal_en_i     (cal_en_i),
      .hold_i       (hold_i),
      .abort_i      (abort_i),
      .batch_cfg_i  (batch_cfg_i),
      .retry_i      (retry_i),
      .beat_o       (beat_o),
      .guard_start_o(guard_start_o),
      .batch_cfg_o  (batch_cfg_o),
      .est_en_o     (est_en_o)
  );

  // CLIP COUNT
  // Clips are counted on the beat, so a bubble counts none, and an 8-way pair
  // counts both its clocks when it completes. A pair that a drain cuts short
  // is dropped with its clips. The phase vector and the clip count are delayed
  // to match beat_o.
  always_comb begin
    clip_count_d = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      clip_count_d = clip_count_d + COUNT_W'(mid_q.side.valid && mid_q.side.clip[lane]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_phase_q  <= '0;
      clip_count_q <= '0;
    end else begin
      out_phase_q  <= mid_phase_q;
      clip_count_q <= clip_count_d;
    end
  end

  assign phase_o = out_phase_q;
  assign clip_count_o = clip_count_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // disable iff reads the asynchronous reset as a plain signal
  /* verilator lint_off SYNCASYNCNET */
  logic mid_live_q;
  logic out_live_q;  // beat_o carries a captured clock
  logic bubble_clear;
  logic [COUNT_W-1:0] beat_clips;
  logic invalid_lanes_zero;
  logic completes;  // captured clock completes a beat that reaches the stream
  logic opens_pair;
  lane_mask_t captured_invalid;
  lanes_t captured_lanes;  // even channels in both halves in 8-way mode
  logic [1:0] completes_q;
  lanes_t [2:0] lanes_q;
  lane_mask_t [2:0] invalid_q;
  logic match_16way;
  logic match_8way;

  assign completes = in_live_q && !in_drain_q && (in_mode_q == MODE_16WAY || in_second_q);
  assign opens_pair = in_live_q && !in_drain_q && in_mode_q == MODE_8WAY && !in_second_q;
  assign captured_invalid = in_valid_q ? '0 : '1;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      captured_lanes[lane] = (in_mode_q == MODE_8WAY) ?
          chan_sample[2*(lane%(NUM_LANES/2))] : chan_sample[lane];
    end
  end

  // captured clocks two and three clocks back, the delays of beat_o
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      completes_q <= '0;
    end else begin
      completes_q <= {completes_q[0], completes};
    end
  end

  always_ff @(posedge clk_i) begin
    lanes_q   <= {lanes_q[1:0], captured_lanes};
    invalid_q <= {invalid_q[1:0], captured_invalid};
  end

  assign match_16way = beat_o.data == lanes_q[1] && beat_o.side.invalid == invalid_q[1];
  assign match_8way = beat_o.data[NUM_LANES-1:NUM_LANES/2] == lanes_q[1][NUM_LANES-1:NUM_LANES/2] &&
      beat_o.side.invalid[NUM_LANES-1:NUM_LANES/2] == invalid_q[1][NUM_LANES-1:NUM_LANES/2] &&
      beat_o.data[NUM_LANES/2-1:0] == lanes_q[2][NUM_LANES/2-1:0] &&
      beat_o.side.invalid[NUM_LANES/2-1:0] == invalid_q[2][NUM_LANES/2-1:0];

  assign bubble_clear = (beat_o.data == '0) && (beat_o.side.clip == '0) &&
      (beat_o.side.invalid == '0) && (beat_o.side.interf == '0);

  assign beat_clips = COUNT_W'($countones(beat_o.side.clip));

  always_comb begin
    invalid_lanes_zero = 1'b1;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (beat_o.side.invalid[lane] && beat_o.data[lane] != '0) begin
        invalid_lanes_zero = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mid_live_q <= 1'b0;
      out_live_q <= 1'b0;
    end else begin
      mid_live_q <= in_live_q;
      out_live_q <= mid_live_q;
    end
  end

  `TIC_ASSERT(mode_changes_in_drain, clk_i, rst_ni,
              (in_live_q && (mode_i != in_mode_q)) |-> (drain_i && in_drain_q))
  `TIC_ASSERT(pair_drain, clk_i, rst_ni, (in_second_q && !in_drain_q) |-> !mid_drain_q)
  `TIC_ASSERT(slot_16way, clk_i, rst_ni,
              (out_live_q && beat_o.side.mode == MODE_16WAY) |-> beat_o.side.slot)
  `TIC_ASSERT(slot_8way, clk_i, rst_ni,
              (beat_o.side.mode == MODE_8WAY && beat_o.side.slot) |-> !$past(beat_o.side.slot))
  `TIC_ASSERT(valid_in_slot, clk_i, rst_ni, beat_o.side.valid |-> beat_o.side.slot)
  `TIC_ASSERT(bubble_zero, clk_i, rst_ni, !beat_o.side.valid |-> bubble_clear)
  `TIC_ASSERT(invalid_not_clipped, clk_i, rst_ni,
              beat_o.side.valid |-> ((beat_o.side.invalid & beat_o.side.clip) == '0))
  `TIC_ASSERT(invalid_lane_zero, clk_i, rst_ni, beat_o.side.valid |-> invalid_lanes_zero)
  `TIC_ASSERT(no_stamp, clk_i, rst_ni,
              !(beat_o.side.bank_sel || beat_o.side.coef_ok) && beat_o.side.epoch == '0)
  `TIC_ASSERT(clip_count_beat, clk_i, rst_ni, clip_count_o == beat_clips)
  `TIC_ASSERT(first_clock_pairs, clk_i, rst_ni, in_first_q |-> !in_second_q)

  // GEARBOX CONSERVATION
  // A beat leaves for every captured clock that completes one, its lanes hold that clock's
  // samples (and those of the clock before in 8-way mode), and an open pair is completed
  // unless a drain discards it.
  `TIC_ASSERT(gearbox_beat_per_clock, clk_i, rst_ni,
              out_live_q |-> beat_o.side.valid == completes_q[1])
  `TIC_ASSERT(gearbox_pair_closes, clk_i, rst_ni, opens_pair |=> (in_second_q || in_drain_q))
  `TIC_ASSERT(gearbox_16way_lanes, clk_i, rst_ni,
              (beat_o.side.valid && beat_o.side.mode == MODE_16WAY) |-> match_16way)
  `TIC_ASSERT(gearbox_8way_lanes, clk_i, rst_ni,
              (beat_o.side.valid && beat_o.side.mode == MODE_8WAY) |-> match_8way)
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
