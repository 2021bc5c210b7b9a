// Unit testbench of tic_gocorr against a model of the gain and offset formula.
module tb_gocorr;

  import tic_pkg::*;

  localparam int NUM_BEATS = 40000;
  localparam int QUIET_CLOCKS = GOCORR_LATENCY + 1;  // clocks from a bank's last stamp to a rewrite

  logic clk;
  logic rst_n = 1'b0;
  beat_t beat_in = '0;
  logic bank_sel = 1'b0;
  logic [EPOCH_W-1:0] epoch = '0;
  logic coef_ok = 1'b0;
  bank_t bank_a;
  bank_t bank_b;
  beat_t beat_out;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  tic_gocorr dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .beat_i    (beat_in),
      .bank_sel_i(bank_sel),
      .epoch_i   (epoch),
      .coef_ok_i (coef_ok),
      .bank_a_i  (bank_a),
      .bank_b_i  (bank_b),
      .beat_o    (beat_out)
  );

  // MODEL
  function automatic sample_t correct(sample_t x, gain_t gain, offset_t offset);
    longint value;
    value = (longint'(x) * longint'(gain) + longint'(offset) * 4096 + 32768) >>> 16;
    if (value > 32767) return sample_t'(32767);
    if (value < -32768) return sample_t'(-32768);
    return sample_t'(value);
  endfunction

  function automatic beat_t expect_beat(beat_t beat, logic sel, logic [EPOCH_W-1:0] ep, logic ok,
                                        bank_t bank);
    beat_t result;
    result = beat;
    result.side.bank_sel = sel;
    result.side.epoch = ep;
    result.side.coef_ok = ok;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      result.data[lane] = beat.side.valid ?
          correct(beat.data[lane], bank[lane].gain, bank[lane].offset) : '0;
    end
    return result;
  endfunction

  // STIMULUS
  function automatic gain_t draw_gain();
    case ($urandom_range(
        3
    ))
      0: return gain_t'($urandom);
      1: return gain_t'(65536 + $signed($urandom_range(16384)) - 8192);
      2: return GAIN_ONE;
      default: return gain_t'($urandom_range(1) != 0 ? 131071 : -131072);
    endcase
  endfunction

  function automatic offset_t draw_offset();
    case ($urandom_range(
        3
    ))
      0: return offset_t'($urandom);
      1: return offset_t'($signed($urandom_range(4096)) - 2048);
      2: return OFFSET_ZERO;
      default: return offset_t'($urandom_range(1) != 0 ? 524287 : -524288);
    endcase
  endfunction

  function automatic bank_t draw_bank();
    bank_t bank;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      bank[lane].gain = draw_gain();
      bank[lane].offset = draw_offset();
      bank[lane].r = skew_t'($urandom);
      bank[lane].q = skew_t'($urandom);
      bank[lane].c = skew_t'($urandom);
    end
    return bank;
  endfunction

  function automatic beat_t draw_beat();
    beat_t beat;
    beat.side = beat_side_t'({$urandom, $urandom, $urandom});
    beat.side.valid = $urandom_range(9) != 0;
    if (beat.side.valid) beat.side.slot = 1'b1;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      case ($urandom_range(
          7
      ))
        0: beat.data[lane] = sample_t'(32767);
        1: beat.data[lane] = sample_t'(-32768);
        default: beat.data[lane] = sample_t'($urandom);
      endcase
    end
    return beat;
  endfunction

  // CHECKER
  beat_t expected[$];
  int errors = 0;
  int checked = 0;
  int bubbles = 0;
  int sat_high = 0;
  int sat_low = 0;
  int switches = 0;
  int rewrites = 0;

  task automatic check_output();
    beat_t want;
    if (expected.size() < GOCORR_LATENCY) begin
      if (beat_out.side.valid || beat_out.data != '0) begin
        errors++;
        $display("ERROR: output not empty while the pipeline fills");
      end
      return;
    end
    want = expected.pop_front();
    if (beat_out !== want) begin
      errors++;
      if (errors <= 10) begin
        $display("ERROR: beat %0d mismatch", checked);
        $display("  got  side %h data %h", beat_out.side, beat_out.data);
        $display("  want side %h data %h", want.side, want.data);
      end
    end
    if (want.side.valid) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (want.data[lane] == sample_t'(32767)) sat_high++;
        if (want.data[lane] == sample_t'(-32768)) sat_low++;
      end
    end else begin
      bubbles++;
    end
    checked++;
  endtask

  initial begin
    int seed;
    int last_use_a;
    int last_use_b;
    int phase_left;
    int phase;  // 0 mixed, 1 only A, 2 only B

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    bank_a  = draw_bank();
    bank_b  = draw_bank();

    // Reset with garbage on the input
    beat_in = draw_beat();
    repeat (4) @(posedge clk);
    #1;
    if (beat_out.side.valid || beat_out.data != '0) begin
      errors++;
      $display("ERROR: output not cleared in reset");
    end

    // The beat present at the release is the first one captured.
    last_use_a = -QUIET_CLOCKS;
    last_use_b = -QUIET_CLOCKS;
    bank_sel = 1'($urandom);
    epoch = EPOCH_W'($urandom);
    coef_ok = 1'($urandom);
    if (bank_sel) last_use_b = -1;
    else last_use_a = -1;
    expected.push_back(expect_beat(beat_in, bank_sel, epoch, coef_ok, bank_sel ? bank_b : bank_a));
    rst_n = 1'b1;

    phase = 0;
    phase_left = 0;
    for (int clock = 0; clock < NUM_BEATS; clock++) begin
      @(posedge clk);
      #1;
      check_output();

      // Phases with a single bank in use let the other one be rewritten.
      if (phase_left == 0) begin
        phase = $urandom_range(2);
        phase_left = $urandom_range(40, 5);
      end
      phase_left--;
      if (phase != 2 && clock - last_use_b >= QUIET_CLOCKS && $urandom_range(3) == 0) begin
        bank_b = draw_bank();
        rewrites++;
      end
      if (phase != 1 && clock - last_use_a >= QUIET_CLOCKS && $urandom_range(3) == 0) begin
        bank_a = draw_bank();
        rewrites++;
      end

      beat_in = draw_beat();
      case (phase)
        1: bank_sel = 1'b0;
        2: bank_sel = 1'b1;
        default: bank_sel = 1'($urandom);
      endcase
      if (expected.size() > 0 && bank_sel != expected[$].side.bank_sel) switches++;
      epoch   = EPOCH_W'($urandom);
      coef_ok = 1'($urandom);
      if (bank_sel) last_use_b = clock;
      else last_use_a = clock;
      expected.push_back(expect_beat(beat_in, bank_sel, epoch, coef_ok, bank_sel ? bank_b : bank_a
                         ));
    end

    // Reset in flight clears the pipeline
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    #1;
    if (beat_out.side.valid || beat_out.data != '0) begin
      errors++;
      $display("ERROR: output not cleared by reset");
    end

    $display("checked %0d beats, %0d bubbles, %0d bank switches, %0d bank rewrites", checked,
             bubbles, switches, rewrites);
    $display("saturated samples %0d high, %0d low", sat_high, sat_low);
    if (checked < NUM_BEATS - GOCORR_LATENCY || bubbles == 0 || sat_high == 0 || sat_low == 0 ||
        switches == 0 || rewrites == 0) begin
      errors++;
      $display("ERROR: stimulus did not reach every case");
    end
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
