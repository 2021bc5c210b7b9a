// A segment is a run of valid output beats between two gaps (core reset or mode drain). Every
// gap is long enough to empty the cascade, so each segment starts from a fresh model. Output
// beats are matched to input clocks by the fixed latency, and their bank comes from the epoch
// in TUSER and the banks that the testbench committed.
class tic_scoreboard;

  typedef struct {
    bank_t bank;
    int coef_ok;  // 1, 0, or -1 when the rule gives no answer
    int unsigned write_cycle;
    bit cal_en;
    bit mode_change;
    string what;
  } commit_t;

  typedef struct {
    int unsigned cycle;  // output cycle
    logic [255:0] tdata;
    logic [23:0] tuser;
    int coef_ok;
  } seen_t;

  // INPUT HISTORY
  ref_clock_t inputs[int unsigned];

  // EPOCHS AND BANKS
  bank_t bank_of_epoch[int];
  int coef_ok_of_epoch[int];
  int last_epoch;
  int unsigned epoch_first_cycle[int];  // output cycle of the first beat of each epoch
  commit_t pending[$];
  bit epoch0_after_reset;
  int reset_fitness = -1;  // of the neutral banks after a core reset
  commit_t after_reset[$];
  int unsigned swaps_seen;

  // BATCH SCHEDULE
  bit cal_schedule;
  int unsigned batch_origin;  // input cycle of the first beat of the first batch
  int unsigned batch_period;
  int unsigned cal_period;  // when set, the schedule restarts with the first beat after a core reset
  bit schedule_restart;

  // SEGMENT
  bit seg_open;
  mode_e seg_mode;
  mode_e next_mode;
  tic_ref_path path;
  tic_ref_qual qual;
  longint seg_slots;
  longint next_check;
  int unsigned last_valid_cycle;
  seen_t seen[longint];
  int unsigned segments;

  // GAPS
  int unsigned gap_until;  // bubbles allowed up to this output cycle
  bit reset_pending;
  int unsigned reset_cycle;
  int unsigned last_gap_length;  // clocks with tvalid low before the open segment

  // SELF-CHECK
  bit corrupt_next_bank;  // perturbs the expected bank of the next swap

  // STATS
  longint beats_checked;
  longint beats_qualified;
  longint sat_expected;
  int unsigned mismatches;
  int unsigned last_cycle;

  function new();
    path = new();
    qual = new();
    core_reset_state();
    next_mode = MODE_16WAY;
    gap_until = 0;
  endfunction

  function void core_reset_state();
    bank_of_epoch.delete();
    coef_ok_of_epoch.delete();
    bank_of_epoch[0] = ref_neutral_bank();
    coef_ok_of_epoch[0] = -1;
    last_epoch = 0;
    epoch0_after_reset = 1'b1;
    pending.delete();
  endfunction

  // TEST CONTROLS
  function void allow_gap(int unsigned until_cycle);
    if (until_cycle > gap_until) gap_until = until_cycle;
  endfunction

  // rst_ni falls in this cycle
  function void core_reset(int unsigned cycle);
    reset_pending = 1'b1;
    reset_cycle   = cycle;
    allow_gap(cycle + 2000);
  endfunction

  function void expect_commit(bank_t bank, int coef_ok, int unsigned write_cycle, bit cal_en,
                              string what, bit mode_change = 1'b0);
    commit_t c;
    c.mode_change = mode_change;
    c.bank = bank;
    c.coef_ok = coef_ok;
    c.write_cycle = write_cycle;
    c.cal_en = cal_en;
    c.what = what;
    if (reset_pending) after_reset.push_back(c);
    else pending.push_back(c);
  endfunction

  // commits expected after a core reset wait until the old segment has been closed
  protected function void finish_reset();
    reset_pending = 1'b0;
    schedule_restart = 1'b1;
    core_reset_state();
    pending = after_reset;
    after_reset.delete();
  endfunction

  function void set_batch_schedule(int unsigned origin, int unsigned period);
    cal_schedule = 1'b1;
    batch_origin = origin;
    batch_period = period;
  endfunction

  // input cycle of the next guard start after a cycle
  function int unsigned next_guard(int unsigned cycle);
    return batch_origin + ((cycle - batch_origin) / batch_period + 1) * batch_period;
  endfunction

  // PER CYCLE
  function void sample (int unsigned cycle, ref_clock_t clock_in, bit tvalid, logic [255:0] tdata,
                        logic [23:0] tuser);
    last_cycle = cycle;
    inputs[cycle] = clock_in;
    if (cycle >= 4096 && inputs.exists(cycle - 4096)) inputs.delete(cycle - 4096);

    if (tvalid) begin
      take_beat(cycle, tdata, tuser);
    end else if (seg_open) begin
      bit expected_slot = (seg_mode == MODE_16WAY) || (cycle - last_valid_cycle >= 2);
      if (expected_slot) close_segment(cycle);
    end
  endfunction

  protected function void take_beat(int unsigned cycle, logic [255:0] tdata, logic [23:0] tuser);
    ref_beat_in_t beat;
    int epoch = int'(tuser[23:16]);
    bank_t bank;
    seen_t record;
    int coef_ok;

    if (!seg_open) open_segment(cycle);
    else if (seg_mode == MODE_8WAY && cycle - last_valid_cycle != 2)
      tb_fail($sformatf(
              "sb: 8-way beat in cycle %0d, %0d clocks after the previous one",
              cycle,
              cycle - last_valid_cycle
              ));
    last_valid_cycle = cycle;

    if (!has_inputs(cycle - LATENCY)) begin
      tb_fail($sformatf("sb: output beat in cycle %0d has no input", cycle));
      return;
    end

    if (epoch != last_epoch) take_epoch(cycle, epoch);
    if (!bank_of_epoch.exists(epoch)) begin
      tb_fail($sformatf("sb: beat in cycle %0d carries unknown epoch %0d", cycle, epoch));
      bank_of_epoch[epoch] = ref_neutral_bank();
      coef_ok_of_epoch[epoch] = -1;
    end
    bank = bank_of_epoch[epoch];
    coef_ok = beat_fitness(epoch, cycle - LATENCY);
    // the pending flag may clear one beat after the new bank starts
    if (epoch_first_cycle.exists(epoch) && epoch_first_cycle[epoch] == cycle && coef_ok == 1)
      coef_ok = -1;

    beat = input_beat(cycle - LATENCY);

    record.cycle = cycle;
    record.tdata = tdata;
    record.tuser = tuser;
    record.coef_ok = coef_ok;
    seen[seg_slots] = record;
    push_slot(1'b1, beat, bank, coef_ok);
    check_ready();
  endfunction

  // beat whose last input clock is at, with the 8-way pairing
  protected function bit has_inputs(int unsigned at);
    return inputs.exists(at) && (seg_mode == MODE_16WAY || inputs.exists(at - 1));
  endfunction

  protected function ref_beat_in_t input_beat(int unsigned at);
    if (seg_mode == MODE_16WAY) return ref_ingest_16(inputs[at]);
    return ref_ingest_8(inputs[at-1], inputs[at]);
  endfunction

  // Host coefficients are unfit while a commit is pending, which starts in the clock after its
  // write. Beats stamped within a few clocks of that point may go either way.
  protected function int beat_fitness(int epoch, int unsigned input_cycle);
    int fit = coef_ok_of_epoch[epoch];
    if (epoch == 0 && epoch0_after_reset) fit = reset_fitness;
    if (fit != 1 || pending.size() == 0) return fit;
    if (input_cycle + 4 < pending[0].write_cycle) return fit;
    if (input_cycle <= pending[0].write_cycle + 1) return -1;
    return 0;
  endfunction

  protected function void push_slot(bit valid, ref_beat_in_t beat, bank_t bank, int coef_ok);
    path.push_beat(valid, beat.x, bank);
    // an unknown fitness is pushed as fit, then only the flag window is checked
    qual.push_slot(valid, beat.clip, beat.invalid, beat.interf, coef_ok != 0);
    seg_slots++;
  endfunction

  protected function void take_epoch(int unsigned cycle, int epoch);
    commit_t c;
    int unsigned stamp_cycle = cycle - LATENCY;  // input cycle of the first beat
    if (epoch != ((last_epoch + 1) % 256)) begin
      tb_fail($sformatf("sb: epoch %0d follows %0d in cycle %0d", epoch, last_epoch, cycle));
      last_epoch = epoch;
      return;
    end
    if (pending.size() == 0) begin
      tb_fail($sformatf("sb: epoch %0d in cycle %0d without a commit", epoch, cycle));
      last_epoch = epoch;
      return;
    end
    c = pending.pop_front();
    swaps_seen++;
    epoch0_after_reset = 1'b0;
    if (corrupt_next_bank) begin
      c.bank[5].gain += 4096;
      corrupt_next_bank = 1'b0;
    end
    bank_of_epoch[epoch] = c.bank;
    coef_ok_of_epoch[epoch] = c.coef_ok;
    epoch_first_cycle[epoch] = cycle;
    $display("[%0d] sb: epoch %0d from output cycle %0d (%s written in cycle %0d)", cycle, epoch,
             cycle, c.what, c.write_cycle);
    last_epoch = epoch;

    // swap bound, measured on the input clock of the first beat of the new bank
    if (stamp_cycle + 2 < c.write_cycle)
      tb_fail($sformatf(
              "sb: %s swap reached input cycle %0d before its write in cycle %0d",
              c.what,
              stamp_cycle,
              c.write_cycle
              ));
    // a mode change adds the drain between the swap and the first beat of the new bank
    if (!c.cal_en && stamp_cycle > c.write_cycle + COMMIT_IDLE_CLOCKS +
                                   (c.mode_change ? MODE_DRAIN_CLOCKS + 2 : 0))
      tb_fail($sformatf(
              "sb: %s written in cycle %0d swapped at input cycle %0d, later than %0d",
              c.what,
              c.write_cycle,
              stamp_cycle,
              COMMIT_IDLE_CLOCKS
              ));
    if (c.cal_en && cal_schedule) begin
      int unsigned offset = (stamp_cycle - batch_origin) % batch_period;
      if (stamp_cycle < batch_origin || offset >= GUARD_CLOCKS)
        tb_fail($sformatf(
                "sb: %s swap at input cycle %0d is %0d clocks into its batch",
                c.what,
                stamp_cycle,
                offset
                ));
      else if (stamp_cycle - offset <= c.write_cycle)
        tb_fail($sformatf(
                "sb: %s swap at input cycle %0d uses the guard that began before its write in cycle %0d",
                c.what,
                stamp_cycle,
                c.write_cycle
                ));
    end
  endfunction

  // SEGMENTS
  protected function void open_segment(int unsigned cycle);
    if (segments > 0) last_gap_length = cycle - last_valid_cycle - 1;
    if (reset_pending) finish_reset();
    if (schedule_restart && cal_period > 0) set_batch_schedule(cycle - LATENCY, cal_period);
    schedule_restart = 1'b0;
    seg_open = 1'b1;
    seg_mode = next_mode;
    seg_slots = 0;
    next_check = 0;
    seen.delete();
    path.reset();
    qual.reset();
    segments++;
  endfunction

  protected function void close_segment(int unsigned cycle);
    if (cycle > gap_until) tb_fail($sformatf("sb: unexpected bubble in output cycle %0d", cycle));

    // Beats lost in a core reset were valid inside the pipeline when the last beats left, so
    // they are pushed as valid with the last bank before the bubbles.
    if (reset_pending && cycle + 8 >= reset_cycle) begin
      int step = (seg_mode == MODE_8WAY) ? 2 : 1;
      int lost = 0;
      for (
          int unsigned at = last_valid_cycle - LATENCY + step;
          at <= reset_cycle + 2 && lost <= tic_ref_stream::lag_slots() + QUAL_REACH_BEATS;
          at += step
      ) begin
        if (!has_inputs(at)) break;
        push_slot(1'b1, input_beat(at), bank_of_epoch[last_epoch], coef_ok_of_epoch[last_epoch]);
        lost++;
      end
      finish_reset();
    end

    path.flush();
    qual.flush();
    check_ready();
    seg_open = 1'b0;
  endfunction

  // COMPARISON
  protected function void check_ready();
    while (next_check < seg_slots) begin
      logic [255:0] expected;
      int sat_count;
      bit q;
      if (!seen.exists(next_check)) begin  // lost in a reset
        if (!path.get_tdata(next_check, expected, sat_count)) break;
        next_check++;
        continue;
      end
      if (!path.get_tdata(next_check, expected, sat_count)) break;
      if (!qual.get_qual(next_check, q)) break;
      compare(seen[next_check], expected, sat_count, q);
      seen.delete(next_check);
      next_check++;
    end
  endfunction

  protected function void compare(seen_t record, logic [255:0] expected, int sat_count, bit q);
    logic [15:0] qbits = record.tuser[15:0];
    beats_checked++;
    sat_expected += sat_count;
    if (record.tdata !== expected) begin
      mismatches++;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        sample_t seen_sample = record.tdata[lane*16+:16];
        sample_t expected_sample = expected[lane*16+:16];
        if (seen_sample !== expected_sample) begin
          tb_fail($sformatf(
                  "sb: output cycle %0d lane %0d = %0d, expected %0d (epoch %0d)",
                  record.cycle,
                  lane,
                  seen_sample,
                  expected_sample,
                  record.tuser[23:16]
                  ));
          break;
        end
      end
    end
    if (qbits != '0 && qbits != '1)
      tb_fail(
          $sformatf(
          "sb: output cycle %0d qualified bits 0x%04h differ across the beat", record.cycle, qbits
          ));
    if (record.coef_ok >= 0) begin
      if (qbits != {16{q}})
        tb_fail($sformatf(
                "sb: output cycle %0d qualified 0x%04h, expected %0d (epoch %0d)",
                record.cycle,
                qbits,
                q,
                record.tuser[23:16]
                ));
    end else if (!q && qbits != '0)
      tb_fail($sformatf(
              "sb: output cycle %0d qualified 0x%04h next to a flagged or bubble beat",
              record.cycle,
              qbits
              ));
    if (qbits[0]) beats_qualified++;
  endfunction

  // end of test, checks the open segment up to its last beat
  function void finish();
    if (seg_open) begin
      // the slots after the last beat are still in the pipeline, so compare only what the model
      // can settle with the inputs already seen
      int step = (seg_mode == MODE_8WAY) ? 2 : 1;
      for (int unsigned at = last_valid_cycle - LATENCY + step; at <= last_cycle; at += step) begin
        if (!has_inputs(at)) break;
        push_slot(1'b1, input_beat(at), bank_of_epoch[last_epoch], coef_ok_of_epoch[last_epoch]);
        if (at >= last_valid_cycle - LATENCY + 16 * step) break;
      end
      check_ready();
    end
    if (pending.size() != 0)
      tb_fail($sformatf(
              "sb: %0d commits never reached the output, first: %s", pending.size(), pending[0].what
              ));
  endfunction

endclass
