// one automatic update of the scoreboard's model
typedef tic_scoreboard::update_record_t cal_record_t;

// Waits and checks of the calibration corner tests, with every expected value taken from the
// scoreboard's model. The steps are class methods because Verilator inlines package tasks with
// delays at every call, which made the test build several times longer. The scoreboard itself
// fails a batch whose statistics do not close on its last clock.
class tic_cal_steps;

  tic_env env;

  function new(tic_env env);
    this.env = env;
  endfunction

  // SETUP
  // Core in reset, registers at their defaults except the batch depth, converter with random
  // channel errors and a tone.
  task automatic setup(int depth_log2, real amplitude, real gain_max, real offset_max,
                       real skew_max);
    tic_src_tone tone = new(amplitude, tic_src_tone::coherent_freq(1237, 16384), 0.3);
    env.drv.kind = tic_adc_driver::SRC_MODEL;
    env.drv.set_source(tone);
    env.drv.conv.randomize_errors(gain_max, offset_max, skew_max);
    env.start();
    env.write_reg(ADDR_BATCH, depth_log2);
  endtask

  // WAITING
  // offset of the model's clock in its batch in progress
  function int unsigned offset();
    if (!env.sb.sched_on || env.sb.model_cycle < env.sb.guard_at) return 32'hFFFF_FFFF;
    return env.sb.model_cycle - env.sb.guard_at;
  endfunction

  // the last update the model has applied
  function cal_record_t last();
    return env.sb.update_log[$];
  endfunction

  // Waits until the model has applied n more updates and its batch in progress is at offset at.
  // The model runs at the output, so the pins are a latency further on in the same batch.
  task automatic wait_updates(int n, int unsigned at = GUARD_CLOCKS + 200);
    int target = env.sb.update_log.size() + n;
    while (env.sb.update_log.size() < target || offset() < at) env.vif.wait_cycles(1);
  endtask

  task automatic wait_offset(int unsigned at);
    while (offset() != at) env.vif.wait_cycles(1);
  endtask

  // waits at the pins for the next guard start and returns its input cycle
  task automatic wait_guard(output int unsigned guard);
    guard = env.sb.next_guard(env.vif.cycle);
    while (guard == 0) begin
      env.vif.wait_cycles(1);
      guard = env.sb.next_guard(env.vif.cycle);
    end
    env.vif.wait_cycles(guard - env.vif.cycle);
  endtask

  task automatic wait_model(int unsigned cycle);
    while (env.sb.model_cycle < cycle) env.vif.wait_cycles(1);
  endtask

  // the model has processed every input clock up to a register read and the event windows after it
  task automatic catch_up(int unsigned cycle);
    wait_model(cycle + 40);
  endtask

  // REGISTER READS
  task automatic read_live(output store_t live);
    for (int m = 0; m < NUM_CHANNELS; m++) begin
      logic [31:0] value;
      env.apb.read(12'(ADDR_LIVE_GAIN + 4 * m), value);
      live[m].gain = gain_t'(value);
      env.apb.read(12'(ADDR_LIVE_OFFSET + 4 * m), value);
      live[m].offset = offset_t'(value);
      env.apb.read(12'(ADDR_LIVE_SKEW + 4 * m), value);
      live[m].skew = skew_t'(value);
    end
  endtask

  // CHECKS AGAINST THE MODEL
  function void compare_store(store_t live, string what);
    store_t expected = env.sb.model_store();
    foreach (live[m])
    tb_check(
        live[m] == expected[m], $sformatf(
        "%s: channel %0d store %s, model %s", what, m, param_text(live[m]), param_text(expected[m])
        ));
  endfunction

  task automatic check_store(string what);
    store_t live;
    read_live(live);
    compare_store(live, what);
  endtask

  task automatic check_state(string what);
    logic [31:0] status;
    int unsigned read_cycle;
    cal_state_e expected;
    env.apb.read(ADDR_STATUS, status);
    read_cycle = env.apb.last_end_cycle;
    catch_up(read_cycle);
    tb_check(env.sb.state_possible(read_cycle, cal_state_e'(status[1:0]), expected), $sformatf(
             "%s: STATUS state %0d, expected %0d", what, status[1:0], expected));
  endtask

  function tic_scoreboard::event_e counter_event(counter_e index);
    case (index)
      CNT_BATCH: return tic_scoreboard::EV_BATCH;
      CNT_REJECT: return tic_scoreboard::EV_REJECT;
      CNT_SLIP: return tic_scoreboard::EV_SLIP;
      CNT_SWAP: return tic_scoreboard::EV_SWAP;
      CNT_CLAMP: return tic_scoreboard::EV_CLAMP;
      CNT_ROLLBACK: return tic_scoreboard::EV_ROLLBACK;
      CNT_IMPULSE: return tic_scoreboard::EV_IMPULSE;
      CNT_ABORT_CLIP, CNT_ABORT_IMPULSE, CNT_ABORT_INTERF, CNT_ABORT_INVALID, CNT_ABORT_SLIP,
          CNT_ABORT_TONE, CNT_ABORT_POWER:
      return tic_scoreboard::event_e'(int'(tic_scoreboard::EV_ABORT_CLIP) + int'(index) -
                                      int'(CNT_ABORT_CLIP));
      default: $fatal(1, "counter %s has no model event", index.name());
    endcase
    return tic_scoreboard::EV_COUNT;
  endfunction

  function void compare_counter(counter_e index, logic [31:0] value, int unsigned read_cycle,
                                string what);
    longint least, most;
    env.sb.event_total(counter_event(index), read_cycle, least, most);
    tb_check(longint'(value) >= least && longint'(value) <= most, $sformatf(
             "%s: counter %s = %0d, expected %s", what, index.name(), value, range_text(least, most)
             ));
  endfunction

  task automatic check_counter(counter_e index, string what);
    logic [31:0] value;
    int unsigned read_cycle;
    env.read_counter(index, value);
    read_cycle = env.apb.last_end_cycle;
    catch_up(read_cycle);
    compare_counter(index, value, read_cycle, what);
  endtask

  // a sticky bit may be set once an event may have happened and must be set once one certainly has
  function void compare_irq(logic [31:0] irq, int unsigned read_cycle, irq_bit_e bit_index,
                            tic_scoreboard::event_e kind, string what);
    longint least, most;
    env.sb.event_total(kind, read_cycle, least, most);
    tb_check((!irq[bit_index] || most > 0) && (irq[bit_index] || least == 0), $sformatf(
             "%s: IRQ_STATUS.%s %0d, expected %s",
             what,
             bit_index.name(),
             irq[bit_index],
             range_text(
                 longint'(least > 0), longint'(most > 0)
             )
             ));
  endfunction

  // STATUS, counters and sticky interrupts against the model, in the middle of a batch
  task automatic check_final(string what);
    logic [31:0] status;
    logic [31:0] irq;
    logic [31:0] counts[NUM_COUNTERS];
    int unsigned cycles[NUM_COUNTERS];
    int unsigned status_cycle;
    int unsigned irq_cycle;
    cal_state_e expected;

    env.apb.read(ADDR_STATUS, status);
    status_cycle = env.apb.last_end_cycle;
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      env.read_counter(counter_e'(i), counts[i]);
      cycles[i] = env.apb.last_end_cycle;
    end
    env.apb.read(ADDR_IRQ_STATUS, irq);
    irq_cycle = env.apb.last_end_cycle;
    catch_up(irq_cycle);

    // STATUS
    tb_check(env.sb.state_possible(status_cycle, cal_state_e'(status[1:0]), expected), $sformatf(
             "%s: STATUS state %0d, expected %0d", what, status[1:0], expected));
    tb_check(!status[3], $sformatf("%s: COMMIT_PENDING set", what));
    tb_check(int'(status[15:8]) == env.sb.swaps_expected % 256, $sformatf(
             "%s: STATUS epoch %0d, expected %0d swaps", what, status[15:8], env.sb.swaps_expected
             ));

    // COUNTERS
    compare_counter(CNT_BATCH, counts[CNT_BATCH], cycles[CNT_BATCH], what);
    compare_counter(CNT_REJECT, counts[CNT_REJECT], cycles[CNT_REJECT], what);
    compare_counter(CNT_SLIP, counts[CNT_SLIP], cycles[CNT_SLIP], what);
    compare_counter(CNT_SWAP, counts[CNT_SWAP], cycles[CNT_SWAP], what);
    compare_counter(CNT_CLAMP, counts[CNT_CLAMP], cycles[CNT_CLAMP], what);
    for (int i = CNT_ABORT_CLIP; i <= CNT_ABORT_POWER; i++)
      compare_counter(counter_e'(i), counts[i], cycles[i], what);
    compare_counter(CNT_IMPULSE, counts[CNT_IMPULSE], cycles[CNT_IMPULSE], what);
    compare_counter(CNT_ROLLBACK, counts[CNT_ROLLBACK], cycles[CNT_ROLLBACK], what);

    // INTERRUPTS
    compare_irq(irq, irq_cycle, IRQ_CONVERGED, tic_scoreboard::EV_CONVERGED, what);
    compare_irq(irq, irq_cycle, IRQ_HOLD, tic_scoreboard::EV_HOLD, what);
    compare_irq(irq, irq_cycle, IRQ_SLIP, tic_scoreboard::EV_SLIP, what);
    compare_irq(irq, irq_cycle, IRQ_CLAMP, tic_scoreboard::EV_CLAMP, what);
    compare_irq(irq, irq_cycle, IRQ_DIV_OVF, tic_scoreboard::EV_DIV_OVF, what);
    compare_irq(irq, irq_cycle, IRQ_ABORT, tic_scoreboard::EV_ABORT, what);
    compare_irq(irq, irq_cycle, IRQ_ROLLBACK, tic_scoreboard::EV_ROLLBACK, what);
  endtask

endclass

function automatic string param_text(chan_param_t value);
  return $sformatf("gain %0d offset %0d skew %0d", int'(value.gain), int'(value.offset),
                   int'(value.skew));
endfunction

function automatic string range_text(longint least, longint most);
  if (least == most) return $sformatf("%0d", least);
  return $sformatf("%0d to %0d", least, most);
endfunction

// the update changed a parameter (0 gain, 1 offset, 2 skew), so a store check was not trivial
function automatic bit cal_moved(cal_record_t record, int param);
  for (int m = 0; m < NUM_CHANNELS; m++) begin
    if (param == 0 && record.store_after[m].gain != record.store_before[m].gain) return 1;
    if (param == 1 && record.store_after[m].offset != record.store_before[m].offset) return 1;
    if (param == 2 && record.store_after[m].skew != record.store_before[m].skew) return 1;
  end
  return 0;
endfunction
