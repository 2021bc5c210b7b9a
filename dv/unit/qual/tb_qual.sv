// Unit test of tic_qual against a slot-window model of the qualification rule.
module tb_qual;

  import tic_pkg::*;

  localparam int LATENCY_CLOCKS = SKEWCORR_LATENCY;
  localparam int REACH = QUAL_REACH_BEATS;
  localparam int CLOCKS = 60000;
  localparam int DRAIN_CLOCKS = 2 * LATENCY_CLOCKS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  beat_side_t side = '0;
  lane_mask_t qual;

  beat_side_t side_log[CLOCKS];
  logic rst_log[CLOCKS];
  lane_mask_t qual_log[CLOCKS];

  tic_qual dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .side_i(side),
      .qual_o(qual)
  );

  always #1 clk = ~clk;

  // STIMULUS STATE
  mode_e mode = MODE_16WAY;
  logic pair_second = 1'b0;  // 8-way, next clock is the second of its pair
  int drain_left = 0;
  logic coef_ok = 1'b1;
  int bad_per_mille = 10;

  function automatic lane_mask_t sparse_mask(int per_mille);
    if (($urandom % 1000) < per_mille) return lane_mask_t'(1 << ($urandom % NUM_LANES));
    return '0;
  endfunction

  function automatic logic is_bad(beat_side_t beat);
    return !beat.valid || (|beat.clip) || (|beat.invalid) || (|beat.interf);
  endfunction

  task automatic next_side(int clock);
    beat_side_t beat;
    logic slot;

    // mode changes happen halfway through a drain, as the core does them
    if (drain_left == 0 && ($urandom % 3000) == 0) drain_left = DRAIN_CLOCKS + ($urandom % 40);
    if (drain_left == DRAIN_CLOCKS / 2 && ($urandom % 2) == 0) begin
      mode = (mode == MODE_16WAY) ? MODE_8WAY : MODE_16WAY;
    end
    if (($urandom % (coef_ok ? 2000 : 300)) == 0) coef_ok = ~coef_ok;
    if (($urandom % 2000) == 0) bad_per_mille = 1 + ($urandom % 20);

    if (mode == MODE_16WAY) begin
      slot = 1'b1;
    end else begin
      slot = pair_second;
      pair_second = ~pair_second;
    end

    beat = '0;
    beat.slot = slot;
    beat.mode = mode;
    beat.epoch = 8'($urandom);
    beat.bank_sel = 1'($urandom);
    if (slot) begin
      beat.coef_ok = coef_ok;
      beat.valid   = (drain_left == 0) && (($urandom % 1000) >= bad_per_mille / 2);
      if (beat.valid) begin
        beat.clip = sparse_mask(bad_per_mille / 2);
        beat.invalid = sparse_mask(bad_per_mille / 4);
        beat.interf = sparse_mask(bad_per_mille / 4);
      end
    end else begin
      // flags between slots are not beats and must be ignored
      beat.coef_ok = 1'($urandom);
      beat.clip = sparse_mask(100);
      beat.interf = sparse_mask(100);
    end

    if (drain_left > 0) begin
      drain_left--;
      if (drain_left == 0) pair_second = 1'b0;
    end
    side = beat;
  endtask

  // EXPECTATION MODEL
  // Reset clocks count as bubbles, and a reset between a beat and its output clears its flag.
  function automatic logic window_bad(int center, int direction);
    int clock = center;
    int found = 0;
    while (found < REACH) begin
      clock += direction;
      if (clock < 0 || clock >= CLOCKS) return 1'b1;
      if (!rst_log[clock]) return 1'b1;
      if (side_log[clock].slot) begin
        found++;
        if (is_bad(side_log[clock])) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic expected_qual(int clock);
    int center = clock - LATENCY_CLOCKS;
    if (center < 0) return 1'b0;
    for (int step = center; step <= clock; step++) begin
      if (!rst_log[step]) return 1'b0;
    end
    if (!side_log[center].valid || !side_log[center].coef_ok) return 1'b0;
    if (is_bad(side_log[center])) return 1'b0;
    return !window_bad(center, -1) && !window_bad(center, 1);
  endfunction

  // RUN
  int passed = 0;
  int failed = 0;
  int qualified[2] = '{0, 0};
  int rejected[2] = '{0, 0};
  int resets = 0;
  int reset_left = 8;

  initial begin

    for (int clock = 0; clock < CLOCKS; clock++) begin
      @(posedge clk);
      #0.25;
      if (reset_left > 0) begin
        reset_left--;
      end else if (($urandom % 8000) == 0) begin
        reset_left = 2 + ($urandom % 8);
        resets++;
      end
      rst_n = (reset_left == 0);
      next_side(clock);
      side_log[clock] = side;
      rst_log[clock]  = rst_n;
      #0.25;
      qual_log[clock] = qual;
    end

    for (int clock = 0; clock < CLOCKS; clock++) begin
      automatic logic expected = expected_qual(clock);
      if (qual_log[clock] !== {NUM_LANES{expected}}) begin
        failed++;
        if (failed <= 10) begin
          $display("clock %0d: qual %h, expected %b", clock, qual_log[clock], expected);
        end
      end else begin
        passed++;
      end
      if (clock >= LATENCY_CLOCKS && side_log[clock-LATENCY_CLOCKS].valid) begin
        if (expected) qualified[side_log[clock-LATENCY_CLOCKS].mode]++;
        else rejected[side_log[clock-LATENCY_CLOCKS].mode]++;
      end
    end

    $display("qualified 16-way %0d, 8-way %0d, rejected 16-way %0d, 8-way %0d, resets %0d",
             qualified[0], qualified[1], rejected[0], rejected[1], resets);
    if (qualified[0] < 1000 || qualified[1] < 1000 || rejected[0] < 1000 || rejected[1] < 1000) begin
      $display("coverage too low");
      failed++;
    end
    $display("tb_qual: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_qual failed");
    $finish;
  end

endmodule
