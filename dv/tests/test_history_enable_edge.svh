// CAP_CTRL.HISTORY WRITTEN AROUND THE SWAP CLOCK
// A swap in clock t writes a record when HISTORY is set in that clock, and a write takes effect at
// the end of its access clock, so a write in t - 1 or earlier decides the record of a swap in t
// and a write in t does not. With calibration off a commit swaps a fixed delay after its write,
// which the test measures first and then uses to place CAP_CTRL writes from t - 2 to t + 1,
// setting and clearing HISTORY. The swap clock of each commit is taken afterwards from its first
// output beat in t + 50, and the record against the model's bank of its epoch.
localparam int HIST_EDGE_ROUNDS = 3;

class tic_hist_edge_steps;

  tic_env env;
  tic_capture_steps cap;
  int unsigned delay;  // commit write to swap clock, as last measured
  bit hit[4];  // writes of 0 and 1 in t - 1 and in t

  function new(tic_env env);
    this.env = env;
    cap = new(env, "history_enable_edge");
  endfunction

  // commit written now, its swap clock from the output
  task automatic commit(string what, output int unsigned write_cycle);
    randomize_ovr(env, 1);
    env.commit_write(write_cycle);
    env.commit_expect(what, write_cycle);
  endtask

  task automatic swap_of_last(output int unsigned swap, output int epoch);
    env.wait_swaps_seen(1000);
    epoch = env.sb.last_epoch;
    swap  = env.sb.epoch_first_cycle[epoch] - CAP_TAP_DELAY;
  endtask

  task automatic hist_next(output int next);
    cap_status_t value;
    cap.status(value);
    next = int'(value.hist_next);
  endtask

  // record r against the model's bank of an epoch
  task automatic check_record(int r, int epoch, string what);
    bank_t bank;
    if (!env.sb.bank_of_epoch.exists(epoch)) begin
      tb_fail($sformatf("history_enable_edge: %s, the model has no bank of epoch %0d", what, epoch
              ));
      return;
    end
    bank = env.sb.bank_of_epoch[epoch];
    for (int k = 0; k < HIST_RECORD_WORDS; k++) begin
      cap_word_t word;
      cap.read_word(CAP_RAM_HISTORY, HIST_RECORD_WORDS * r + k, word);
      for (int i = 0; i < HIST_LANES_PER_WORD; i++) begin
        int lane = HIST_LANES_PER_WORD * k + i;
        hist_lane_t field = word[HIST_LANE_W*i+:HIST_LANE_W];
        tb_check(
            field.gain == bank[lane].gain && field.offset == bank[lane].offset &&
                     field.r == bank[lane].r && int'(field.epoch) == epoch,
            $sformatf(
            "history_enable_edge: %s, record %0d lane %0d holds gain %0d offset %0d r %0d epoch %0d, expected %0d %0d %0d %0d",
            what,
            r,
            lane,
            int'(field.gain),
            int'(field.offset),
            int'(field.r),
            int'(field.epoch),
            int'(bank[lane].gain),
            int'(bank[lane].offset),
            int'(bank[lane].r),
            epoch
            ));
      end
    end
  endtask

  // One commit with HISTORY at held, and a write of the value written whose access clock is the expected
  // swap clock plus d.
  task automatic round(bit held, bit written, int d);
    string what = $sformatf(
        "HISTORY %0d written in t %s %0d", written, pick_text(d < 0, "-", "+"), (d < 0) ? -d : d
    );
    int unsigned write_cycle;
    int unsigned swap;
    int unsigned at;
    int epoch;
    int next_before;
    int next_after;
    int moved;
    bit recorded;
    bit err;
    logic [31:0] rdata;

    cap.set_ctrl(held ? CAP_HISTORY : 32'h0);
    hist_next(next_before);
    commit(what, write_cycle);
    at = write_cycle + delay + d;
    if (env.vif.cycle + 2 > at) begin
      tb_fail($sformatf("history_enable_edge: %s, clock %0d already passed", what, at));
      return;
    end
    while (env.vif.cycle + 2 < at) env.vif.wait_cycles(1);
    env.apb.transfer(1'b1, ADDR_CAP_CTRL, written ? CAP_HISTORY : 32'h0, 4'hF, rdata, err);
    at = env.apb.last_end_cycle;
    swap_of_last(swap, epoch);
    delay = swap - write_cycle;
    recorded = (at < swap) ? written : held;
    if (at + 1 == swap || at == swap) hit[2*written+int'(at==swap)] = 1'b1;
    env.vif.wait_cycles(10);
    hist_next(next_after);
    moved = (next_after - next_before + HIST_RECORDS) % HIST_RECORDS;
    tb_check(moved == int'(recorded), $sformatf(
             "history_enable_edge: %s (write in clock %0d, swap in %0d), HIST_NEXT moved by %0d, expected %0d",
             what,
             at,
             swap,
             moved,
             recorded
             ));
    if (recorded && moved == 1) check_record(next_before, epoch, what);
  endtask

endclass

task automatic test_history_enable_edge(tic_env env);
  tic_hist_edge_steps steps = new(env);
  int unsigned write_cycle;
  int unsigned swap;
  int epoch;

  tb_watchdog_cycles = 80000;
  capture_setup(env, MODE_16WAY);

  // DELAY OF A COMMIT WITH NOTHING IN FLIGHT
  steps.commit("delay probe", write_cycle);
  steps.swap_of_last(swap, epoch);
  steps.delay = swap - write_cycle;
  $display("history_enable_edge: swap %0d clocks after the commit write", steps.delay);
  tb_check(steps.delay >= 4, $sformatf(
           "history_enable_edge: swap %0d clocks after the write leaves no room for a CAP_CTRL write",
           steps.delay
           ));
  if (steps.delay < 4) return;

  for (int n = 0; n < HIST_EDGE_ROUNDS; n++)
    for (int d = -2; d <= 1; d++) begin
      steps.round(1'b0, 1'b1, d);
      steps.round(1'b1, 1'b0, d);
    end

  for (int written = 0; written < 2; written++)
    tb_check(
        steps.hit[2*written] && steps.hit[2*written+1], $sformatf(
        "history_enable_edge: no write of HISTORY %0d in t - 1 and in t, stimulus is wrong", written
        ));
  env.vif.wait_cycles(200);
endtask
