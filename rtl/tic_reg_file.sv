// APB4 register file, event counters and interrupts of the Bracket-TIADC core.
`include "tic_assert.svh"

module tic_reg_file
  import tic_pkg::*;
  import tic_reg_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // APB4 slave
    input  logic                                      psel_i,
    input  logic                                      penable_i,
    input  logic                                      pwrite_i,
    input  addr_t                                     paddr_i,
    input  data_t                                     pwdata_i,
    input  logic                         [STRB_W-1:0] pstrb_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                         [       2:0] pprot_i,      // accepted and ignored
    /* verilator lint_on UNUSEDSIGNAL */
    output data_t                                     prdata_o,
    output logic                                      pready_o,
    output logic                                      pslverr_o,
    output logic                                      irq_o,
    // core side
    input  logic                                      core_iso_i,
    output applied_t                                  req_o,
    output batch_cfg_t                                batch_cfg_o,
    output tic_qual_pkg::qual_cfg_t                   qual_cfg_o,
    output nominal_t                                  nominal_o,
    output store_t                                    ovr_o,
    output host_cmd_t                                 cmd_o,
    input  core_events_t                              events_i,
    input  core_status_t                              status_i,
    input  store_t                                    store_i,
    // capture unit
    output tic_capture_pkg::cap_ctrl_t                cap_ctrl_o,
    output logic                                      cap_read_o,
    output tic_capture_pkg::cap_sel_t                 cap_sel_o,
    input  logic                                      cap_valid_i,
    input  data_t                                     cap_data_i,
    input  tic_capture_pkg::cap_status_t              cap_state_i
);

  // ADDRESS DECODE
  localparam int WORD_W = ADDR_W - 2;
  localparam int CHAN_W = LANE_IDX_W;
  localparam int PAGE_W = WORD_W - CHAN_W;
  localparam int NUM_QUAL = 5;
  localparam int QUAL_IDX_W = $clog2(NUM_QUAL);
  localparam int COUNT_INC_W = 6;
  localparam logic [DEPTH_LOG2_W-1:0] DEPTH_MIN = DEPTH_LOG2_W'(unsigned'(DEPTH_LOG2_MIN));
  localparam logic [DEPTH_LOG2_W-1:0] DEPTH_MAX = DEPTH_LOG2_W'(unsigned'(DEPTH_LOG2_MAX));

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [PAGE_W-1:0] page_t;
  typedef logic [CHAN_W-1:0] chan_t;

  // the byte offset bits are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic word_t word_of(addr_t addr);
    return addr[ADDR_W-1:2];
  endfunction

  function automatic page_t page_of(addr_t addr);
    return addr[ADDR_W-1:ADDR_W-PAGE_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam word_t WORD_ID = word_of(ADDR_ID);
  localparam word_t WORD_CTRL = word_of(ADDR_CTRL);
  localparam word_t WORD_STAGE = word_of(ADDR_STAGE);
  localparam word_t WORD_COMMIT = word_of(ADDR_COMMIT);
  localparam word_t WORD_BATCH = word_of(ADDR_BATCH);
  localparam word_t WORD_MU = word_of(ADDR_MU);
  localparam word_t WORD_CONV = word_of(ADDR_CONV);
  localparam word_t WORD_NOMINAL = word_of(ADDR_NOMINAL);
  localparam word_t WORD_QUAL = word_of(ADDR_QUAL_CLIP);
  localparam word_t WORD_QUAL_LAST = WORD_QUAL + word_t'(NUM_QUAL - 1);
  localparam word_t WORD_GAIN_MIN = word_of(ADDR_GAIN_MIN);
  localparam word_t WORD_GAIN_MAX = word_of(ADDR_GAIN_MAX);
  localparam word_t WORD_OFFSET_MIN = word_of(ADDR_OFFSET_MIN);
  localparam word_t WORD_OFFSET_MAX = word_of(ADDR_OFFSET_MAX);
  localparam word_t WORD_SKEW_MIN = word_of(ADDR_SKEW_MIN);
  localparam word_t WORD_SKEW_MAX = word_of(ADDR_SKEW_MAX);
  localparam word_t WORD_SLEW_GAIN = word_of(ADDR_SLEW_GAIN);
  localparam word_t WORD_SLEW_OFFSET = word_of(ADDR_SLEW_OFFSET);
  localparam word_t WORD_SLEW_SKEW = word_of(ADDR_SLEW_SKEW);
  localparam word_t WORD_STATUS = word_of(ADDR_STATUS);
  localparam word_t WORD_IRQ_STATUS = word_of(ADDR_IRQ_STATUS);
  localparam word_t WORD_IRQ_ENABLE = word_of(ADDR_IRQ_ENABLE);
  localparam word_t WORD_CAP_CTRL = word_of(ADDR_CAP_CTRL);
  localparam word_t WORD_CAP_STATUS = word_of(ADDR_CAP_STATUS);
  localparam word_t WORD_CAP_ADDR = word_of(ADDR_CAP_ADDR);
  localparam word_t WORD_CAP_DATA = word_of(ADDR_CAP_DATA);

  localparam page_t PAGE_COUNT = page_of(ADDR_CNT_BASE);
  localparam page_t PAGE_OVR_GAIN = page_of(ADDR_OVR_GAIN);
  localparam page_t PAGE_OVR_OFFSET = page_of(ADDR_OVR_OFFSET);
  localparam page_t PAGE_OVR_SKEW = page_of(ADDR_OVR_SKEW);
  localparam page_t PAGE_LIVE_GAIN = page_of(ADDR_LIVE_GAIN);
  localparam page_t PAGE_LIVE_OFFSET = page_of(ADDR_LIVE_OFFSET);
  localparam page_t PAGE_LIVE_SKEW = page_of(ADDR_LIVE_SKEW);

  // FIELDS
  function automatic data_t ones(int width);
    return data_t'((longint'(1) << width) - 1);
  endfunction

  localparam data_t STAGE_FIELD = ones(STAGE_FIELD_W);
  localparam data_t DEPTH_FIELD = ones(DEPTH_LOG2_W);
  localparam data_t CODE_FIELD = ones(SHIFT_CODE_W);

  localparam data_t CTRL_MASK =
      (data_t'(1) << CTRL_CAL_EN) | (data_t'(1) << CTRL_MODE) |
      (data_t'(1) << CTRL_ROLLBACK_AUTO);
  localparam data_t STAGE_MASK =
      (STAGE_FIELD << STAGE_GAIN_SHIFT) | (STAGE_FIELD << STAGE_OFFSET_SHIFT) |
      (STAGE_FIELD << STAGE_SKEW_SHIFT);
  localparam data_t BATCH_MASK =
      (DEPTH_FIELD << BATCH_DEPTH_SHIFT) | (CODE_FIELD << BATCH_DUTY_SHIFT);
  localparam data_t MU_MASK =
      (CODE_FIELD << MU_GAIN_SHIFT) | (CODE_FIELD << MU_OFFSET_SHIFT) |
      (CODE_FIELD << MU_SKEW_SHIFT) | (CODE_FIELD << MU_LEAK_GAIN_SHIFT) |
      (CODE_FIELD << MU_LEAK_OFFSET_SHIFT) | (CODE_FIELD << MU_LEAK_SKEW_SHIFT);
  localparam data_t CONV_MASK = ones(CONV_THRESH_W) << CONV_THRESH_SHIFT;
  localparam data_t IRQ_MASK = ones(NUM_IRQ);
  localparam data_t CAP_CTRL_MASK = ones($bits(tic_capture_pkg::cap_ctrl_t));
  localparam data_t CAP_ADDR_MASK = ones($bits(tic_capture_pkg::cap_sel_t));

  // HELPERS
  function automatic data_t strobe_mask(logic [STRB_W-1:0] strb);
    data_t mask;
    for (int b = 0; b < STRB_W; b++) begin
      mask[8*b+:8] = {8{strb[b]}};
    end
    return mask;
  endfunction

  function automatic data_t merge_bytes(data_t old_value, data_t new_value,
                                        logic [STRB_W-1:0] strb);
    data_t mask;
    mask = strobe_mask(strb);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  function automatic logic depth_valid(logic [DEPTH_LOG2_W-1:0] depth);
    return depth >= DEPTH_MIN && depth <= DEPTH_MAX;
  endfunction

  function automatic data_t gain_word(gain_t value);
    return data_t'(value);
  endfunction

  function automatic data_t offset_word(offset_t value);
    return data_t'(value);
  endfunction

  function automatic data_t skew_word(skew_t value);
    return data_t'(value);
  endfunction

  // STORAGE
  logic                  pready_q;
  data_t                 ctrl_q;
  data_t                 stage_q;
  data_t                 batch_q;
  data_t                 mu_q;
  data_t                 conv_q;
  data_t                 nominal_q;
  data_t                 qual_q                                                    [    NUM_QUAL];
  bounds_t               bounds_q;
  slew_t                 slew_q;
  data_t                 irq_enable_q;
  data_t                 cap_ctrl_q;
  data_t                 cap_addr_q;
  store_t                ovr_q;
  logic    [NUM_IRQ-1:0] irq_status_q;
  logic                  irq_q;
  data_t                 count_q                                                   [NUM_COUNTERS];

  // SETUP PHASE DECODE
  logic                  access_q;  // decode of the present transfer is registered
  logic                  setup;
  word_t                 word;
  page_t                 page;
  chan_t                 chan;
  logic                  mapped;
  logic                  read_only;
  logic                  value_bad;
  logic                  core_resource;
  data_t                 read_value;
  data_t                 status_word;
  logic                  error;

  // A transfer whose setup phase fell in the register file's reset is decoded in its first
  // access clock instead, which then becomes a wait state.
  assign setup = psel_i && (!penable_i || !access_q);
  assign word  = word_of(paddr_i);
  assign page  = page_of(paddr_i);
  assign chan  = word[CHAN_W-1:0];

  always_comb begin
    status_word = '0;
    if (core_iso_i) begin
      status_word[STATUS_CORE_RESET_SHIFT] = 1'b1;
    end else begin
      status_word[STATUS_CAL_STATE_SHIFT+:$bits(cal_state_e)] = status_i.cal_state;
      status_word[STATUS_MODE_SHIFT] = status_i.mode;
      status_word[STATUS_COMMIT_PENDING_SHIFT] = status_i.commit_pending;
      status_word[STATUS_BANK_SHIFT] = status_i.bank_sel;
      status_word[STATUS_EPOCH_SHIFT+:EPOCH_W] = status_i.epoch;
    end
  end

  // Range checks see the stored value merged with the strobed bytes, so each check register
  // merges with its own value in parallel instead of through the read multiplexer.
  always_comb begin
    mapped = 1'b1;
    read_only = 1'b0;
    value_bad = 1'b0;
    core_resource = 1'b0;
    read_value = '0;
    case (page)
      PAGE_COUNT: read_value = count_q[chan];
      PAGE_OVR_GAIN: read_value = gain_word(ovr_q[chan].gain);
      PAGE_OVR_OFFSET: read_value = offset_word(ovr_q[chan].offset);
      PAGE_OVR_SKEW: read_value = skew_word(ovr_q[chan].skew);
      PAGE_LIVE_GAIN: begin
        read_only = 1'b1;
        core_resource = 1'b1;
        read_value = gain_word(store_i[chan].gain);
      end
      PAGE_LIVE_OFFSET: begin
        read_only = 1'b1;
        core_resource = 1'b1;
        read_value = offset_word(store_i[chan].offset);
      end
      PAGE_LIVE_SKEW: begin
        read_only = 1'b1;
        core_resource = 1'b1;
        read_value = skew_word(store_i[chan].skew);
      end
      default: begin
        case (word) inside
          WORD_ID: begin
            read_only  = 1'b1;
            read_value = ID_VALUE;
          end
          WORD_CTRL: read_value = ctrl_q;
          WORD_STAGE: read_value = stage_q;
          WORD_COMMIT: read_value = '0;
          WORD_BATCH: begin
            read_value = batch_q;
            value_bad  = !depth_valid(DEPTH_LOG2_W'(merge_bytes(batch_q, pwdata_i, pstrb_i)));
          end
          WORD_MU: read_value = mu_q;
          WORD_CONV: read_value = conv_q;
          WORD_NOMINAL: read_value = nominal_q;
          [WORD_QUAL : WORD_QUAL_LAST]: begin
            read_value = qual_q[QUAL_IDX_W'(word-WORD_QUAL)];
          end
          WORD_GAIN_MIN: begin
            read_value = gain_word(bounds_q.gain_min);
            value_bad  = gain_t'(merge_bytes(read_value, pwdata_i, pstrb_i)) > GAIN_ONE;
          end
          WORD_GAIN_MAX: begin
            read_value = gain_word(bounds_q.gain_max);
            value_bad  = gain_t'(merge_bytes(read_value, pwdata_i, pstrb_i)) < GAIN_ONE;
          end
          WORD_OFFSET_MIN: begin
            read_value = offset_word(bounds_q.offset_min);
            value_bad  = offset_t'(merge_bytes(read_value, pwdata_i, pstrb_i)) > OFFSET_ZERO;
          end
          WORD_OFFSET_MAX: begin
            read_value = offset_word(bounds_q.offset_max);
            value_bad  = offset_t'(merge_bytes(read_value, pwdata_i, pstrb_i)) < OFFSET_ZERO;
          end
          WORD_SKEW_MIN: begin
            read_value = skew_word(bounds_q.skew_min);
            value_bad  = skew_t'(merge_bytes(read_value, pwdata_i, pstrb_i)) > SKEW_ZERO;
          end
          WORD_SKEW_MAX: begin
            read_value = skew_word(bounds_q.skew_max);
            value_bad  = skew_t'(merge_bytes(read_value, pwdata_i, pstrb_i)) < SKEW_ZERO;
          end
          WORD_SLEW_GAIN: begin
            read_value = gain_word(slew_q.gain);
            value_bad  = gain_t'(merge_bytes(read_value, pwdata_i, pstrb_i)) < 0;
          end
          WORD_SLEW_OFFSET: begin
            read_value = offset_word(slew_q.offset);
            value_bad  = offset_t'(merge_bytes(read_value, pwdata_i, pstrb_i)) < 0;
          end
          WORD_SLEW_SKEW: begin
            read_value = skew_word(slew_q.skew);
            value_bad  = skew_t'(merge_bytes(read_value, pwdata_i, pstrb_i)) < 0;
          end
          WORD_STATUS: begin
            read_only  = 1'b1;
            read_value = status_word;
          end
          WORD_IRQ_STATUS: read_value = data_t'(irq_status_q);
          WORD_IRQ_ENABLE: read_value = irq_enable_q;
          WORD_CAP_CTRL: read_value = cap_ctrl_q;
          WORD_CAP_STATUS: begin
            read_only = 1'b1;
            core_resource = 1'b1;
            read_value = data_t'(cap_state_i);
          end
          WORD_CAP_ADDR: read_value = cap_addr_q;
          WORD_CAP_DATA: begin
            read_only = 1'b1;
            core_resource = 1'b1;
          end
          default: mapped = 1'b0;
        endcase
      end
    endcase
  end

  assign error = !mapped || (pwrite_i && (read_only || value_bad)) || (core_resource && core_iso_i);

  // CAPTURE READS
  // A CAP_DATA read asks tic_capture in its first access clock and waits for the answer from the
  // clock after, because an answer to a replaced read can still come in the clock of the request.
  // A core reset drops the read in tic_capture, so isolation ends the wait with an error.
  logic cap_read;
  logic cap_read_q;
  logic cap_wait_q;
  logic cap_error_q;
  logic cap_busy;
  logic cap_take;

  assign cap_read = setup && !pwrite_i && !error && word == WORD_CAP_DATA;
  assign cap_busy = cap_read_q || cap_wait_q;
  assign cap_take = cap_wait_q && cap_valid_i && !core_iso_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_read_q  <= 1'b0;
      cap_wait_q  <= 1'b0;
      cap_error_q <= 1'b0;
    end else begin
      cap_read_q  <= cap_read;
      cap_wait_q  <= cap_busy && !cap_take && !core_iso_i;
      cap_error_q <= cap_busy && core_iso_i;
    end
  end

  // RESPONSE
  // Everything the access phase needs is registered at the end of the setup phase. A transfer
  // with an error leaves write_q low, so it changes nothing.
  data_t                  rdata_q;
  logic                   error_q;
  logic                   write_q;
  word_t                  word_q;
  data_t                  wdata_q;
  logic      [STRB_W-1:0] strb_q;
  host_cmd_t              cmd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q <= 1'b0;
      access_q <= 1'b0;
      rdata_q  <= '0;
      error_q  <= 1'b0;
      write_q  <= 1'b0;
      word_q   <= '0;
      wdata_q  <= '0;
      strb_q   <= '0;
      cmd_q    <= '0;
    end else begin
      pready_q <= 1'b1;
      access_q <= setup || cap_busy;
      error_q  <= setup && error;
      write_q  <= setup && pwrite_i && !error;
      if (setup) begin
        rdata_q <= (pwrite_i || error) ? '0 : read_value;
        word_q  <= word;
        wdata_q <= pwdata_i;
        strb_q  <= pstrb_i;
      end else if (cap_take) begin
        rdata_q <= cap_data_i;
      end

      // The first clock after reset carries the automatic apply of the reset values.
      cmd_q.apply <= !pready_q
                   || (setup && pwrite_i && !error && word == WORD_COMMIT
                       && pstrb_i[0] && pwdata_i[COMMIT_APPLY]);
      cmd_q.rollback <= setup && pwrite_i && !error && word == WORD_COMMIT
                      && pstrb_i[0] && pwdata_i[COMMIT_ROLLBACK];
      cmd_q.capture <= setup && pwrite_i && !error && word == WORD_COMMIT
                     && pstrb_i[0] && pwdata_i[COMMIT_CAPTURE];
    end
  end

  assign prdata_o = rdata_q;
  assign pready_o = pready_q && access_q && !cap_busy;
  assign pslverr_o = error_q || cap_error_q;
  assign cmd_o = cmd_q;
  assign qual_cfg_o = tic_qual_pkg::qual_cfg_from_words(
      qual_q[0], qual_q[1], qual_q[2], qual_q[3], qual_q[4]
  );

  // ACCESS PHASE WRITES
  page_t page_q;
  chan_t chan_q;

  assign page_q = word_q[WORD_W-1:CHAN_W];
  assign chan_q = word_q[CHAN_W-1:0];

  function automatic logic hit(logic write, word_t written, word_t target);
    return write && written == target;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q       <= CTRL_RESET;
      stage_q      <= STAGE_RESET;
      batch_q      <= BATCH_RESET;
      mu_q         <= MU_RESET;
      conv_q       <= CONV_RESET;
      nominal_q    <= '0;
      qual_q       <= '{default: '0};
      bounds_q     <= BOUNDS_RESET;
      slew_q       <= SLEW_RESET;
      irq_enable_q <= '0;
      cap_ctrl_q   <= '0;
      cap_addr_q   <= '0;
    end else begin
      if (hit(write_q, word_q, WORD_CTRL)) begin
        ctrl_q <= merge_bytes(ctrl_q, wdata_q, strb_q) & CTRL_MASK;
      end
      if (hit(write_q, word_q, WORD_STAGE)) begin
        stage_q <= merge_bytes(stage_q, wdata_q, strb_q) & STAGE_MASK;
      end
      if (hit(write_q, word_q, WORD_BATCH)) begin
        batch_q <= merge_bytes(batch_q, wdata_q, strb_q) & BATCH_MASK;
      end
      if (hit(write_q, word_q, WORD_MU)) begin
        mu_q <= merge_bytes(mu_q, wdata_q, strb_q) & MU_MASK;
      end
      if (hit(write_q, word_q, WORD_CONV)) begin
        conv_q <= merge_bytes(conv_q, wdata_q, strb_q) & CONV_MASK;
      end
      if (hit(write_q, word_q, WORD_NOMINAL)) begin
        nominal_q <= merge_bytes(nominal_q, wdata_q, strb_q);
      end
      for (int q = 0; q < NUM_QUAL; q++) begin
        if (hit(write_q, word_q, WORD_QUAL + word_t'(q))) begin
          qual_q[q] <= merge_bytes(qual_q[q], wdata_q, strb_q);
        end
      end

      if (hit(write_q, word_q, WORD_GAIN_MIN)) begin
        bounds_q.gain_min <= gain_t'(merge_bytes(gain_word(bounds_q.gain_min), wdata_q, strb_q));
      end
      if (hit(write_q, word_q, WORD_GAIN_MAX)) begin
        bounds_q.gain_max <= gain_t'(merge_bytes(gain_word(bounds_q.gain_max), wdata_q, strb_q));
      end
      if (hit(write_q, word_q, WORD_OFFSET_MIN)) begin
        bounds_q.offset_min <=
            offset_t'(merge_bytes(offset_word(bounds_q.offset_min), wdata_q, strb_q));
      end
      if (hit(write_q, word_q, WORD_OFFSET_MAX)) begin
        bounds_q.offset_max <=
            offset_t'(merge_bytes(offset_word(bounds_q.offset_max), wdata_q, strb_q));
      end
      if (hit(write_q, word_q, WORD_SKEW_MIN)) begin
        bounds_q.skew_min <= skew_t'(merge_bytes(skew_word(bounds_q.skew_min), wdata_q, strb_q));
      end
      if (hit(write_q, word_q, WORD_SKEW_MAX)) begin
        bounds_q.skew_max <= skew_t'(merge_bytes(skew_word(bounds_q.skew_max), wdata_q, strb_q));
      end
      if (hit(write_q, word_q, WORD_SLEW_GAIN)) begin
        slew_q.gain <= gain_t'(merge_bytes(gain_word(slew_q.gain), wdata_q, strb_q));
      end
      if (hit(write_q, word_q, WORD_SLEW_OFFSET)) begin
        slew_q.offset <= offset_t'(merge_bytes(offset_word(slew_q.offset), wdata_q, strb_q));
      end
      if (hit(write_q, word_q, WORD_SLEW_SKEW)) begin
        slew_q.skew <= skew_t'(merge_bytes(skew_word(slew_q.skew), wdata_q, strb_q));
      end

      if (hit(write_q, word_q, WORD_IRQ_ENABLE)) begin
        irq_enable_q <= merge_bytes(irq_enable_q, wdata_q, strb_q) & IRQ_MASK;
      end
      if (hit(write_q, word_q, WORD_CAP_CTRL)) begin
        cap_ctrl_q <= merge_bytes(cap_ctrl_q, wdata_q, strb_q) & CAP_CTRL_MASK;
      end
      if (hit(write_q, word_q, WORD_CAP_ADDR)) begin
        cap_addr_q <= merge_bytes(cap_addr_q, wdata_q, strb_q) & CAP_ADDR_MASK;
      end
    end
  end

  // OVERRIDE TABLES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int m = 0; m < NUM_CHANNELS; m++) begin
        ovr_q[m] <= neutral_chan_param();
      end
    end else if (write_q) begin
      for (int m = 0; m < NUM_CHANNELS; m++) begin
        if (page_q == PAGE_OVR_GAIN && chan_q == chan_t'(m)) begin
          ovr_q[m].gain <= gain_t'(merge_bytes(gain_word(ovr_q[m].gain), wdata_q, strb_q));
        end
        if (page_q == PAGE_OVR_OFFSET && chan_q == chan_t'(m)) begin
          ovr_q[m].offset <= offset_t'(merge_bytes(offset_word(ovr_q[m].offset), wdata_q, strb_q));
        end
        if (page_q == PAGE_OVR_SKEW && chan_q == chan_t'(m)) begin
          ovr_q[m].skew <= skew_t'(merge_bytes(skew_word(ovr_q[m].skew), wdata_q, strb_q));
        end
      end
    end
  end

  // OVERRIDES TOWARD THE CORE
  // The core loads OVR_* in the clock after its commit point, so it sees the table one clock
  // late. A write changes one entry per clock, and that entry's old value is kept for a clock.
  logic        ovr_written_q;
  chan_t       ovr_chan_q;
  chan_param_t ovr_old_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ovr_written_q <= 1'b0;
      ovr_chan_q    <= '0;
      ovr_old_q     <= neutral_chan_param();
    end else begin
      ovr_written_q <= write_q && (page_q == PAGE_OVR_GAIN || page_q == PAGE_OVR_OFFSET
                                   || page_q == PAGE_OVR_SKEW);
      if (write_q) begin
        ovr_chan_q <= chan_q;
        ovr_old_q  <= ovr_q[chan_q];
      end
    end
  end

  always_comb begin
    ovr_o = ovr_q;
    if (ovr_written_q) begin
      ovr_o[ovr_chan_q] = ovr_old_q;
    end
  end

  // CORE EVENTS
  core_events_t events;

  assign events = core_iso_i ? '0 : events_i;

  // COUNTERS
  // A write clears the counter and the increment of the same clock still lands.
  logic [COUNT_INC_W-1:0] count_inc[NUM_COUNTERS];

  always_comb begin
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      count_inc[i] = '0;
    end
    count_inc[CNT_BATCH]  = COUNT_INC_W'(events.batch_done);
    count_inc[CNT_REJECT] = COUNT_INC_W'(events.reject);
    count_inc[CNT_ROLLBACK] = COUNT_INC_W'(events.rollback);
    count_inc[CNT_SLIP]   = COUNT_INC_W'(events.slip);
    count_inc[CNT_CLIP]   = COUNT_INC_W'(events.clip_count);
    count_inc[CNT_SAT]    = COUNT_INC_W'(events.sat_count);
    count_inc[CNT_SWAP]   = COUNT_INC_W'(events.swap);
    count_inc[CNT_CLAMP]  = events.clamp_count;
    count_inc[CNT_IMPULSE] = COUNT_INC_W'(events.impulse_count);
    for (int cause = 0; cause < NUM_ABORT_CAUSES; cause++) begin
      count_inc[int'(CNT_ABORT_CLIP)+cause] = COUNT_INC_W'(events.abort_cause[cause]);
    end
  end

  data_t count_d[NUM_COUNTERS];

  always_comb begin
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      logic [DATA_W:0] sum;
      data_t base;
      base = (write_q && page_q == PAGE_COUNT && chan_q == chan_t'(i) && |strb_q) ? '0 : count_q[i];
      sum = {1'b0, base} + (DATA_W + 1)'(count_inc[i]);
      count_d[i] = sum[DATA_W] ? '1 : sum[DATA_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '{default: '0};
    end else begin
      count_q <= count_d;
    end
  end

  // INTERRUPTS
  logic [NUM_IRQ-1:0] irq_set;
  logic [NUM_IRQ-1:0] irq_clear;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_CONVERGED] = events.enter_track;
    irq_set[IRQ_HOLD] = events.enter_hold;
    irq_set[IRQ_ROLLBACK] = events.rollback;
    irq_set[IRQ_SLIP] = events.slip;
    irq_set[IRQ_DIV_OVF] = events.div_ovf;
    irq_set[IRQ_CLAMP] = |events.clamp_count;
    irq_set[IRQ_MODE_DONE] = events.mode_done;
    irq_set[IRQ_COMMIT_DONE] = events.commit_done;
    irq_set[IRQ_ABORT] = events.batch_abort || events.reject;
    irq_set[IRQ_CAPTURE_DONE] = events.capture_done;
  end

  assign irq_clear = hit(
      write_q, word_q, WORD_IRQ_STATUS
  ) ? NUM_IRQ'(wdata_q & strobe_mask(
      strb_q
  )) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq_q        <= |(irq_status_q & irq_enable_q[NUM_IRQ-1:0]);
    end
  end

  assign irq_o = irq_q;

  // OUTPUTS TO THE CORE
  always_comb begin
    req_o = applied_from_words(ctrl_q, stage_q, bounds_q, slew_q);
    batch_cfg_o = batch_cfg_from_words(batch_q, mu_q, conv_q);
  end

  assign nominal_o  = nominal_t'(nominal_q);
  assign cap_ctrl_o = tic_capture_pkg::cap_ctrl_t'(cap_ctrl_q[$bits(cap_ctrl_o)-1:0]);
  assign cap_read_o = cap_read_q;
  assign cap_sel_o  = tic_capture_pkg::cap_sel_t'(cap_addr_q[$bits(cap_sel_o)-1:0]);

  // ASSERTIONS
  `TIC_ASSERT_INIT(stage_field_fits, STAGE_FIELD_W == $bits(stage_ctrl_e))
  `TIC_ASSERT_INIT(depth_field_lowest, BATCH_DEPTH_SHIFT == 0)  // depth checks take the low bits

  // disable iff reads the asynchronous reset as a plain signal
  /* verilator lint_off SYNCASYNCNET */
  `TIC_ASSERT(access_follows_setup, clk_i, rst_ni, access_q |-> psel_i && penable_i)
  `TIC_ASSERT(access_has_setup, clk_i, rst_ni, psel_i && penable_i && !access_q |=> access_q)
  `TIC_ASSERT(error_only_in_access, clk_i, rst_ni, pslverr_o |-> access_q)
  `TIC_ASSERT(write_only_in_access, clk_i, rst_ni, write_q |-> access_q && !error_q)
  `TIC_ASSERT(capture_read_in_access, clk_i, rst_ni, cap_busy |-> access_q && !pready_o)
  `TIC_ASSERT(capture_read_one_request, clk_i, rst_ni, cap_read_q |=> !cap_read_q)
  `TIC_ASSERT(capture_error_ends_read, clk_i, rst_ni, cap_error_q |-> pready_o)
  `TIC_ASSERT(depth_in_range, clk_i, rst_ni, depth_valid(batch_q[DEPTH_LOG2_W-1:0]))
  // verilog_format: off
  `TIC_ASSERT(bounds_hold_neutral, clk_i, rst_ni,
              bounds_q.gain_min <= GAIN_ONE && bounds_q.gain_max >= GAIN_ONE &&
              bounds_q.offset_min <= OFFSET_ZERO && bounds_q.offset_max >= OFFSET_ZERO &&
              bounds_q.skew_min <= SKEW_ZERO && bounds_q.skew_max >= SKEW_ZERO)
  // verilog_format: on
  `TIC_ASSERT(slews_not_negative, clk_i, rst_ni,
              slew_q.gain >= 0 && slew_q.offset >= 0 && slew_q.skew >= 0)

endmodule
