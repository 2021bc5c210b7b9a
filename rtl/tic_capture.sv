// Triggered capture of the raw and corrected beat streams, with a ring of bank history records.
`include "tic_assert.svh"

module tic_capture
  import tic_pkg::*;
  import tic_capture_pkg::*;
#(
    parameter int CORR_DELAY = LATENCY  // clocks from a beat on raw_data_i to it on corr_data_i
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  cap_ctrl_t                     ctrl_i,
    input  cap_trig_t                     trig_i,
    // beat streams
    input  logic                          raw_slot_i,
    input  lanes_t                        raw_data_i,
    input  lanes_t                        corr_data_i,
    // bank swaps
    input  logic                          swap_i,
    input  logic                          bank_sel_i,
    input  logic        [    EPOCH_W-1:0] epoch_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  bank_t                         bank_a_i,      // q and c are not recorded
    input  bank_t                         bank_b_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // host reads
    input  logic                          read_req_i,
    input  cap_sel_t                      read_sel_i,
    output logic                          read_valid_o,
    output logic        [CAP_SLICE_W-1:0] read_data_o,
    output cap_status_t                   status_o,
    output logic                          done_o
);

  localparam int NUM_RAMS = 3;
  localparam int RAM_RAW = 0;
  localparam int RAM_CORR = 1;
  localparam int RAM_HISTORY = 2;

  typedef logic [CAP_ADDR_W-1:0] cap_addr_t;
  typedef logic [CAP_WORD_W-1:0] cap_word_t;
  typedef logic [CAP_SLICE_W-1:0] cap_slice_t;
  typedef logic [NUM_RAMS-1:0] ram_mask_t;

  // TRIGGERS
  cap_trig_t fired;
  logic      start;
  logic      busy_q;

  assign fired = trig_i & ctrl_i.trig;
  assign start = |fired && !busy_q;

  // RAW CAPTURE
  logic      raw_active_q;
  cap_addr_t raw_count_q;
  logic      raw_write;
  logic      raw_last;

  assign raw_write = (start || raw_active_q) && raw_slot_i;
  assign raw_last  = raw_write && raw_count_q == '1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_active_q <= 1'b0;
      raw_count_q  <= '0;
    end else begin
      if (start) begin
        raw_active_q <= 1'b1;
      end
      if (raw_last) begin
        raw_active_q <= 1'b0;
      end
      if (raw_write) begin
        raw_count_q <= raw_count_q + 1'b1;
      end
    end
  end

  // CORRECTED CAPTURE
  // The write strobe of each raw beat is delayed by CORR_DELAY, so the same beat lands at the
  // same address whatever the slot pattern does in between.
  logic      [CORR_DELAY-1:0] corr_line_q;
  cap_addr_t                  corr_count_q;
  logic                       corr_write;
  logic                       corr_last;

  assign corr_write = corr_line_q[CORR_DELAY-1];
  assign corr_last  = corr_write && corr_count_q == '1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_line_q  <= '0;
      corr_count_q <= '0;
    end else begin
      corr_line_q <= {corr_line_q[CORR_DELAY-2:0], raw_write};
      if (corr_write) begin
        corr_count_q <= corr_count_q + 1'b1;
      end
    end
  end

  // CAPTURE STATUS
  logic      done_q;
  logic      missed_q;
  cap_trig_t source_q;
  logic      done_pulse_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= 1'b0;
      done_q       <= 1'b0;
      missed_q     <= 1'b0;
      source_q     <= '0;
      done_pulse_q <= 1'b0;
    end else begin
      done_pulse_q <= corr_last;
      if (start) begin
        busy_q   <= 1'b1;
        done_q   <= 1'b0;
        missed_q <= 1'b0;
        source_q <= fired;
      end
      if (busy_q && |fired) begin
        missed_q <= 1'b1;
      end
      if (corr_last) begin
        busy_q <= 1'b0;
        done_q <= 1'b1;
      end
    end
  end

  // HISTORY RECORDS
  logic                               hist_active_q;
  logic       [  HIST_WORD_IDX_W-1:0] hist_word_q;
  logic       [HIST_RECORD_IDX_W-1:0] hist_record_q;
  logic                               hist_full_q;
  logic                               hist_write;
  logic                               hist_last;
  bank_t                              active_bank;
  hist_lane_t                         hist_lane;
  cap_word_t                          hist_data;

  assign hist_write  = (swap_i && ctrl_i.history) || hist_active_q;
  assign hist_last   = hist_write && hist_word_q == '1;
  assign active_bank = bank_sel_i ? bank_b_i : bank_a_i;

  always_comb begin
    hist_data = '0;
    hist_lane = '0;
    for (int index = 0; index < HIST_LANES_PER_WORD; index++) begin
      hist_lane.epoch = epoch_i;
      hist_lane.r = active_bank[HIST_LANES_PER_WORD*hist_word_q+index].r;
      hist_lane.offset = active_bank[HIST_LANES_PER_WORD*hist_word_q+index].offset;
      hist_lane.gain = active_bank[HIST_LANES_PER_WORD*hist_word_q+index].gain;
      hist_data[HIST_LANE_W*index+:HIST_LANE_W] = hist_lane;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_active_q <= 1'b0;
      hist_word_q   <= '0;
      hist_record_q <= '0;
      hist_full_q   <= 1'b0;
    end else begin
      hist_active_q <= hist_write && !hist_last;
      if (hist_write) begin
        hist_word_q <= hist_word_q + 1'b1;
      end
      if (hist_last) begin
        hist_record_q <= hist_record_q + 1'b1;
        if (hist_record_q == '1) begin
          hist_full_q <= 1'b1;
        end
      end
    end
  end

  // HOST READ REQUEST
  // A read takes its RAM's port in the first clock without a write to that RAM, because
  // neither stream nor a history record can wait. A new request replaces an open one and cancels
  // it wherever it is in the pipeline, so a register file reset in mid-read leaves no stale answer.
  logic      read_pend_q;
  cap_sel_t  read_sel_q;
  logic      read_issue_q;
  logic      read_ready_q;
  logic      read_valid_q;
  logic      read_blocked;
  logic      read_go;
  ram_mask_t read_port;

  always_comb begin
    case (read_sel_q.ram)
      CAP_RAM_RAW: read_blocked = raw_write;
      CAP_RAM_CORR: read_blocked = corr_write;
      CAP_RAM_HISTORY: read_blocked = hist_write;
      default: read_blocked = 1'b0;
    endcase
  end

  assign read_go = read_pend_q && !read_blocked;
  assign read_port[RAM_RAW] = read_go && read_sel_q.ram == CAP_RAM_RAW;
  assign read_port[RAM_CORR] = read_go && read_sel_q.ram == CAP_RAM_CORR;
  assign read_port[RAM_HISTORY] = read_go && read_sel_q.ram == CAP_RAM_HISTORY;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pend_q  <= 1'b0;
      read_issue_q <= 1'b0;
      read_ready_q <= 1'b0;
      read_valid_q <= 1'b0;
    end else begin
      if (read_req_i) begin
        read_pend_q <= 1'b1;
      end else if (read_go) begin
        read_pend_q <= 1'b0;
      end
      read_issue_q <= read_go && !read_req_i;
      read_ready_q <= read_issue_q && !read_req_i;
      read_valid_q <= read_ready_q && !read_req_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_sel_q <= '0;
    end else if (read_req_i) begin
      read_sel_q <= read_sel_i;
    end
  end

  // RAMS
  ram_mask_t write_req;
  cap_addr_t write_addr[NUM_RAMS];
  cap_word_t write_data[NUM_RAMS];
  cap_word_t read_word [NUM_RAMS];

  assign write_req[RAM_RAW] = raw_write;
  assign write_req[RAM_CORR] = corr_write;
  assign write_req[RAM_HISTORY] = hist_write;
  assign write_addr[RAM_RAW] = raw_count_q;
  assign write_addr[RAM_CORR] = corr_count_q;
  assign write_addr[RAM_HISTORY] = {hist_record_q, hist_word_q};
  assign write_data[RAM_RAW] = cap_word_t'(raw_data_i);
  assign write_data[RAM_CORR] = cap_word_t'(corr_data_i);
  assign write_data[RAM_HISTORY] = hist_data;

  for (genvar ram = 0; ram < NUM_RAMS; ram++) begin : g_ram
    logic      ce_q;
    logic      we_q;
    cap_addr_t addr_q;
    cap_word_t wdata_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ce_q <= 1'b0;
        we_q <= 1'b0;
      end else begin
        ce_q <= write_req[ram] || read_port[ram];
        we_q <= write_req[ram];
      end
    end

    always_ff @(posedge clk_i) begin
      if (write_req[ram]) begin
        addr_q  <= write_addr[ram];
        wdata_q <= write_data[ram];
      end else if (read_port[ram]) begin
        addr_q <= read_sel_q.word;
      end
    end

    tic_ram_sp #(
        .WORDS(CAP_WORDS),
        .WIDTH(CAP_WORD_W)
    ) u_ram (
        .clk_i  (clk_i),
        .ce_i   (ce_q),
        .we_i   (we_q),
        .addr_i (addr_q),
        .wdata_i(wdata_q),
        .rdata_o(read_word[ram])
    );

    `TIC_ASSERT(port_write_or_read, clk_i, rst_ni, !(write_req[ram] && read_port[ram]))
  end

  // HOST READ DATA
  cap_word_t  ready_word;
  cap_slice_t read_data_q;

  always_comb begin
    case (read_sel_q.ram)
      CAP_RAM_RAW: ready_word = read_word[RAM_RAW];
      CAP_RAM_CORR: ready_word = read_word[RAM_CORR];
      CAP_RAM_HISTORY: ready_word = read_word[RAM_HISTORY];
      default: ready_word = '0;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (read_ready_q) begin
      read_data_q <= ready_word[CAP_SLICE_W*read_sel_q.slice+:CAP_SLICE_W];
    end
  end

  // OUTPUTS
  assign read_valid_o = read_valid_q;
  assign read_data_o = read_data_q;
  assign done_o = done_pulse_q;
  assign status_o = '{
          hist_full: hist_full_q,
          hist_next: hist_record_q,
          source: source_q,
          missed: missed_q,
          done: done_q,
          busy: busy_q
      };

  // ASSERTIONS
  `TIC_ASSERT_INIT(corr_delay_range, CORR_DELAY >= 2)
  `TIC_ASSERT(read_select_known, clk_i, rst_ni, read_req_i |-> !$isunknown(read_sel_i))
  `TIC_ASSERT(read_valid_one_pulse, clk_i, rst_ni, read_valid_q |=> !read_valid_q)
  `TIC_ASSERT(trigger_known, clk_i, rst_ni, !$isunknown({trig_i, ctrl_i, raw_slot_i, swap_i}))
  `TIC_ASSERT(
      idle_counts_zero, clk_i, rst_ni,
      !busy_q |-> !raw_active_q && raw_count_q == '0 && corr_count_q == '0 && corr_line_q == '0)
  `TIC_ASSERT(raw_inside_busy, clk_i, rst_ni, raw_active_q |-> busy_q)
  `TIC_ASSERT(done_with_status, clk_i, rst_ni, done_pulse_q |-> done_q && !busy_q)
  `TIC_ASSERT(history_swaps_apart, clk_i, rst_ni, hist_active_q |-> !swap_i)
  `TIC_ASSERT(history_bank_stable, clk_i, rst_ni, hist_active_q |-> $stable({active_bank, epoch_i}))
  `TIC_COVER(read_waits_raw, clk_i, rst_ni,
             read_pend_q && read_sel_q.ram == CAP_RAM_RAW && raw_write)
  `TIC_COVER(read_waits_history, clk_i, rst_ni,
             read_pend_q && read_sel_q.ram == CAP_RAM_HISTORY && hist_write)

`ifndef SYNTHESIS
  // A stream blocks its RAM for at most one capture, so no read waits longer than that.
  localparam int READ_WAIT_MAX = CAP_WORDS + 1;
  localparam int READ_WAIT_W = $clog2(READ_WAIT_MAX + 1);

  logic [READ_WAIT_W-1:0] read_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_wait_q <= '0;
    end else if (!read_pend_q || read_go || read_req_i) begin
      read_wait_q <= '0;
    end else if (read_wait_q != READ_WAIT_W'(READ_WAIT_MAX)) begin
      read_wait_q <= read_wait_q + 1'b1;
    end
  end

  `TIC_ASSERT(read_wait_bounded, clk_i, rst_ni, read_wait_q < READ_WAIT_W'(READ_WAIT_MAX))
`endif

endmodule
