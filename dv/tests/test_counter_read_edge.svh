// COUNTER READS AND CLEARS IN THE CLOCK OF A COUNT
// The impulses of the beat of input clock c count in CNT_IMPULSE as events of clock c + 12. A
// read returns the value of its setup clock, and a clear keeps the events of its access clock.
// First one full-scale code on mid-scale input gives an impulse in beats c and c + 1, and reads
// and clears are placed from c + 10 to c + 15. Then a tone gives impulses in most beats while
// reads and clears run back to back. Every read is compared with the scoreboard's impulse events
// between its reference and its access clock, which the model places exactly.
// The same is done for CNT_CLIP and CNT_BATCH (clock c + 3), CNT_SAT (c + 53) and CNT_SWAP (the
// swap clock t), with one read set up, or one clear accessed, in each of the clocks x - 1, x and
// x + 1 of an event of clock x. The swap clock is taken from the output, where the new bank's
// first beat leaves in t + 50, and the reads are placed by the delay of an earlier commit, so a
// probe is repeated until every offset has been met.
localparam int EDGE_THRESH_SINGLE = 1000;
localparam int EDGE_THRESH_TONE = 3000;

typedef struct {
  bit clear;  // a clear, or else a read
  int unsigned access;  // access clock
  logic [31:0] value;  // value read
} counter_access_t;

class tic_counter_edge_steps;

  tic_env env;
  counter_access_t log[$];
  int checked;
  counter_e index = CNT_IMPULSE;
  tic_scoreboard::event_e kind = tic_scoreboard::EV_IMPULSE;

  function new(tic_env env);
    this.env = env;
  endfunction

  task automatic read_at(int unsigned complete);
    counter_access_t a;
    while (env.vif.cycle + 2 < complete) env.vif.wait_cycles(1);
    env.read_counter(index, a.value);
    a.clear  = 1'b0;
    a.access = env.apb.last_end_cycle;
    tb_check(complete == 0 || a.access == complete, $sformatf(
             "counter_read_edge: read completed in clock %0d, expected %0d", a.access, complete));
    log.push_back(a);
  endtask

  task automatic clear_at(int unsigned complete, logic [3:0] strb = 4'hF);
    counter_access_t a;
    while (env.vif.cycle + 2 < complete) env.vif.wait_cycles(1);
    env.apb.write(12'(ADDR_CNT_BASE + 4 * int'(index)), $urandom(), strb);
    a.clear  = 1'b1;
    a.access = env.apb.last_end_cycle;
    a.value  = '0;
    tb_check(complete == 0 || a.access == complete, $sformatf(
             "counter_read_edge: clear completed in clock %0d, expected %0d", a.access, complete));
    log.push_back(a);
  endtask

  // Every read of the log against the model. After a clear in access clock W the counter holds
  // the events of clocks W on, which the model logs at the access clock of the first read that
  // shows them (event clock + 2), so they are those after W + 1.
  task automatic check_log(string what);
    logic [31:0] base = 'x;
    int unsigned from = 0;
    if (log.size() == 0) return;
    env.vif.wait_cycles(1);
    while (env.sb.model_cycle < log[$].access + 20) env.vif.wait_cycles(1);
    foreach (log[i]) begin
      longint least, most;
      if (log[i].clear) begin
        base = '0;
        from = log[i].access + 1;
        continue;
      end
      if (i > 0) begin
        env.sb.event_bounds(kind, from, log[i].access, least, most);
        tb_check(least == most && longint'(log[i].value) == longint'(base) + least, $sformatf(
                 "counter_read_edge: %s, %s read in clock %0d is %0d, the model has %0d + %s since clock %0d",
                 what,
                 index.name(),
                 log[i].access,
                 log[i].value,
                 base,
                 range_text(
                     least, most
                 ),
                 from
                 ));
        checked++;
      end
      base = log[i].value;
      from = log[i].access;
    end
    log.delete();
  endtask

  // One read set up in x + offset, or one clear accessed in x + offset, between two plain reads,
  // for an event of clock x that counts count. A read shows the event from setup clock x + 1, and
  // a clear keeps it up to access clock x.
  task automatic probe(int unsigned x, int offset, bit clear, longint count, string what);
    longint step;
    longint expected = (clear ? offset <= 0 : offset >= 1) ? count : 0;
    read_at(x - 6);
    if (clear) clear_at(x + offset);
    else read_at(x + offset + 1);
    read_at(x + 30);
    step = clear ? longint'(log[2].value) : longint'(log[1].value) - longint'(log[0].value);
    tb_check(step == expected, $sformatf(
             "counter_read_edge: %s, %s %s in x %s %0d shows %0d of the %0d counts of clock x = %0d, expected %0d",
             what,
             index.name(),
             pick_text(
                 clear, "cleared", "read set up"
             ),
             pick_text(
                 offset < 0, "-", "+"
             ),
             (offset < 0) ? -offset : offset,
             step,
             count,
             x,
             expected
             ));
    check_log($sformatf("%s, %s in x %0d", what, pick_text(clear, "clear", "read"), offset));
  endtask

endclass

task automatic test_counter_read_edge(tic_env env);
  tic_counter_edge_steps steps = new(env);
  chan_param_t value;
  logic [31:0] count;
  int unsigned c;
  longint least, most;

  tb_watchdog_cycles = 120000;
  env.drv.kind = tic_adc_driver::SRC_MID;
  env.sb.log_sample_counts = 1'b1;
  env.start();
  env.set_ctrl(1'b0, MODE_16WAY);
  env.set_stages(STAGE_OVERRIDE, STAGE_OVERRIDE, STAGE_OVERRIDE);
  for (int m = 0; m < NUM_CHANNELS; m++) begin
    value = env.random_param(env.requested().bounds);
    value.skew = '0;
    env.set_ovr(m, value);
  end
  env.write_reg(ADDR_QUAL_IMPULSE, 32'(EDGE_THRESH_SINGLE));
  env.release_core("core release, calibration off");
  env.wait_swaps_seen(1000);
  env.vif.wait_cycles(100);

  // ONE IMPULSE PAIR PER PROBE
  // A read set up in c + 12 shows neither impulse, in c + 13 the first and in c + 14 both. A
  // clear in c + 12 keeps both, in c + 13 the second and in c + 14 neither.
  for (int offset = 10; offset <= 15; offset++)
    for (int kind = 0; kind < 2; kind++) begin
      c = env.vif.cycle + 20;
      env.drv.force_clip_code(c, 16'h1 << $urandom_range(0, 15));
      steps.read_at(c);
      if (kind == 0) steps.read_at(c + offset + 1);
      else begin
        steps.clear_at(c + offset);
        steps.read_at(0);
      end
      steps.read_at(c + 30);
      steps.check_log($sformatf(
                      "%s in c + %0d", pick_text(kind == 0, "read set up", "clear"), offset));
      env.sb.event_bounds(tic_scoreboard::EV_IMPULSE, c, c + 30, least, most);
      tb_check(least == 2 && most == 2, $sformatf(
               "counter_read_edge: the model has %s impulses for the code of clock %0d, stimulus is wrong",
               range_text(
                   least, most
               ),
               c
               ));
    end

  // SPEC VALUES OF THE SINGLE PROBES
  // the same clocks once more against the numbers of the rule itself
  for (int offset = 11; offset <= 14; offset++) begin
    int expected_read = (offset <= 12) ? 0 : (offset == 13) ? 1 : 2;
    int expected_clear = (offset <= 12) ? 2 : (offset == 13) ? 1 : 0;
    c = env.vif.cycle + 20;
    env.drv.force_clip_code(c, 16'h1 << $urandom_range(0, 15));
    steps.clear_at(c);
    steps.read_at(c + offset + 1);
    tb_check(steps.log[$].value == 32'(expected_read), $sformatf(
             "counter_read_edge: CNT_IMPULSE set up in c + %0d is %0d, expected %0d",
             offset,
             steps.log[$].value,
             expected_read
             ));
    steps.clear_at(c + offset + 3);
    steps.check_log($sformatf("rule of the read in c + %0d", offset));
    c = env.vif.cycle + 20;
    env.drv.force_clip_code(c, 16'h1 << $urandom_range(0, 15));
    steps.clear_at(c + offset);
    steps.read_at(c + 30);
    tb_check(steps.log[$].value == 32'(expected_clear), $sformatf(
             "counter_read_edge: CNT_IMPULSE after a clear in c + %0d is %0d, expected %0d",
             offset,
             steps.log[$].value,
             expected_clear
             ));
    steps.check_log($sformatf("rule of the clear in c + %0d", offset));
  end

  // CNT_CLIP AND CNT_SAT
  // Full-scale codes on every lane of the beat of clock c clip there. With a gain of two and the
  // largest skew on every channel, the skew filter overshoots full scale at one edge of that
  // beat, so its output in c + 53 has saturated samples and its neighbours have none.
  begin
    env.write_reg(ADDR_GAIN_MAX, 32'(131071));
    for (int m = 0; m < NUM_CHANNELS; m++) begin
      value.gain = gain_t'(131071);
      value.offset = '0;
      value.skew = env.requested().bounds.skew_max;
      env.set_ovr(m, value);
    end
    env.commit("gain of two and the largest skew");
    env.wait_swaps_seen(1000);
    for (int counter = 0; counter < 2; counter++)
    for (int offset = -1; offset <= 1; offset++)
    for (int clear = 0; clear < 2; clear++) begin
      steps.index = (counter == 0) ? CNT_CLIP : CNT_SAT;
      steps.kind = (counter == 0) ? tic_scoreboard::EV_CLIP : tic_scoreboard::EV_SAT;
      c = env.vif.cycle + 20;
      env.drv.force_clip_code(c, 16'hFFFF);
      // the model logs the beat when it leaves the output
      env.vif.wait_cycles(LATENCY + 80);
      begin
        int unsigned x = c + ((counter == 0) ? 3 : LATENCY);
        longint near_least, near_most;
        env.sb.event_bounds(steps.kind, x + 1, x + 2, least, most);
        env.sb.event_bounds(steps.kind, x - 10, x + 40, near_least, near_most);
        tb_check(least == most && least > 0 && near_least == least && near_most == least,
                 $sformatf(
                 "counter_read_edge: the model has %s %s counts in clock %0d of the code of clock %0d and %s around it, stimulus is wrong",
                 range_text(
                     least, most
                 ),
                 steps.index.name(),
                 x,
                 c,
                 range_text(
                     near_least, near_most
                 )
                 ));
      end
      c = env.vif.cycle + 30;
      env.drv.force_clip_code(c, 16'hFFFF);
      steps.probe(c + ((counter == 0) ? 3 : LATENCY), offset, clear == 1, least, $sformatf(
                  "full scale forced in clock %0d", c));
    end
    env.restore_bounds();
    for (int m = 0; m < NUM_CHANNELS; m++) begin
      value = env.random_param(env.requested().bounds);
      value.skew = '0;
      env.set_ovr(m, value);
    end
    env.commit("overrides in the default bounds");
    env.wait_swaps_seen(1000);
  end

  // CNT_SWAP
  // The first commit measures the delay from the write to the swap, and every later probe is
  // placed by it and judged by its own swap clock.
  begin
    int unsigned write_cycle;
    int delay = -1;
    bit met[2][3];
    int tries = 0;
    steps.index = CNT_SWAP;
    steps.kind  = tic_scoreboard::EV_SWAP;
    while (tries < 40 && !(met[0][0] && met[0][1] && met[0][2] && met[1][0] && met[1][1] &&
                           met[1][2])) begin
      int offset = tries % 3 - 1;
      int clear = (tries / 3) % 2;
      int unsigned t;
      tries++;
      randomize_ovr(env, 4);
      env.wait_quiet(16);
      env.commit_write(write_cycle);
      env.commit_expect($sformatf("swap probe %0d", tries), write_cycle);
      if (delay >= 0 && env.vif.cycle + 8 <= write_cycle + delay) begin
        int unsigned planned = write_cycle + delay;
        steps.read_at(planned - 6);
        if (clear) steps.clear_at(planned + offset);
        else steps.read_at(planned + offset + 1);
        steps.read_at(planned + 30);
      end
      env.wait_swaps_seen(1000);
      tb_check(env.sb.swap_first != 0 && env.sb.swap_first == env.sb.swap_last, $sformatf(
               "counter_read_edge: swap of probe %0d not placed on the output, clocks %0d to %0d",
               tries,
               env.sb.swap_first,
               env.sb.swap_last
               ));
      t = env.sb.swap_first;
      if (delay < 0) begin
        delay = int'(t - write_cycle);
        $display("counter_read_edge: commit written in clock %0d swaps in clock %0d", write_cycle,
                 t);
        continue;
      end
      if (steps.log.size() == 3) begin
        int unsigned at = steps.log[1].access - (steps.log[1].clear ? 0 : 1);
        int seen_offset = int'(at) - int'(t);
        longint step = clear ? longint'(steps.log[2].value) :
            longint'(steps.log[1].value) - longint'(steps.log[0].value);
        longint expected = (clear ? seen_offset <= 0 : seen_offset >= 1) ? 1 : 0;
        if (seen_offset >= -1 && seen_offset <= 1) met[clear][seen_offset+1] = 1'b1;
        tb_check(step == expected, $sformatf(
                 "counter_read_edge: CNT_SWAP %s in clock %0d, swap clock %0d, shows %0d, expected %0d",
                 pick_text(
                     clear == 1, "cleared", "read set up"
                 ),
                 at,
                 t,
                 step,
                 expected
                 ));
        steps.check_log($sformatf("swap of probe %0d in clock %0d", tries, t));
      end
    end
    tb_check(met[0][0] && met[0][1] && met[0][2] && met[1][0] && met[1][1] && met[1][2],
             $sformatf("counter_read_edge: CNT_SWAP probes did not meet every offset in %0d commits",
                       tries));
  end

  // CNT_BATCH
  // Calibration runs on the override stages at the smallest depth. The last accumulated beat of
  // the batch in progress is known once the model has taken its guard start.
  env.write_reg(ADDR_BATCH, 32'(DEPTH_LOG2_MIN));
  env.set_ctrl(1'b1, MODE_16WAY);
  env.commit("calibration on");
  env.wait_swaps_seen(1000);
  steps.index = CNT_BATCH;
  steps.kind  = tic_scoreboard::EV_BATCH;
  for (int offset = -1; offset <= 1; offset++)
  for (int clear = 0; clear < 2; clear++) begin
    int unsigned start = env.vif.cycle;
    while (!(env.sb.sched_on && env.sb.last_at > env.vif.cycle + 40)) begin
      env.vif.wait_cycles(1);
      if (env.vif.cycle - start > 20000) break;
    end
    tb_check(env.sb.sched_on && env.sb.last_at > env.vif.cycle + 40,
             "counter_read_edge: no batch end ahead in the model");
    steps.probe(env.sb.last_at + 3, offset, clear == 1, 1, $sformatf(
                "batch ending in input clock %0d", env.sb.last_at));
  end
  env.set_ctrl(1'b0, MODE_16WAY);
  env.commit("calibration off");
  env.wait_swaps_seen(20000);
  steps.index = CNT_IMPULSE;
  steps.kind  = tic_scoreboard::EV_IMPULSE;

  // A TONE WITH IMPULSES IN MOST BEATS
  use_tone(env, 0.5, 1237, 16384);
  env.write_reg(ADDR_QUAL_IMPULSE, 32'(EDGE_THRESH_TONE));
  env.vif.wait_cycles(100);
  steps.read_at(0);
  for (int k = 0; k < 300; k++) begin
    int pick = $urandom_range(0, 9);
    if (pick < 6) steps.read_at(0);
    else if (pick < 9) steps.clear_at(0, 4'($urandom_range(1, 15)));
    else env.vif.wait_cycles($urandom_range(1, 3));
  end
  steps.read_at(0);
  steps.check_log("tone, back to back");
  env.read_counter(CNT_IMPULSE, count);
  tb_check(count > 0, "counter_read_edge: no impulse from the tone, stimulus is wrong");

  // 8-WAY, READS IN EVERY CLOCK AROUND THE COUNT
  // The beat of a pair is tested in its second clock, and the predecessor of lane j + 8 is lane
  // j of the same beat. Codes are forced on the second and on the first clock of a pair in turn,
  // and on an odd channel, which 8-way mode ignores. Reads back to back are set up every other clock, so two probes of each
  // kind cover every clock from c + 10 to c + 17.
  env.drv.kind = tic_adc_driver::SRC_MID;
  env.write_reg(ADDR_QUAL_IMPULSE, 32'(EDGE_THRESH_SINGLE));
  env.set_ctrl(1'b0, MODE_8WAY);
  env.commit("to 8-way mode");
  env.wait_swaps_seen(1000);
  env.drv.scramble_odd = 1'b1;
  env.vif.wait_cycles(LATENCY + 40);
  for (int k = 0; k < 8; k++) begin
    int channel = 2 * $urandom_range(0, 7) + ((k >= 6) ? 1 : 0);
    // the output beat of a pair leaves LATENCY clocks after the pair's second clock
    int unsigned second = env.mon.tvalid_at[env.vif.cycle-2] ? env.vif.cycle - 2 - LATENCY :
        env.vif.cycle - 3 - LATENCY;
    c = env.vif.cycle + 20;
    if ((c - second) % 2 != k % 2) c++;
    env.drv.force_clip_code(c, 16'h1 << channel);
    steps.read_at(c);
    steps.read_at(c + 11 + (k / 2) % 2);
    for (int n = 0; n < 3; n++) steps.read_at(0);
    steps.read_at(c + 30);
    steps.check_log($sformatf("8-way, channel %0d forced in clock %0d", channel, c));
    env.sb.event_bounds(tic_scoreboard::EV_IMPULSE, c, c + 40, least, most);
    tb_check((channel % 2 == 1) == (most == 0), $sformatf(
             "counter_read_edge: the model has %s impulses for channel %0d forced in clock %0d, stimulus is wrong",
             range_text(
                 least, most
             ),
             channel,
             c
             ));
    env.vif.wait_cycles(20);
  end
  $display("counter_read_edge: %0d reads checked against the model", steps.checked);
  env.vif.wait_cycles(100);
endtask
