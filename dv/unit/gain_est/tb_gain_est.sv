// Unit testbench of tic_gain_est against a model that walks each channel's own sample sequence.
module tb_gain_est;

  import tic_pkg::*;

  localparam int POWER_W = 49;
  localparam int SUMS_LATENCY = 6;
  localparam int IMPULSE_LATENCY = 3;

  typedef logic [POWER_W-1:0] power_t;
  typedef power_t [NUM_CHANNELS-1:0] powers_t;

  typedef struct {
    longint due;
    lane_mask_t mask;
  } impulse_event_t;

  typedef struct {
    longint due;
    powers_t highpass;
    powers_t broadband;
    int depth_log2;
    int stuck;  // -1 when no channel is held at full scale
    int toggle;
  } sums_event_t;

  logic clk;
  logic rst_n = 1'b0;
  beat_t beat_in = '0;
  logic [SAMPLE_W-1:0] thresh = '0;
  lane_mask_t impulse;
  logic sums_valid;
  powers_t highpass_sum;
  powers_t broadband_sum;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  tic_gain_est dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .beat_i          (beat_in),
      .impulse_thresh_i(thresh),
      .impulse_o       (impulse),
      .sums_valid_o    (sums_valid),
      .highpass_sum_o  (highpass_sum),
      .broadband_sum_o (broadband_sum)
  );

  logic window_accum;
  assign window_accum = dut.u_window.accum_o;

  `include "tb_batch_driver.svh"

  // MODEL
  // Sums of (x - x_prev)^2 are kept whole and quartered only when read.
  sample_t last_sample[NUM_CHANNELS];
  bit known[NUM_CHANNELS];
  longint diff_acc[NUM_CHANNELS];
  longint power_acc[NUM_CHANNELS];
  powers_t held_highpass = '0;
  powers_t held_broadband = '0;

  function automatic void model_forget();
    for (int channel = 0; channel < NUM_CHANNELS; channel++) known[channel] = 1'b0;
  endfunction

  function automatic bit model_sample(int channel, sample_t x, bit accumulate,
                                      logic [SAMPLE_W-1:0] threshold);
    longint diff;
    bit flagged;
    diff = longint'(x) - longint'(last_sample[channel]);
    flagged = known[channel] && (diff > 2 * longint'(threshold) || -diff > 2 * longint'(threshold));
    if (accumulate) begin
      diff_acc[channel] += diff * diff;
      power_acc[channel] += longint'(x) * longint'(x);
    end
    last_sample[channel] = x;
    known[channel] = 1'b1;
    return flagged;
  endfunction

  // CHECKER
  impulse_event_t impulse_events[$];
  sums_event_t sums_events[$];
  int impulses_seen = 0;

  task automatic check_outputs();
    lane_mask_t want_impulse;
    bit due;
    want_impulse = '0;
    if (impulse_events.size() > 0 && impulse_events[0].due == cycle) begin
      want_impulse = impulse_events.pop_front().mask;
    end
    if (impulse !== want_impulse) begin
      errors++;
      if (errors <= 10)
        $display("ERROR: cycle %0d impulse %h, want %h", cycle, impulse, want_impulse);
    end
    due = sums_events.size() > 0 && sums_events[0].due == cycle;
    check_sums_pulse(due, sums_valid);
    if (due) begin
      sums_event_t want;
      want = sums_events.pop_front();
      held_highpass = want.highpass;
      held_broadband = want.broadband;
      if (want.stuck >= 0) check_full_scale(want);
    end
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (highpass_sum[channel] !== held_highpass[channel] ||
          broadband_sum[channel] !== held_broadband[channel]) begin
        errors++;
        if (errors <= 10) begin
          $display("ERROR: cycle %0d channel %0d highpass %0d broadband %0d", cycle, channel,
                   highpass_sum[channel], broadband_sum[channel]);
          $display("  want highpass %0d broadband %0d", held_highpass[channel],
                   held_broadband[channel]);
        end
      end
    end
  endtask

  // One clock with the given beat present, modelled and queued for checking.
  task automatic clock_beat(beat_t beat, bit accumulate);
    impulse_event_t impulse_event;
    sums_event_t sums_event;
    int channel;
    @(posedge clk);
    #1;
    cycle++;
    check_outputs();

    beat_in = beat;
    if ($urandom_range(7) == 0) begin
      case ($urandom_range(
          5
      ))
        0: thresh = '0;
        1: thresh = '1;
        2: thresh = SAMPLE_W'($urandom);
        default: thresh = SAMPLE_W'($urandom_range(2000, 100));
      endcase
    end
    impulse_event.due  = cycle + longint'(IMPULSE_LATENCY);
    impulse_event.mask = '0;
    if (beat.side.valid) begin
      if (beat.side.batch_first) begin
        for (int index = 0; index < NUM_CHANNELS; index++) begin
          diff_acc[index]  = 0;
          power_acc[index] = 0;
        end
      end
      // stream order: lane j before lane j + 8 in 8-way mode
      for (int order = 0; order < NUM_LANES; order++) begin
        int lane;
        lane = (mode == MODE_8WAY) ? ((order % 2 == 0) ? order / 2 : order / 2 + HALF_LANES) :
            order;
        channel = int'(lane_channel(mode, lane));
        impulse_event.mask[lane] = model_sample(channel, beat.data[lane], accumulate, thresh);
      end
      if (mode == MODE_8WAY) beats_8way++;
      else beats_16way++;
    end else if (beat.side.slot) begin
      model_forget();
    end
    impulses_seen += $countones(impulse_event.mask);
    impulse_events.push_back(impulse_event);
    if (beat.side.batch_last) begin
      sums_event.due = cycle + longint'(SUMS_LATENCY);
      sums_event.depth_log2 = batch_depth;
      sums_event.stuck = stuck_channel;
      sums_event.toggle = toggle_channel;
      for (int index = 0; index < NUM_CHANNELS; index++) begin
        sums_event.highpass[index]  = power_t'(diff_acc[index] >>> 2);
        sums_event.broadband[index] = power_t'(power_acc[index]);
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
    if (sums_valid || impulse != '0 || highpass_sum != '0 || broadband_sum != '0) begin
      errors++;
      $display("ERROR: outputs not cleared by reset");
    end
    impulse_events.delete();
    sums_events.delete();
    held_highpass  = '0;
    held_broadband = '0;
    model_forget();
    beat_in = make_beat(1'b1, 1'b0, 1'b1, 1'b1);
    repeat (2) @(posedge clk);
    beat_in = '0;
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // CHECKS ON FULL-SCALE CHANNELS
  // The stuck channel holds 2^30 per sample and the toggling one 65535^2 / 4.
  task automatic check_full_scale(sums_event_t event_sums);
    if (highpass_sum[event_sums.stuck] != '0 ||
        broadband_sum[event_sums.stuck] != power_t'(1) << (event_sums.depth_log2 + 30)) begin
      errors++;
      $display("ERROR: stuck channel %0d sums %0d %0d", event_sums.stuck,
               highpass_sum[event_sums.stuck], broadband_sum[event_sums.stuck]);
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
      power_acc[channel] = 0;
    end

    run_plan();

    $display("checked %0d sum sets, %0d impulses, %0d 16-way and %0d 8-way beats", sums_checked,
             impulses_seen, beats_16way, beats_8way);
    finish_run(impulses_seen == 0);
    $finish;
  end

endmodule
