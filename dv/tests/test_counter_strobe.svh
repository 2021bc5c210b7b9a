// COUNTER CLEAR BY STROBE
// A counter write with any PSTRB bit set clears the counter whatever the data, and a write
// without strobes changes nothing. CNT_CLIP is filled from forced full-scale codes with
// calibration off, and CNT_SWAP from host commits.
task automatic test_counter_strobe(tic_env env);
  logic [3:0] strobes[$] = '{4'b0001, 4'b0010, 4'b0100, 4'b1000, 4'b0110};
  logic [31:0] count;
  int unsigned swaps;

  use_tone(env, 0.6, 23);
  host_setup(env);

  foreach (strobes[i]) begin
    string what = $sformatf("PSTRB %b", strobes[i]);
    int unsigned at = env.vif.cycle + 20;
    int clipped = i + 3;

    // CNT_CLIP
    for (int k = 0; k < clipped; k++) env.drv.force_clip_code(at + 2 * k, 16'h0001 << k);
    env.vif.wait_cycles(200);
    env.apb.write(12'(ADDR_CNT_BASE + 4 * CNT_CLIP), 32'hFFFF_FFFF, 4'b0000);
    env.apb.read_check(12'(ADDR_CNT_BASE + 4 * CNT_CLIP), 32'(clipped), '1, $sformatf(
                       "CNT_CLIP after a write without strobes, before %s", what));
    env.apb.write(12'(ADDR_CNT_BASE + 4 * CNT_CLIP), 32'hFFFF_FFFF, strobes[i]);
    env.apb.read_check(12'(ADDR_CNT_BASE + 4 * CNT_CLIP), 32'h0, '1, {
                       "CNT_CLIP after a write with ", what});

    // CNT_SWAP
    random_commit(env, $sformatf("commit before %s", what));
    env.read_counter(CNT_SWAP, count);
    tb_check(count != 0, $sformatf("CNT_SWAP is 0 after a commit, before %s", what));
    swaps = count;
    env.apb.write(12'(ADDR_CNT_BASE + 4 * CNT_SWAP), 32'h0, 4'b0000);
    env.apb.read_check(12'(ADDR_CNT_BASE + 4 * CNT_SWAP), swaps, '1, $sformatf(
                       "CNT_SWAP after a write without strobes, before %s", what));
    env.apb.write(12'(ADDR_CNT_BASE + 4 * CNT_SWAP), 32'h0, strobes[i]);
    env.apb.read_check(12'(ADDR_CNT_BASE + 4 * CNT_SWAP), 32'h0, '1, {
                       "CNT_SWAP after a write with ", what});
  end
endtask
