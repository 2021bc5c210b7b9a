// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off VARHIDDEN
// verilator lint_off DECLFILENAME
package tic_src_pkg;

  import tic_pkg::*;

  localparam real PI = 3.14159265358979323846;
  localparam real FULL_SCALE_CODES = 2048.0;  // input amplitude 1.0
  localparam real PHASE_MOD = 65536.0;

  // REFERENCE CONVERTER
  // The float loop model uses the same figures, so the two stay comparable.
  localparam real REF_NOISE_RMS = 0.5;  // LSB of the 12-bit code
  localparam real REF_AMPLITUDE = 0.89;  // of full scale
  localparam real REF_GAIN_MAX = 0.03;
  localparam real REF_OFFSET_MAX = 0.01;  // of full scale
  localparam real REF_SKEW_MAX = 0.1;  // 16-way sample periods
  localparam int WINDOW_POINTS = 16384;  // interleaved output samples in one spur window
  localparam int WINDOW_IMAGE_CLEAR = 16;  // bins between a tone and its images

  // REFERENCE OSCILLATOR
  localparam real OSC_RESOLUTION = 300.0;  // LSB per 16-way sample period
  localparam real OSC_PART_SPREAD = 0.02;  // frequency error of the part, uniform
  localparam real OSC_WALK_RMS = 1.5;  // accumulated jitter, LSB per sample period
  localparam real OSC_CAPTURE_RMS = 1.0;  // white jitter of every captured word, LSB
  localparam real OSC_DRIFT_RMS = 1e-4;  // relative frequency walk per batch period
  localparam int OSC_DRIFT_CLOCKS = 16640;  // default batch period

  // RANDOM NUMBERS
  class tic_rng;

    protected longint unsigned state;
    protected bit have_spare;
    protected real spare;

    function new(longint unsigned seed = 1);
      this.seed(seed);
    endfunction

    function void seed(longint unsigned value);
      state = value;
      have_spare = 0;
    endfunction

    // splitmix64
    function longint unsigned next64();
      longint unsigned z;
      state += 64'h9E37_79B9_7F4A_7C15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
      return z ^ (z >> 31);
    endfunction

    // [0, 1)
    function real uniform();
      return real'(next64() >> 11) / 9007199254740992.0;
    endfunction

    function real uniform_range(real lo, real hi);
      return lo + (hi - lo) * uniform();
    endfunction

    function int unsigned below(int unsigned limit);
      longint unsigned wide_limit = 64'(limit);
      return 32'(next64() % wide_limit);
    endfunction

    function real gauss();
      real u1, u2, radius;
      if (have_spare) begin
        have_spare = 0;
        return spare;
      end
      do u1 = uniform(); while (u1 <= 0.0);
      u2 = uniform();
      radius = $sqrt(-2.0 * $ln(u1));
      spare = radius * $sin(2.0 * PI * u2);
      have_spare = 1;
      return radius * $cos(2.0 * PI * u2);
    endfunction

  endclass

  // SOURCES
  // Time is in 16-way sample periods and frequency in cycles per period. Amplitude 1.0 is full scale.
  virtual class tic_source;
    pure virtual function real value(real t);
  endclass

  class tic_src_tone extends tic_source;

    real amplitude;
    real freq;
    real phase;  // radians

    function new(real amplitude, real freq, real phase = 0.0);
      this.amplitude = amplitude;
      this.freq = freq;
      this.phase = phase;
    endfunction

    // frequency that puts a whole number of cycles in a record
    static function real coherent_freq(int cycles, int record);
      return real'(cycles) / real'(record);
    endfunction

    // Odd bin of the spur window nearest a fraction of Nyquist whose images stay clear of it.
    // The rule is the one of the spur sweep, so both pick the same bins.
    static function int window_bin(real fraction, int points = WINDOW_POINTS,
                                   int channels = NUM_CHANNELS);
      int step = points / channels;
      int target = int'(fraction * real'(points) / 2.0);
      int best = -1;
      for (int b = target - 40; b <= target + 40; b++) begin
        int folded = b % step;
        if (b % 2 == 0) continue;
        if (folded <= WINDOW_IMAGE_CLEAR || step - folded <= WINDOW_IMAGE_CLEAR) continue;
        if (best < 0 || (b > target ? b - target : target - b) <
                        (best > target ? best - target : target - best))
          best = b;
      end
      return best;
    endfunction

    virtual function real value(real t);
      return amplitude * $sin(2.0 * PI * freq * t + phase);
    endfunction

  endclass

  class tic_src_dc extends tic_source;

    real level;

    function new(real level);
      this.level = level;
    endfunction

    virtual function real value(real t);
      return level;
    endfunction

  endclass

  class tic_src_sum extends tic_source;

    tic_source parts[$];

    function void add(tic_source part);
      parts.push_back(part);
    endfunction

    virtual function real value(real t);
      real total = 0.0;
      foreach (parts[i]) total += parts[i].value(t);
      return total;
    endfunction

  endclass

  // Gaussian-like noise in a band, built from many tones with Rayleigh amplitudes and random phases
  // so it can be evaluated at any instant.
  class tic_src_band_noise extends tic_source;

    protected real amp  [];
    protected real freq [];
    protected real phase[];

    function new(tic_rng rng, real rms, real freq_lo, real freq_hi, int tones = 256);
      real power = 0.0;
      real scale;
      amp   = new[tones];
      freq  = new[tones];
      phase = new[tones];
      for (int i = 0; i < tones; i++) begin
        real a = rng.gauss();
        real b = rng.gauss();
        amp[i]   = $sqrt(a * a + b * b);
        freq[i]  = freq_lo + (freq_hi - freq_lo) * (real'(i) + rng.uniform()) / real'(tones);
        phase[i] = 2.0 * PI * rng.uniform();
        power += amp[i] * amp[i] / 2.0;
      end
      scale = (power > 0.0) ? rms / $sqrt(power) : 0.0;
      foreach (amp[i]) amp[i] *= scale;
    endfunction

    virtual function real value(real t);
      real total = 0.0;
      foreach (amp[i]) total += amp[i] * $sin(2.0 * PI * freq[i] * t + phase[i]);
      return total;
    endfunction

  endclass

  // scales a source inside [start, start + length) windows to drive the converter into clipping
  class tic_src_burst extends tic_source;

    tic_source base;
    real factor;
    real start[$];
    real length[$];

    function new(tic_source base, real factor);
      this.base   = base;
      this.factor = factor;
    endfunction

    function void add_burst(real start_time, real duration);
      start.push_back(start_time);
      length.push_back(duration);
    endfunction

    function void add_bursts(real first, real period, int count, real duration);
      for (int i = 0; i < count; i++) add_burst(first + real'(i) * period, duration);
    endfunction

    function bit inside_burst(real t);
      foreach (start[i]) if (t >= start[i] && t < start[i] + length[i]) return 1;
      return 0;
    endfunction

    virtual function real value(real t);
      return inside_burst(t) ? factor * base.value(t) : base.value(t);
    endfunction

  endclass

  // scales a source by one factor inside [start, stop) windows and by another elsewhere, so an
  // interferer can come and go and the input can be switched off. With a ramp the factor moves
  // linearly over that time at both edges inside the window.
  class tic_src_gate extends tic_source;

    tic_source base;
    real factor_in;  // inside a window
    real factor_out;
    real ramp;  // sample periods
    real start[$];
    real stop[$];

    function new(tic_source base, real factor_in, real factor_out, real ramp = 0.0);
      this.base = base;
      this.factor_in = factor_in;
      this.factor_out = factor_out;
      this.ramp = ramp;
    endfunction

    function void add_window(real first, real last);
      start.push_back(first);
      stop.push_back(last);
    endfunction

    // 1 inside a window away from its edges, 0 outside every window
    function real weight(real t);
      foreach (start[i])
      if (t >= start[i] && t < stop[i]) begin
        real margin = (t - start[i] < stop[i] - t) ? t - start[i] : stop[i] - t;
        return (ramp > 0.0 && margin < ramp) ? margin / ramp : 1.0;
      end
      return 0.0;
    endfunction

    virtual function real value(real t);
      real factor = factor_out + (factor_in - factor_out) * weight(t);
      return (factor == 0.0) ? 0.0 : factor * base.value(t);
    endfunction

  endclass

  // rectangular pulses added to a source, single ones and periodic trains
  class tic_src_impulse extends tic_source;

    typedef struct {
      real first;
      real period;
      int  count;
      real height;
      real width;
      bit  alternate;  // every other pulse negative
    } train_t;

    tic_source base;
    real at[$];
    real height[$];
    real width[$];
    train_t trains[$];

    function new(tic_source base = null);
      this.base = base;
    endfunction

    function void add_pulse(real time_at, real pulse_height, real pulse_width = 0.5);
      at.push_back(time_at);
      height.push_back(pulse_height);
      width.push_back(pulse_width);
    endfunction

    function void add_train(real first, real period, int count, real pulse_height,
                            real pulse_width = 0.5, bit alternate = 1'b1);
      train_t train;
      train.first = first;
      train.period = period;
      train.count = count;
      train.height = pulse_height;
      train.width = pulse_width;
      train.alternate = alternate;
      trains.push_back(train);
    endfunction

    // A train is evaluated at its nearest pulse only, so a long train costs no more than one
    // pulse per sample.
    protected function real train_value(train_t train, real t);
      longint n = longint'($floor((t - train.first) / train.period + 0.5));
      real center = train.first + real'(n) * train.period;
      if (n < 0 || n >= train.count) return 0.0;
      if (t < center - train.width / 2.0 || t >= center + train.width / 2.0) return 0.0;
      return (train.alternate && n % 2 == 1) ? -train.height : train.height;
    endfunction

    virtual function real value(real t);
      real total = (base != null) ? base.value(t) : 0.0;
      foreach (at[i])
      if (t >= at[i] - width[i] / 2.0 && t < at[i] + width[i] / 2.0) total += height[i];
      foreach (trains[i]) total += train_value(trains[i], t);
      return total;
    endfunction

  endclass

  // OSCILLATOR
  // Phase in LSB of a 16-bit word. Each sample period adds the rate plus a step of walk_rms (the
  // accumulated jitter), the rate walks by rate_step_rms every clock, and every captured word
  // gets white jitter_rms on top.
  class tic_osc_model;

    real nominal;  // LSB per 16-way sample period
    real rate_step_rms;
    real walk_rms;
    real jitter_rms;
    protected real rate;
    protected real phase_base;  // phase at the first instant of the current clock, before the walk
    protected real walk[NUM_CHANNELS];  // accumulated jitter at each instant of the clock
    protected longint clock_base;
    protected tic_rng rng;
    protected longint slip_clock[$];  // phase steps still to come
    protected int slip_channel[$];
    protected real slip_step[$];

    function new(tic_rng rng, real nominal, real rate_step_rms = 0.0, real jitter_rms = 0.0,
                 real start_phase = 0.0, real walk_rms = 0.0);
      this.rng = rng;
      this.nominal = nominal;
      this.rate_step_rms = rate_step_rms;
      this.jitter_rms = jitter_rms;
      this.walk_rms = walk_rms;
      rate = nominal;
      phase_base = start_phase;
      clock_base = 0;
      draw_walk();
    endfunction

    // new nominal rate from the present clock on
    function void retune(real value);
      nominal = value;
      rate = value;
    endfunction

    function real current_rate();
      return rate;
    endfunction

    // Steps the phase by step LSB from the instant of channel in a clock on, for every later
    // capture. Channel 0 moves the whole clock, a later channel splits the clock at that instant.
    function void add_slip(longint clock, int channel, real step);
      slip_clock.push_back(clock);
      slip_channel.push_back(channel);
      slip_step.push_back(step);
    endfunction

    protected function real slip_in_clock(int m);
      real total = 0.0;
      foreach (slip_clock[i])
      if (slip_clock[i] == clock_base && slip_channel[i] <= m) total += slip_step[i];
      return total;
    endfunction

    protected function void draw_walk();
      real total = 0.0;
      foreach (walk[m]) begin
        if (walk_rms > 0.0) total += walk_rms * rng.gauss();
        walk[m] = total;
      end
    endfunction

    // word captured at instant m + offset of the present clock, in periods from its start
    function phase_t capture(int m, real offset);
      real phase = phase_base + rate * (real'(m) + offset) + walk[m] + slip_in_clock(m);
      if (jitter_rms > 0.0) phase += jitter_rms * rng.gauss();
      phase = phase - PHASE_MOD * $floor(phase / PHASE_MOD);
      return phase_t'(longint'($floor(phase)) & 64'hFFFF);
    endfunction

    function void next_clock();
      phase_base += rate * real'(NUM_CHANNELS) + walk[NUM_CHANNELS-1] + slip_in_clock(
          NUM_CHANNELS - 1
      );
      for (int i = slip_clock.size() - 1; i >= 0; i--)
      if (slip_clock[i] <= clock_base) begin
        slip_clock.delete(i);
        slip_channel.delete(i);
        slip_step.delete(i);
      end
      phase_base = phase_base - PHASE_MOD * $floor(phase_base / PHASE_MOD);
      rate += rate_step_rms * rng.gauss();
      clock_base++;
      draw_walk();
    endfunction

  endclass

  // CONVERTER
  typedef struct {
    real gain_error;  // relative
    real offset;  // fraction of full scale
    real skew;  // 16-way sample periods, positive is late
  } tic_channel_error_t;

  class tic_conv_model;

    tic_channel_error_t channel[NUM_CHANNELS];
    real noise_rms;  // LSB of the 12-bit code
    tic_source source;
    tic_osc_model osc;
    protected tic_rng rng;
    protected tic_rng osc_rng;
    protected longint clock;

    function new(longint unsigned seed, tic_source source = null,
                 real osc_nominal = OSC_RESOLUTION);
      rng = new(seed);
      osc_rng = new(seed ^ 64'h5EED_05C1_11A7_0000);
      this.source = source;
      noise_rms = 0.0;
      clock = 0;
      foreach (channel[m]) channel[m] = '{0.0, 0.0, 0.0};
      osc = new(osc_rng, osc_nominal);
    endfunction

    function tic_rng generator();
      return rng;
    endfunction

    function longint clocks_done();
      return clock;
    endfunction

    function void set_channel(int m, real gain_error, real offset, real skew);
      channel[m].gain_error = gain_error;
      channel[m].offset = offset;
      channel[m].skew = skew;
    endfunction

    function void randomize_errors(real gain_max = 0.03, real offset_max = 0.01,
                                   real skew_max = 0.1);
      foreach (channel[m]) begin
        channel[m].gain_error = rng.uniform_range(-gain_max, gain_max);
        channel[m].offset = rng.uniform_range(-offset_max, offset_max);
        channel[m].skew = rng.uniform_range(-skew_max, skew_max);
      end
    endfunction

    // Thermal noise and the oscillator of the float loop model, with the part's frequency error
    // drawn from the seed.
    function void use_reference_setup();
      real resolution = OSC_RESOLUTION * (1.0 + osc_rng.uniform_range(
          -OSC_PART_SPREAD, OSC_PART_SPREAD
      ));
      noise_rms = REF_NOISE_RMS;
      osc.retune(resolution);
      osc.walk_rms = OSC_WALK_RMS;
      osc.jitter_rms = OSC_CAPTURE_RMS;
      osc.rate_step_rms = resolution * OSC_DRIFT_RMS / $sqrt(real'(OSC_DRIFT_CLOCKS));
    endfunction

    // Gains and offsets are drawn uniform and scaled so that the largest magnitude sits at its
    // limit. Skews follow a named pattern: alternating (+ on even channels), split (+ on the
    // first half), period4 (+ on channels 4k and 4k + 1) or random (uniform, scaled likewise).
    function bit draw_mismatch(string pattern, real skew_max = REF_SKEW_MAX,
                               real gain_max = REF_GAIN_MAX, real offset_max = REF_OFFSET_MAX);
      real gain  [NUM_CHANNELS];
      real offset[NUM_CHANNELS];
      real skew  [NUM_CHANNELS];
      foreach (gain[m]) begin
        gain[m]   = rng.uniform_range(-1.0, 1.0);
        offset[m] = rng.uniform_range(-1.0, 1.0);
        skew[m]   = rng.uniform_range(-1.0, 1.0);
      end
      scale_to_limit(gain, gain_max);
      scale_to_limit(offset, offset_max);
      case (pattern)
        "alternating": foreach (skew[m]) skew[m] = (m % 2 == 0) ? skew_max : -skew_max;
        "split": foreach (skew[m]) skew[m] = (m < NUM_CHANNELS / 2) ? skew_max : -skew_max;
        "period4": foreach (skew[m]) skew[m] = (m % 4 < 2) ? skew_max : -skew_max;
        "random": scale_to_limit(skew, skew_max);
        default: return 0;
      endcase
      foreach (channel[m]) set_channel(m, gain[m], offset[m], skew[m]);
      return 1;
    endfunction

    protected function void scale_to_limit(ref real values[NUM_CHANNELS], real limit);
      real largest = 0.0;
      foreach (values[m])
      if ((values[m] < 0.0 ? -values[m] : values[m]) > largest)
        largest = values[m] < 0.0 ? -values[m] : values[m];
      foreach (values[m]) values[m] = (largest > 0.0) ? values[m] * limit / largest : 0.0;
    endfunction

    // skew of channel m less the mean over the channels, which is what the estimator measures
    function real relative_skew(int m);
      real mean = 0.0;
      foreach (channel[k]) mean += channel[k].skew / real'(NUM_CHANNELS);
      return channel[m].skew - mean;
    endfunction

    // Parameter file for the float loop model (scripts/calibration_model.py --params), one key
    // and its values a line.
    function bit write_params(string path, tic_src_tone tone);
      int fd = $fopen(path, "w");
      if (fd == 0) return 0;
      $fwrite(fd, "gain_error");
      foreach (channel[m]) $fwrite(fd, " %0.17g", channel[m].gain_error);
      $fwrite(fd, "\noffset");
      foreach (channel[m]) $fwrite(fd, " %0.17g", channel[m].offset);
      $fwrite(fd, "\nskew");
      foreach (channel[m]) $fwrite(fd, " %0.17g", channel[m].skew);
      $fwrite(fd, "\nnoise_rms %0.17g\n", noise_rms);
      $fwrite(fd, "amplitude %0.17g\n", tone.amplitude);
      $fwrite(fd, "freq %0.17g\n", tone.freq);
      $fwrite(fd, "phase %0.17g\n", tone.phase);
      $fwrite(fd, "osc_resolution %0.17g\n", osc.nominal);
      $fwrite(fd, "osc_walk_rms %0.17g\n", osc.walk_rms);
      $fwrite(fd, "osc_capture_rms %0.17g\n", osc.jitter_rms);
      $fwrite(fd, "osc_rate_step_rms %0.17g\n", osc.rate_step_rms);
      $fclose(fd);
      return 1;
    endfunction

    // instant of channel m in clock t
    function real sample_time(longint t, int m);
      return real'(NUM_CHANNELS * t + m) + channel[m].skew;
    endfunction

    // unquantized code before clamping
    function real analog_code(longint t, int m);
      real s = (source != null) ? source.value(sample_time(t, m)) : 0.0;
      real v = (1.0 + channel[m].gain_error) * s + channel[m].offset;
      return real'(CODE_MID) + FULL_SCALE_CODES * v;
    endfunction

    function void step(output codes_t code, output lane_mask_t ovr, output phases_t phase);
      for (int m = 0; m < NUM_CHANNELS; m++) begin
        real v = analog_code(clock, m) + noise_rms * rng.gauss();
        longint level = longint'($floor(v + 0.5));
        ovr[m]   = (level < 0) || (level > 4095);
        code[m]  = code_t'((level < 0) ? 0 : (level > 4095) ? 4095 : level);
        phase[m] = osc.capture(m, channel[m].skew);
      end
      osc.next_clock();
      clock++;
    endfunction

    // store words that undo channel m's errors
    function gain_t ideal_gain(int m);
      return gain_t'(longint'($floor(65536.0 / (1.0 + channel[m].gain_error) + 0.5)));
    endfunction

    function offset_t ideal_offset(int m);
      real lsb16 = channel[m].offset * FULL_SCALE_CODES * real'(1 << CODE_SHIFT);
      return offset_t'(longint'($floor(
          -lsb16 * real'(1 << OFFSET_FRAC) / (1.0 + channel[m].gain_error) + 0.5
      )));
    endfunction

    function skew_t ideal_skew(int m);
      return skew_t'(longint'($floor(channel[m].skew * real'(1 << SKEW_FRAC) + 0.5)));
    endfunction

    function store_t ideal_store();
      store_t store;
      for (int m = 0; m < NUM_CHANNELS; m++) begin
        store[m].gain   = ideal_gain(m);
        store[m].offset = ideal_offset(m);
        store[m].skew   = ideal_skew(m);
      end
      return store;
    endfunction

  endclass

endpackage
// verilator lint_on WIDTHEXPAND
// verilator lint_on WIDTHTRUNC
// verilator lint_on UNUSEDSIGNAL
// verilator lint_on VARHIDDEN
// verilator lint_on DECLFILENAME
