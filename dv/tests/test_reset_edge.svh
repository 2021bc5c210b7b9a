// THE FIRST CLOCKS AFTER EACH RESET
// Each domain leaves its reset three clocks after its pin rises ("Resets" in doc/interface.rst),
// so with the pin driven high in clock r the first clock after the reset is r + 3.
localparam int RESET_EDGE_SYNC = 3;
localparam int RESET_EDGE_LOW = 6;
localparam logic [31:0] RESET_EDGE_ENABLES = 32'h2A5;  // IRQ_ENABLE away from its reset value

// A transfer whose setup falls in the register file's reset waits and completes in the second
// clock after the reset, and one whose setup is the first clock after it has no wait states.
// Both see the reset values. A CTRL write set up in that first clock shares its access clock with
// the automatic commit of the reset values, which takes it.
task automatic test_apb_reset_edge(tic_env env);
  localparam int SETUPS = 6;  // setup clocks r + 1 to r + 6
  int unsigned first_after;
  int unsigned expected_end;
  int unsigned r;
  logic [31:0] data;
  logic [31:0] status;
  bit err;

  tb_watchdog_cycles = 8 * (GUARD_CLOCKS + (1 << DEPTH_LOG2_DEFAULT));
  use_tone(env, 0.7, 97);
  host_setup(env);

  // READS SET UP IN AND AFTER THE RESET
  for (int k = 1; k <= SETUPS; k++) begin
    env.write_reg(ADDR_IRQ_ENABLE, RESET_EDGE_ENABLES);
    env.apb.read_check(ADDR_IRQ_ENABLE, RESET_EDGE_ENABLES, '1, "IRQ_ENABLE before the reset");
    env.apb_reset_pulse(RESET_EDGE_LOW);
    r = env.vif.cycle;
    first_after = r + RESET_EDGE_SYNC;
    env.vif.wait_cycles(k - 1);
    env.apb.try_read(ADDR_IRQ_ENABLE, data, err);
    expected_end = (r + k < first_after) ? first_after + 1 : r + k + 1;
    $display("apb_reset_edge: setup in release clock + %0d completed in + %0d", k,
             env.apb.last_end_cycle - r);
    tb_check(!err && data == 32'h0, $sformatf(
             "apb_reset_edge: IRQ_ENABLE set up in release clock + %0d, pslverr %0d, value 0x%08h, expected the reset value",
             k,
             err,
             data
             ));
    tb_check(env.apb.last_end_cycle == expected_end, $sformatf(
             "apb_reset_edge: read set up in release clock + %0d completed in + %0d, expected + %0d",
             k,
             env.apb.last_end_cycle - r,
             expected_end - r
             ));
    env.wait_swaps_seen(2 * (GUARD_CLOCKS + (1 << DEPTH_LOG2_DEFAULT)) + 2000);
  end

  // CTRL WRITTEN IN THE FIRST CLOCK AFTER THE RESET
  // The reset values enable calibration, and the write clears it in the access clock of the
  // automatic commit, so the one commit leaves the loop off.
  env.wait_quiet(400);
  env.apb.read(ADDR_STATUS, status);
  tb_check(status[1:0] != CAL_OFF,
           "apb_reset_edge: calibration off before the last reset, stimulus is weak");
  env.vif.drive_point();
  env.vif.presetn = 1'b0;
  env.reset_image();
  env.vif.wait_cycles(RESET_EDGE_LOW - 1);
  env.vif.drive_point();
  env.vif.presetn = 1'b1;
  r = env.vif.cycle;
  env.reset_image();
  env.image[ADDR_CTRL] = 32'h0;
  env.register_reset_commit(r, "register file reset with CTRL written in the first clock after it");
  env.vif.wait_cycles(RESET_EDGE_SYNC - 1);
  env.apb.write(ADDR_CTRL, 32'h0);
  tb_check(env.apb.last_end_cycle == r + RESET_EDGE_SYNC + 1, $sformatf(
           "apb_reset_edge: CTRL write set up in release clock + %0d completed in + %0d",
           RESET_EDGE_SYNC,
           env.apb.last_end_cycle - r
           ));
  env.wait_commit_done("commit of the reset values with CTRL cleared",
                       2 * (GUARD_CLOCKS + (1 << DEPTH_LOG2_DEFAULT)));
  env.wait_swaps_seen(2000);
  env.apb.read_check(ADDR_CTRL, 32'h0, '1, "CTRL written in the first clock after the reset");
  env.apb.read_check(ADDR_STATUS, 32'h0, 32'h0000_000B,
                     "STATUS after the commit that took the CTRL write");
  env.apb.read_check(12'(ADDR_CNT_BASE + 4 * CNT_SWAP), 32'd1, '1,
                     "CNT_SWAP after the commit that took the CTRL write");
  env.check_live("after the commit that took the CTRL write");
  env.vif.wait_cycles(300);
endtask

// Clipped codes on every input clock around a core release. Beat slots before the first one
// after the reset are bubbles and count no clips, and the beats from the first clock after the
// reset on carry data, so CNT_CLIP counts exactly their clips, in each mode.
task automatic test_core_release_clip(tic_env env);
  localparam int BEFORE = 4;  // clipped clocks before the release clock
  localparam int AFTER = 12;  // and from it on
  use_tone(env, 0.5, 301);
  host_setup(env);
  random_commit(env, "override values before the resets");
  env.vif.wait_cycles(200);

  for (int round = 0; round < 2; round++) begin
    mode_e mode = (round == 0) ? MODE_16WAY : MODE_8WAY;
    string what = $sformatf("core release in %s", mode.name());
    int unsigned fall;
    int unsigned r;
    int unsigned first_after;
    logic [15:0] lanes[int unsigned];
    longint expected = 0;
    logic [31:0] clips;

    env.apb.write(12'(ADDR_CNT_BASE + 4 * CNT_CLIP), 32'h0);
    env.vif.drive_point();
    env.vif.rst_n = 1'b0;
    fall = env.vif.cycle;
    env.sb.core_reset(fall);
    env.set_ctrl(1'b0, mode);
    // the release is driven in clock fall + RESET_EDGE_LOW + 8 at the earliest
    r = env.vif.cycle + 8;
    if (r < fall + RESET_EDGE_LOW) r = fall + RESET_EDGE_LOW;
    first_after = r + RESET_EDGE_SYNC;
    for (int unsigned c = r - BEFORE; c < r + AFTER; c++) begin
      lanes[c] = 16'($urandom()) | 16'h1;
      env.drv.force_clip_code(c, lanes[c]);
    end
    env.vif.wait_cycles(r - 1 - env.vif.cycle);
    env.release_core({what, ", release"});
    tb_check(env.vif.cycle == r, $sformatf(
             "%s: released in clock %0d, planned %0d", what, env.vif.cycle, r));

    // EXPECTED COUNT
    // In 8-way mode only the even channels run, and the first pair starts with the first clock
    // after the reset.
    foreach (lanes[c])
    if (c >= first_after)
      for (int m = 0; m < NUM_CHANNELS; m++)
      if (lanes[c][m] && (mode == MODE_16WAY || m % 2 == 0)) expected++;

    env.vif.wait_cycles(AFTER + LATENCY + 40);
    env.read_counter(CNT_CLIP, clips);
    $display("%s: CNT_CLIP %0d, expected %0d", what, clips, expected);
    tb_check(longint'(clips) == expected, $sformatf(
             "%s: CNT_CLIP %0d after clips on every clock around the release, expected %0d",
             what,
             clips,
             expected
             ));

    // FIRST BEAT
    // Valid beats resume at once, so the beat of the first clock after the reset is the first
    // one on the output.
    for (int unsigned c = r - 2; c <= first_after + 2; c++) begin
      bit expect_valid = (c >= first_after) && (mode == MODE_16WAY || (c - first_after) % 2 == 1);
      tb_check(env.mon.tvalid_at.exists(c + LATENCY
               ) && env.mon.tvalid_at[c+LATENCY] == expect_valid, $sformatf(
               "%s: tvalid %0d in clock %0d, the output of input clock release + %0d, expected %0d",
               what,
               env.mon.tvalid_at.exists(
                   c + LATENCY
               ) ? env.mon.tvalid_at[c+LATENCY] : 0,
               c + LATENCY,
               int'(c) - int'(r),
               expect_valid
               ));
    end
    env.wait_swaps_seen(2000);
    env.vif.wait_cycles(200);
  end
endtask
