// COUNTER READS AND CLEARS IN THE CLOCK OF A COUNT
// The impulses of the beat of input clock c count in CNT_IMPULSE as events of clock c + 12. A
// read returns the value of its setup clock, and a clear keeps the events of its access clock.
// First one full-scale code on mid-scale input gives an impulse in beats c and c + 1, and reads
// and clears are placed from c + 10 to c + 15. Then a tone gives impulses in most beats while
// reads and clears run back to back. Every read is compared with the scoreboard's impulse events
// between its reference and its access clock, which the model places exactly.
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

  function new(tic_env env);
    this.env = env;
  endfunction

  task automatic read_at(int unsigned complete);
    counter_access_t a;
    while (env.vif.cycle + 2 < complete) env.vif.wait_cycles(1);
    env.read_counter(CNT_IMPULSE, a.value);
    a.clear  = 1'b0;
    a.access = env.apb.last_end_cycle;
    tb_check(complete == 0 || a.access == complete, $sformatf(
             "counter_read_edge: read completed in clock %0d, expected %0d", a.access, complete));
    log.push_back(a);
  endtask

  task automatic clear_at(int unsigned complete, logic [3:0] strb = 4'hF);
    counter_access_t a;
    while (env.vif.cycle + 2 < complete) env.vif.wait_cycles(1);
    env.apb.write(12'(ADDR_CNT_BASE + 4 * int'(CNT_IMPULSE)), $urandom(), strb);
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
        env.sb.event_bounds(tic_scoreboard::EV_IMPULSE, from, log[i].access, least, most);
        tb_check(least == most && longint'(log[i].value) == longint'(base) + least, $sformatf(
                 "counter_read_edge: %s, CNT_IMPULSE read in clock %0d is %0d, the model has %0d + %s since clock %0d",
                 what,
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

endclass

task automatic test_counter_read_edge(tic_env env);
  tic_counter_edge_steps steps = new(env);
  chan_param_t value;
  logic [31:0] count;
  int unsigned c;
  longint least, most;

  tb_watchdog_cycles = 40000;
  env.drv.kind = tic_adc_driver::SRC_MID;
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
