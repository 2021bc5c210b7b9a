task automatic check_rw_image(tic_env env, int addr, string what);
  env.apb.read_check(12'(addr), env.image[addr], env.field_mask(addr), what);
endtask

// write through the image with random data and strobes, then read back
task automatic random_rw(tic_env env, int addr, int rounds);
  for (int k = 0; k < rounds; k++) begin
    logic [31:0] data = $urandom();
    logic [ 3:0] strb = 4'($urandom_range(0, 15));
    if (addr == ADDR_BATCH && $urandom_range(0, 1)) data[4:0] = 5'($urandom_range(12, 18));
    env.write_reg(addr, data, strb);
    check_rw_image(env, addr, $sformatf("after write 0x%08h strb %b", data, strb));
  end
endtask

task automatic check_irq_follow(tic_env env, bit expected, string what);
  int unsigned done_cycle = env.apb.last_end_cycle;
  env.vif.wait_cycles(3);
  tb_check(env.mon.irq_at[done_cycle+1] === env.mon.irq_at[done_cycle], $sformatf(
           "%s: irq_o changed in the same clock as the register", what));
  tb_check(env.mon.irq_at[done_cycle+2] === expected, $sformatf(
           "%s: irq_o %b one clock after the change, expected %b",
           what,
           env.mon.irq_at[done_cycle+2],
           expected
           ));
endtask

task automatic test_reg_map(tic_env env);
  logic [31:0] data;
  logic [31:0] previous;
  bit err;
  int unmapped[] = '{
      12'h034,
      12'h03C,
      12'h064,
      12'h07C,
      12'h08C,
      12'h0BC,
      12'h2C0,
      12'h2FC,
      12'h330,
      12'h3FC,
      12'h400,
      12'h800,
      12'hFFC
  };
  int rw[$];

  env.drv.kind = tic_adc_driver::SRC_MODEL;
  env.start();

  // RESET VALUES, CORE STILL IN RESET
  env.apb.read_check(ADDR_ID, ID_VALUE, '1, "ID");
  foreach (env.image[addr]) check_rw_image(env, addr, "reset value");
  env.apb.read_check(ADDR_COMMIT, 32'h0, '1, "COMMIT");
  env.apb.read_check(ADDR_IRQ_STATUS, 32'h0, '1, "IRQ_STATUS");
  for (int i = 0; i < NUM_COUNTERS; i++)
    env.apb.read_check(12'(ADDR_CNT_BASE + 4 * i), 32'h0, '1, $sformatf("CNT %0d", i));
  env.apb.read_check(ADDR_CAP_CTRL, 32'h0, '1, "CAP_CTRL");
  env.apb.read_check(ADDR_CAP_ADDR, 32'h0, '1, "CAP_ADDR");
  env.apb.read_check(ADDR_STATUS, 32'h1_0000, 32'h1_0000, "STATUS.CORE_RESET in core reset");
  env.apb.read(ADDR_LIVE_GAIN, data, 1'b1);
  env.apb.read(ADDR_LIVE_SKEW + 60, data, 1'b1);
  tb_check(env.vif.irq === 1'b0, "irq_o high after reset");

  // core running with calibration off
  env.set_ctrl(1'b0, MODE_16WAY);
  env.release_core();
  env.wait_swaps_seen(1000);
  env.apb.read_check(ADDR_STATUS, 32'h0000_0100, 32'h0001_FF0F, "STATUS after the first commit");
  for (int m = 0; m < 16; m++) begin
    env.apb.read_check(12'(ADDR_LIVE_GAIN + 4 * m), 32'(65536), '1, "LIVE_GAIN reset");
    env.apb.read_check(12'(ADDR_LIVE_OFFSET + 4 * m), 32'h0, '1, "LIVE_OFFSET reset");
    env.apb.read_check(12'(ADDR_LIVE_SKEW + 4 * m), 32'h0, '1, "LIVE_SKEW reset");
  end
  // bits 1:0 of the address are ignored
  env.apb.read_check(12'h003, ID_VALUE, '1, "ID at 0x003");
  env.apb.read_check(12'h005, env.image[ADDR_CTRL], 32'h7, "CTRL at 0x005");

  // RW FIELDS AND PSTRB MERGES
  rw = '{
      ADDR_STAGE,
      ADDR_BATCH,
      ADDR_MU,
      ADDR_CONV,
      ADDR_NOMINAL,
      ADDR_QUAL_CLIP,
      ADDR_QUAL_SPREAD,
      ADDR_GAIN_MIN,
      ADDR_GAIN_MAX,
      ADDR_OFFSET_MIN,
      ADDR_OFFSET_MAX,
      ADDR_SKEW_MIN,
      ADDR_SKEW_MAX,
      ADDR_SLEW_GAIN,
      ADDR_SLEW_OFFSET,
      ADDR_SLEW_SKEW
  };
  foreach (rw[i]) random_rw(env, rw[i], 6);
  for (int k = 0; k < 12; k++) begin
    int base = (k % 3 == 0) ? ADDR_OVR_GAIN : (k % 3 == 1) ? ADDR_OVR_OFFSET : ADDR_OVR_SKEW;
    random_rw(env, base + 4 * $urandom_range(0, 15), 3);
  end

  // coefficient fields ignore bits above their width and read back sign-extended
  env.write_reg(ADDR_OVR_GAIN + 8, 32'h0002_0000);
  env.apb.read_check(ADDR_OVR_GAIN + 8, 32'hFFFE_0000, '1, "OVR_GAIN sign");
  env.write_reg(ADDR_OVR_GAIN + 8, 32'hABC4_0001);
  env.apb.read_check(ADDR_OVR_GAIN + 8, 32'h0000_0001, '1, "OVR_GAIN upper bits");
  env.write_reg(ADDR_OVR_OFFSET + 4, 32'h000F_FFFF);
  env.apb.read_check(ADDR_OVR_OFFSET + 4, 32'hFFFF_FFFF, '1, "OVR_OFFSET sign");
  env.write_reg(ADDR_OVR_SKEW, 32'h0000_1234, 4'b0001);
  env.write_reg(ADDR_OVR_SKEW, 32'h00FF_FF00, 4'b0100);
  env.apb.read_check(ADDR_OVR_SKEW, 32'hFFFF_0034, '1, "OVR_SKEW merge");

  // DEPTH RANGE
  for (int depth = 0; depth < 32; depth += (depth < 20) ? 1 : 5) begin
    env.apb.read(ADDR_BATCH, previous);
    env.write_reg(ADDR_BATCH, {20'h0, 4'h2, 3'h0, 5'(depth)});
    check_rw_image(env, ADDR_BATCH, $sformatf("DEPTH %0d", depth));
  end
  env.write_reg(ADDR_BATCH, 32'h0000_0010);
  env.write_reg(ADDR_BATCH, 32'h0000_0703, 4'b0010);  // DUTY only, DEPTH kept
  env.write_reg(ADDR_BATCH, 32'h0000_0003, 4'b0001);  // refused
  check_rw_image(env, ADDR_BATCH, "DEPTH merge");
  tb_check(env.image[ADDR_BATCH] == 32'h0000_0710, "image of BATCH");

  // BOUNDS THAT EXCLUDE THE NEUTRAL VALUE
  env.restore_bounds();
  env.apb.try_write(ADDR_GAIN_MIN, 32'(65537), err);
  tb_check(err, "GAIN_MIN 65537 accepted");
  env.apb.try_write(ADDR_GAIN_MAX, 32'(65535), err);
  tb_check(err, "GAIN_MAX 65535 accepted");
  env.apb.try_write(ADDR_OFFSET_MIN, 32'(1), err);
  tb_check(err, "OFFSET_MIN 1 accepted");
  env.apb.try_write(ADDR_OFFSET_MAX, 32'hFFFF_FFFF, err);
  tb_check(err, "OFFSET_MAX -1 accepted");
  env.apb.try_write(ADDR_SKEW_MIN, 32'(1), err);
  tb_check(err, "SKEW_MIN 1 accepted");
  env.apb.try_write(ADDR_SKEW_MAX, 32'h0003_FFFF, err);  // -1 in 18 bits
  tb_check(err, "SKEW_MAX -1 accepted");
  // only after the merge does GAIN_MAX drop below one
  env.apb.try_write(ADDR_GAIN_MAX, 32'h0000_0000, err, 4'b0100);
  tb_check(err, "GAIN_MAX merged to 8192 accepted");
  env.write_reg(ADDR_GAIN_MIN, 32'(65536));
  env.write_reg(ADDR_GAIN_MAX, 32'(65536));
  env.write_reg(ADDR_OFFSET_MIN, 32'(0));
  env.write_reg(ADDR_SKEW_MAX, 32'(0));
  foreach (env.image[addr])
    if (env.coef_width(addr) > 0 && addr < ADDR_STATUS)
      check_rw_image(env, addr, "bounds after refused writes");

  // NEGATIVE SLEW
  env.apb.try_write(ADDR_SLEW_GAIN, 32'hFFFF_FFFF, err);
  tb_check(err, "SLEW_GAIN -1 accepted");
  env.apb.try_write(ADDR_SLEW_GAIN, 32'h0002_0000, err);
  tb_check(err, "SLEW_GAIN with bit 17 accepted");
  env.apb.try_write(ADDR_SLEW_OFFSET, 32'h0008_0000, err);
  tb_check(err, "SLEW_OFFSET with bit 19 accepted");
  env.apb.try_write(ADDR_SLEW_SKEW, 32'h00FF_0000, err, 4'b0100);
  tb_check(err, "SLEW_SKEW merged negative accepted");
  env.write_reg(ADDR_SLEW_GAIN, 32'h0004_0000);  // bit 18 ignored, zero slew
  env.write_reg(ADDR_SLEW_SKEW, 32'h0001_FFFF);
  foreach (env.image[addr])
    if (addr >= ADDR_SLEW_GAIN && addr <= ADDR_SLEW_SKEW) check_rw_image(env, addr, "slew");

  // READ-ONLY AND UNMAPPED
  env.apb.write(ADDR_ID, 32'h0, 4'hF, 1'b1);
  env.apb.read_check(ADDR_ID, ID_VALUE, '1, "ID after write");
  env.apb.read(ADDR_STATUS, previous);
  env.apb.write(ADDR_STATUS, 32'hFFFF_FFFF, 4'hF, 1'b1);
  env.apb.read_check(ADDR_STATUS, previous, 32'h0001_FF1C, "STATUS after write");
  env.apb.write(ADDR_LIVE_GAIN + 12, 32'h1234, 4'hF, 1'b1);
  env.apb.write(ADDR_LIVE_OFFSET, 32'h1234, 4'hF, 1'b1);
  env.apb.write(ADDR_LIVE_SKEW + 60, 32'h1234, 4'hF, 1'b1);
  env.apb.read_check(ADDR_LIVE_GAIN + 12, 32'(65536), '1, "LIVE_GAIN after write");
  foreach (unmapped[i]) begin
    env.apb.read(12'(unmapped[i]), data, 1'b1);
    env.apb.write(12'(unmapped[i]), 32'hFFFF_FFFF, 4'hF, 1'b1);
  end
  foreach (env.image[addr]) check_rw_image(env, addr, "after refused writes");

  // INTERRUPTS, COMMIT_DONE of the first commit is pending
  env.apb.read_check(ADDR_IRQ_STATUS, 32'h200, 32'h3FF, "IRQ_STATUS after the first commit");
  tb_check(env.vif.irq === 1'b0, "irq_o high with nothing enabled");
  env.write_reg(ADDR_IRQ_ENABLE, 32'h1FF);
  check_irq_follow(env, 1'b0, "other bits enabled");
  env.write_reg(ADDR_IRQ_ENABLE, 32'h3FF);
  check_irq_follow(env, 1'b1, "COMMIT_DONE enabled");
  env.apb.write(ADDR_IRQ_STATUS, 32'h1FF);
  check_irq_follow(env, 1'b1, "W1C of other bits");
  env.apb.read_check(ADDR_IRQ_STATUS, 32'h200, 32'h3FF, "IRQ_STATUS after W1C of other bits");
  env.apb.write(ADDR_IRQ_STATUS, 32'h200, 4'b1101);  // byte 1 not strobed
  env.apb.read_check(ADDR_IRQ_STATUS, 32'h200, 32'h3FF, "IRQ_STATUS after unstrobed W1C");
  env.apb.write(ADDR_IRQ_STATUS, 32'h200);
  check_irq_follow(env, 1'b0, "W1C of COMMIT_DONE");
  env.apb.read_check(ADDR_IRQ_STATUS, 32'h0, 32'h3FF, "IRQ_STATUS after W1C");

  // a commit sets COMMIT_DONE again and counts one swap
  env.restore_bounds();
  env.write_reg(ADDR_SLEW_GAIN, 32'(4096));
  env.write_reg(ADDR_SLEW_SKEW, 32'(32768));
  env.write_reg(ADDR_STAGE, 32'h2A);
  for (int m = 0; m < 16; m++) env.set_ovr(m, neutral_chan_param());
  env.write_reg(ADDR_OVR_GAIN + 8, 32'(60000));
  env.commit("irq commit");
  env.wait_commit_done("irq commit", 1000, 2);
  env.wait_swaps_seen(1000);
  env.apb.read_check(ADDR_IRQ_STATUS, 32'h200, 32'h3FF, "IRQ_STATUS after a commit");
  tb_check(env.vif.irq === 1'b1, "irq_o low with COMMIT_DONE pending and enabled");
  env.apb.read_check(12'(ADDR_CNT_BASE + 4 * CNT_SWAP), 32'd2, '1, "CNT_SWAP");
  env.check_live("irq commit");

  // COUNTERS
  env.vif.wait_cycles(100);
  env.apb.read(12'(ADDR_CNT_BASE + 4 * CNT_CLIP), previous);
  begin
    int unsigned at = env.vif.cycle + 20;
    for (int k = 0; k < 4; k++) env.drv.force_clip_code(at + k, 16'h8421);
    env.drv.force_ovr(at + 10, 16'h0003);
    env.drv.drop_valid(at + 12, 1);
    env.drv.force_clip_code(at + 12, 16'hFFFF);  // not clipped while invalid
    env.drv.force_ovr(at + 12, 16'hFFFF);
  end
  env.vif.wait_cycles(200);
  env.apb.read_check(12'(ADDR_CNT_BASE + 4 * CNT_CLIP), previous + 18, '1, "CNT_CLIP");
  env.apb.write(12'(ADDR_CNT_BASE + 4 * CNT_CLIP), 32'h0);
  env.apb.write(12'(ADDR_CNT_BASE + 4 * CNT_SWAP), 32'hFFFF_FFFF);
  env.apb.read_check(12'(ADDR_CNT_BASE + 4 * CNT_CLIP), 32'h0, '1, "CNT_CLIP after clear");
  env.apb.read_check(12'(ADDR_CNT_BASE + 4 * CNT_SWAP), 32'h0, '1, "CNT_SWAP after clear");
  env.apb.read_check(12'(ADDR_CNT_BASE + 4 * CNT_SAT), 32'h0, '1, "CNT_SAT");
  env.vif.wait_cycles(100);
endtask
