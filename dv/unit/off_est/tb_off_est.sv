// Unit testbench of tic_off_est against a model that sums each channel's own sample sequence.
module tb_off_est;

  import tic_pkg::*;

  localparam int OFFSET_SUM_W = 34;
  localparam int SUMS_LATENCY = 4;
  localparam int WINDOW_DELAY = 0;

  typedef logic signed [OFFSET_SUM_W-1:0] offset_sum_t;
  typedef offset_sum_t [NUM_CHANNELS-1:0] offset_sums_t;

  typedef struct {
    longint due;
    offset_sums_t sums;
    int depth_log2;
    int stuck;  // -1 when no channel is held at full scale
    int toggle;
  } sums_event_t;

  logic clk;
  logic rst_n = 1'b0;
  beat_t beat_in = '0;
  logic sums_valid;
  offset_sums_t offset_sum;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  tic_off_est dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .beat_i      (beat_in),
      .sums_valid_o(sums_valid),
      .offset_sum_o(offset_sum)
  );

  logic window_accum;
  assign window_accum = dut.u_window.accum_o;

  `include "tb_batch_driver.svh"

  // MODEL
  longint offset_acc[NUM_CHANNELS];
  offset_sums_t held_sums = '0;

  // CHECKER
  sums_event_t sums_events[$];

  task automatic check_outputs();
    bit due;
    due = sums_events.size() > 0 && sums_events[0].due == cycle;
    check_sums_pulse(due, sums_valid);
    if (due) begin
      sums_event_t want;
      want = sums_events.pop_front();
      held_sums = want.sums;
      if (want.stuck >= 0) check_full_scale(want);
    end
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (offset_sum[channel] !== held_sums[channel]) begin
        errors++;
        if (errors <= 10) begin
          $display("ERROR: cycle %0d channel %0d sum %0d, want %0d", cycle, channel,
                   offset_sum[channel], held_sums[channel]);
        end
      end
    end
  endtask

  // One clock with the given beat present, modelled and queued for checking.
  task automatic clock_beat(beat_t beat, bit accumulate);
    sums_event_t sums_event;
    @(posedge clk);
    #1;
    cycle++;
    check_outputs();

    beat_in = beat;
    if (beat.side.valid) begin
      if (beat.side.batch_first) begin
        for (int index = 0; index < NUM_CHANNELS; index++) offset_acc[index] = 0;
      end
      if (accumulate) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          offset_acc[lane_channel(mode, lane)] += longint'(beat.data[lane]);
        end
      end
      if (mode == MODE_8WAY) beats_8way++;
      else beats_16way++;
    end
    if (beat.side.batch_last) begin
      sums_event.due = cycle + longint'(SUMS_LATENCY);
      sums_event.depth_log2 = batch_depth;
      sums_event.stuck = stuck_channel;
      sums_event.toggle = toggle_channel;
      for (int index = 0; index < NUM_CHANNELS; index++) begin
        sums_event.sums[index] = offset_sum_t'(offset_acc[index]);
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
    if (sums_valid || offset_sum != '0) begin
      errors++;
      $display("ERROR: outputs not cleared by reset");
    end
    sums_events.delete();
    held_sums = '0;
    beat_in   = make_beat(1'b1, 1'b0, 1'b1, 1'b1);
    repeat (2) @(posedge clk);
    beat_in = '0;
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // CHECKS ON FULL-SCALE CHANNELS
  // The stuck channel reaches -2^(depth + 15), the bottom of the range at the largest depth,
  // and the toggling one sums to -2^(depth - 1).
  task automatic check_full_scale(sums_event_t event_sums);
    if (offset_sum[event_sums.stuck] != -(offset_sum_t'(1) <<< (event_sums.depth_log2 + 15))) begin
      errors++;
      $display("ERROR: stuck channel %0d sum %0d", event_sums.stuck, offset_sum[event_sums.stuck]);
    end
    if (offset_sum[event_sums.toggle] != -(offset_sum_t'(1) <<< (event_sums.depth_log2 - 1))) begin
      errors++;
      $display("ERROR: toggling channel %0d sum %0d", event_sums.toggle,
               offset_sum[event_sums.toggle]);
    end
    full_scale_batches++;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int channel = 0; channel < NUM_CHANNELS; channel++) offset_acc[channel] = 0;

    run_plan();

    $display("checked %0d sum sets, %0d 16-way and %0d 8-way beats", sums_checked, beats_16way,
             beats_8way);
    finish_run(1'b0);
    $finish;
  end

endmodule
