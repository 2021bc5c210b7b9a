class tic_adc_driver;

  typedef enum {
    SRC_MODEL,   // converter model with its source
    SRC_RANDOM,  // uniform codes over the full range
    SRC_MARKER,  // every clock distinct, lane number and clock count in the code
    SRC_MID      // mid-scale
  } src_kind_e;

  virtual tic_dut_if vif;
  tic_src_pkg::tic_conv_model conv;
  src_kind_e kind = SRC_MODEL;
  int unsigned random_lo = 1;  // code range of SRC_RANDOM
  int unsigned random_hi = 4094;
  bit scramble_odd;  // full-range codes and random flags on the odd channels

  // per-cycle events, keyed by the cycle in which the inputs are present
  bit invalid_at[int unsigned];
  logic [15:0] ovr_at[int unsigned];
  logic [15:0] clip_code_at[int unsigned];  // lanes forced to code 4095
  logic [15:0] zero_code_at[int unsigned];  // lanes forced to code 0
  bit interf_at[int unsigned];
  logic [191:0] code_at[int unsigned];
  int phase_step_at[int unsigned];  // phase added to one channel in that cycle
  int phase_channel_at[int unsigned];

  bit running;
  int unsigned first_cycle;  // cycle of the converter model's clock 0

  // clipped samples counted in a span of cycles
  int unsigned count_from;
  int unsigned count_until;
  int count_step = 1;  // every channel, or every other one in 8-way mode
  longint clipped_counted;
  longint samples_counted;

  function new(virtual tic_dut_if vif, longint unsigned seed);
    tic_src_pkg::tic_src_tone tone;
    this.vif = vif;
    tone = new(0.5, tic_src_pkg::tic_src_tone::coherent_freq(37, 1024));
    conv = new(seed, tone);
  endfunction

  function void set_source(tic_src_pkg::tic_source source);
    conv.source = source;
  endfunction

  function void idle();
    vif.adc_valid = 1'b0;
    vif.adc_code = {16{12'd2048}};
    vif.adc_ovr = '0;
    vif.osc_phase = '0;
    vif.ext_interf = 1'b0;
  endfunction

  // EVENT HELPERS
  function void drop_valid(int unsigned first, int unsigned count);
    for (int unsigned k = 0; k < count; k++) invalid_at[first+k] = 1'b1;
  endfunction

  function void pulse_interf(int unsigned first, int unsigned count);
    for (int unsigned k = 0; k < count; k++) interf_at[first+k] = 1'b1;
  endfunction

  function void force_ovr(int unsigned at, logic [15:0] lanes);
    ovr_at[at] = lanes;
  endfunction

  function void force_clip_code(int unsigned at, logic [15:0] lanes);
    clip_code_at[at] = lanes;
  endfunction

  function void force_zero_code(int unsigned at, logic [15:0] lanes);
    zero_code_at[at] = lanes;
  endfunction

  // one channel's phase word moved for one clock, which the skew estimator sees as a slip
  function void glitch_phase(int unsigned at, int channel, int step);
    phase_step_at[at] = step;
    phase_channel_at[at] = channel;
  endfunction

  // DISTURBANCES
  // converter model time (16-way sample periods) at the first instant of a cycle
  function real time_of_cycle(int unsigned cycle);
    if (!running)
      $fatal(1, "adc driver: time of cycle %0d asked before the clock loop runs", cycle);
    return real'(NUM_CHANNELS) * (real'(cycle) - real'(first_cycle));
  endfunction

  // oscillator phase step from the instant of one channel in a cycle on
  function void osc_slip(int unsigned at, int channel, real step);
    if (!running || at <= vif.cycle) $fatal(1, "adc driver: slip at cycle %0d is not ahead", at);
    conv.osc.add_slip(longint'(at) - longint'(first_cycle), channel, step);
  endfunction

  function void count_clips(int unsigned first, int unsigned last, int step = 1);
    count_from = first;
    count_until = last;
    count_step = step;
    clipped_counted = 0;
    samples_counted = 0;
  endfunction

  // CLOCK LOOP
  task automatic run();
    forever begin
      int unsigned k;
      tic_pkg::codes_t codes;
      tic_pkg::lane_mask_t ovr;
      tic_pkg::phases_t phases;
      vif.drive_point();
      k = vif.cycle;
      if (!running) first_cycle = k;
      running = 1'b1;
      conv.step(codes, ovr, phases);
      case (kind)
        SRC_RANDOM: begin
          for (int m = 0; m < 16; m++) codes[m] = 12'($urandom_range(random_lo, random_hi));
          ovr = '0;
        end
        SRC_MARKER: begin
          for (int m = 0; m < 16; m++) codes[m] = 12'(((k % 200) * 16 + m + 300) % 4094 + 1);
          ovr = '0;
        end
        SRC_MID: begin
          codes = {16{12'd2048}};
          ovr   = '0;
        end
        default: ;
      endcase
      if (scramble_odd)
        for (int m = 1; m < 16; m += 2) begin
          codes[m] = 12'($urandom_range(0, 4095));
          ovr[m]   = ($urandom_range(0, 7) == 0);
        end
      if (code_at.exists(k)) codes = code_at[k];
      if (ovr_at.exists(k)) ovr |= ovr_at[k];
      if (clip_code_at.exists(k))
        for (int m = 0; m < 16; m++) if (clip_code_at[k][m]) codes[m] = 12'd4095;
      if (zero_code_at.exists(k))
        for (int m = 0; m < 16; m++) if (zero_code_at[k][m]) codes[m] = 12'd0;
      if (phase_step_at.exists(k))
        phases[phase_channel_at[k]] = phases[phase_channel_at[k]] + 16'(phase_step_at[k]);
      if (k >= count_from && k <= count_until)
        for (int m = 0; m < 16; m += count_step) begin
          clipped_counted += longint'(ovr[m] || codes[m] == 12'd0 || codes[m] == 12'd4095);
          samples_counted++;
        end
      vif.adc_code = codes;
      vif.adc_ovr = ovr;
      vif.osc_phase = phases;
      vif.adc_valid = !invalid_at.exists(k);
      vif.ext_interf = interf_at.exists(k);
    end
  endtask

endclass
