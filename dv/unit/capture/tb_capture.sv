// Unit testbench of tic_capture against a clock-exact model of the capture, history and read rules.
module tb_capture;

  import tic_pkg::*;
  import tic_capture_pkg::*;

  localparam int DELAY = GOCORR_LATENCY + SKEWCORR_LATENCY;  // as tic_top sets CORR_DELAY
  localparam int WORDS = 256;
  localparam int SLICES = 8;
  localparam int RECORDS = 64;
  localparam int RECORD_WORDS = 4;
  localparam int READ_CLOCKS = 3;  // from the clock a read takes its port to read_valid_o
  localparam int HIST_SPACING_MIN = 4;
  localparam int RAW_HISTORY = 128;

  localparam int RAM_RAW = 0;
  localparam int RAM_CORR = 1;
  localparam int RAM_HIST = 2;
  localparam int RAM_NONE = 3;

  typedef logic [255:0] word_t;
  typedef logic [31:0] slice_t;

  // DUT
  logic clk;
  logic rst_n = 1'b0;
  cap_ctrl_t ctrl = '0;
  cap_trig_t trig = '0;
  logic raw_slot = 1'b0;
  lanes_t raw_data = '0;
  lanes_t corr_data = '0;
  logic swap = 1'b0;
  logic bank_sel = 1'b0;
  logic [EPOCH_W-1:0] epoch = '0;
  bank_t bank_a;
  bank_t bank_b;
  logic read_req = 1'b0;
  cap_sel_t read_sel = '0;
  logic read_valid;
  slice_t read_data;
  cap_status_t status;
  logic done;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  tic_capture #(
      .CORR_DELAY(DELAY)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .ctrl_i      (ctrl),
      .trig_i      (trig),
      .raw_slot_i  (raw_slot),
      .raw_data_i  (raw_data),
      .corr_data_i (corr_data),
      .swap_i      (swap),
      .bank_sel_i  (bank_sel),
      .epoch_i     (epoch),
      .bank_a_i    (bank_a),
      .bank_b_i    (bank_b),
      .read_req_i  (read_req),
      .read_sel_i  (read_sel),
      .read_valid_o(read_valid),
      .read_data_o (read_data),
      .status_o    (status),
      .done_o      (done)
  );

  // RANDOM VALUES
  function automatic word_t random_word();
    word_t value;
    for (int part = 0; part < 8; part++) value[32*part+:32] = $urandom;
    return value;
  endfunction

  function automatic bank_t random_bank();
    bank_t value;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      value[lane].gain = gain_t'($urandom);
      value[lane].offset = offset_t'($urandom);
      value[lane].r = skew_t'($urandom);
      value[lane].q = skew_t'($urandom);
      value[lane].c = skew_t'($urandom);
    end
    return value;
  endfunction

  // MODEL
  // State after the clock just processed, so the outputs of the next clock. A word is known once
  // a write has reached it after the last core reset.
  longint cycle = 0;
  word_t mem[3][WORDS];
  bit known[3][WORDS];

  bit m_busy;
  bit m_done;
  bit m_missed;
  bit [2:0] m_source;  // host, batch abort, slip in bits 0 to 2
  bit m_done_pulse;
  int raw_left;
  int raw_addr;
  longint corr_at[$];
  int corr_addr[$];

  int hist_left;
  int hist_word;
  int hist_rec;
  bit hist_full;
  word_t hist_record[RECORD_WORDS];

  bit rd_open;
  bit rd_served;
  bit rd_host;
  longint rd_req_at;
  longint rd_valid_at;
  int rd_ram;
  int rd_word;
  int rd_slice;
  slice_t rd_data;
  bit rd_known;

  // coverage
  int errors = 0;
  int checked_reads = 0;
  int unknown_reads = 0;
  int waited_reads[4];
  int max_wait = 0;
  int starts[3];
  int multi_starts = 0;
  int disabled_triggers = 0;
  int missed_triggers = 0;
  int captures_done = 0;
  int records = 0;
  int ring_wraps = 0;
  int resets_mid_capture = 0;
  int resets_mid_record = 0;
  int resets_with_read = 0;
  int reads_in_valid_clock = 0;
  int late_starts = 0;
  int replaced_reads = 0;

  function automatic void error(string text);
    errors++;
    if (errors <= 20) $display("ERROR: cycle %0d %s", cycle, text);
  endfunction

  // A record holds lanes 4k to 4k + 3 in word k, 64 bits a lane from the lane's LSB: gain in
  // 17:0, offset in 37:18, r in 55:38 and the epoch in 63:56.
  function automatic void build_record(bank_t bank, logic [7:0] epoch_value);
    logic [63:0] lane_bits;
    for (int word = 0; word < RECORD_WORDS; word++) begin
      for (int index = 0; index < 4; index++) begin
        lane_bits = '0;
        lane_bits[17:0] = bank[4*word+index].gain;
        lane_bits[37:18] = bank[4*word+index].offset;
        lane_bits[55:38] = bank[4*word+index].r;
        lane_bits[63:56] = epoch_value;
        hist_record[word][64*index+:64] = lane_bits;
      end
    end
  endfunction

  function automatic void model_reset();
    m_busy = 0;
    m_done = 0;
    m_missed = 0;
    m_source = '0;
    m_done_pulse = 0;
    raw_left = 0;
    raw_addr = 0;
    corr_at.delete();
    corr_addr.delete();
    hist_left = 0;
    hist_word = 0;
    hist_rec = 0;
    hist_full = 0;
    rd_open = 0;
    rd_served = 0;
    rd_host = 0;
    for (int ram = 0; ram < 3; ram++) for (int word = 0; word < WORDS; word++) known[ram][word] = 0;
  endfunction

  // one clock of the rules, with the inputs driven in it
  function automatic void model_step();
    bit [2:0] fired;
    bit raw_write;
    bit corr_write;
    bit hist_write;
    bit blocked;
    int addr;
    m_done_pulse = 0;
    fired = {trig.slip & ctrl.trig.slip, trig.batch_abort & ctrl.trig.batch_abort,
             trig.host & ctrl.trig.host};
    if ((trig & ~ctrl.trig) != '0) disabled_triggers++;

    // triggers
    if (fired != 0) begin
      if (!m_busy) begin
        m_busy = 1;
        m_done = 0;
        m_missed = 0;
        m_source = fired;
        raw_left = WORDS;
        raw_addr = 0;
        for (int source = 0; source < 3; source++) if (fired[source]) starts[source]++;
        if ($countones(fired) > 1) multi_starts++;
        if (!raw_slot) late_starts++;
      end else begin
        m_missed = 1;
        missed_triggers++;
      end
    end

    // raw beats, and the same beats DELAY clocks later
    raw_write = raw_left > 0 && raw_slot;
    if (raw_write) begin
      mem[RAM_RAW][raw_addr] = word_t'(raw_data);
      known[RAM_RAW][raw_addr] = 1;
      corr_at.push_back(cycle + DELAY);
      corr_addr.push_back(raw_addr);
      raw_addr++;
      raw_left--;
    end
    corr_write = corr_at.size() > 0 && corr_at[0] == cycle;
    if (corr_write) begin
      void'(corr_at.pop_front());
      addr = corr_addr.pop_front();
      mem[RAM_CORR][addr] = word_t'(corr_data);
      known[RAM_CORR][addr] = 1;
      if (addr == WORDS - 1) begin
        m_busy = 0;
        m_done = 1;
        m_done_pulse = 1;
        captures_done++;
      end
    end

    // history
    if (swap && ctrl.history && hist_left == 0) begin
      build_record(bank_sel ? bank_b : bank_a, epoch);
      hist_left = RECORD_WORDS;
      hist_word = 0;
    end
    hist_write = hist_left > 0;
    if (hist_write) begin
      addr = RECORD_WORDS * hist_rec + hist_word;
      mem[RAM_HIST][addr] = hist_record[hist_word];
      known[RAM_HIST][addr] = 1;
      hist_word++;
      hist_left--;
      if (hist_left == 0) begin
        records++;
        if (hist_rec == RECORDS - 1) begin
          hist_full = 1;
          ring_wraps++;
        end
        hist_rec = (hist_rec + 1) % RECORDS;
      end
    end

    // the open read takes its port in the first clock without a write to its RAM
    if (rd_open && !rd_served && rd_req_at < cycle) begin
      case (rd_ram)
        RAM_RAW: blocked = raw_write;
        RAM_CORR: blocked = corr_write;
        RAM_HIST: blocked = hist_write;
        default: blocked = 0;
      endcase
      if (blocked) begin
        waited_reads[rd_ram]++;
      end else begin
        rd_served = 1;
        rd_valid_at = cycle + READ_CLOCKS;
        if (rd_ram == RAM_NONE) begin
          rd_data  = '0;
          rd_known = 1;
        end else begin
          rd_data  = mem[rd_ram][rd_word][32*rd_slice+:32];
          rd_known = known[rd_ram][rd_word];
        end
        if (int'(cycle - rd_req_at) > max_wait) max_wait = int'(cycle - rd_req_at);
      end
    end
    if (read_req) begin
      rd_open = 1;
      rd_served = 0;
      rd_req_at = cycle;
      rd_ram = int'(read_sel.ram);
      rd_word = int'(read_sel.word);
      rd_slice = int'(read_sel.slice);
    end
  endfunction

  // CHECKER
  bit host_done;
  slice_t host_value;

  bit valid_now;

  function automatic void check_outputs();
    cap_status_t want;
    valid_now = 0;
    want.busy = m_busy;
    want.done = m_done;
    want.missed = m_missed;
    want.source = cap_trig_t'(m_source);
    want.hist_next = HIST_RECORD_IDX_W'(hist_rec);
    want.hist_full = hist_full;
    if (status !== want) error($sformatf("status %h, want %h", status, want));
    if (done !== m_done_pulse) error($sformatf("done_o %b, want %b", done, m_done_pulse));
    if (rd_open && rd_served && rd_valid_at == cycle) begin
      if (read_valid !== 1'b1) begin
        error($sformatf("no read data for the request of cycle %0d", rd_req_at));
      end else if (rd_known) begin
        checked_reads++;
        if (read_data !== rd_data)
          error($sformatf("ram %0d word %0d slice %0d read %h, want %h", rd_ram, rd_word,
                          rd_slice, read_data, rd_data));
      end else begin
        unknown_reads++;
      end
      valid_now = 1;
      if (rd_host) begin
        host_done  = 1;
        host_value = read_data;
      end
      rd_open = 0;
    end else if (read_valid !== 1'b0) begin
      error("read_valid_o without a read");
    end
  endfunction

  function automatic void check_reset_outputs();
    if (status !== '0 || done !== 1'b0 || read_valid !== 1'b0)
      error($sformatf("outputs in reset: status %h done %b read_valid %b", status, done,
                      read_valid));
  endfunction

  // STIMULUS
  // slot_mode 0 is 16-way (every clock), 1 is 8-way (every other clock), 2 a random pattern
  int slot_mode = 0;
  int trig_rate = 0;  // per clock and source, in 1/100000
  int read_rate = 0;  // percent of free clocks that start a read
  int replace_rate = 0;  // percent of clocks with an open read that replace it
  int read_ram_max = 3;
  int swap_rate = 0;  // percent per clock once the spacing allows
  int since_swap = 1000;
  cap_ctrl_t ctrl_next = '0;  // takes effect in the next driven clock
  cap_trig_t force_trig = '0;
  bit force_swap = 0;
  bit host_pending = 0;
  cap_sel_t host_sel;
  lanes_t raw_past[RAW_HISTORY];

  function automatic bit read_allowed();
    return !rd_open || (rd_served && rd_valid_at <= cycle);
  endfunction

  function automatic cap_sel_t random_sel();
    cap_sel_t sel;
    sel.ram = cap_ram_e'($urandom_range(read_ram_max));
    sel.word = CAP_ADDR_W'($urandom);
    sel.slice = CAP_SLICE_IDX_W'($urandom);
    if (sel.ram == CAP_RAM_HISTORY && $urandom_range(1) == 0)
      sel.word = CAP_ADDR_W'(RECORD_WORDS * ((hist_rec + RECORDS - 1) % RECORDS) + $urandom_range(
          3));
    return sel;
  endfunction

  function automatic void drive();
    ctrl = ctrl_next;
    case (slot_mode)
      0: raw_slot = 1'b1;
      1: raw_slot = cycle[0];
      default: raw_slot = $urandom_range(3) != 0;
    endcase
    raw_data = lanes_t'(random_word());
    raw_past[cycle%RAW_HISTORY] = raw_data;
    corr_data = cycle >= DELAY ? ~raw_past[(cycle-DELAY)%RAW_HISTORY] : lanes_t'(random_word());

    trig = force_trig;
    force_trig = '0;
    if ($urandom_range(99999) < trig_rate) trig.host = 1'b1;
    if ($urandom_range(99999) < trig_rate) trig.batch_abort = 1'b1;
    if ($urandom_range(99999) < trig_rate) trig.slip = 1'b1;

    // The shadow bank changes freely, the active one only at a swap.
    swap = 1'b0;
    since_swap++;
    if (since_swap >= HIST_SPACING_MIN && (force_swap || $urandom_range(99) < swap_rate)) begin
      swap = 1'b1;
      force_swap = 0;
      since_swap = 0;
      bank_sel = !bank_sel;
      epoch = epoch + 1'b1;
    end
    if (bank_sel) bank_a = random_bank();
    else bank_b = random_bank();

    read_req = 1'b0;
    if (read_allowed()) begin
      if (host_pending) begin
        read_req = 1'b1;
        read_sel = host_sel;
        host_pending = 0;
      end else if ($urandom_range(99) < read_rate) begin
        read_req = 1'b1;
        read_sel = random_sel();
      end
    end else if (!rd_host && $urandom_range(99) < replace_rate) begin
      read_req = 1'b1;
      read_sel = random_sel();
      replaced_reads++;
    end
    if (!read_req) read_sel = cap_sel_t'($urandom);
    if (read_req && valid_now) reads_in_valid_clock++;
  endfunction

  // CLOCK PROCESS
  // step() hands its clock to this one process and waits for it, because Verilator inlines a
  // task at every call, and the checks and model inlined at each call made 6.8 MB of C++.
  bit step_wanted = 0;

  task automatic step();
    step_wanted = 1;
    wait (!step_wanted);
  endtask

  initial forever begin
    wait (step_wanted);
    @(posedge clk);
    #1;
    cycle++;
    check_outputs();
    drive();
    if (read_req) rd_host = 0;
    model_step();
    step_wanted = 0;
  end

  task automatic run(int clocks);
    repeat (clocks) step();
  endtask

  task automatic host_read(cap_sel_t sel, output slice_t value);
    host_sel = sel;
    host_pending = 1;
    host_done = 0;
    while (host_pending) begin
      step();
      if (!host_pending && read_req) rd_host = 1;
    end
    while (!host_done) step();
    value = host_value;
  endtask

  task automatic wait_idle();
    int clocks;
    clocks = 0;
    while (m_busy || hist_left > 0 || rd_open) begin
      step();
      clocks++;
      if (clocks > 4 * WORDS + DELAY) begin
        error("capture never ends");
        return;
      end
    end
  endtask

  // Core reset in mid-clock, held for some clocks with random inputs, released in mid-clock.
  task automatic core_reset(int hold);
    @(posedge clk);
    #1;
    cycle++;
    check_outputs();
    if (m_busy) resets_mid_capture++;
    if (hist_left > 0) resets_mid_record++;
    if (rd_open && !(rd_served && rd_valid_at <= cycle)) resets_with_read++;
    rst_n = 1'b0;
    #1;
    model_reset();
    check_reset_outputs();
    for (int clock = 0; clock <= hold; clock++) begin
      trig = cap_trig_t'($urandom);
      raw_slot = $urandom_range(1) != 0;
      read_req = $urandom_range(1) != 0;
      read_sel = cap_sel_t'($urandom);
      @(posedge clk);
      #1;
      cycle++;
      check_reset_outputs();
    end
    drive();
    @(negedge clk);
    rst_n = 1'b1;
    model_step();
  endtask

  // FULL READBACK
  // Every slice of the raw and corrected buffers, then the corrected word must be the inverse of
  // the raw one at every address, because the corrected stream is an inverted copy of the raw
  // stream DELAY clocks late.
  word_t raw_words[WORDS];
  word_t corr_words[WORDS];

  task automatic read_buffers();
    cap_sel_t sel;
    slice_t   value;
    for (int ram = RAM_RAW; ram <= RAM_CORR; ram++) begin
      for (int word = 0; word < WORDS; word++) begin
        for (int slice = 0; slice < SLICES; slice++) begin
          sel.ram = cap_ram_e'(ram);
          sel.word = CAP_ADDR_W'(word);
          sel.slice = CAP_SLICE_IDX_W'(slice);
          host_read(sel, value);
          if (ram == RAM_RAW) raw_words[word][32*slice+:32] = value;
          else corr_words[word][32*slice+:32] = value;
        end
      end
    end
    for (int word = 0; word < WORDS; word++) begin
      if (corr_words[word] !== ~raw_words[word])
        error($sformatf("address %0d holds different beats in the two buffers", word));
    end
  endtask

  task automatic read_history();
    cap_sel_t sel;
    slice_t   value;
    sel.ram = CAP_RAM_HISTORY;
    for (int word = 0; word < WORDS; word++) begin
      for (int slice = 0; slice < SLICES; slice++) begin
        sel.word  = CAP_ADDR_W'(word);
        sel.slice = CAP_SLICE_IDX_W'(slice);
        host_read(sel, value);
      end
    end
  endtask

  // DIRECTED CASES
  task automatic capture_alone(cap_trig_t source, int mode);
    ctrl_next.trig = source;
    slot_mode = mode;
    run(5);
    force_trig = '1;  // only the enabled source may start it
    run($urandom_range(200, 1));
    force_trig = source;  // a second trigger during the capture is missed
    wait_idle();
    if (!m_done || m_missed != 1) error("directed capture did not end as expected");
    ctrl_next.trig = '0;
    run(10);
    read_buffers();
  endtask

  // a read of the raw buffer issued one clock before the trigger waits for the whole capture
  task automatic read_before_trigger(int mode);
    cap_sel_t sel;
    slice_t   value;
    ctrl_next.trig = 3'b001;
    slot_mode = mode;
    run(3);
    sel.ram = CAP_RAM_RAW;
    sel.word = CAP_ADDR_W'($urandom_range(255));
    sel.slice = CAP_SLICE_IDX_W'($urandom);
    host_sel = sel;
    host_pending = 1;
    host_done = 0;
    step();
    rd_host = 1;
    force_trig = 3'b001;
    while (!host_done) step();
    value = host_value;
    wait_idle();
    ctrl_next.trig = '0;
  endtask

  // a history read issued from four clocks after a swap to two clocks before it
  task automatic read_around_swap();
    longint read_at;
    longint swap_at;
    ctrl_next.history = 1'b1;
    swap_rate = 0;
    for (int gap = -4; gap <= 2; gap++) begin
      run(20);
      read_at = cycle + 6;
      swap_at = read_at + gap;
      host_sel.ram = CAP_RAM_HISTORY;
      host_sel.word = CAP_ADDR_W'(RECORD_WORDS * hist_rec + $urandom_range(3));
      host_sel.slice = CAP_SLICE_IDX_W'($urandom);
      host_done = 0;
      while (!host_done) begin
        if (cycle + 1 == swap_at) force_swap = 1;
        if (cycle + 1 == read_at) host_pending = 1;
        step();
        if (cycle == read_at) begin
          if (!read_req) error("read around a swap not issued");
          rd_host = 1;
        end
      end
    end
  endtask

  // reads of both buffers while a capture fills them, in each slot pattern
  task automatic read_during_capture(int mode);
    cap_sel_t sel;
    slice_t   value;
    ctrl_next.trig = 3'b100;
    slot_mode = mode;
    force_trig = 3'b100;
    run(2);
    for (int index = 0; index < 60; index++) begin
      sel.ram = cap_ram_e'(index % 2);
      sel.word = CAP_ADDR_W'(raw_addr + $urandom_range(4) - 2);
      sel.slice = CAP_SLICE_IDX_W'($urandom);
      host_read(sel, value);
      run($urandom_range(6));
    end
    wait_idle();
    ctrl_next.trig = '0;
  endtask

  // a core reset at a random point of a capture, of a record and of a read
  task automatic reset_mid_capture(int mode);
    ctrl_next = '1;
    slot_mode = mode;
    read_rate = 60;
    swap_rate = 5;
    force_trig = 3'b010;
    run($urandom_range(WORDS + DELAY, 1));
    core_reset($urandom_range(4));
    if (status !== '0) error("status after a core reset");
    read_rate = 30;
    run(20);
    force_trig = 3'b010;
    run(1);
    wait_idle();
    if (!m_done) error("no capture after a core reset");
    swap_rate = 0;
    read_rate = 0;
    ctrl_next = '0;
    run(10);
    read_buffers();
  endtask

  // a core reset while a record is written, then the ring restarts at record 0
  task automatic reset_mid_record();
    slice_t value;
    ctrl_next = '0;
    ctrl_next.history = 1'b1;
    run(10);
    force_swap = 1;
    run($urandom_range(3, 1));
    core_reset($urandom_range(2));
    force_swap = 1;
    run(RECORD_WORDS + 1);
    if (hist_rec != 1) error("no record after a core reset");
    for (int word = 0; word < RECORD_WORDS; word++) begin
      host_read('{ram: CAP_RAM_HISTORY, word: CAP_ADDR_W'(word), slice: CAP_SLICE_IDX_W'(word)},
                value);
    end
    ctrl_next = '0;
  endtask

  // RANDOM MIX
  task automatic soak(int clocks);
    ctrl_next = cap_ctrl_t'($urandom);
    slot_mode = $urandom_range(2);
    trig_rate = 300;
    read_rate = 40;
    replace_rate = 2;
    read_ram_max = 3;
    swap_rate = 4;
    for (int clock = 0; clock < clocks; clock++) begin
      step();
      if ($urandom_range(499) == 0) ctrl_next = cap_ctrl_t'($urandom);
      if ($urandom_range(999) == 0) slot_mode = $urandom_range(2);
      if ($urandom_range(9999) == 0) core_reset($urandom_range(3));
    end
    trig_rate = 0;
    swap_rate = 0;
    read_rate = 0;
    replace_rate = 0;
    wait_idle();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    bank_a = random_bank();
    bank_b = random_bank();
    model_reset();

    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // each trigger alone, in each slot pattern, with a full readback
    capture_alone(3'b001, 0);
    capture_alone(3'b010, 1);
    capture_alone(3'b100, 2);

    // two triggers in one clock show both sources
    ctrl_next.trig = 3'b111;
    slot_mode = 0;
    force_trig = 3'b101;
    run(1);
    wait_idle();
    force_trig = 3'b110;
    run(1);
    wait_idle();
    ctrl_next.trig = '0;

    // collisions
    read_before_trigger(0);
    read_before_trigger(1);
    read_around_swap();
    read_during_capture(0);
    read_during_capture(1);
    read_during_capture(2);

    // the history ring wraps, read in full
    ctrl_next = '0;
    ctrl_next.history = 1'b1;
    swap_rate = 20;
    read_rate = 30;
    read_ram_max = 2;
    run(40 * RECORDS);
    swap_rate = 0;
    read_rate = 0;
    wait_idle();
    read_history();

    // core resets
    for (int index = 0; index < 6; index++) reset_mid_capture(index % 3);
    reset_mid_record();

    soak(200000);
    run(2 * DELAY);

    $display("reads %0d checked, %0d of unwritten words, longest wait %0d clocks", checked_reads,
             unknown_reads, max_wait);
    $display("reads waiting on raw %0d, corrected %0d, history %0d clocks, in the valid clock %0d",
             waited_reads[RAM_RAW], waited_reads[RAM_CORR], waited_reads[RAM_HIST],
             reads_in_valid_clock);
    $display("starts host %0d, batch abort %0d, slip %0d, several %0d, between slots %0d",
             starts[0], starts[1], starts[2], multi_starts, late_starts);
    $display("captures %0d, missed %0d, disabled %0d, records %0d, ring wraps %0d", captures_done,
             missed_triggers, disabled_triggers, records, ring_wraps);
    $display("core resets in a capture %0d, in a record %0d, with a read open %0d", resets_mid_capture,
             resets_mid_record, resets_with_read);
    $display("reads replaced by a new request %0d", replaced_reads);
    if (starts[0] == 0 || starts[1] == 0 || starts[2] == 0 || multi_starts == 0 ||
        late_starts == 0 || missed_triggers == 0 || disabled_triggers == 0 || ring_wraps < 2 ||
        waited_reads[RAM_RAW] < WORDS || waited_reads[RAM_CORR] == 0 ||
        waited_reads[RAM_HIST] == 0 || resets_mid_capture < 6 || resets_mid_record == 0 ||
        resets_with_read == 0 || reads_in_valid_clock == 0 || replaced_reads == 0 ||
        checked_reads < 5 * WORDS * SLICES)
    begin
      errors++;
      $display("ERROR: stimulus did not reach every case");
    end
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
