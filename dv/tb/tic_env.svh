class tic_env;

  virtual tic_dut_if vif;
  tic_apb_agent apb;
  tic_adc_driver drv;
  tic_scoreboard sb;
  tic_stream_monitor mon;

  // REGISTER IMAGE (host view of the RW registers)
  logic [31:0] image[int];

  // REQUESTED STATE (the core model in the scoreboard decides when it is applied)
  applied_t applied;  // settings of the last commit written
  int unsigned commits_expected;  // host commits, resets included
  int last_clamp_count;  // values clamped by the last host commit the model has taken
  bit test_mode;
  bit log_images;  // every write goes to the scoreboard's image log

  // CALIBRATION CHECKPOINTS
  logic [31:0] counter_seen[NUM_COUNTERS];
  int unsigned counter_cycle[NUM_COUNTERS];
  bit have_checkpoint;
  int unsigned last_settings_write;
  int unsigned irq_clear_cycle;

  function new(virtual tic_dut_if vif, longint unsigned seed);
    this.vif = vif;
    apb = new(vif);
    drv = new(vif, seed);
    sb = new();
    mon = new(vif, sb);
    reset_image();
    applied = requested();
  endfunction

  // REGISTER MAP KNOWLEDGE
  static function int coef_width(int addr);
    case (addr)
      ADDR_GAIN_MIN, ADDR_GAIN_MAX, ADDR_SKEW_MIN, ADDR_SKEW_MAX, ADDR_SLEW_GAIN, ADDR_SLEW_SKEW:
      return 18;
      ADDR_OFFSET_MIN, ADDR_OFFSET_MAX, ADDR_SLEW_OFFSET: return 20;
      default: ;
    endcase
    if (addr >= ADDR_OVR_GAIN && addr < ADDR_OVR_GAIN + 64) return 18;
    if (addr >= ADDR_OVR_OFFSET && addr < ADDR_OVR_OFFSET + 64) return 20;
    if (addr >= ADDR_OVR_SKEW && addr < ADDR_OVR_SKEW + 64) return 18;
    return 0;
  endfunction

  // defined bits of a plain RW register
  static function logic [31:0] field_mask(int addr);
    case (addr)
      ADDR_CTRL: return 32'h0000_0007;
      ADDR_STAGE: return 32'h0000_003F;
      ADDR_BATCH: return 32'h0000_0F1F;
      ADDR_MU: return 32'h0FFF_0FFF;
      ADDR_CONV: return 32'h0000_FFFF;
      ADDR_NOMINAL: return 32'hFFFF_FFFF;
      ADDR_QUAL_CLIP: return 32'h0000_FFFF;
      ADDR_QUAL_IMPULSE, ADDR_QUAL_SPREAD: return 32'hFFFF_FFFF;
      ADDR_QUAL_TONE: return 32'h0000_0F0F;
      ADDR_QUAL_FLOOR: return 32'h00FF_FFFF;
      ADDR_IRQ_ENABLE: return 32'h0000_03FF;
      default: ;
    endcase
    if (coef_width(addr) > 0) return 32'hFFFF_FFFF;
    return 32'h0;
  endfunction

  static function logic [31:0] sign_extend(logic [31:0] value, int width);
    logic [31:0] mask = (32'h1 << width) - 1;
    return value[width-1] ? (value | ~mask) : (value & mask);
  endfunction

  function void reset_image();
    image.delete();
    image[ADDR_CTRL] = 32'h1;
    image[ADDR_STAGE] = 32'h0;
    image[ADDR_BATCH] = 32'hE;
    image[ADDR_MU] = 32'h011;
    image[ADDR_CONV] = 32'h040;
    image[ADDR_NOMINAL] = 32'h0;
    for (int a = ADDR_QUAL_CLIP; a <= ADDR_QUAL_SPREAD; a += 4) image[a] = 32'h0;
    image[ADDR_GAIN_MIN] = 32'(57344);
    image[ADDR_GAIN_MAX] = 32'(73728);
    image[ADDR_OFFSET_MIN] = 32'(-16384);
    image[ADDR_OFFSET_MAX] = 32'(16384);
    image[ADDR_SKEW_MIN] = 32'(-32768);
    image[ADDR_SKEW_MAX] = 32'(32768);
    image[ADDR_SLEW_GAIN] = 32'(4096);
    image[ADDR_SLEW_OFFSET] = 32'(16384);
    image[ADDR_SLEW_SKEW] = 32'(32768);
    image[ADDR_IRQ_ENABLE] = 32'h0;
    for (int m = 0; m < 16; m++) begin
      image[ADDR_OVR_GAIN+4*m]   = 32'(65536);
      image[ADDR_OVR_OFFSET+4*m] = 32'h0;
      image[ADDR_OVR_SKEW+4*m]   = 32'h0;
    end
  endfunction

  // Predicts a write of an RW register: the merged value and whether it is refused.
  function bit predict_write(int addr, logic [31:0] data, logic [3:0] strb,
                             output logic [31:0] value);
    logic [31:0] bytes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    logic [31:0] merged = (image[addr] & ~bytes) | (data & bytes);
    int width = coef_width(addr);
    longint signed_value;
    value = (width > 0) ? sign_extend(merged, width) : (merged & field_mask(addr));
    signed_value = longint'($signed(value));
    case (addr)
      ADDR_BATCH: return value[4:0] < DEPTH_LOG2_MIN || value[4:0] > DEPTH_LOG2_MAX;
      ADDR_GAIN_MIN: return signed_value > 65536;
      ADDR_GAIN_MAX: return signed_value < 65536;
      ADDR_OFFSET_MIN, ADDR_SKEW_MIN: return signed_value > 0;
      ADDR_OFFSET_MAX, ADDR_SKEW_MAX: return signed_value < 0;
      ADDR_SLEW_GAIN, ADDR_SLEW_OFFSET, ADDR_SLEW_SKEW: return signed_value < 0;
      default: return 1'b0;
    endcase
  endfunction

  // checked write of an RW register, keeps the image in step
  task automatic write_reg(int addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [31:0] value;
    bit refused;
    if (!image.exists(addr)) $fatal(1, "write_reg: 0x%03h is not a plain RW register", addr);
    refused = predict_write(addr, data, strb, value);
    apb.write(12'(addr), data, strb, refused);
    if (!refused) image[addr] = value;
    if (!refused && log_images) sb.image_write(apb.last_end_cycle, requested(), ovr_values());
    if (!refused && (addr == ADDR_BATCH || addr == ADDR_MU || addr == ADDR_CONV ||
                     addr == ADDR_NOMINAL || (addr >= ADDR_QUAL_CLIP && addr <= ADDR_QUAL_SPREAD)))
    begin
      last_settings_write = apb.last_end_cycle;
      sb.settings_write(apb.last_end_cycle, batch_settings(), image[ADDR_NOMINAL][15:0],
                        image[ADDR_NOMINAL][31:16], qual_settings());
    end
  endtask

  task automatic restore_bounds();
    write_reg(ADDR_GAIN_MIN, 32'(57344));
    write_reg(ADDR_GAIN_MAX, 32'(73728));
    write_reg(ADDR_OFFSET_MIN, 32'(-16384));
    write_reg(ADDR_OFFSET_MAX, 32'(16384));
    write_reg(ADDR_SKEW_MIN, 32'(-32768));
    write_reg(ADDR_SKEW_MAX, 32'(32768));
  endtask

  // SETTINGS
  function applied_t requested();
    applied_t req;
    req.cal_en = image[ADDR_CTRL][CTRL_CAL_EN];
    req.mode = mode_e'(image[ADDR_CTRL][CTRL_MODE]);
    req.rollback_auto = image[ADDR_CTRL][CTRL_ROLLBACK_AUTO];
    req.stages = stage_ctrls_t'(image[ADDR_STAGE][5:0]);
    req.bounds.gain_min = gain_t'(image[ADDR_GAIN_MIN]);
    req.bounds.gain_max = gain_t'(image[ADDR_GAIN_MAX]);
    req.bounds.offset_min = offset_t'(image[ADDR_OFFSET_MIN]);
    req.bounds.offset_max = offset_t'(image[ADDR_OFFSET_MAX]);
    req.bounds.skew_min = skew_t'(image[ADDR_SKEW_MIN]);
    req.bounds.skew_max = skew_t'(image[ADDR_SKEW_MAX]);
    req.slew.gain = gain_t'(image[ADDR_SLEW_GAIN]);
    req.slew.offset = offset_t'(image[ADDR_SLEW_OFFSET]);
    req.slew.skew = skew_t'(image[ADDR_SLEW_SKEW]);
    return req;
  endfunction

  function batch_cfg_t batch_settings();
    batch_cfg_t cfg;
    cfg.depth_log2 = DEPTH_LOG2_W'(image[ADDR_BATCH][4:0]);
    cfg.duty = image[ADDR_BATCH][11:8];
    cfg.mu_gain = image[ADDR_MU][3:0];
    cfg.mu_offset = image[ADDR_MU][7:4];
    cfg.mu_skew = image[ADDR_MU][11:8];
    cfg.leak_gain = image[ADDR_MU][19:16];
    cfg.leak_offset = image[ADDR_MU][23:20];
    cfg.leak_skew = image[ADDR_MU][27:24];
    cfg.conv_thresh = image[ADDR_CONV][15:0];
    return cfg;
  endfunction

  function qual_cfg_t qual_settings();
    return qual_cfg_from_words(
        image[ADDR_QUAL_CLIP],
        image[ADDR_QUAL_IMPULSE],
        image[ADDR_QUAL_TONE],
        image[ADDR_QUAL_FLOOR],
        image[ADDR_QUAL_SPREAD]
    );
  endfunction

  function store_t ovr_values();
    store_t ovr;
    for (int m = 0; m < 16; m++) begin
      ovr[m].gain   = gain_t'(image[ADDR_OVR_GAIN+4*m]);
      ovr[m].offset = offset_t'(image[ADDR_OVR_OFFSET+4*m]);
      ovr[m].skew   = skew_t'(image[ADDR_OVR_SKEW+4*m]);
    end
    return ovr;
  endfunction

  task automatic set_ctrl(bit cal_en, mode_e mode, bit rollback_auto = 1'b0);
    write_reg(ADDR_CTRL, {29'h0, rollback_auto, mode, cal_en});
  endtask

  task automatic set_stages(stage_ctrl_e gain, stage_ctrl_e offset, stage_ctrl_e skew);
    write_reg(ADDR_STAGE, {26'h0, skew, offset, gain});
  endtask

  task automatic set_ovr(int m, chan_param_t value);
    write_reg(ADDR_OVR_GAIN + 4 * m, 32'($signed(value.gain)));
    write_reg(ADDR_OVR_OFFSET + 4 * m, 32'($signed(value.offset)));
    write_reg(ADDR_OVR_SKEW + 4 * m, 32'($signed(value.skew)));
  endtask

  task automatic set_bounds(bounds_t b);
    write_reg(ADDR_GAIN_MIN, 32'($signed(b.gain_min)));
    write_reg(ADDR_GAIN_MAX, 32'($signed(b.gain_max)));
    write_reg(ADDR_OFFSET_MIN, 32'($signed(b.offset_min)));
    write_reg(ADDR_OFFSET_MAX, 32'($signed(b.offset_max)));
    write_reg(ADDR_SKEW_MIN, 32'($signed(b.skew_min)));
    write_reg(ADDR_SKEW_MAX, 32'($signed(b.skew_max)));
  endtask

  // random override values, mostly inside the bounds in force
  function chan_param_t random_param(bounds_t b, int outside_percent = 0);
    chan_param_t value;
    value.gain   = gain_t'(random_in(b.gain_min, b.gain_max, outside_percent, 18));
    value.offset = offset_t'(random_in(b.offset_min, b.offset_max, outside_percent, 20));
    value.skew   = skew_t'(random_in(b.skew_min, b.skew_max, outside_percent, 18));
    return value;
  endfunction

  static function longint random_in(longint lo, longint hi, int outside_percent, int width);
    longint full_lo = -(longint'(1) << (width - 1));
    longint full_hi = (longint'(1) << (width - 1)) - 1;
    if ($urandom_range(0, 99) < outside_percent) begin
      if ($urandom_range(0, 1)) return full_lo + longint'($urandom_range(0, 32'(lo - full_lo)));
      return hi + longint'($urandom_range(0, 32'(full_hi - hi)));
    end
    return lo + longint'($urandom_range(0, 32'(hi - lo)));
  endfunction

  // COMMITS
  // Writes COMMIT.APPLY and registers the swap it must produce from the register image. The
  // settings must not change again until the swap has been seen.
  task automatic commit(string what, bit check_status = 1'b1);
    logic [31:0] status;
    int epoch_before;
    int unsigned write_cycle;
    // an automatic swap between the two STATUS reads would move the epoch
    if (check_status) wait_quiet(200);
    if (check_status) begin
      apb.read(ADDR_STATUS, status);
      epoch_before = int'(status[15:8]);
      tb_check(!status[3], $sformatf("%s: COMMIT_PENDING set before the write", what));
    end
    commit_write(write_cycle);
    commit_expect(what, write_cycle);
    // with calibration off the model takes the request two clocks after its commit point
    while (sb.idle_request_waiting() && vif.cycle < write_cycle + COMMIT_IDLE_CLOCKS + 8)
      vif.wait_cycles(1);
    last_clamp_count = sb.last_commit_clamps;
    if (check_status) begin
      apb.read(ADDR_STATUS, status);
      // either still pending with the old epoch, or already swapped
      if (status[3])
        tb_check(int'(status[15:8]) == epoch_before, $sformatf(
                 "%s: epoch moved to %0d while COMMIT_PENDING is set", what, status[15:8]));
      else
        tb_check(
            int'(status[15:8]) == (epoch_before + 1) % 256, $sformatf(
            "%s: COMMIT_PENDING clear but epoch %0d after %0d", what, status[15:8], epoch_before));
    end
  endtask

  // returns the cycle that completed the write, never close to a guard start
  task automatic commit_write(output int unsigned write_cycle);
    wait_quiet(16);
    // an enabling commit starts a batch, which must not meet a settings write
    while (vif.cycle < last_settings_write + 12) vif.wait_cycles(1);
    apb.write(ADDR_COMMIT, 32'h1 << COMMIT_APPLY);
    write_cycle = apb.last_end_cycle;
  endtask

  // Writes COMMIT.ROLLBACK, with COMMIT.APPLY when apply is set, and registers its swap. A
  // rollback alone leaves COMMIT_PENDING clear.
  task automatic rollback(string what, bit apply = 1'b0, output int unsigned write_cycle);
    applied_t next_applied = requested();
    wait_quiet(16);
    while (vif.cycle < last_settings_write + 12) vif.wait_cycles(1);
    apb.write(ADDR_COMMIT, (32'h1 << COMMIT_ROLLBACK) | (32'(apply) << COMMIT_APPLY));
    write_cycle = apb.last_end_cycle;
    sb.host_commit(next_applied, ovr_values(), write_cycle, what, apply, 1'b1);
    last_clamp_count = sb.last_commit_clamps;
    if (apply) begin
      applied = next_applied;
      commits_expected++;
    end
  endtask

  // the swap of a commit written earlier, with the register image as it is now
  function void commit_expect(string what, int unsigned write_cycle);
    applied_t next_applied = requested();
    sb.host_commit(next_applied, ovr_values(), write_cycle, what);
    last_clamp_count = sb.last_commit_clamps;
    applied = next_applied;
    commits_expected++;
  endfunction

  // Waits until no guard starts within margin clocks and the present batch's update has
  // swapped, so that a host action does not meet an automatic one.
  task automatic wait_quiet(int unsigned margin);
    int unsigned start = vif.cycle;
    while (sb.sched_on || sb.sched_wait_origin) begin
      int unsigned now = vif.cycle;
      int unsigned batch_start = (now > sb.last_at) ? sb.last_at + 1 : sb.guard_at;
      // a framer held off by a disturbance starts no guard
      if (sb.held) break;
      if (sb.sched_on && sb.next_guard(
              now
          ) - now > margin && now - batch_start > GUARD_CLOCKS + LATENCY + 16)
        break;
      if (vif.cycle - start > 600000) begin
        tb_fail("wait_quiet: no quiet point in the batch schedule");
        break;
      end
      vif.wait_cycles(1);
    end
  endtask

  // polls STATUS until the commit has swapped, then checks the epoch step
  task automatic wait_commit_done(string what, int unsigned max_cycles, int epoch_expected = -1);
    logic [31:0] status;
    int unsigned start = vif.cycle;
    do begin
      apb.read(ADDR_STATUS, status);
      if (vif.cycle - start > max_cycles) begin
        tb_fail($sformatf("%s: COMMIT_PENDING still set after %0d clocks", what, max_cycles));
        break;
      end
    end while (status[3]);
    if (epoch_expected >= 0)
      tb_check(int'(status[15:8]) == epoch_expected, $sformatf(
               "%s: STATUS epoch %0d, expected %0d", what, status[15:8], epoch_expected));
  endtask

  // waits until the scoreboard has seen every expected swap on the output
  task automatic wait_swaps_seen(int unsigned max_cycles);
    int unsigned start = vif.cycle;
    while (sb.pending.size() != 0 || sb.after_reset.size() != 0 || sb.requests.size() != 0 ||
           (sb.released && sb.after_reset_requests.size() != 0)) begin
      vif.wait_cycles(1);
      if (vif.cycle - start > max_cycles) begin
        tb_fail($sformatf("swap not seen on the output within %0d clocks", max_cycles));
        break;
      end
    end
  endtask

  task automatic check_live(string what);
    store_t store;
    wait_quiet(300);
    store = sb.live_store();
    for (int m = 0; m < 16; m++) begin
      apb.read_check(12'(ADDR_LIVE_GAIN + 4 * m), 32'($signed(store[m].gain)), '1, $sformatf(
                     "%s LIVE_GAIN[%0d]", what, m));
      apb.read_check(12'(ADDR_LIVE_OFFSET + 4 * m), 32'($signed(store[m].offset)), '1, $sformatf(
                     "%s LIVE_OFFSET[%0d]", what, m));
      apb.read_check(12'(ADDR_LIVE_SKEW + 4 * m), 32'($signed(store[m].skew)), '1, $sformatf(
                     "%s LIVE_SKEW[%0d]", what, m));
    end
  endtask

  task automatic read_counter(counter_e index, output logic [31:0] value);
    apb.read(12'(ADDR_CNT_BASE + 4 * int'(index)), value);
  endtask

  // RESETS
  // Both resets low, then the register file out of reset while the core stays in reset, so
  // the test can program the registers that the core will take when it leaves reset.
  task automatic start();
    vif.rst_n = 1'b0;
    vif.presetn = 1'b0;
    vif.test_mode = test_mode;
    apb.idle();
    drv.idle();
    fork
      drv.run();
      mon.run();
    join_none
    vif.wait_cycles(8);
    vif.drive_point();
    vif.presetn = 1'b1;
    vif.wait_cycles(6);
    sb.core_reset(0);
    sb.register_reset(vif.cycle);
  endtask

  // releases rst_ni, the core applies the requested settings in one commit
  task automatic release_core(string what = "core reset release");
    // the first guard starts with the release, so settings must not be written just before it
    while (vif.cycle < last_settings_write + 12) vif.wait_cycles(1);
    vif.drive_point();
    vif.rst_n = 1'b1;
    applied   = requested();
    if (vif.presetn !== 1'b1) sb.register_reset(vif.cycle);
    sb.core_release(applied, ovr_values(), vif.cycle, what);
    commits_expected++;
  endtask

  task automatic core_reset_pulse(int unsigned low_cycles, string what = "core reset");
    vif.drive_point();
    vif.rst_n = 1'b0;
    sb.core_reset(vif.cycle);
    vif.wait_cycles(low_cycles - 1);
    release_core(what);
  endtask

  // presetn low for a while; on release the register file commits its reset values, and a core
  // released inside the pulse takes them at once
  task automatic apb_reset_pulse(int unsigned low_cycles);
    vif.drive_point();
    vif.presetn = 1'b0;
    sb.isolation_start(vif.cycle + 2);
    reset_image();
    vif.wait_cycles(low_cycles - 1);
    vif.drive_point();
    vif.presetn = 1'b1;
    sb.isolation_end(vif.cycle + 2);
    reset_image();
    // the core reads the reset values from r + 3, as a write with access clock r + 2
    if (log_images) sb.image_write(vif.cycle + 2, requested(), ovr_values());
    register_reset_commit(vif.cycle, "register file reset release");
  endtask

  // The register file takes its reset values in r + 3 after its release in clock r, and their
  // automatic commit acts as an APPLY with access clock r + 4, the second clock after the reset.
  // The image must already hold what the register file holds after the reset.
  function void register_reset_commit(int unsigned release_cycle, string what);
    sb.register_reset(release_cycle + 3);
    applied = requested();
    sb.host_commit(applied, ovr_values(), release_cycle + 4, what);
    commits_expected++;
    have_checkpoint = 1'b0;
  endfunction

  // CALIBRATION CHECKPOINT
  // Reads STATUS, IRQ_STATUS and every counter, then clears IRQ_STATUS. Once the model has
  // caught up, the state, the counter steps since the last checkpoint and the interrupt bits
  // since the last clear are compared with the model's events, each allowed the window in which
  // the specification lets it take effect.
  task automatic cal_checkpoint(string what);
    logic [31:0] status;
    logic [31:0] irq;
    logic [31:0] counts[NUM_COUNTERS];
    int unsigned cycles[NUM_COUNTERS];
    int unsigned status_cycle;
    int unsigned irq_cycle;
    int unsigned clear_cycle;
    cal_state_e expected;
    apb.read(ADDR_STATUS, status);
    status_cycle = apb.last_end_cycle;
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      apb.read(12'(ADDR_CNT_BASE + 4 * i), counts[i]);
      cycles[i] = apb.last_end_cycle;
    end
    apb.read(ADDR_IRQ_STATUS, irq);
    irq_cycle = apb.last_end_cycle;
    apb.write(ADDR_IRQ_STATUS, 32'h3FF);
    clear_cycle = apb.last_end_cycle;
    while (sb.model_cycle < clear_cycle + 40) vif.wait_cycles(1);

    // STATE
    if (!sb.state_possible(status_cycle, cal_state_e'(status[1:0]), expected))
      tb_fail($sformatf(
              "%s: STATUS state %0d in cycle %0d, the model has %s",
              what,
              status[1:0],
              status_cycle,
              expected.name()
              ));

    // COUNTERS
    if (have_checkpoint) begin
      check_counter_step(what, CNT_BATCH, tic_scoreboard::EV_BATCH, counts, cycles);
      check_counter_step(what, CNT_REJECT, tic_scoreboard::EV_REJECT, counts, cycles);
      check_counter_step(what, CNT_SLIP, tic_scoreboard::EV_SLIP, counts, cycles);
      check_counter_step(what, CNT_SWAP, tic_scoreboard::EV_SWAP, counts, cycles);
      check_counter_step(what, CNT_CLAMP, tic_scoreboard::EV_CLAMP, counts, cycles);
      for (int i = CNT_ABORT_CLIP; i <= CNT_ABORT_POWER; i++)
      check_counter_step(what, counter_e'(i),
                         tic_scoreboard::event_e'(int'(tic_scoreboard::EV_ABORT_CLIP) + i - 1),
                         counts, cycles);
      check_counter_step(what, CNT_IMPULSE, tic_scoreboard::EV_IMPULSE, counts, cycles);
      check_counter_step(what, CNT_ROLLBACK, tic_scoreboard::EV_ROLLBACK, counts, cycles);

      // INTERRUPTS
      check_irq_bit(what, irq, IRQ_CONVERGED, tic_scoreboard::EV_CONVERGED, irq_cycle);
      check_irq_bit(what, irq, IRQ_HOLD, tic_scoreboard::EV_HOLD, irq_cycle);
      check_irq_bit(what, irq, IRQ_SLIP, tic_scoreboard::EV_SLIP, irq_cycle);
      check_irq_bit(what, irq, IRQ_CLAMP, tic_scoreboard::EV_CLAMP, irq_cycle);
      check_irq_bit(what, irq, IRQ_DIV_OVF, tic_scoreboard::EV_DIV_OVF, irq_cycle);
      check_irq_bit(what, irq, IRQ_MODE_DONE, tic_scoreboard::EV_MODE_DONE, irq_cycle);
      check_irq_bit(what, irq, IRQ_COMMIT_DONE, tic_scoreboard::EV_COMMIT_DONE, irq_cycle);
      check_irq_bit(what, irq, IRQ_ABORT, tic_scoreboard::EV_ABORT, irq_cycle);
      check_irq_bit(what, irq, IRQ_ROLLBACK, tic_scoreboard::EV_ROLLBACK, irq_cycle);
    end
    counter_seen = counts;
    counter_cycle = cycles;
    irq_clear_cycle = clear_cycle;
    have_checkpoint = 1'b1;
  endtask

  protected function void check_counter_step(
      string what, counter_e index, tic_scoreboard::event_e kind, logic [31:0] counts[NUM_COUNTERS],
      int unsigned cycles[NUM_COUNTERS]);
    longint least, most;
    longint step = longint'(counts[index]) - longint'(counter_seen[index]);
    sb.event_bounds(kind, counter_cycle[index], cycles[index], least, most);
    if (step < least || step > most)
      tb_fail($sformatf(
              "%s: %s rose by %0d between cycles %0d and %0d, the model has %0d to %0d",
              what,
              index.name(),
              step,
              counter_cycle[index],
              cycles[index],
              least,
              most
              ));
  endfunction

  protected function void check_irq_bit(string what, logic [31:0] irq, irq_bit_e bit_index,
                                        tic_scoreboard::event_e kind, int unsigned read_cycle);
    longint least, most;
    // the clear takes the events of clocks before its access clock, whose reads come one clock on
    sb.event_bounds(kind, irq_clear_cycle + 1, read_cycle, least, most);
    if (irq[bit_index] && most == 0)
      tb_fail($sformatf(
              "%s: IRQ_STATUS.%s set with no event since cycle %0d",
              what,
              bit_index.name(),
              irq_clear_cycle
              ));
    if (!irq[bit_index] && least > 0)
      tb_fail($sformatf(
              "%s: IRQ_STATUS.%s clear after %0d events since cycle %0d",
              what,
              bit_index.name(),
              least,
              irq_clear_cycle
              ));
  endfunction

endclass
