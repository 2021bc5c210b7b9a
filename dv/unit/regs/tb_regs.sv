// Self-checking unit testbench of tic_reg_file and tic_core_ctrl with a behavioural coefficient unit.
`timescale 1ns / 1ps

module tb_regs;

  import tic_pkg::*;
  import tic_reg_pkg::*;
  import tic_capture_pkg::*;

  localparam int MAX_WAIT = 4000;
  localparam int BUILD_DELAY_MAX = 64;

  // SPECIFICATION VALUES
  localparam logic [31:0] RESET_CTRL = 32'h1;
  localparam logic [31:0] RESET_BATCH = 32'h0000_000E;
  localparam logic [31:0] RESET_MU = 32'h0000_0011;
  localparam logic [31:0] RESET_CONV = 32'h0000_0040;
  localparam logic [31:0] STATUS_PENDING = 32'h8;
  localparam logic [31:0] STATUS_CORE_RESET = 32'h0001_0000;
  localparam int IRQ_BIT_CONVERGED = 0;
  localparam int IRQ_BIT_HOLD = 1;
  localparam int IRQ_BIT_ABORT = 2;
  localparam int IRQ_BIT_CAPTURE_DONE = 7;
  localparam int IRQ_BIT_ROLLBACK = 4;
  localparam int IRQ_BIT_SLIP = 3;
  localparam int IRQ_BIT_CLAMP = 5;
  localparam int IRQ_BIT_DIV_OVF = 6;
  localparam int IRQ_BIT_MODE_DONE = 8;
  localparam int IRQ_BIT_COMMIT_DONE = 9;

  // CLOCK AND RESETS
  logic clk = 1'b0;
  int   cyc = 0;  // index of the clock cycle that ends at the next rising edge

  always #1 clk = ~clk;

  always @(posedge clk) cyc <= cyc + 1;

  logic regs_rst_n;
  logic regs_iso;
  logic core_rst_n;
  logic core_iso;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  addr_t paddr;
  data_t pwdata;
  logic [STRB_W-1:0] pstrb;
  data_t prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // UNIT SIGNALS
  applied_t req;
  batch_cfg_t batch_cfg;
  store_t ovr;
  host_cmd_t cmd;
  core_events_t events;
  core_status_t status;
  store_t store;
  applied_t applied;  // coef_applied_o
  run_cfg_t run_cfg;
  logic drain;
  logic load;
  logic rollback;
  logic snapshot;
  logic accept;
  logic build;
  cal_state_e cal_state;
  logic calibrating;
  logic coef_ok;
  logic commit_done;
  logic mode_done;
  logic guard_start;
  nominal_t nominal;

  // behavioural update engine
  logic batch_first;
  logic batch_last;
  logic update_done;
  logic update_converged;
  logic update_rejected;
  logic update_live;
  logic ref_clear;
  logic enter_track;
  logic enter_hold;
  logic reject;
  logic rollback_done;

  // behavioural qualification
  logic qual_hold;
  logic qual_abort;

  // behavioural coefficient unit
  logic build_busy;
  logic swap;
  logic bank_sel;
  logic [EPOCH_W-1:0] epoch;
  int build_left;
  int build_delay;

  // injected events
  logic inj_swap;
  logic inj_commit_done;
  logic inj_mode_done;
  logic inj_batch_done;
  logic inj_slip;
  logic inj_div_ovf;
  logic inj_rollback;
  logic [5:0] inj_clamp;
  logic [4:0] inj_sat;
  logic [4:0] inj_clip;
  logic inj_abort;
  logic [NUM_ABORT_CAUSES-1:0] inj_cause;
  logic [4:0] inj_impulse;
  logic inj_capture_done;

  // capture unit side
  cap_ctrl_t cap_ctrl;
  logic cap_read;
  cap_sel_t cap_sel;
  logic cap_valid;
  data_t cap_data;
  cap_status_t cap_state;

  tic_reg_file u_reg_file (
      .clk_i      (clk),
      .rst_ni     (regs_rst_n),
      .psel_i     (psel),
      .penable_i  (penable),
      .pwrite_i   (pwrite),
      .paddr_i    (paddr),
      .pwdata_i   (pwdata),
      .pstrb_i    (pstrb),
      .pprot_i    (3'b000),
      .prdata_o   (prdata),
      .pready_o   (pready),
      .pslverr_o  (pslverr),
      .irq_o      (irq),
      .core_iso_i (core_iso),
      .req_o      (req),
      .batch_cfg_o(batch_cfg),
      .nominal_o  (nominal),
      .ovr_o      (ovr),
      .cmd_o      (cmd),
      .events_i   (events),
      .status_i   (status),
      .store_i    (store),
      .cap_ctrl_o (cap_ctrl),
      .cap_read_o (cap_read),
      .cap_sel_o  (cap_sel),
      .cap_valid_i(cap_valid),
      .cap_data_i (cap_data),
      .cap_state_i(cap_state)
  );

  tic_core_ctrl u_core_ctrl (
      .clk_i        (clk),
      .rst_ni       (core_rst_n),
      .regs_iso_i   (regs_iso),
      .req_i        (req),
      .cmd_i        (cmd),
      .guard_start_i(guard_start),
      .batch_first_i(batch_first),
      .batch_last_i (batch_last),
      .build_busy_i (build_busy),
      .swap_i       (swap),
      .bank_sel_i   (bank_sel),
      .epoch_i      (epoch),
      .run_cfg_o    (run_cfg),
      .coef_applied_o(applied),
      .drain_o      (drain),
      .load_o       (load),
      .rollback_o   (rollback),
      .snapshot_o   (snapshot),
      .accept_o     (accept),
      .build_o      (build),
      .cal_state_o  (cal_state),
      .calibrating_o(calibrating),
      .coef_ok_o    (coef_ok),
      .hold_i       (qual_hold),
      .abort_i      (qual_abort),
      .update_done_i(update_done),
      .update_converged_i(update_converged),
      .update_rejected_i(update_rejected),
      .update_live_o(update_live),
      .ref_clear_o  (ref_clear),
      .commit_done_o(commit_done),
      .mode_done_o  (mode_done),
      .enter_track_o(enter_track),
      .enter_hold_o (enter_hold),
      .reject_o     (reject),
      .rollback_done_o(rollback_done),
      .status_o     (status)
  );

  always_comb begin
    events.swap = swap | inj_swap;
    events.commit_done = commit_done | inj_commit_done;
    events.mode_done = mode_done | inj_mode_done;
    events.batch_done = inj_batch_done;
    events.enter_track = enter_track;
    events.enter_hold = enter_hold;
    events.reject = reject;
    events.rollback = rollback_done | inj_rollback;
    events.slip = inj_slip;
    events.div_ovf = inj_div_ovf;
    events.clamp_count = inj_clamp;
    events.sat_count = inj_sat;
    events.clip_count = inj_clip;
    events.batch_abort = inj_abort;
    events.abort_cause = inj_cause;
    events.impulse_count = inj_impulse;
    events.capture_done = inj_capture_done;
  end

  // CAPTURE RESPONDER
  // Answers a read request of clock k in clock k + cap_delay, as tic_capture does with any wait.
  // A new request replaces an open one and a core reset drops it. cap_stale puts one answer in
  // the clock of the next request, as a replaced read of tic_capture can.
  int cap_delay = 4;
  bit cap_stale = 1'b0;
  bit cap_open = 1'b0;
  int cap_answer_at = -1;
  int cap_requests = 0;
  int cap_request_cycle = -1;
  cap_sel_t cap_request_sel;
  data_t cap_next_data;
  data_t cap_answer_data;

  always @(negedge clk) begin
    cap_valid = 1'b0;
    if (!core_rst_n) begin
      cap_open = 1'b0;
    end else begin
      if (cap_read) begin
        cap_requests++;
        cap_request_cycle = cyc;
        cap_request_sel = cap_sel;
        cap_open = 1'b1;
        cap_answer_at = cyc + cap_delay;
        cap_answer_data = cap_next_data;
        if (cap_stale) begin
          cap_valid = 1'b1;
          cap_data = ~cap_next_data;
          cap_stale = 1'b0;
        end
      end
      if (cap_open && cyc == cap_answer_at) begin
        cap_valid = 1'b1;
        cap_data = cap_answer_data;
        cap_open = 1'b0;
      end
    end
  end

  // COEFFICIENT RESPONDER
  always @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      build_busy <= 1'b0;
      swap <= 1'b0;
      bank_sel <= 1'b0;
      epoch <= '0;
      build_left <= 0;
    end else begin
      swap <= 1'b0;
      if (build) begin
        build_busy <= 1'b1;
        build_left <= build_delay;
      end else if (build_busy) begin
        if (build_left <= 1) begin
          build_busy <= 1'b0;
          swap <= 1'b1;
          bank_sel <= ~bank_sel;
          epoch <= epoch + 1'b1;
        end
        build_left <= build_left - 1;
      end
    end
  end

  // MONITOR
  int n_apply = 0;
  int n_load = 0;
  int n_build = 0;
  int n_swap = 0;
  int n_commit_done = 0;
  int n_mode_done = 0;
  int last_apply = -1;
  int last_build = -1;
  int last_swap = -1;
  int last_drain_rise = -1;
  int last_drain_fall = -1;
  int last_mode_move = -1;
  int last_commit_done = -1;
  int last_mode_done = -1;
  logic drain_prev = 1'b0;
  mode_e mode_prev = MODE_16WAY;
  logic load_build_mismatch = 1'b0;
  logic merge_wait = 1'b0;  // a load waits for the update's build
  logic update_built = 1'b0;  // update_done in the previous clock
  logic live_prev = 1'b0;
  int n_update_drop = 0;  // update_live falling without update_done
  int n_ref_clear = 0;
  int n_rollback = 0;
  int n_snapshot = 0;
  int n_accept = 0;
  int last_rollback = -1;
  int last_load = -1;
  int last_snapshot = -1;
  int last_accept = -1;
  logic rollback_without_build = 1'b0;

  always @(posedge clk) begin
    if (core_rst_n) begin
      if (cmd.apply && !regs_iso) begin
        n_apply <= n_apply + 1;
        last_apply <= cyc;
      end
      if (load) begin
        n_load <= n_load + 1;
        last_load <= cyc;
      end
      if (rollback) begin
        n_rollback <= n_rollback + 1;
        last_rollback <= cyc;
        if (!build) rollback_without_build <= 1'b1;
      end
      if (snapshot) begin
        n_snapshot <= n_snapshot + 1;
        last_snapshot <= cyc;
      end
      if (accept) begin
        n_accept <= n_accept + 1;
        last_accept <= cyc;
      end
      if (load && !build && !merge_wait) merge_wait <= 1'b1;
      else if (build && !load) merge_wait <= 1'b0;
      if ((load && !build && (merge_wait || !update_live)) ||
          (build && !load && !rollback && !update_built))
        load_build_mismatch <= 1'b1;
      update_built <= update_done;
      live_prev <= update_live;
      if (live_prev && !update_live && !update_built) n_update_drop <= n_update_drop + 1;
      if (ref_clear) n_ref_clear <= n_ref_clear + 1;
      if (build) begin
        n_build <= n_build + 1;
        last_build <= cyc;
      end
      if (swap) begin
        n_swap <= n_swap + 1;
        last_swap <= cyc;
      end
      if (commit_done) begin
        n_commit_done <= n_commit_done + 1;
        last_commit_done <= cyc;
      end
      if (mode_done) begin
        n_mode_done <= n_mode_done + 1;
        last_mode_done <= cyc;
      end
      if (drain && !drain_prev) last_drain_rise <= cyc;
      if (!drain && drain_prev) last_drain_fall <= cyc;
      if (run_cfg.mode != mode_prev) last_mode_move <= cyc;
    end
    drain_prev <= drain;
    mode_prev  <= run_cfg.mode;
  end

  // CHECKING
  int errors = 0;
  int checks = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR @%0d: %s", cyc, what);
    end
  endtask

  task automatic check_eq(input logic [31:0] got, input logic [31:0] want, input string what);
    checks++;
    if (got !== want) begin
      errors++;
      $display("ERROR @%0d: %s: got 0x%08x, want 0x%08x", cyc, what, got, want);
    end
  endtask

  // APB MASTER
  // Inputs change on the falling edge. The access cycle index is kept for timing checks.
  int last_access = -1;
  int last_setup = -1;

  // Each phase starts at the next falling edge. The tests drive them on their own to place
  // events in the setup or access clock of a transfer.
  task automatic apb_setup(input logic write, input addr_t addr, input data_t wdata = '0,
                           input logic [STRB_W-1:0] strb = '1);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    pstrb = write ? strb : '0;
  endtask

  task automatic apb_access();
    @(negedge clk);
    penable = 1'b1;
  endtask

  task automatic apb_release();
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb(input logic write, input addr_t addr, input data_t wdata,
                     input logic [STRB_W-1:0] strb, output data_t rdata, output logic err);
    apb_setup(write, addr, wdata, strb);
    last_setup = cyc;
    apb_access();
    last_access = cyc;
    while (!pready) begin
      @(negedge clk);
      last_access = cyc;
    end
    rdata = prdata;
    err   = pslverr;
    apb_release();
    pwrite = 1'b0;
  endtask

  task automatic write_reg(input addr_t addr, input data_t wdata,
                           input logic [STRB_W-1:0] strb = '1, input logic want_err = 1'b0);
    data_t rdata;
    logic  err;
    apb(1'b1, addr, wdata, strb, rdata, err);
    checks++;
    if (err !== want_err) begin
      errors++;
      $display("ERROR @%0d: write 0x%03x = 0x%08x strb %b: PSLVERR %b, want %b", cyc, addr, wdata,
               strb, err, want_err);
    end
  endtask

  task automatic read_reg(input addr_t addr, output data_t rdata, input logic want_err = 1'b0);
    logic err;
    apb(1'b0, addr, '0, '0, rdata, err);
    checks++;
    if (err !== want_err) begin
      errors++;
      $display("ERROR @%0d: read 0x%03x: PSLVERR %b, want %b", cyc, addr, err, want_err);
    end
  endtask

  task automatic expect_reg(input addr_t addr, input data_t want, input string what);
    data_t rdata;
    read_reg(addr, rdata);
    check_eq(rdata, want, what);
  endtask

  task automatic idle(input int clocks);
    repeat (clocks) @(negedge clk);
  endtask

  int last_guard = -1;  // clock of the last guard_start

  task automatic pulse_guard();
    @(negedge clk);
    guard_start = 1'b1;
    last_guard  = cyc;
    @(negedge clk);
    guard_start = 1'b0;
  endtask

  task automatic wait_swap_count(input int count);
    int waited;
    waited = 0;
    while (n_swap < count && waited < MAX_WAIT) begin
      @(negedge clk);
      waited++;
    end
    check(n_swap >= count, $sformatf("swap %0d did not come", count));
  endtask

  // RESET SEQUENCES
  // The synchronizer raises isolation one clock before the domain reset and drops both together.
  task automatic enter_core_reset();
    @(negedge clk);
    core_iso = 1'b1;
    @(negedge clk);
    core_rst_n = 1'b0;
  endtask

  task automatic leave_core_reset();
    core_rst_n = 1'b1;
    core_iso   = 1'b0;
  endtask

  task automatic reset_core(input int clocks);
    enter_core_reset();
    repeat (clocks) @(negedge clk);
    leave_core_reset();
  endtask

  task automatic enter_regs_reset();
    @(negedge clk);
    regs_iso = 1'b1;
    @(negedge clk);
    regs_rst_n = 1'b0;
  endtask

  task automatic leave_regs_reset();
    regs_rst_n = 1'b1;
    regs_iso   = 1'b0;
  endtask

  // HELPERS
  task automatic clear_injections();
    inj_swap = 1'b0;
    inj_commit_done = 1'b0;
    inj_mode_done = 1'b0;
    inj_batch_done = 1'b0;
    inj_slip = 1'b0;
    inj_div_ovf = 1'b0;
    inj_rollback = 1'b0;
    inj_clamp = '0;
    inj_sat = '0;
    inj_clip = '0;
    inj_abort = 1'b0;
    inj_cause = '0;
    inj_impulse = '0;
    inj_capture_done = 1'b0;
  endtask

  task automatic clear_counters();
    for (int i = 0; i < 16; i++) write_reg(count_addr(counter_e'(i)), 32'h0);
  endtask

  function automatic data_t sext(input data_t value, input int width);
    data_t mask;
    mask  = (width >= 32) ? '1 : ((32'h1 << width) - 1);
    value = value & mask;
    if (width < 32 && value[width-1]) value = value | ~mask;
    return value;
  endfunction

  function automatic addr_t count_addr(input counter_e index);
    return addr_t'(32'h0C0 + 4 * int'(index));
  endfunction

  // TESTS
  task automatic test_power_up();
    data_t rdata;
    $display("power-up reset and reset values");
    idle(2);
    check(!pready, "PREADY high in reset");
    @(negedge clk);
    leave_regs_reset();
    leave_core_reset();
    @(negedge clk);
    check(cmd.apply, "no automatic apply in the first clock after reset");
    check(applied == req, "applied differs from requested after core reset");
    @(negedge clk);
    check(!cmd.apply, "automatic apply longer than one clock");
    check(status.commit_pending, "no commit pending after reset");

    expect_reg(12'h000, 32'h5449_4301, "ID");
    expect_reg(12'h004, RESET_CTRL, "CTRL reset");
    expect_reg(12'h008, 32'h0, "STAGE reset");
    expect_reg(12'h00C, 32'h0, "COMMIT reads zero");
    expect_reg(12'h010, RESET_BATCH, "BATCH reset");
    expect_reg(12'h014, RESET_MU, "MU reset");
    expect_reg(12'h018, RESET_CONV, "CONV reset");
    expect_reg(12'h01C, 32'h0, "NOMINAL reset");
    for (int q = 0; q < 5; q++) expect_reg(addr_t'(32'h020 + 4 * q), 32'h0, "QUAL reset");
    expect_reg(12'h040, 32'd57344, "GAIN_MIN reset");
    expect_reg(12'h044, 32'd73728, "GAIN_MAX reset");
    expect_reg(12'h048, -32'sd16384, "OFFSET_MIN reset");
    expect_reg(12'h04C, 32'd16384, "OFFSET_MAX reset");
    expect_reg(12'h050, -32'sd32768, "SKEW_MIN reset");
    expect_reg(12'h054, 32'd32768, "SKEW_MAX reset");
    expect_reg(12'h058, 32'd4096, "SLEW_GAIN reset");
    expect_reg(12'h05C, 32'd16384, "SLEW_OFFSET reset");
    expect_reg(12'h060, 32'd32768, "SLEW_SKEW reset");
    // calibration enabled, acquire, commit pending until the first guard
    expect_reg(12'h080, 32'h1 | STATUS_PENDING, "STATUS after reset");
    expect_reg(12'h084, 32'h0, "IRQ_STATUS reset");
    expect_reg(12'h088, 32'h0, "IRQ_ENABLE reset");
    for (int i = 0; i < 16; i++)
      expect_reg(count_addr(counter_e'(i)), 32'h0, $sformatf("CNT %0d reset", i));
    for (int m = 0; m < 16; m++) begin
      expect_reg(addr_t'(32'h100 + 4 * m), 32'd65536, "OVR_GAIN reset");
      expect_reg(addr_t'(32'h140 + 4 * m), 32'd0, "OVR_OFFSET reset");
      expect_reg(addr_t'(32'h180 + 4 * m), 32'd0, "OVR_SKEW reset");
      expect_reg(addr_t'(32'h200 + 4 * m), 32'd65536, "LIVE_GAIN readback");
      expect_reg(addr_t'(32'h240 + 4 * m), 32'd0, "LIVE_OFFSET readback");
      expect_reg(addr_t'(32'h280 + 4 * m), 32'd0, "LIVE_SKEW readback");
    end
    expect_reg(12'h300, 32'h0, "CAP_CTRL reset");
    expect_reg(12'h304, 32'h0, "CAP_STATUS reset");
    expect_reg(12'h308, 32'h0, "CAP_ADDR reset");
    check(cap_ctrl == '0 && cap_sel == '0, "capture controls not at reset");

    // the automatic apply and the core's own pending commit end in one swap at the first guard
    check(n_build == 0, "build before the first guard");
    pulse_guard();
    wait_swap_count(1);
    idle(4);
    check(n_build == 1 && n_swap == 1, "first guard did not give exactly one build and swap");
    check(!status.commit_pending, "commit still pending after the swap");
    expect_reg(12'h080, 32'h0000_0111, "STATUS after the first swap");
    expect_reg(count_addr(CNT_SWAP), 32'd1, "CNT_SWAP after the first swap");
    read_reg(12'h084, rdata);
    check(rdata[IRQ_BIT_COMMIT_DONE], "COMMIT_DONE not raised");
    write_reg(12'h084, 32'hFFFF_FFFF);
    expect_reg(12'h084, 32'h0, "IRQ_STATUS after clearing all");
  endtask

  task automatic test_read_write();
    data_t value;
    $display("read and write");
    // plain registers, value and implemented bits
    value = $urandom();
    write_reg(12'h008, value);
    expect_reg(12'h008, value & 32'h3F, "STAGE bits");
    write_reg(12'h008, 32'h0);
    value = $urandom();
    write_reg(12'h014, value);
    expect_reg(12'h014, value & 32'h0FFF_0FFF, "MU bits");
    check(
        batch_cfg.mu_gain == value[3:0] && batch_cfg.mu_offset == value[7:4]
          && batch_cfg.mu_skew == value[11:8] && batch_cfg.leak_gain == value[19:16]
          && batch_cfg.leak_offset == value[23:20] && batch_cfg.leak_skew == value[27:24],
        "MU fields on batch_cfg_o");
    value = $urandom();
    write_reg(12'h018, value);
    expect_reg(12'h018, value & 32'hFFFF, "CONV bits");
    check(batch_cfg.conv_thresh == value[15:0], "CONV on batch_cfg_o");
    value = $urandom();
    write_reg(12'h01C, value);
    expect_reg(12'h01C, value, "NOMINAL");
    for (int q = 0; q < 5; q++) begin
      value = $urandom();
      write_reg(addr_t'(32'h020 + 4 * q), value);
      expect_reg(addr_t'(32'h020 + 4 * q), value, "QUAL");
    end
    write_reg(12'h010, 32'hFFFF_F70F);
    expect_reg(12'h010, 32'h0000_070F, "BATCH bits");
    check(batch_cfg.depth_log2 == 5'd15 && batch_cfg.duty == 4'd7, "BATCH on batch_cfg_o");
    write_reg(12'h088, 32'hFFFF_FFFF);
    expect_reg(12'h088, 32'h0000_03FF, "IRQ_ENABLE bits");
    write_reg(12'h088, 32'h0);
    value = $urandom();
    write_reg(12'h300, value);
    expect_reg(12'h300, value & 32'hF, "CAP_CTRL bits");
    check(cap_ctrl == cap_ctrl_t'(value[3:0]), "CAP_CTRL on cap_ctrl_o");
    value = $urandom();
    write_reg(12'h308, value);
    expect_reg(12'h308, value & 32'h1FFF, "CAP_ADDR bits");
    check(cap_sel == cap_sel_t'(value[12:0]), "CAP_ADDR on cap_sel_o");
    write_reg(12'h308, 32'hFFFF_FFFF, 4'b0010);
    expect_reg(12'h308, (value & 32'hFF) | 32'h1F00, "CAP_ADDR byte 1");
    write_reg(12'h300, 32'h0);
    write_reg(12'h308, 32'h0);

    // coefficient fields read back sign-extended and ignore bits above the field, and ovr_o
    // shows a write one clock after the table
    for (int m = 0; m < 16; m++) begin
      store_t ovr_old;
      ovr_old = ovr;
      value = $urandom();
      write_reg(addr_t'(32'h100 + 4 * m), value);
      check(ovr == ovr_old, "OVR_GAIN on ovr_o one clock late");
      @(negedge clk);
      check(ovr[m].gain == gain_t'(value), "OVR_GAIN on ovr_o");
      expect_reg(addr_t'(32'h100 + 4 * m), sext(value, GAIN_W), "OVR_GAIN sign extension");
      ovr_old = ovr;
      value = $urandom();
      write_reg(addr_t'(32'h140 + 4 * m), value);
      check(ovr == ovr_old, "OVR_OFFSET on ovr_o one clock late");
      @(negedge clk);
      check(ovr[m].offset == offset_t'(value), "OVR_OFFSET on ovr_o");
      expect_reg(addr_t'(32'h140 + 4 * m), sext(value, OFFSET_W), "OVR_OFFSET sign extension");
      ovr_old = ovr;
      value = $urandom();
      write_reg(addr_t'(32'h180 + 4 * m), value);
      check(ovr == ovr_old, "OVR_SKEW on ovr_o one clock late");
      @(negedge clk);
      check(ovr[m].skew == skew_t'(value), "OVR_SKEW on ovr_o");
      expect_reg(addr_t'(32'h180 + 4 * m), sext(value, SKEW_W), "OVR_SKEW sign extension");
    end
    write_reg(12'h040, 32'hFFFC_0000 | 32'd60000);
    expect_reg(12'h040, 32'd60000, "GAIN_MIN upper bits ignored");
    write_reg(12'h044, 32'h0001_FFFF);
    expect_reg(12'h044, 32'h0001_FFFF, "GAIN_MAX largest");
    write_reg(12'h048, 32'hFFF8_0000);
    expect_reg(12'h048, 32'hFFF8_0000, "OFFSET_MIN most negative");
    write_reg(12'h058, 32'h0);
    expect_reg(12'h058, 32'h0, "SLEW_GAIN zero");
    check(
        req.bounds.gain_min == gain_t'(60000) && req.bounds.gain_max == gain_t'(131071)
          && req.bounds.offset_min == offset_t'(-524288) && req.slew.gain == '0,
        "bounds and slew on req_o");

    // PSTRB merges byte by byte
    write_reg(12'h018, 32'h0000_1234);
    write_reg(12'h018, 32'hAAAA_BBCC, 4'b0001);
    expect_reg(12'h018, 32'h0000_12CC, "CONV byte 0");
    write_reg(12'h018, 32'hAAAA_BBCC, 4'b0010);
    expect_reg(12'h018, 32'h0000_BBCC, "CONV byte 1");
    write_reg(12'h01C, 32'h0000_0000);
    write_reg(12'h01C, 32'h1122_3344, 4'b1010);
    expect_reg(12'h01C, 32'h1100_3300, "NOMINAL bytes 1 and 3");
    write_reg(12'h01C, 32'hFFFF_FFFF, 4'b0000);
    expect_reg(12'h01C, 32'h1100_3300, "NOMINAL without strobes");
    write_reg(12'h100, 32'd65536);
    write_reg(12'h100, 32'hFFFF_FFFF, 4'b0100);
    expect_reg(12'h100, 32'hFFFF_0000, "OVR_GAIN byte 2 merge");
    write_reg(12'h100, 32'h0000_0000, 4'b1011);
    expect_reg(12'h100, 32'hFFFF_0000, "OVR_GAIN bytes 0, 1 and 3");
    write_reg(12'h004, 32'h0000_0006, 4'b0000);
    expect_reg(12'h004, RESET_CTRL, "CTRL without strobes");

    // restore the reset values used later
    write_reg(12'h040, 32'd57344);
    write_reg(12'h044, 32'd73728);
    write_reg(12'h048, -32'sd16384);
    write_reg(12'h058, 32'd4096);
    write_reg(12'h010, RESET_BATCH);
    write_reg(12'h014, RESET_MU);
    write_reg(12'h018, RESET_CONV);
    for (int m = 0; m < 16; m++) begin
      write_reg(addr_t'(32'h100 + 4 * m), 32'd65536);
      write_reg(addr_t'(32'h140 + 4 * m), 32'd0);
      write_reg(addr_t'(32'h180 + 4 * m), 32'd0);
    end
  endtask

  task automatic check_unchanged(input addr_t addr, input data_t want, input string what);
    expect_reg(addr, want, {what, " changed by an erroring write"});
  endtask

  task automatic test_errors();
    data_t rdata;
    addr_t unmapped[16] = '{
        12'h034,
        12'h03C,
        12'h064,
        12'h07C,
        12'h08C,
        12'h090,
        12'h0BC,
        12'h1C0,
        12'h1FC,
        12'h2C0,
        12'h2FC,
        12'h30C,
        12'h330,
        12'h3FC,
        12'h400,
        12'hFFC
    };
    int n_apply_before;
    $display("PSLVERR");
    foreach (unmapped[i]) begin
      read_reg(unmapped[i], rdata, 1'b1);
      check_eq(rdata, 32'h0, "read data of an unmapped address");
      write_reg(unmapped[i], 32'hFFFF_FFFF, 4'b1111, 1'b1);
    end
    // bits 1:0 of the address are ignored
    read_reg(12'h007, rdata);
    check_eq(rdata, RESET_CTRL, "CTRL at an unaligned address");

    // read-only registers
    write_reg(12'h000, 32'h0, 4'b1111, 1'b1);
    check_unchanged(12'h000, 32'h5449_4301, "ID");
    write_reg(12'h080, 32'hFFFF_FFFF, 4'b1111, 1'b1);
    write_reg(12'h200, 32'h0, 4'b1111, 1'b1);
    write_reg(12'h27C, 32'h0, 4'b1111, 1'b1);
    write_reg(12'h2BC, 32'h0, 4'b1111, 1'b1);
    check_unchanged(12'h200, 32'd65536, "LIVE_GAIN");

    // depth range after the merge
    write_reg(12'h010, 32'd11, 4'b1111, 1'b1);
    write_reg(12'h010, 32'd19, 4'b1111, 1'b1);
    write_reg(12'h010, 32'd0, 4'b1111, 1'b1);
    write_reg(12'h010, 32'h0000_0F1F, 4'b1111, 1'b1);
    write_reg(12'h010, 32'h0000_0520, 4'b0001, 1'b1);  // depth 0 after masking
    check_unchanged(12'h010, RESET_BATCH, "BATCH");
    write_reg(12'h010, 32'd12);
    expect_reg(12'h010, 32'd12, "BATCH depth 12");
    write_reg(12'h010, 32'd18);
    expect_reg(12'h010, 32'd18, "BATCH depth 18");
    write_reg(12'h010, 32'h0000_0B0B, 4'b0010);  // duty only, depth stays 18
    expect_reg(12'h010, 32'h0000_0B12, "BATCH duty alone");
    write_reg(12'h010, 32'h0000_0000, 4'b0000);
    expect_reg(12'h010, 32'h0000_0B12, "BATCH without strobes");
    write_reg(12'h010, RESET_BATCH);

    // bounds must include the neutral value
    write_reg(12'h040, 32'd65537, 4'b1111, 1'b1);
    write_reg(12'h040, 32'h0001_0000, 4'b0100, 1'b1);  // merges to 0x1E000
    check_unchanged(12'h040, 32'd57344, "GAIN_MIN");
    write_reg(12'h040, 32'd65536);
    expect_reg(12'h040, 32'd65536, "GAIN_MIN at neutral");
    write_reg(12'h040, 32'h0003_FFFF);
    expect_reg(12'h040, 32'hFFFF_FFFF, "GAIN_MIN negative");
    write_reg(12'h040, 32'd57344);
    write_reg(12'h044, 32'd65535, 4'b1111, 1'b1);
    write_reg(12'h044, 32'h0002_0000, 4'b1111, 1'b1);  // -131072 in 18 bits
    check_unchanged(12'h044, 32'd73728, "GAIN_MAX");
    write_reg(12'h044, 32'd65536);
    write_reg(12'h044, 32'd73728);
    write_reg(12'h048, 32'd1, 4'b1111, 1'b1);
    write_reg(12'h048, 32'h0007_FFFF, 4'b1111, 1'b1);
    check_unchanged(12'h048, -32'sd16384, "OFFSET_MIN");
    write_reg(12'h048, 32'd0);
    write_reg(12'h048, -32'sd16384);
    write_reg(12'h04C, 32'hFFFF_FFFF, 4'b1111, 1'b1);
    write_reg(12'h04C, 32'h0008_0000, 4'b1111, 1'b1);
    check_unchanged(12'h04C, 32'd16384, "OFFSET_MAX");
    write_reg(12'h04C, 32'd0);
    write_reg(12'h04C, 32'd16384);
    write_reg(12'h050, 32'd1, 4'b1111, 1'b1);
    check_unchanged(12'h050, -32'sd32768, "SKEW_MIN");
    write_reg(12'h050, 32'd0);
    expect_reg(12'h050, 32'd0, "SKEW_MIN at neutral");
    write_reg(12'h050, -32'sd32768);
    write_reg(12'h054, 32'h0003_FFFF, 4'b1111, 1'b1);
    write_reg(12'h054, 32'h0002_0000, 4'b0100, 1'b1);  // merges to a negative value
    check_unchanged(12'h054, 32'd32768, "SKEW_MAX");
    write_reg(12'h054, 32'd0);
    expect_reg(12'h054, 32'd0, "SKEW_MAX at neutral");
    write_reg(12'h054, 32'd32768);

    // slews must not be negative
    write_reg(12'h058, 32'h0002_0000, 4'b1111, 1'b1);
    check_unchanged(12'h058, 32'd4096, "SLEW_GAIN");
    write_reg(12'h058, 32'h0001_FFFF);
    expect_reg(12'h058, 32'h0001_FFFF, "SLEW_GAIN largest");
    write_reg(12'h058, 32'd4096);
    write_reg(12'h05C, 32'h0008_0000, 4'b1111, 1'b1);
    write_reg(12'h05C, 32'hFFFF_FFFF, 4'b0100, 1'b1);
    check_unchanged(12'h05C, 32'd16384, "SLEW_OFFSET");
    write_reg(12'h060, 32'h0002_0000, 4'b1111, 1'b1);
    write_reg(12'h060, 32'hFFFF_FFFF, 4'b1111, 1'b1);
    check_unchanged(12'h060, 32'd32768, "SLEW_SKEW");
    write_reg(12'h060, 32'd0);
    expect_reg(12'h060, 32'd0, "SLEW_SKEW zero");
    write_reg(12'h060, 32'd32768);

    // an erroring write to COMMIT does not exist, but a COMMIT write without the apply strobe
    // must not request a commit (rollbacks are checked on their own)
    n_apply_before = n_apply;
    write_reg(12'h00C, 32'h1, 4'b0010);
    write_reg(12'h00C, 32'h4);
    idle(2);
    check(n_apply == n_apply_before, "COMMIT write without APPLY requested a commit");
  endtask

  task automatic test_counters();
    data_t rdata;
    $display("counters");
    clear_counters();
    @(negedge clk);
    inj_batch_done = 1'b1;
    inj_clip = 5'd5;
    inj_sat = 5'd16;
    inj_clamp = 6'd63;
    inj_swap = 1'b1;
    inj_slip = 1'b1;
    inj_rollback = 1'b1;
    repeat (3) @(negedge clk);
    clear_injections();
    expect_reg(count_addr(CNT_BATCH), 32'd3, "CNT_BATCH");
    expect_reg(count_addr(CNT_CLIP), 32'd15, "CNT_CLIP");
    expect_reg(count_addr(CNT_SAT), 32'd48, "CNT_SAT");
    expect_reg(count_addr(CNT_CLAMP), 32'd189, "CNT_CLAMP");
    expect_reg(count_addr(CNT_SWAP), 32'd3, "CNT_SWAP");
    expect_reg(count_addr(CNT_SLIP), 32'd3, "CNT_SLIP");
    expect_reg(count_addr(CNT_ROLLBACK), 32'd3, "CNT_ROLLBACK");
    for (int i = 0; i < 16; i++) begin
      if (!(counter_e'(i) inside {CNT_BATCH, CNT_CLIP, CNT_SAT, CNT_CLAMP, CNT_SWAP, CNT_SLIP,
                                  CNT_ROLLBACK}))
      begin
        expect_reg(count_addr(counter_e'(i)), 32'h0, $sformatf("CNT %0d without a source", i));
      end
    end
    read_reg(12'h084, rdata);
    check(rdata[IRQ_BIT_CLAMP], "CLAMP interrupt not raised");
    check(rdata[IRQ_BIT_SLIP], "SLIP interrupt not raised");
    check(rdata[IRQ_BIT_ROLLBACK], "ROLLBACK interrupt not raised");
    write_reg(12'h084, 32'hFFFF_FFFF);

    // a write clears, with or without data, but only with a strobe
    write_reg(count_addr(CNT_CLIP), 32'hFFFF_FFFF, 4'b0000);
    expect_reg(count_addr(CNT_CLIP), 32'd15, "counter write without strobes");
    write_reg(count_addr(CNT_CLIP), 32'hFFFF_FFFF, 4'b1000);
    expect_reg(count_addr(CNT_CLIP), 32'd0, "counter clear");
    expect_reg(count_addr(CNT_SAT), 32'd48, "clear of one counter touched another");

    // a clear and an increment in the access clock leave the increment
    apb_setup(1'b1, count_addr(CNT_SAT));
    apb_access();
    inj_sat = 5'd7;
    apb_release();
    inj_sat = '0;
    expect_reg(count_addr(CNT_SAT), 32'd7, "clear and increment in one clock");

    // an increment in the setup clock is lost to the clear
    apb_setup(1'b1, count_addr(CNT_SAT));
    inj_sat = 5'd3;
    apb_access();
    inj_sat = 5'd0;
    apb_release();
    expect_reg(count_addr(CNT_SAT), 32'd0, "increment before the clear");

    // saturation, preset close to the top
    @(negedge clk);
    u_reg_file.count_q[CNT_CLAMP] = 32'hFFFF_FFC0;
    inj_clamp = 6'd63;
    @(negedge clk);
    inj_clamp = 6'd0;
    expect_reg(count_addr(CNT_CLAMP), 32'hFFFF_FFFF, "counter reaches the top");
    @(negedge clk);
    inj_clamp = 6'd1;
    @(negedge clk);
    inj_clamp = 6'd63;
    @(negedge clk);
    inj_clamp = 6'd0;
    expect_reg(count_addr(CNT_CLAMP), 32'hFFFF_FFFF, "counter saturates");
    write_reg(count_addr(CNT_CLAMP), 32'h0);
    expect_reg(count_addr(CNT_CLAMP), 32'h0, "saturated counter clears");
    write_reg(12'h084, 32'hFFFF_FFFF);
  endtask

  task automatic test_irq();
    data_t rdata;
    $display("interrupts");
    write_reg(12'h084, 32'hFFFF_FFFF);
    write_reg(12'h088, 32'h0);
    @(negedge clk);
    inj_clamp = 6'd2;
    @(negedge clk);
    inj_clamp = 6'd0;
    idle(2);
    check(!irq, "irq_o high while disabled");
    expect_reg(12'h084, 32'h1 << IRQ_BIT_CLAMP, "CLAMP bit");

    // the enable lands at the end of the access clock and irq_o follows one clock later
    write_reg(12'h088, 32'h1 << IRQ_BIT_CLAMP);
    check(!irq, "irq_o rose with the enable write");
    @(negedge clk);
    check(irq, "irq_o not high one clock after the enable");

    // W1C honours strobes and zeros
    write_reg(12'h084, 32'h0);
    check(irq, "writing zero cleared the interrupt");
    write_reg(12'h084, 32'hFFFF_FF00, 4'b1110);
    expect_reg(12'h084, 32'h1 << IRQ_BIT_CLAMP, "W1C outside the strobes");
    write_reg(12'h084, 32'h1 << IRQ_BIT_CLAMP);
    check(irq, "irq_o fell with the clearing write");
    @(negedge clk);
    check(!irq, "irq_o not low one clock after the clear");

    // a clear and a new event in one clock leave the bit set
    apb_setup(1'b1, 12'h084, 32'hFFFF_FFFF);
    apb_access();
    inj_clamp = 6'd1;
    inj_commit_done = 1'b1;
    apb_release();
    inj_clamp = 6'd0;
    inj_commit_done = 1'b0;
    expect_reg(12'h084, (32'h1 << IRQ_BIT_CLAMP) | (32'h1 << IRQ_BIT_COMMIT_DONE),
               "set wins over W1C");
    check(irq, "irq_o low with an enabled bit set");
    @(negedge clk);
    inj_mode_done = 1'b1;
    @(negedge clk);
    inj_mode_done = 1'b0;
    expect_reg(
        12'h084,
        (32'h1 << IRQ_BIT_CLAMP) | (32'h1 << IRQ_BIT_COMMIT_DONE) | (32'h1 << IRQ_BIT_MODE_DONE),
        "MODE_DONE bit");
    @(negedge clk);
    inj_div_ovf = 1'b1;
    @(negedge clk);
    inj_div_ovf = 1'b0;
    read_reg(12'h084, rdata);
    check(rdata[IRQ_BIT_DIV_OVF], "DIV_OVF bit");
    write_reg(12'h088, 32'h0);
    @(negedge clk);
    check(!irq, "irq_o high with every enable cleared");
    write_reg(12'h084, 32'hFFFF_FFFF);
    expect_reg(12'h084, 32'h0, "IRQ_STATUS cleared");
  endtask


  // ABORTS, IMPULSES AND CAPTURE EVENTS
  task automatic test_abort_events();
    data_t rdata;
    data_t want[NUM_ABORT_CAUSES];
    data_t impulses;
    logic [NUM_ABORT_CAUSES-1:0] cause;
    logic [4:0] impulse;
    $display("abort, impulse and capture events");
    clear_counters();
    write_reg(12'h084, 32'hFFFF_FFFF);
    for (int c = 0; c < NUM_ABORT_CAUSES; c++) want[c] = '0;
    impulses = '0;

    // every cause bit of a clock counts once in its own counter
    for (int k = 0; k < 20; k++) begin
      cause   = NUM_ABORT_CAUSES'($urandom());
      impulse = 5'($urandom_range(0, 16));
      @(negedge clk);
      inj_cause   = cause;
      inj_impulse = impulse;
      for (int c = 0; c < NUM_ABORT_CAUSES; c++) want[c] += data_t'(cause[c]);
      impulses += data_t'(impulse);
    end
    @(negedge clk);
    inj_cause   = '0;
    inj_impulse = '0;
    for (int c = 0; c < NUM_ABORT_CAUSES; c++) begin
      expect_reg(count_addr(counter_e'(int'(CNT_ABORT_CLIP) + c)), want[c],
                 $sformatf("CNT_ABORT cause %0d", c));
    end
    expect_reg(count_addr(CNT_IMPULSE), impulses, "CNT_IMPULSE");
    expect_reg(12'h084, 32'h0, "causes without an abort raised an interrupt");

    // ABORT follows the abort pulse, CAPTURE_DONE the capture done pulse
    @(negedge clk);
    inj_abort = 1'b1;
    @(negedge clk);
    inj_abort = 1'b0;
    expect_reg(12'h084, 32'h1 << IRQ_BIT_ABORT, "ABORT bit");
    write_reg(12'h084, 32'h1 << IRQ_BIT_ABORT);
    @(negedge clk);
    inj_capture_done = 1'b1;
    @(negedge clk);
    inj_capture_done = 1'b0;
    expect_reg(12'h084, 32'h1 << IRQ_BIT_CAPTURE_DONE, "CAPTURE_DONE bit");

    // irq_o follows the enabled CAPTURE_DONE one clock after the enable lands
    write_reg(12'h088, 32'h1 << IRQ_BIT_CAPTURE_DONE);
    check(!irq, "irq_o rose with the enable write");
    @(negedge clk);
    check(irq, "irq_o not high for CAPTURE_DONE");
    write_reg(12'h084, 32'h1 << IRQ_BIT_CAPTURE_DONE);
    @(negedge clk);
    check(!irq, "irq_o high after CAPTURE_DONE was cleared");
    write_reg(12'h088, 32'h0);

    // a W1C in the access clock of the event leaves the bit, one in the setup clock does not
    apb_setup(1'b1, 12'h084, 32'hFFFF_FFFF);
    inj_abort = 1'b1;
    apb_access();
    inj_abort = 1'b0;
    inj_capture_done = 1'b1;
    inj_cause = 7'h41;
    inj_impulse = 5'd9;
    apb_release();
    inj_capture_done = 1'b0;
    inj_cause = '0;
    inj_impulse = '0;
    expect_reg(12'h084, 32'h1 << IRQ_BIT_CAPTURE_DONE, "W1C against ABORT and CAPTURE_DONE");

    // a counter clear in the access clock of an event leaves that clock's increment
    apb_setup(1'b1, count_addr(CNT_IMPULSE), '0, 4'b0100);
    inj_impulse = 5'd4;
    apb_access();
    inj_impulse = 5'd11;
    apb_release();
    inj_impulse = '0;
    expect_reg(count_addr(CNT_IMPULSE), 32'd11, "CNT_IMPULSE clear and increment");
    write_reg(12'h084, 32'hFFFF_FFFF);

    // every counter saturates, preset two steps below the top
    @(negedge clk);
    for (int i = 0; i < 16; i++) u_reg_file.count_q[i] = 32'hFFFF_FFFD;
    inj_batch_done = 1'b1;
    inj_abort = 1'b1;
    inj_cause = '1;
    inj_impulse = 5'd16;
    inj_clip = 5'd16;
    inj_sat = 5'd16;
    inj_clamp = 6'd48;
    inj_swap = 1'b1;
    inj_slip = 1'b1;
    inj_rollback = 1'b1;
    repeat (4) @(negedge clk);
    clear_injections();
    for (int i = 0; i < 16; i++) begin
      if (counter_e'(i) != CNT_REJECT) begin
        expect_reg(count_addr(counter_e'(i)), 32'hFFFF_FFFF, $sformatf("CNT %0d saturates", i));
      end
    end
    clear_counters();
    for (int i = 0; i < 16; i++) expect_reg(count_addr(counter_e'(i)), 32'h0, "cleared");
    write_reg(12'h084, 32'hFFFF_FFFF);
  endtask

  // CAPTURE REGISTERS
  // A CAP_DATA read asks once in its first access clock, and an answer of clock v completes it
  // in clock v + 1. With the fastest answer of tic_capture that is clock p + 6.
  task automatic cap_read_check(input int delay, input addr_t addr, input string what);
    data_t rdata;
    int requests;
    cap_delay = delay;
    cap_next_data = $urandom();
    requests = cap_requests;
    read_reg(addr, rdata);
    check(cap_requests == requests + 1, {what, ": not exactly one request"});
    check(cap_request_cycle == last_setup + 1, {what, ": request not in the first access clock"});
    check(cap_request_sel == cap_sel, {what, ": request without CAP_ADDR"});
    check(last_access == last_setup + 2 + delay, $sformatf(
          "%s: answer after %0d clocks completed in clock p + %0d", what, delay,
          last_access - last_setup));
    check_eq(rdata, cap_next_data, {what, ": data"});
  endtask

  task automatic test_capture_regs();
    data_t rdata;
    logic err;
    int requests;
    int iso_cycle;
    int swaps;
    $display("capture registers");
    // CAP_STATUS is the unit's, read only
    for (int k = 0; k < 4; k++) begin
      cap_state = cap_status_t'($urandom());
      expect_reg(12'h304, data_t'(cap_state), "CAP_STATUS");
    end
    requests = cap_requests;
    write_reg(12'h304, 32'h0, 4'b1111, 1'b1);
    write_reg(12'h310, 32'h0, 4'b1111, 1'b1);
    read_reg(12'h314, rdata, 1'b1);
    read_reg(12'h32C, rdata, 1'b1);
    check(cap_requests == requests, "an erroring access asked the capture unit");

    // wait states follow the answer
    write_reg(12'h308, 32'h1ABC);
    cap_read_check(4, 12'h310, "fastest read");
    cap_read_check(1, 12'h310, "answer one clock after the request");
    cap_read_check(4, 12'h313, "CAP_DATA at 0x313");
    for (int k = 0; k < 6; k++) begin
      write_reg(12'h308, $urandom());
      cap_read_check($urandom_range(2, 300), 12'h310, "read with waits");
    end

    // an answer in the clock of the request belongs to an older read
    cap_stale = 1'b1;
    cap_read_check(6, 12'h310, "stale answer in the request clock");
    check(!cap_stale, "stale answer not given");

    // A core reset ends a waiting read with PSLVERR in the next clock, also when the answer
    // comes in the clock of the isolation and when the isolation comes with the request.
    write_reg(12'h308, 32'h0000_0ABC);
    for (int variant = 0; variant < 4; variant++) begin
      int iso_after;
      iso_after = (variant == 3) ? 2 : 9;
      cap_delay = (variant == 1) ? 7 : 200;
      iso_cycle = -1;
      fork
        begin
          apb(1'b0, 12'h310, '0, '0, rdata, err);
        end
        begin
          repeat (iso_after) @(negedge clk);
          core_iso = 1'b1;
          iso_cycle = cyc;
        end
      join
      check(iso_cycle == last_setup + iso_after - 1, "isolation not where it was planned");
      check(err === 1'b1, "waiting read not ended with PSLVERR by the core reset");
      check(last_access == iso_cycle + 1, $sformatf(
            "waiting read ended in clock %0d, isolation in clock %0d", last_access, iso_cycle));
      @(negedge clk);
      core_rst_n = 1'b0;
      idle(2);

      // in core reset CAP_STATUS and CAP_DATA get PSLVERR without wait states
      requests = cap_requests;
      read_reg(12'h304, rdata, 1'b1);
      check(last_access == last_setup + 1, "CAP_STATUS error with wait states");
      read_reg(12'h310, rdata, 1'b1);
      check(last_access == last_setup + 1, "CAP_DATA error with wait states");
      check(cap_requests == requests, "CAP_DATA in core reset asked the capture unit");
      expect_reg(12'h308, 32'h0000_0ABC, "CAP_ADDR lost in core reset");

      // A setup phase in the last clock of the reset is refused, and one in the first clock
      // after it is served.
      cap_state = cap_status_t'($urandom());
      cap_next_data = $urandom();
      cap_delay = 4;
      apb_setup(1'b0, (variant == 1) ? 12'h310 : 12'h304);
      if (variant != 0) leave_core_reset();
      last_setup = cyc;
      apb_access();
      if (variant == 0) leave_core_reset();
      while (!pready) @(negedge clk);
      last_access = cyc;
      rdata = prdata;
      err = pslverr;
      apb_release();
      case (variant)
        0: check(err === 1'b1 && last_access == last_setup + 1,
                 "CAP_STATUS with its setup in core reset not refused at once");
        1: begin
          check(err === 1'b0 && rdata == cap_next_data,
                "CAP_DATA in the first clock after core reset");
          check(last_access == last_setup + 6, "CAP_DATA after core reset not in p + 6");
        end
        default: begin
          check(err === 1'b0 && last_access == last_setup + 1,
                "CAP_STATUS in the first clock after core reset");
          check_eq(rdata, data_t'(cap_state), "CAP_STATUS in the first clock after core reset");
        end
      endcase
      swaps = n_swap;
      pulse_guard();
      wait_swap_count(swaps + 1);
      idle(4);
    end

    // an APB reset abandons a waiting read, and the next read is answered on its own
    cap_delay = 40;
    cap_next_data = 32'hDEAD_0001;
    apb_setup(1'b0, 12'h310);
    apb_access();
    idle(3);
    check(!pready, "read completed before its answer");
    enter_regs_reset();
    psel = 1'b0;
    penable = 1'b0;
    idle(4);
    leave_regs_reset();
    cap_read_check(30, 12'h310, "read after an APB reset in mid-read");
    idle(40);
    write_reg(12'h084, 32'hFFFF_FFFF);
  endtask

  // commit with calibration disabled is immediate
  task automatic test_commit_idle();
    data_t rdata;
    int swaps;
    int apply_cycle;
    $display("commit with calibration disabled");
    // cal_en 1 -> 0 waits for a guard
    write_reg(12'h004, 32'h0);
    check(run_cfg.cal_en, "CTRL write changed the applied settings without a commit");
    swaps = n_swap;
    write_reg(12'h00C, 32'h1);
    idle(300);
    check(n_swap == swaps && n_build == swaps, "commit with calibration on did not wait");
    check(status.commit_pending && run_cfg.cal_en, "commit lost before the guard");
    pulse_guard();
    wait_swap_count(swaps + 1);
    idle(2);
    check(!run_cfg.cal_en && cal_state == CAL_OFF, "calibration not off after the commit");

    // now calibration is off, a commit follows the write
    write_reg(12'h008, 32'h2A);  // all stages in override
    write_reg(12'h100, 32'd70000);
    check(!coef_ok, "coefficients fit before the commit");
    swaps = n_swap;
    write_reg(12'h00C, 32'h1);
    apply_cycle = last_access;
    read_reg(12'h080, rdata);
    check(rdata[3], "COMMIT_PENDING not set right after the write");
    wait_swap_count(swaps + 1);
    check(last_swap - apply_cycle <= COMMIT_IDLE_CLOCKS, "swap later than 128 clocks after write");
    check(last_build > apply_cycle, "build before the write");
    check(run_cfg.stages.gain == STAGE_OVERRIDE && run_cfg.stages.skew == STAGE_OVERRIDE,
          "stages not applied");
    idle(3);
    check(!status.commit_pending, "pending after the swap");
    check(n_commit_done == swaps + 1 && last_commit_done >= last_swap,
          "commit_done not at the swap");
    check(coef_ok, "coefficients not fit with calibration off and all stages in override");
    read_reg(12'h084, rdata);
    check(rdata[IRQ_BIT_COMMIT_DONE], "COMMIT_DONE not raised");
    write_reg(12'h084, 32'hFFFF_FFFF);

    // several writes, each ends in its own swap because each finds nothing pending
    for (int k = 0; k < 4; k++) begin
      swaps = n_swap;
      write_reg(12'h00C, 32'h1);
      apply_cycle = last_access;
      wait_swap_count(swaps + 1);
      check(last_swap - apply_cycle <= COMMIT_IDLE_CLOCKS, "slow commit");
      idle(2);
      check(n_swap == swaps + 1, "more than one swap for one commit");
    end

    // a write while the build runs leaves a second commit
    build_delay = 40;
    swaps = n_swap;
    write_reg(12'h00C, 32'h1);
    idle(4);
    check(build_busy, "build not running");
    write_reg(12'h008, 32'h0);
    write_reg(12'h00C, 32'h1);
    wait_swap_count(swaps + 2);
    idle(4);
    check(n_swap == swaps + 2, "write after the commit point did not give a second swap");
    check(run_cfg.stages.gain == STAGE_AUTO, "second commit lost its settings");
    check(!coef_ok, "coefficients fit after leaving override");
    build_delay = 8;
  endtask

  // commit with calibration enabled lands at the guard
  task automatic test_commit_guard();
    int swaps;
    int builds;
    int guard_cycle;
    $display("commit at the guard");
    // 0 -> 1 is immediate because calibration is still off
    write_reg(12'h004, 32'h1);
    swaps = n_swap;
    write_reg(12'h00C, 32'h1);
    wait_swap_count(swaps + 1);
    idle(2);
    check(run_cfg.cal_en && cal_state == CAL_ACQUIRE, "calibration not acquiring after enable");
    check(!coef_ok, "coefficients fit while acquiring");

    // a guard without a request does nothing
    builds = n_build;
    pulse_guard();
    idle(4);
    check(n_build == builds, "guard without a request built a bank");

    // two writes and a settings change merge into one commit at the guard
    swaps = n_swap;
    write_reg(12'h00C, 32'h1);
    idle(20);
    write_reg(12'h044, 32'd70000);
    write_reg(12'h00C, 32'h1);
    write_reg(12'h140, 32'd123);
    idle(50);
    check(n_build == builds && applied.bounds.gain_max == gain_t'(73728), "commit before guard");
    pulse_guard();
    guard_cycle = last_guard;
    check(applied.bounds.gain_max == gain_t'(70000), "settings not applied at the guard");
    wait_swap_count(swaps + 1);
    idle(2);
    check(last_build == guard_cycle + 1, "build not in the clock after the guard");
    check(n_swap == swaps + 1 && n_build == builds + 1, "merged writes gave more than one swap");
    check(!status.commit_pending, "pending after the merged commit");

    // a write in the clock of the commit point leaves a new commit
    swaps  = n_swap;
    builds = n_build;
    write_reg(12'h00C, 32'h1);
    idle(10);
    apb_setup(1'b1, 12'h00C, 32'h1);
    apb_access();
    guard_start = 1'b1;
    apb_release();
    guard_start = 1'b0;
    wait_swap_count(swaps + 1);
    idle(4);
    check(status.commit_pending, "write at the commit point merged into the old commit");
    check(n_swap == swaps + 1, "second commit did not wait for a guard");
    pulse_guard();
    wait_swap_count(swaps + 2);
    idle(2);
    check(!status.commit_pending && n_build == builds + 2, "second commit not completed");

    // a write one clock before the guard is taken by it, and a setting written in the guard
    // clock is not
    swaps = n_swap;
    apb_setup(1'b1, 12'h00C, 32'h1);
    apb_access();
    apb_setup(1'b1, 12'h008, 32'h3F);
    guard_start = 1'b1;
    apb_access();
    guard_start = 1'b0;
    apb_release();
    wait_swap_count(swaps + 1);
    idle(4);
    check(!status.commit_pending, "write before the guard not taken by it");
    check(run_cfg.stages == '0, "setting written after the commit point was applied");
    write_reg(12'h008, 32'h0);
  endtask

  // UPDATES
  // The update engine is modelled by batch_last and update_done pulses. The guard comes one clock
  // after batch_last and the update a fixed time later, as in the top.
  localparam int UPDATE_DONE_CLOCKS = 100;

  task automatic end_batch(input bit with_guard);
    @(negedge clk);
    batch_last = 1'b1;
    @(negedge clk);
    batch_last  = 1'b0;
    guard_start = with_guard;
    if (with_guard) last_guard = cyc;
    @(negedge clk);
    guard_start = 1'b0;
  endtask

  int done_cycle = -1;

  task automatic finish_update(input bit converged, input bit rejected);
    idle(UPDATE_DONE_CLOCKS);
    @(negedge clk);
    done_cycle = cyc;
    update_done = 1'b1;
    update_converged = converged;
    update_rejected = rejected;
    @(negedge clk);
    update_done = 1'b0;
    update_converged = $urandom();
    update_rejected = $urandom();
  endtask

  // one batch and its update, with the swap it must give
  task automatic run_update(input bit converged, input bit rejected, input cal_state_e want,
                            input string what);
    int swaps;
    int builds;
    int commits;
    data_t rejects_before;
    data_t rejects_after;
    swaps = n_swap;
    builds = n_build;
    commits = n_commit_done;
    read_reg(count_addr(CNT_REJECT), rejects_before);
    end_batch(1'b1);
    check(update_live, {what, ": update not live after the batch"});
    finish_update(converged, rejected);
    wait_swap_count(swaps + 1);
    idle(2);
    check(last_build == done_cycle + 1, {what, ": build not in the clock after update_done"});
    check(n_swap == swaps + 1 && n_build == builds + 1, {what, ": not one build and one swap"});
    check(n_commit_done == commits, {what, ": COMMIT_DONE for an update alone"});
    check(cal_state == want, $sformatf("%s: state %0d, want %0d", what, cal_state, want));
    check(calibrating == (want != CAL_OFF), {what, ": calibrating flag"});
    check(coef_ok == (want == CAL_TRACK), {what, ": coefficient fitness"});
    read_reg(count_addr(CNT_REJECT), rejects_after);
    check_eq(rejects_after, rejects_before + data_t'(rejected), {what, ": CNT_REJECT"});
    read_reg(12'h080, rejects_after);
    check_eq(32'(rejects_after[1:0]), 32'(want), {what, ": STATUS state"});
  endtask

  task automatic expect_irq(input logic [31:0] want, input string what);
    data_t rdata;
    logic [31:0] mask;
    mask = (32'h1 << IRQ_BIT_CONVERGED) | (32'h1 << IRQ_BIT_HOLD) | (32'h1 << IRQ_BIT_ABORT) |
        (32'h1 << IRQ_BIT_COMMIT_DONE);
    read_reg(12'h084, rdata);
    check_eq(rdata & mask, want, what);
    write_reg(12'h084, 32'hFFFF_FFFF);
  endtask

  task automatic test_updates();
    int swaps;
    int builds;
    int loads;
    int guard_cycle;
    int drops;
    $display("updates, states and merged commits");
    check(cal_state == CAL_ACQUIRE, "not acquiring before the updates");
    write_reg(12'h084, 32'hFFFF_FFFF);
    write_reg(count_addr(CNT_REJECT), 32'h0);

    // a batch without a guard commit gives one swap of its own
    run_update(1'b1, 1'b0, CAL_ACQUIRE, "first converged update");
    expect_irq(32'h0, "events of the first converged update");

    // a host commit at the guard merges with the update: load now, build after the update
    swaps = n_swap;
    builds = n_build;
    loads = n_load;
    write_reg(12'h044, 32'd70000);
    write_reg(12'h00C, 32'h1);
    end_batch(1'b1);
    guard_cycle = last_guard;
    idle(2);
    check(applied.bounds.gain_max == gain_t'(70000), "settings not applied at the merged guard");
    check(n_load == loads + 1 && n_build == builds, "merged commit did not load alone");
    check(status.commit_pending, "merged commit not pending until its swap");
    finish_update(1'b1, 1'b0);
    wait_swap_count(swaps + 1);
    idle(2);
    check(n_swap == swaps + 1 && n_build == builds + 1, "merged commit gave more than one swap");
    check(!status.commit_pending, "merged commit still pending after its swap");
    check(last_commit_done == last_swap + 1, "COMMIT_DONE not with the merged swap");
    check(cal_state == CAL_TRACK && coef_ok, "two converged updates did not reach track");
    expect_irq((32'h1 << IRQ_BIT_CONVERGED) | (32'h1 << IRQ_BIT_COMMIT_DONE),
               "events of the merged update");
    check(guard_cycle > 0, "guard not seen");

    // track stays on an update that is not converged, a rejected one holds
    run_update(1'b0, 1'b0, CAL_TRACK, "unconverged update in track");
    run_update(1'b1, 1'b1, CAL_HOLD, "rejected update in track");
    expect_irq((32'h1 << IRQ_BIT_HOLD) | (32'h1 << IRQ_BIT_ABORT), "HOLD from track");
    run_update(1'b1, 1'b1, CAL_HOLD, "rejected update in hold");
    expect_irq(32'h1 << IRQ_BIT_ABORT, "no second HOLD in hold, ABORT for the reject");
    run_update(1'b0, 1'b0, CAL_TRACK, "accepted update ends the hold in track");
    expect_irq(32'h1 << IRQ_BIT_CONVERGED, "CONVERGED on the return to track");

    // a mode change at the guard drops the update and restarts acquisition
    drops = n_update_drop;
    write_reg(12'h004, 32'h3);
    write_reg(12'h00C, 32'h1);
    swaps = n_swap;
    end_batch(1'b1);
    idle(2);
    check(!update_live, "mode change did not drop the update");
    check(n_update_drop == drops + 1 && n_ref_clear > 0, "no update drop or reference clear");
    check(cal_state == CAL_ACQUIRE, "mode change did not restart acquisition");
    wait (drain_prev && !drain);
    wait_swap_count(swaps + 1);
    idle(4);
    check(n_swap == swaps + 1, "dropped update still swapped");
    write_reg(12'h084, 32'hFFFF_FFFF);

    // a hold entered from acquire returns to acquire, and the run starts again there
    run_update(1'b1, 1'b1, CAL_HOLD, "rejected update in acquire");
    run_update(1'b1, 1'b0, CAL_ACQUIRE, "accepted update ends the hold in acquire");
    run_update(1'b1, 1'b0, CAL_TRACK, "second converged update after the hold");
    expect_irq((32'h1 << IRQ_BIT_HOLD) | (32'h1 << IRQ_BIT_ABORT) | (32'h1 << IRQ_BIT_CONVERGED),
               "events around the hold");

    // a converged update that updates nothing still counts, a rejected one breaks the run
    write_reg(12'h004, 32'h1);
    write_reg(12'h00C, 32'h1);
    swaps = n_swap;
    end_batch(1'b1);
    wait (drain_prev && !drain);
    wait_swap_count(swaps + 1);
    idle(4);
    check(cal_state == CAL_ACQUIRE, "mode change back did not restart acquisition");
    run_update(1'b1, 1'b0, CAL_ACQUIRE, "first update in 16-way mode");
    run_update(1'b0, 1'b0, CAL_ACQUIRE, "unconverged update breaks the run");
    run_update(1'b1, 1'b0, CAL_ACQUIRE, "run starts again");
    run_update(1'b1, 1'b0, CAL_TRACK, "run of two");

    // disabling calibration at the guard drops the update as well
    drops = n_update_drop;
    write_reg(12'h004, 32'h0);
    write_reg(12'h00C, 32'h1);
    swaps = n_swap;
    end_batch(1'b1);
    idle(2);
    check(!update_live && n_update_drop == drops + 1, "disable did not drop the update");
    wait_swap_count(swaps + 1);
    idle(4);
    check(cal_state == CAL_OFF && !coef_ok, "calibration not off after the disable");
    write_reg(12'h084, 32'hFFFF_FFFF);

    // and enabling it again restarts from acquire
    write_reg(12'h004, 32'h1);
    write_reg(12'h00C, 32'h1);
    wait_swap_count(swaps + 2);
    idle(2);
    check(cal_state == CAL_ACQUIRE, "enable did not give acquire");
    write_reg(12'h044, 32'd73728);
    write_reg(12'h00C, 32'h1);
    pulse_guard();
    wait_swap_count(swaps + 3);
    idle(2);
  endtask

  // ROLLBACK
  // The core control issues every rollback with a build. It drops the update in flight when the
  // host asks for it and replaces the update of a rejected batch when ROLLBACK_AUTO is applied.
  task automatic expect_rollbacks(input data_t want, input string what);
    data_t rdata;
    read_reg(count_addr(CNT_ROLLBACK), rdata);
    check_eq(rdata, want, {what, ": CNT_ROLLBACK"});
  endtask

  task automatic commit_now(input logic [31:0] ctrl);
    int swaps;
    swaps = n_swap;
    write_reg(12'h004, ctrl);
    write_reg(12'h00C, 32'h1);
    if (run_cfg.cal_en) pulse_guard();
    if (run_cfg.mode != mode_e'(ctrl[1])) wait (drain_prev && !drain);
    wait_swap_count(swaps + 1);
    idle(4);
    check(!status.commit_pending && applied.rollback_auto == ctrl[2],
          "settings for the rollback cases not applied");
  endtask

  task automatic test_rollback();
    data_t rdata;
    int swaps;
    int builds;
    int loads;
    int rollbacks;
    int commits;
    int drops;
    int accepts;
    int snapshots;
    int first_cycle;
    int guard_cycle;
    int apply_cycle;
    cal_state_e state_before;
    $display("rollback");
    write_reg(12'h084, 32'hFFFF_FFFF);
    write_reg(count_addr(CNT_ROLLBACK), 32'h0);

    // the batch copy is taken in the clock after the first accumulated beat
    snapshots = n_snapshot;
    @(negedge clk);
    batch_first = 1'b1;
    first_cycle = cyc;
    @(negedge clk);
    batch_first = 1'b0;
    idle(2);
    check(n_snapshot == snapshots + 1 && last_snapshot == first_cycle + 1,
          "snapshot not in the clock after batch_first");

    // a host rollback while calibrating waits for the guard, drops the update in flight and
    // builds at once, without a load
    rollbacks = n_rollback;
    swaps = n_swap;
    builds = n_build;
    loads = n_load;
    commits = n_commit_done;
    drops = n_update_drop;
    state_before = cal_state;
    write_reg(12'h00C, 32'h2);
    check(!status.commit_pending, "a rollback alone set COMMIT_PENDING");
    idle(40);
    check(n_rollback == rollbacks && n_build == builds, "rollback before the guard");
    end_batch(1'b1);
    guard_cycle = last_guard;
    check(!status.commit_pending, "COMMIT_PENDING after the commit point of a rollback alone");
    idle(2);
    check(n_rollback == rollbacks + 1 && last_rollback == guard_cycle + 1,
          "host rollback not in the clock after the guard");
    check(last_build == guard_cycle + 1 && n_load == loads, "host rollback without its own build");
    check(!update_live && n_update_drop == drops + 1, "host rollback did not drop the update");
    wait_swap_count(swaps + 1);
    idle(3);
    check(n_swap == swaps + 1 && n_build == builds + 1, "host rollback not one build and swap");
    check(n_commit_done == commits, "COMMIT_DONE for a rollback alone");
    check(cal_state == state_before, "host rollback changed the calibration state");
    expect_rollbacks(32'd1, "host rollback at the guard");
    read_reg(12'h084, rdata);
    check(rdata[IRQ_BIT_ROLLBACK] && !rdata[IRQ_BIT_COMMIT_DONE], "interrupts of a host rollback");
    write_reg(12'h084, 32'hFFFF_FFFF);

    // a COMMIT write without the strobe of byte 0 rolls nothing back
    rollbacks = n_rollback;
    write_reg(12'h00C, 32'h2, 4'b1110);
    pulse_guard();
    idle(80);
    check(n_rollback == rollbacks && !status.commit_pending, "rollback without its strobe");

    // automatic rollback, applied at a commit
    commit_now(32'h5);
    check(cal_state == CAL_ACQUIRE, "not acquiring before the automatic rollbacks");
    rollbacks = n_rollback;
    accepts = n_accept;
    run_update(1'b1, 1'b0, CAL_ACQUIRE, "accepted update with automatic rollback");
    check(n_rollback == rollbacks, "rollback after an accepted update");
    check(n_accept == accepts + 1 && last_accept == last_swap + 1,
          "last-good not taken in the clock after the accepted swap");
    accepts = n_accept;
    run_update(1'b1, 1'b1, CAL_HOLD, "rejected update with automatic rollback");
    check(n_rollback == rollbacks + 1 && last_rollback == done_cycle + 1,
          "automatic rollback not with the build of the rejected update");
    check(n_accept == accepts, "last-good taken from a rejected batch");
    expect_rollbacks(32'd2, "automatic rollback");
    read_reg(12'h084, rdata);
    check(rdata[IRQ_BIT_ROLLBACK] && rdata[IRQ_BIT_HOLD], "interrupts of an automatic rollback");
    write_reg(12'h084, 32'hFFFF_FFFF);
    run_update(1'b0, 1'b0, CAL_ACQUIRE, "accepted update ends the hold");
    check(n_rollback == rollbacks + 1 && n_accept == accepts + 1, "update after the hold");

    // a rejected update without ROLLBACK_AUTO keeps its candidates
    commit_now(32'h1);
    rollbacks = n_rollback;
    run_update(1'b1, 1'b1, CAL_HOLD, "rejected update without automatic rollback");
    check(n_rollback == rollbacks, "rollback without ROLLBACK_AUTO");
    run_update(1'b1, 1'b0, CAL_ACQUIRE, "accepted update ends the second hold");
    expect_rollbacks(32'd2, "rejected update without automatic rollback");

    // with calibration off a rollback lands within the idle bound, and a second one written
    // during the first one's build waits for its swap
    commit_now(32'h0);
    check(cal_state == CAL_OFF, "calibration not off for the idle rollbacks");
    write_reg(12'h084, 32'hFFFF_FFFF);
    swaps = n_swap;
    loads = n_load;
    rollbacks = n_rollback;
    build_delay = 40;
    write_reg(12'h00C, 32'h2);
    apply_cycle = last_access;
    idle(4);
    check(build_busy && n_rollback == rollbacks + 1, "idle rollback not under way");
    write_reg(12'h00C, 32'h2);
    wait_swap_count(swaps + 1);
    check(last_swap - apply_cycle <= COMMIT_IDLE_CLOCKS, "idle rollback later than 128 clocks");
    wait_swap_count(swaps + 2);
    idle(4);
    build_delay = 8;
    check(n_rollback == rollbacks + 2 && n_swap == swaps + 2 && n_load == loads,
          "two idle rollbacks not two builds and swaps");
    check(last_rollback == last_build, "idle rollback without its build");
    expect_rollbacks(32'd4, "idle rollbacks");

    // APPLY and ROLLBACK in one write: rollback, load and build in one clock, one swap
    swaps = n_swap;
    commits = n_commit_done;
    rollbacks = n_rollback;
    write_reg(12'h008, 32'h2A);
    write_reg(12'h00C, 32'h3);
    apply_cycle = last_access;
    wait_swap_count(swaps + 1);
    idle(4);
    check(last_rollback == last_load && last_load == last_build && last_build > apply_cycle,
          "apply and rollback not in one clock");
    check(n_swap == swaps + 1 && n_rollback == rollbacks + 1 && n_commit_done == commits + 1,
          "apply and rollback not one swap");
    check(run_cfg.stages.gain == STAGE_OVERRIDE, "settings of the merged write not applied");
    read_reg(12'h084, rdata);
    check(rdata[IRQ_BIT_ROLLBACK] && rdata[IRQ_BIT_COMMIT_DONE],
          "interrupts of apply and rollback");
    write_reg(12'h084, 32'hFFFF_FFFF);
    write_reg(12'h008, 32'h0);

    // with a mode change the rollback waits for the switch and goes with its load
    swaps = n_swap;
    rollbacks = n_rollback;
    write_reg(12'h004, 32'h2);
    write_reg(12'h00C, 32'h3);
    wait (!drain_prev && drain);
    idle(4);
    check(n_rollback == rollbacks, "rollback before the mode switch");
    wait (drain_prev && !drain);
    wait_swap_count(swaps + 1);
    idle(4);
    check(n_rollback == rollbacks + 1 && last_rollback == last_mode_move &&
          last_load == last_mode_move, "rollback not at the mode switch");
    check(n_swap == swaps + 1, "mode change with rollback not one swap");
    expect_rollbacks(32'd6, "rollback with a mode change");

    // back to calibration in 16-way mode
    commit_now(32'h1);
    check(cal_state == CAL_ACQUIRE && run_cfg.mode == MODE_16WAY, "calibration not back on");
    write_reg(12'h084, 32'hFFFF_FFFF);
  endtask

  // ABORTS
  // Qualification is modelled by an abort pulse that raises the hold. An abort enters hold, an
  // update of a batch that started before it cannot end the hold, and commits while the framer
  // is held take effect within the idle bound without a guard.
  task automatic abort_now();
    @(negedge clk);
    qual_abort = 1'b1;
    qual_hold  = 1'b1;
    @(negedge clk);
    qual_abort = 1'b0;
  endtask

  task automatic release_hold();
    @(negedge clk);
    qual_hold = 1'b0;
    @(negedge clk);
    batch_first = 1'b1;
    @(negedge clk);
    batch_first = 1'b0;
  endtask

  task automatic held_commit(input logic [31:0] command, input string what);
    int swaps;
    int apply_cycle;
    swaps = n_swap;
    write_reg(12'h00C, command);
    apply_cycle = last_access;
    wait_swap_count(swaps + 1);
    check(last_swap - apply_cycle <= COMMIT_IDLE_CLOCKS, {what, ": swap later than the bound"});
    idle(3);
    check(n_swap == swaps + 1 && !status.commit_pending, {what, ": not one swap"});
  endtask

  // Two commits back to back from calibration off, or while held, so that a guard starts while
  // the first one builds. The second commit takes that guard once the first has swapped.
  task automatic guard_after_build(input string what);
    int swaps;
    int first_swap;
    swaps = n_swap;
    write_reg(12'h00C, 32'h1);
    write_reg(12'h00C, 32'h1);
    check(build_busy && status.commit_pending, {what, ": second commit not behind a build"});
    qual_hold = 1'b0;
    pulse_guard();
    check(n_swap == swaps && status.commit_pending, {what, ": first commit swapped at the guard"});
    wait_swap_count(swaps + 1);
    first_swap = last_swap;
    wait_swap_count(swaps + 2);
    idle(3);
    check(last_load > first_swap && last_load <= first_swap + 3,
          $sformatf("%s: second load in clock %0d, first swap in clock %0d", what, last_load,
                    first_swap));
    check(last_build == last_load && n_swap == swaps + 2 && !status.commit_pending,
          {what, ": second commit not one build and one swap"});
  endtask

  task automatic test_commit_guard_wait();
    $display("commit behind an earlier swap at a guard start");
    build_delay = 40;
    commit_now(32'h0);
    write_reg(12'h004, 32'h1);
    guard_after_build("enable");
    check(run_cfg.cal_en && cal_state == CAL_ACQUIRE, "enable: not acquiring");

    abort_now();
    check(cal_state == CAL_HOLD, "abort did not hold");
    guard_after_build("hold");
    check(cal_state == CAL_HOLD, "commits while held left hold");

    commit_now(32'h0);
    commit_now(32'h1);
    build_delay = 8;
  endtask

  task automatic test_aborts();
    data_t rdata;
    int rollbacks;
    int swaps;
    int commits;
    int abort_cycle;
    $display("aborts and holds");
    commit_now(32'h0);
    commit_now(32'h1);
    write_reg(12'h084, 32'hFFFF_FFFF);
    write_reg(count_addr(CNT_ROLLBACK), 32'h0);
    check(cal_state == CAL_ACQUIRE, "enable did not give acquire");

    // an abort in acquire holds, and the return needs a converged run of two again
    run_update(1'b1, 1'b0, CAL_ACQUIRE, "first converged update before the abort");
    abort_now();
    check(cal_state == CAL_HOLD && !coef_ok, "abort in acquire did not hold");
    expect_irq(32'h1 << IRQ_BIT_HOLD, "HOLD on an abort");
    release_hold();
    run_update(1'b1, 1'b0, CAL_ACQUIRE, "accepted update ends the abort hold in acquire");
    run_update(1'b1, 1'b0, CAL_TRACK, "second converged update after the abort");

    // an update that runs at the abort cannot end the hold
    end_batch(1'b1);
    abort_now();
    check(cal_state == CAL_HOLD, "abort in track did not hold");
    swaps = n_swap;
    finish_update(1'b1, 1'b0);
    wait_swap_count(swaps + 1);
    idle(3);
    check(cal_state == CAL_HOLD, "update of a batch from before the abort ended the hold");

    // commits and rollbacks while held need no guard
    commits = n_commit_done;
    rollbacks = n_rollback;
    write_reg(12'h044, 32'd70000);
    held_commit(32'h1, "apply while held");
    check(applied.bounds.gain_max == gain_t'(70000) && n_commit_done == commits + 1,
          "apply while held not applied");
    held_commit(32'h2, "host rollback while held");
    check(n_rollback == rollbacks + 1, "host rollback while held not issued");
    check(cal_state == CAL_HOLD, "commit while held left hold");
    release_hold();
    run_update(1'b0, 1'b0, CAL_TRACK, "accepted update returns to track");
    expect_irq((32'h1 << IRQ_BIT_HOLD) | (32'h1 << IRQ_BIT_CONVERGED) |
               (32'h1 << IRQ_BIT_COMMIT_DONE), "events around the held commits");

    // a commit written while an update runs in the hold waits for that update's swap
    end_batch(1'b1);
    abort_now();
    swaps = n_swap;
    write_reg(12'h00C, 32'h1);
    idle(20);
    check(n_swap == swaps && status.commit_pending, "held commit did not wait for the update");
    finish_update(1'b1, 1'b0);
    wait_swap_count(swaps + 2);
    idle(3);
    check(n_swap == swaps + 2 && !status.commit_pending, "update and held commit not two swaps");
    release_hold();
    run_update(1'b1, 1'b0, CAL_TRACK, "back to track before the automatic rollbacks");

    // with ROLLBACK_AUTO an abort rolls back through its own build and swap
    commit_now(32'h5);
    write_reg(12'h084, 32'hFFFF_FFFF);
    rollbacks = n_rollback;
    swaps = n_swap;
    commits = n_commit_done;
    abort_now();
    abort_cycle = cyc;
    wait_swap_count(swaps + 1);
    check(last_swap - abort_cycle <= COMMIT_IDLE_CLOCKS, "abort rollback later than the bound");
    idle(3);
    check(n_rollback == rollbacks + 1 && last_rollback == last_build, "abort did not roll back");
    check(n_commit_done == commits && n_swap == swaps + 1, "abort rollback not a swap alone");
    read_reg(count_addr(CNT_ROLLBACK), rdata);
    check(rdata != 0, "abort rollback not counted");
    check(cal_state == CAL_HOLD, "abort with ROLLBACK_AUTO did not hold");
    release_hold();
    run_update(1'b1, 1'b0, CAL_TRACK, "accepted update after the abort rollback");

    // an abort while an update runs rolls back after that update's swap
    end_batch(1'b1);
    abort_now();
    rollbacks = n_rollback;
    swaps = n_swap;
    idle(20);
    check(n_rollback == rollbacks, "abort rollback did not wait for the update");
    finish_update(1'b1, 1'b0);
    wait_swap_count(swaps + 2);
    idle(3);
    check(n_rollback == rollbacks + 1 && n_swap == swaps + 2, "rollback after the update's swap");

    // a rejected update in the same hold shares its rollback with the abort
    release_hold();
    end_batch(1'b1);
    abort_now();
    rollbacks = n_rollback;
    swaps = n_swap;
    finish_update(1'b1, 1'b1);
    wait_swap_count(swaps + 1);
    idle(40);
    check(n_rollback == rollbacks + 1 && n_swap == swaps + 1,
          "rejected update and abort not one rollback");
    release_hold();
    run_update(1'b1, 1'b0, CAL_TRACK, "accepted update after the shared rollback");
    commit_now(32'h1);
  endtask

  task automatic test_mode_change(input logic cal_en);
    int swaps;
    int builds;
    int guard_cycle;
    int apply_cycle;
    int mode_dones;
    data_t rdata;
    mode_e target;
    $display("mode change, calibration %0d", cal_en);
    target = mode_e'(!run_cfg.mode);
    swaps = n_swap;
    builds = n_build;
    mode_dones = n_mode_done;
    write_reg(12'h084, 32'hFFFF_FFFF);
    write_reg(12'h004, {29'b0, 1'b0, target, cal_en});
    write_reg(12'h00C, 32'h1);
    apply_cycle = last_access;
    if (cal_en) begin
      idle(30);
      check(!drain, "drain before the guard");
      pulse_guard();
      guard_cycle = last_guard;
    end
    wait (!drain_prev && drain);
    @(posedge clk);
    @(negedge clk);
    if (cal_en) check(last_drain_rise == guard_cycle + 1, "drain not right after the guard");
    else check(last_drain_rise <= apply_cycle + 3, "drain late after the write");
    check(run_cfg.mode != target, "mode applied at the commit point");

    // a write during the drain waits for the drain to end
    write_reg(12'h00C, 32'h1);
    wait (drain_prev && !drain);
    @(posedge clk);
    @(negedge clk);
    check(last_drain_fall - last_drain_rise == MODE_DRAIN_CLOCKS, "drain length");
    check(last_mode_move - last_drain_rise == LATENCY, "mode switch not LATENCY after drain");
    check(run_cfg.mode == target, "mode not applied");
    check(n_build == builds + 1 && last_build == last_mode_move, "build not at the mode switch");
    check(n_swap == swaps + 1 && last_swap < last_drain_fall, "swap not inside the drain");
    check(n_mode_done == mode_dones + 1 && last_mode_done == last_drain_fall,
          "mode_done not when beats resume");
    read_reg(12'h084, rdata);
    check(rdata[IRQ_BIT_MODE_DONE] && rdata[IRQ_BIT_COMMIT_DONE], "MODE_DONE or COMMIT_DONE");
    read_reg(12'h080, rdata);
    check(rdata[2] == target, "STATUS mode");
    if (cal_en) pulse_guard();
    wait_swap_count(swaps + 2);
    idle(4);
    check(n_build == builds + 2 && !drain && !status.commit_pending, "write during the drain");
    check(last_build > last_drain_fall, "second commit inside the drain");
  endtask

  // An abort under ROLLBACK_AUTO gives a pending mode commit its commit point, so its rollback
  // waits for the drain, and an APPLY is written during the drain. Both take the clock after
  // the drain as their commit point, with one load, one rollback, one build and one swap.
  task automatic test_drain_rollback_apply(input logic cal_en);
    data_t rdata;
    int swaps;
    int loads;
    int rollbacks;
    mode_e start_mode;
    mode_e target;
    $display("abort rollback and apply behind a mode drain, calibration %0d", cal_en);
    start_mode = run_cfg.mode;
    target = mode_e'(!start_mode);
    commit_now({29'b0, 1'b1, start_mode, 1'b1});
    write_reg(12'h004, {29'b0, 1'b1, target, cal_en});
    write_reg(12'h00C, 32'h1);
    check(status.commit_pending && !drain, "mode commit taken before the abort");
    swaps = n_swap;
    abort_now();
    wait (!drain_prev && drain);
    wait_swap_count(swaps + 1);
    check(drain, "mode commit swapped after the drain");
    write_reg(12'h084, 32'hFFFF_FFFF);
    write_reg(count_addr(CNT_SWAP), 32'h0);
    write_reg(count_addr(CNT_ROLLBACK), 32'h0);
    loads = n_load;
    rollbacks = n_rollback;
    write_reg(12'h004, {29'b0, 1'b1, target, 1'b0});
    write_reg(12'h00C, 32'h1);
    check(drain, "apply written after the drain");
    wait (drain_prev && !drain);
    @(posedge clk);
    @(negedge clk);
    read_reg(12'h080, rdata);
    check(rdata[3] && n_swap == swaps + 1, "commit pending cleared before the swap");
    wait_swap_count(swaps + 2);
    idle(4);
    check(n_load == loads + 1 && n_rollback == rollbacks + 1 && last_load == last_rollback &&
          last_build == last_load && last_load == last_drain_fall + 1,
          $sformatf("load %0d, rollback %0d and build %0d, expected %0d", last_load,
                    last_rollback, last_build, last_drain_fall + 1));
    check(n_swap == swaps + 2 && !status.commit_pending && !run_cfg.cal_en,
          "rollback and apply not one swap");
    expect_reg(count_addr(CNT_SWAP), 32'h1, "CNT_SWAP of the shared swap");
    expect_rollbacks(32'h1, "shared swap");
    read_reg(12'h084, rdata);
    check(rdata[IRQ_BIT_ROLLBACK] && rdata[IRQ_BIT_COMMIT_DONE], "ROLLBACK or COMMIT_DONE");
    qual_hold = 1'b0;
    commit_now({29'b0, 1'b0, start_mode, 1'b0});
  endtask

  task automatic test_core_reset();
    data_t rdata;
    int swaps;
    int clips;
    $display("core reset");
    // settings requested but not committed
    write_reg(12'h004, 32'h2);  // calibration off, 8-way
    write_reg(12'h008, 32'h2A);
    write_reg(12'h084, 32'hFFFF_FFFF);
    read_reg(count_addr(CNT_CLIP), rdata);
    clips = rdata;
    store[3].gain = gain_t'(-5);
    enter_core_reset();
    inj_clip = 5'd9;
    inj_commit_done = 1'b1;
    read_reg(12'h080, rdata);
    check_eq(rdata, STATUS_CORE_RESET, "STATUS in core reset");
    read_reg(12'h20C, rdata, 1'b1);
    check_eq(rdata, 32'h0, "LIVE read data in core reset");
    read_reg(12'h24C, rdata, 1'b1);
    read_reg(12'h28C, rdata, 1'b1);
    inj_clip = '0;
    inj_commit_done = 1'b0;
    expect_reg(count_addr(CNT_CLIP), clips, "counter counted in core reset");
    expect_reg(12'h084, 32'h0, "interrupt raised in core reset");
    expect_reg(12'h004, 32'h2, "CTRL lost in core reset");
    swaps = n_swap;
    @(negedge clk);
    leave_core_reset();
    // first clock after release, settings taken at once
    #0.1;
    check(run_cfg == {req.cal_en, req.mode, req.stages},
          "requested settings not applied at once");
    check(applied == APPLIED_RESET, "settings for tic_coef not at reset values in the first clock");
    @(negedge clk);
    check(applied == req && run_cfg.mode == MODE_8WAY, "applied lost after the first clock");
    check(status.commit_pending, "no commit pending after core reset");
    check(!drain, "core reset drained");
    read_reg(12'h20C, rdata);
    check_eq(rdata, 32'hFFFF_FFFB, "LIVE_GAIN[3]");
    wait_swap_count(swaps + 1);
    idle(2);
    check(!status.commit_pending && !drain, "post-reset commit");
    check(coef_ok, "coefficients not fit with calibration off and overrides");
    store[3].gain = GAIN_ONE;
  endtask

  task automatic test_regs_reset();
    applied_t held;
    int swaps;
    data_t rdata;
    $display("register file reset");
    held = applied;
    write_reg(12'h088, 32'h3FF);
    enter_regs_reset();
    idle(2);
    check(!pready, "PREADY high in register file reset");
    check(applied == held, "core followed the register file into reset");
    check(req.cal_en && req.mode == MODE_16WAY, "requested settings not at reset values");
    idle(6);
    check(n_build == n_swap && !status.commit_pending, "commit during register file reset");
    check(applied == held, "core changed applied settings during the register file reset");
    swaps = n_swap;
    // a transfer may start in the first clock after release
    apb_setup(1'b0, 12'h004);
    leave_regs_reset();
    @(negedge clk);
    check(cmd.apply, "no automatic apply after register file reset");
    penable = 1'b1;
    check(pready && !pslverr && prdata == RESET_CTRL, "first transfer after release");
    apb_release();
    check(!irq, "interrupt enables survived the reset");
    // calibration was off, so the reset values commit with a mode change drain
    wait (drain_prev && !drain);
    wait_swap_count(swaps + 1);
    idle(2);
    check(n_swap == swaps + 1, "automatic apply gave more than one swap");
    check(applied == req && run_cfg.cal_en && run_cfg.mode == MODE_16WAY,
          "reset values not applied");
    read_reg(count_addr(CNT_SWAP), rdata);
    check_eq(rdata, 32'd1, "CNT_SWAP after the automatic apply");
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    build_delay = 2 + ($urandom() % (BUILD_DELAY_MAX - 2));
    $display("seed %0d, build delay %0d", seed, build_delay);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    guard_start = 1'b0;
    qual_hold = 1'b0;
    qual_abort = 1'b0;
    clear_injections();
    cap_state = '0;
    cap_valid = 1'b0;
    cap_data = '0;
    cap_next_data = '0;
    batch_first = 1'b0;
    batch_last = 1'b0;
    update_done = 1'b0;
    update_converged = 1'b0;
    update_rejected = 1'b0;
    for (int m = 0; m < NUM_CHANNELS; m++) store[m] = neutral_chan_param();
    regs_rst_n = 1'b0;
    regs_iso   = 1'b1;
    core_rst_n = 1'b0;
    core_iso   = 1'b1;

    test_power_up();
    test_read_write();
    test_errors();
    test_counters();
    test_irq();
    test_abort_events();
    test_capture_regs();
    test_commit_idle();
    test_commit_guard();
    test_commit_guard_wait();
    test_updates();
    test_rollback();
    test_aborts();
    test_mode_change(1'b1);
    write_reg(12'h004, 32'h2);
    write_reg(12'h00C, 32'h1);
    pulse_guard();
    idle(80);
    check(!run_cfg.cal_en && !status.commit_pending, "calibration not off before the next test");
    test_mode_change(1'b0);
    test_drain_rollback_apply(1'b1);
    test_drain_rollback_apply(1'b0);
    test_core_reset();
    test_regs_reset();
    check(!load_build_mismatch, "load and build not paired");
    check(!rollback_without_build, "rollback without a build");

    $display("%0d checks", checks);
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

  initial begin
    #2_000_000;
    $display("FAIL: timeout");
    $finish;
  end

endmodule
