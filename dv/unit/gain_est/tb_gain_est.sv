// Unit testbench of tic_gain_est against a model that walks each channel's own sample sequence.
module tb_gain_est;

  import tic_pkg::*;

  localparam int POWER_W = 49;
  localparam int SUMS_LATENCY = 6;
  localparam int WINDOW_DELAY = 3;  // beat_in to the squares of tic_qual

  typedef logic [POWER_W-1:0] power_t;
  typedef power_t [NUM_CHANNELS-1:0] powers_t;

  typedef struct {
    longint due;
    powers_t highpass;
    int depth_log2;
    int stuck;  // -1 when no channel is held at full scale
    int toggle;
  } sums_event_t;

  logic clk;
  logic rst_n = 1'b0;
  beat_t beat_in = '0;
  beat_side_t square_side;
  logic [NUM_LANES-1:0][2*SAMPLE_W-1:0] diff_sq;
  logic sums_valid;
  powers_t highpass_sum;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // The squares come from tic_qual as in tic_top, with its tests switched off. Its batch-end
  // rejects wait for all three statistics, so the gain pulse stands in for the other two.
  tic_qual u_qual (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .beat_i         (beat_in),
      .cal_state_i    (CAL_OFF),
      .calibrating_i  (1'b0),
      .batch_cfg_i    ('0),
      .qual_cfg_i     ('0),
      .slip_i         (1'b0),
      .gain_valid_i   (sums_valid),
      .highpass_sum_i (highpass_sum),
      .offset_valid_i (sums_valid),
      .offset_sum_i   ('0),
      .skew_valid_i   (sums_valid),
      .skew_sum_i     ('0),
      .qual_o         (),
      .abort_o        (),
      .hold_o         (),
      .cause_o        (),
      .impulse_count_o(),
      .square_side_o  (square_side),
      .diff_sq_o      (diff_sq),
      .reject_valid_o (),
      .reject_o       ()
  );

  tic_gain_est dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .side_i        (square_side),
      .diff_sq_i     (diff_sq),
      .sums_valid_o  (sums_valid),
      .highpass_sum_o(highpass_sum)
  );

  logic window_accum;
  assign window_accum = dut.u_window.accum_o;

  `include "tb_batch_driver.svh"

  // MODEL
  // Sums of (x - x_prev)^2 are kept whole and quartered only when read.
  sample_t last_sample[NUM_CHANNELS];
  bit known[NUM_CHANNELS];
  longint diff_acc[NUM_CHANNELS];
  powers_t held_highpass = '0;

  function automatic void model_forget();
    for (int channel = 0; channel < NUM_CHANNELS; channel++) known[channel] = 1'b0;
  endfunction

  function automatic void model_sample(int channel, sample_t x, bit accumulate);
    longint diff;
    diff = longint'(x) - longint'(last_sample[channel]);
    if (accumulate) begin
      diff_acc[channel] += diff * diff;
    end
    last_sample[channel] = x;
    known[channel] = 1'b1;
  endfunction

  // CHECKER
  sums_event_t sums_events[$];

  task automatic check_outputs();
    bit due;
    due = sums_events.size() > 0 && sums_events[0].due == cycle;
    check_sums_pulse(due, sums_valid);
    if (due) begin
      sums_event_t want;
      want = sums_events.pop_front();
      held_highpass = want.highpass;
      if (want.stuck >= 0) check_full_scale(want);
    end
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (highpass_sum[channel] !== held_highpass[channel]) begin
        errors++;
        if (errors <= 10) begin
          $display("ERROR: cycle %0d channel %0d highpass %0d, want %0d", cycle, channel,
                   highpass_sum[channel], held_highpass[channel]);
        end
      end
    end
  endtask

  // One clock with the given beat present, modelled and queued for checking.
  task automatic clock_beat(beat_t beat, bit accumulate);
    sums_event_t sums_event;
    int channel;
    @(posedge clk);
    #1;
    cycle++;
    check_outputs();

    beat_in = beat;
    if (beat.side.valid) begin
      if (beat.side.batch_first) begin
        for (int index = 0; index < NUM_CHANNELS; index++) begin
          diff_acc[index] = 0;
        end
      end
      // stream order: lane j before lane j + 8 in 8-way mode
      for (int order = 0; order < NUM_LANES; order++) begin
        int lane;
        lane = (mode == MODE_8WAY) ? ((order % 2 == 0) ? order / 2 : order / 2 + HALF_LANES) :
            order;
        channel = int'(lane_channel(mode, lane));
        model_sample(channel, beat.data[lane], accumulate);
      end
      if (mode == MODE_8WAY) beats_8way++;
      else beats_16way++;
    end else if (beat.side.slot) begin
      model_forget();
    end
    if (beat.side.batch_last) begin
      sums_event.due = cycle + longint'(SUMS_LATENCY);
      sums_event.depth_log2 = batch_depth;
      sums_event.stuck = stuck_channel;
      sums_event.toggle = toggle_channel;
      for (int index = 0; index < NUM_CHANNELS; index++) begin
        sums_event.highpass[index] = power_t'(diff_acc[index] >>> 2);
      end
      sums_events.push_back(sums_event);
      sums_expected++;
    end
  endtask

  // RESET
  task automatic reset_core();
    @(negedge clk);
    rst_n = 1'b0;
    #1;
    if (sums_valid || highpass_sum != '0) begin
      errors++;
      $display("ERROR: outputs not cleared by reset");
    end
    sums_events.delete();
    held_highpass = '0;
    model_forget();
    beat_in = make_beat(1'b1, 1'b0, 1'b1, 1'b1);
    repeat (2) @(posedge clk);
    beat_in = '0;
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // CHECKS ON FULL-SCALE CHANNELS
  // The stuck channel holds 0 and the toggling one 65535^2 / 4 per sample.
  task automatic check_full_scale(sums_event_t event_sums);
    if (highpass_sum[event_sums.stuck] != '0) begin
      errors++;
      $display("ERROR: stuck channel %0d highpass %0d", event_sums.stuck,
               highpass_sum[event_sums.stuck]);
    end
    if (highpass_sum[event_sums.toggle] !=
        power_t'((longint'(65535) * 65535) << (event_sums.depth_log2 - 2))) begin
      errors++;
      $display("ERROR: toggling channel %0d highpass %0d", event_sums.toggle,
               highpass_sum[event_sums.toggle]);
    end
    full_scale_batches++;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      last_sample[channel] = '0;
      known[channel] = 1'b0;
      diff_acc[channel] = 0;
    end

    run_plan();

    $display("checked %0d sum sets, %0d 16-way and %0d 8-way beats", sums_checked, beats_16way,
             beats_8way);
    finish_run(1'b0);
    $finish;
  end

endmodule
