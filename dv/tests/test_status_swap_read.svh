// STATUS READS AROUND A SWAP
// The specification bounds the swap clock but does not give it, so it is found after the fact
// from the output stream. The bank that becomes active in swap clock t is stamped on the beat that
// leaves ingest in that clock, so the first output beat of the new epoch is in clock t + 50. Two
// swaps of each kind read STATUS back to back over the whole window, one on even and one on odd
// setup clocks, and fix the delay from the reference clock to the swap. Two more swaps of the
// same kind then read only in the predicted clocks t - 1 and t + 1, and t.
localparam int SWAP_READ_DEPTH = 12;
localparam int SWAP_STAMP_DELAY = GOCORR_LATENCY + SKEWCORR_LATENCY;
localparam int SWAP_UPDATE_CLOCKS = 178;  // batch's last beat at the framer to the update's swap
localparam int SWAP_UPDATE_WINDOW = INGEST_LATENCY + SWAP_UPDATE_CLOCKS + 16;  // from the guard start
localparam int SWAP_IDLE_WINDOW = COMMIT_IDLE_CLOCKS + 8;  // from the write

typedef enum int {
  SWAP_HOST_IDLE,  // host commit with calibration off
  SWAP_UPDATE,  // update alone
  SWAP_HOST_GUARD  // host commit merged with an update at the guard
} swap_kind_e;

class tic_status_swap_steps;

  tic_env env;
  int epoch;  // STATUS epoch before the swap
  int unsigned write_cycle;  // host write
  int unsigned reference;  // host write with calibration off, else the model's guard start
  int unsigned setups[$];
  logic [31:0] seen[$];
  int unsigned probe_swaps[$];  // clocks of u_coef.swap_o

  function new(tic_env env);
    this.env = env;
  endfunction

  static function bit is_host(swap_kind_e kind);
    return kind != SWAP_UPDATE;
  endfunction

  function int unsigned window(swap_kind_e kind);
    return (kind == SWAP_HOST_IDLE) ? SWAP_IDLE_WINDOW : SWAP_UPDATE_WINDOW;
  endfunction

  task automatic watch();
    fork
      forever begin
        env.vif.drive_point();
        env.vif.sample_point();
        if (env.vif.coef_swap === 1'b1 && env.vif.rst_n === 1'b1)
          probe_swaps.push_back(env.vif.cycle);
      end
    join_none
  endtask

  // STATUS read with its setup in clock p
  task automatic read_at(int unsigned p, string what);
    logic [31:0] data;
    if (env.vif.cycle + 1 > p) begin
      tb_fail($sformatf("status_swap_read: %s, too late for a read set up in clock %0d", what, p));
      return;
    end
    while (env.vif.cycle + 1 < p) env.vif.wait_cycles(1);
    env.apb.read(ADDR_STATUS, data);
    tb_check(env.apb.last_end_cycle == p + 1, $sformatf(
             "status_swap_read: %s, STATUS read set up in clock %0d completed in %0d",
             what,
             p,
             env.apb.last_end_cycle
             ));
    setups.push_back(p);
    seen.push_back(data);
  endtask

  // one swap of a kind from a quiet point of the batch schedule
  task automatic start(swap_kind_e kind, string what);
    logic [31:0] status;
    setups.delete();
    seen.delete();
    env.wait_quiet(400);
    env.apb.read(ADDR_STATUS, status);
    tb_check(!status[3], $sformatf("status_swap_read: %s, COMMIT_PENDING set before", what));
    epoch = int'(status[15:8]);
    write_cycle = 0;
    if (is_host(kind)) begin
      env.commit_write(write_cycle);
      env.commit_expect(what, write_cycle);
      reference = write_cycle;
    end
    if (kind != SWAP_HOST_IDLE) begin
      reference = env.sb.next_guard(env.vif.cycle);
      tb_check(reference > env.vif.cycle + 16, $sformatf(
               "status_swap_read: %s, guard start %0d too close to clock %0d",
               what,
               reference,
               env.vif.cycle
               ));
    end
  endtask

  // swap clock of the next epoch, from the first output beat that carries it
  task automatic find_swap(string what, output int unsigned t);
    int next_epoch = (epoch + 1) % 256;
    int unsigned at = reference + 1 + SWAP_STAMP_DELAY;
    t = 0;
    forever begin
      while (env.vif.cycle <= at) env.vif.wait_cycles(1);
      if (env.mon.tvalid_at.exists(
              at
          ) && env.mon.tvalid_at[at] && int'(env.mon.tuser_at[at][23:16]) == next_epoch) begin
        t = at - SWAP_STAMP_DELAY;
        break;
      end
      if (at > reference + window(SWAP_UPDATE) + SWAP_STAMP_DELAY) begin
        tb_fail(
            $sformatf(
            "status_swap_read: %s, no epoch %0d on the output by clock %0d", what, next_epoch, at));
        break;
      end
      at++;
    end
  endtask

  // every read of the swap against the rule of "Commits", then the unit's swap pulse
  task automatic finish(swap_kind_e kind, string what, output int unsigned t);
    bit probe_found = 1'b0;
    find_swap(what, t);
    if (t == 0) return;
    foreach (setups[i]) begin
      int unsigned p = setups[i];
      int expected_epoch = (p >= t) ? (epoch + 1) % 256 : epoch;
      bit expected_pending = is_host(kind) && p > write_cycle && p <= t;
      tb_check(int'(seen[i][15:8]) == expected_epoch && seen[i][3] == expected_pending, $sformatf(
               "status_swap_read: %s, STATUS set up in clock %0d (swap clock %0d, offset %0d) has epoch %0d COMMIT_PENDING %0d, expected %0d %0d",
               what,
               p,
               t,
               int'(p) - int'(t),
               seen[i][15:8],
               seen[i][3],
               expected_epoch,
               expected_pending
               ));
    end
    if (env.sb.design_probes) begin
      foreach (probe_swaps[i]) if (probe_swaps[i] == t) probe_found = 1'b1;
      tb_check(probe_found, $sformatf(
               "status_swap_read: %s, u_coef.swap_o not high in clock %0d, the swap clock of the output",
               what,
               t
               ));
    end
    probe_swaps.delete();
    env.wait_swaps_seen(2000);
  endtask

  // Sweeps fix the delay from the reference clock to the swap, then two swaps are read in the
  // predicted clocks only.
  task automatic run_kind(swap_kind_e kind);
    int unsigned delay = 0;
    int unsigned t;
    int covered[int];
    string kind_name = kind.name();

    for (int phase = 0; phase < 2; phase++) begin
      string what = $sformatf("%s sweep %0d", kind_name, phase);
      int unsigned first;
      start(kind, what);
      if (kind == SWAP_HOST_GUARD) read_at(write_cycle + 1, what);
      first = (kind == SWAP_HOST_IDLE) ? reference + 1 + phase : reference - 4 + phase;
      for (int unsigned p = first; p <= reference + window(kind); p += 2) read_at(p, what);
      finish(kind, what, t);
      foreach (setups[i])
      if (setups[i] + 1 >= t && setups[i] <= t + 1) covered[int'(setups[i])-int'(t)] = 1;
      if (phase == 0) delay = t - reference;
      else
        tb_check(t - reference == delay, $sformatf(
                 "status_swap_read: %s, swap %0d clocks after the reference, %0d in the first sweep",
                 what,
                 t - reference,
                 delay
                 ));
      $display("status_swap_read: %s, reference clock %0d, swap clock %0d", what, reference, t);
    end
    tb_check(covered.exists(-1) && covered.exists(0) && covered.exists(1), $sformatf(
             "status_swap_read: %s sweeps missed a clock next to the swap", kind_name));

    predicted(kind, delay, 1'b0);
    predicted(kind, delay, 1'b1);
  endtask

  // reads in the clocks t - 1 and t + 1, or in clock t alone
  task automatic predicted(swap_kind_e kind, int unsigned delay, bit at_swap);
    string what = $sformatf("%s predicted t - 1, t + 1", kind.name());
    int unsigned swap_clock;
    int unsigned t;
    if (at_swap) what = $sformatf("%s predicted t", kind.name());
    start(kind, what);
    swap_clock = reference + delay;
    if (is_host(kind) && write_cycle + 3 <= swap_clock - (at_swap ? 0 : 1))
      read_at(write_cycle + 1, what);
    if (at_swap) read_at(swap_clock, what);
    else begin
      read_at(swap_clock - 1, what);
      read_at(swap_clock + 1, what);
    end
    finish(kind, what, t);
    tb_check(
        t == swap_clock, $sformatf(
        "status_swap_read: %s, swap clock %0d, predicted %0d from the sweeps", what, t, swap_clock
        ));
  endtask

endclass

task automatic test_status_swap_read(tic_env env);
  tic_status_swap_steps steps = new(env);
  tic_cal_steps cal = new(env);

  tb_watchdog_cycles = 200000;
  cal.setup(SWAP_READ_DEPTH, 0.6, 0.01, 0.002, 0.03);
  env.release_core("core release with calibration");
  cal.wait_updates(2);
  steps.watch();

  // CALIBRATING
  steps.run_kind(SWAP_UPDATE);
  steps.run_kind(SWAP_HOST_GUARD);

  // CALIBRATION OFF
  env.set_ctrl(1'b0, MODE_16WAY);
  env.commit("calibration off");
  env.wait_swaps_seen(env.sb.batch_period + 1000);
  env.vif.wait_cycles(300);
  steps.run_kind(SWAP_HOST_IDLE);
  env.vif.wait_cycles(200);
endtask
