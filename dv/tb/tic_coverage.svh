// Test-plan cover points sampled from the ports and the scoreboard. get_coverage() returns 0 and
// binsof is ignored in this simulator, so every bin stands for one item of the plan and make
// coverage reads the hit counts from the coverage data file.
class tic_coverage;

  typedef enum int {
    TRANS_OFF_ACQUIRE,
    TRANS_ACQUIRE_TRACK,
    TRANS_ACQUIRE_HOLD,
    TRANS_TRACK_HOLD,
    TRANS_HOLD_ACQUIRE,
    TRANS_HOLD_TRACK,
    TRANS_TRACK_ACQUIRE,
    TRANS_ACQUIRE_OFF,
    TRANS_TRACK_OFF,
    TRANS_HOLD_OFF,
    TRANS_OTHER
  } transition_e;

  virtual tic_dut_if vif;
  tic_scoreboard sb;

  // SAMPLED VALUES
  int irq_bit;
  int abort_cause;
  int capture_source;
  bit to_8way;
  int stage_control;  // 4 * stage + control
  transition_e transition;
  int buffer_case;

  // HOST SHADOWS
  logic [31:0] stage_shadow;
  logic [1:0] ram_shadow;
  int unsigned read_setup;
  int seen_events[tic_scoreboard::EV_COUNT];
  int seen_states;
  int seen_segments;
  cal_state_e last_state;

  // INTERRUPT SOURCES
  // A bit counts when a read of IRQ_STATUS returns it set.
  covergroup irq_cg;
    irq_source: coverpoint irq_bit {
      bins converged = {IRQ_CONVERGED};
      bins hold = {IRQ_HOLD};
      bins abort = {IRQ_ABORT};
      bins slip = {IRQ_SLIP};
      bins rollback = {IRQ_ROLLBACK};
      bins clamp = {IRQ_CLAMP};
      bins div_ovf = {IRQ_DIV_OVF};
      bins capture_done = {IRQ_CAPTURE_DONE};
      bins mode_done = {IRQ_MODE_DONE};
      bins commit_done = {IRQ_COMMIT_DONE};
    }
  endgroup

  // ABORT CAUSES
  // Causes the scoreboard's model logged, each checked against CNT_ABORT_* by the tests.
  covergroup abort_cg;
    abort_cause: coverpoint abort_cause {
      bins clip = {tic_scoreboard::EV_ABORT_CLIP};
      bins impulse = {tic_scoreboard::EV_ABORT_IMPULSE};
      bins interference = {tic_scoreboard::EV_ABORT_INTERF};
      bins invalid = {tic_scoreboard::EV_ABORT_INVALID};
      bins slip = {tic_scoreboard::EV_ABORT_SLIP};
      bins tone = {tic_scoreboard::EV_ABORT_TONE};
      bins power = {tic_scoreboard::EV_ABORT_POWER};
    }
  endgroup

  // CAPTURE SOURCES
  // CAP_STATUS read with DONE set, SOURCE in bits 2:0 of the sampled value and MISSED in bit 3.
  covergroup capture_cg;
    capture_source: coverpoint capture_source {
      bins host = {1};
      bins abort = {2};
      bins slip = {4};
      bins several = {3, 5, 6, 7};
      bins missed = {[9 : 15]};
    }
  endgroup

  // MODE SWITCHES
  covergroup mode_cg;
    mode_switch: coverpoint to_8way {
      bins to_16way = {1'b0};
      bins to_8way = {1'b1};
    }
  endgroup

  // STAGE CONTROLS
  // STAGE as a COMMIT.APPLY write takes it, one bin per stage and control.
  covergroup stage_cg;
    stage_control: coverpoint stage_control {
      bins gain_auto = {0};
      bins gain_freeze = {1};
      bins gain_override = {2};
      bins gain_bypass = {3};
      bins offset_auto = {4};
      bins offset_freeze = {5};
      bins offset_override = {6};
      bins offset_bypass = {7};
      bins skew_auto = {8};
      bins skew_freeze = {9};
      bins skew_override = {10};
      bins skew_bypass = {11};
    }
  endgroup

  // CALIBRATION STATE TRANSITIONS
  covergroup state_cg;
    state_transition: coverpoint transition {
      bins off_acquire = {TRANS_OFF_ACQUIRE};
      bins acquire_track = {TRANS_ACQUIRE_TRACK};
      bins acquire_hold = {TRANS_ACQUIRE_HOLD};
      bins track_hold = {TRANS_TRACK_HOLD};
      bins hold_acquire = {TRANS_HOLD_ACQUIRE};
      bins hold_track = {TRANS_HOLD_TRACK};
      bins track_acquire = {TRANS_TRACK_ACQUIRE};
      bins acquire_off = {TRANS_ACQUIRE_OFF};
      bins track_off = {TRANS_TRACK_OFF};
      bins hold_off = {TRANS_HOLD_OFF};
    }
  endgroup

  // BUFFER READS
  // CAP_DATA reads by buffer and by the wait from setup to completion. The fastest read
  // completes six clocks after its setup, so a longer one waited for a write to its buffer.
  covergroup buffer_cg;
    buffer_read: coverpoint buffer_case {
      bins raw_at_once = {0};
      bins corrected_at_once = {1};
      bins history_at_once = {2};
      bins none = {3};
      bins raw_waits = {4};
      bins corrected_waits = {5};
      bins history_waits = {6};
    }
  endgroup

  function new(virtual tic_dut_if vif, tic_scoreboard sb);
    this.vif = vif;
    this.sb = sb;
    irq_cg = new();
    abort_cg = new();
    capture_cg = new();
    mode_cg = new();
    stage_cg = new();
    state_cg = new();
    buffer_cg = new();
    stage_shadow = '0;
    ram_shadow = '0;
    last_state = CAL_OFF;
  endfunction

  // SAMPLING
  // Called once per clock at the sample point, after the scoreboard has taken the clock.
  function void sample(int unsigned cycle);
    sample_apb(cycle);
    sample_events();
    sample_states();
    sample_segments();
  endfunction

  protected function void sample_apb(int unsigned cycle);
    logic [31:0] data;
    if (vif.presetn !== 1'b1) begin
      stage_shadow = '0;
      ram_shadow = '0;
      return;
    end
    if (vif.psel === 1'b1 && vif.penable !== 1'b1) read_setup = cycle;
    if (!(vif.psel === 1'b1 && vif.penable === 1'b1 && vif.pready === 1'b1)) return;
    if (vif.pslverr !== 1'b0) return;

    // writes
    if (vif.pwrite === 1'b1) begin
      data = vif.pwdata;
      case (vif.paddr)
        ADDR_STAGE: if (vif.pstrb[0]) stage_shadow[7:0] = data[7:0];
        ADDR_CAP_ADDR: if (vif.pstrb[1]) ram_shadow = data[12:11];
        ADDR_COMMIT:
        if (vif.pstrb[0] && data[COMMIT_APPLY])
          for (int stage = 0; stage < 3; stage++) begin
            stage_control = 4 * stage + int'(stage_shadow[2*stage+:2]);
            stage_cg.sample();
          end
        default: ;
      endcase
      return;
    end

    // reads
    data = vif.prdata;
    case (vif.paddr)
      ADDR_IRQ_STATUS:
      for (int index = 0; index < NUM_IRQ; index++)
        if (data[index]) begin
          irq_bit = index;
          irq_cg.sample();
        end
      ADDR_CAP_STATUS:
      if (data[1]) begin
        capture_source = int'(data[5:3]) + (data[2] ? 8 : 0);
        capture_cg.sample();
      end
      ADDR_CAP_DATA: begin
        buffer_case = int'(ram_shadow);
        if (ram_shadow != 2'd3 && cycle - read_setup > 6) buffer_case += 4;
        buffer_cg.sample();
      end
      default: ;
    endcase
  endfunction

  protected function void sample_events();
    for (int kind = tic_scoreboard::EV_ABORT_CLIP; kind <= tic_scoreboard::EV_ABORT_POWER; kind++)
    begin
      if (sb.events[kind].size() > seen_events[kind]) begin
        abort_cause = kind;
        abort_cg.sample();
      end
      seen_events[kind] = sb.events[kind].size();
    end
  endfunction

  protected function void sample_states();
    while (seen_states < sb.state_log.size()) begin
      cal_state_e next = sb.state_log[seen_states].state;
      seen_states++;
      if (next == last_state) continue;
      case ({
        last_state, next
      })
        {CAL_OFF, CAL_ACQUIRE} : transition = TRANS_OFF_ACQUIRE;
        {CAL_ACQUIRE, CAL_TRACK} : transition = TRANS_ACQUIRE_TRACK;
        {CAL_ACQUIRE, CAL_HOLD} : transition = TRANS_ACQUIRE_HOLD;
        {CAL_TRACK, CAL_HOLD} : transition = TRANS_TRACK_HOLD;
        {CAL_HOLD, CAL_ACQUIRE} : transition = TRANS_HOLD_ACQUIRE;
        {CAL_HOLD, CAL_TRACK} : transition = TRANS_HOLD_TRACK;
        {CAL_TRACK, CAL_ACQUIRE} : transition = TRANS_TRACK_ACQUIRE;
        {CAL_ACQUIRE, CAL_OFF} : transition = TRANS_ACQUIRE_OFF;
        {CAL_TRACK, CAL_OFF} : transition = TRANS_TRACK_OFF;
        {CAL_HOLD, CAL_OFF} : transition = TRANS_HOLD_OFF;
        default: transition = TRANS_OTHER;
      endcase
      state_cg.sample();
      last_state = next;
    end
  endfunction

  // A segment that opens with MODE_DONE expected follows a mode change.
  protected function void sample_segments();
    int done = sb.events[tic_scoreboard::EV_MODE_DONE].size();
    if (sb.segments != seen_segments && done > seen_events[tic_scoreboard::EV_MODE_DONE]) begin
      to_8way = sb.seg_mode == MODE_8WAY;
      mode_cg.sample();
    end
    seen_segments = sb.segments;
    seen_events[tic_scoreboard::EV_MODE_DONE] = done;
  endfunction

endclass
