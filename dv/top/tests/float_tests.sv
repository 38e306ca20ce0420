// Runs recorded for the floating-point comparison, on named and random channels

// Record of one run for dv/top/check.py. While the file is open the model
// writes what the equalizer of branch 0 took in (received carriers after the
// transform, centre delay, estimate words with their exponent, noise sum).
// The test writes the settings when it opens the record, and the output
// carriers, transmitted carriers and channel paths of every output symbol and
// its neighbours when it closes it.
class float_record;
  localparam int GAIN_POINTS = 16;

  vb_datapath_test test;
  int fd = 0;

  function new(vb_datapath_test test);
    this.test = test;
  endfunction

  // Settings as the registers hold them, read back after they were written
  task open(string test_name, string channel_name, real doppler_hz, constellation_e constellation,
            bit dd);
    logic [31:0] noise_ctrl;
    logic [31:0] est_ctrl;
    logic [31:0] tap_thresh;
    logic [31:0] lse_thresh;
    logic [31:0] dd_ctrl;
    logic [31:0] dd_tap_thresh;
    logic [31:0] dd_lse_thresh;
    logic [31:0] fallback;
    logic [31:0] word;
    test.env.read(REG_NOISE_CTRL, noise_ctrl);
    test.env.read(REG_EST_CTRL, est_ctrl);
    test.env.read(REG_TAP_THRESH, tap_thresh);
    test.env.read(REG_LSE_THRESH, lse_thresh);
    test.env.read(REG_DD_CTRL, dd_ctrl);
    test.env.read(REG_DD_TAP_THRESH, dd_tap_thresh);
    test.env.read(REG_DD_LSE_THRESH, dd_lse_thresh);
    test.env.read(REG_FALLBACK, fallback);
    fd = $fopen("float_record.txt", "w");
    if (fd == 0) $fatal(1, "%s: cannot open float_record.txt", test_name);
    $fwrite(fd, "P %s %s %0d %0d %.2f %0d %0d %0d %.3f %0d %0d", test_name, channel_name,
            int'(test.mode), test.tx.guard_divisor(), test.channel.snr_db, int'(constellation),
            int'(test.est_1d), noise_ctrl[3:0], doppler_hz, est_ctrl[5:0], dd);
    $fwrite(fd, " %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", est_ctrl[13:8],
            est_ctrl[29:16], tap_thresh[15:0], tap_thresh[31:16], lse_thresh, dd_ctrl[7:0],
            dd_ctrl[11:8], dd_tap_thresh[15:0], dd_tap_thresh[31:16], dd_lse_thresh,
            fallback[15:0], fallback[31:16]);

    // Inverse gain table of the grid taps
    $fwrite(fd, "G %0d", TBL_GAIN_WORDS);
    for (int k = 0; k < TBL_GAIN_WORDS; k++) begin
      test.env.read(TBL_GAIN_BASE + 16'(4 * k), word);
      $fwrite(fd, " %0d", word[15:0]);
    end
    $fwrite(fd, "\n");
    test.model.record_fd = fd;
  endtask

  // Tap gains averaged over the useful part of one transmitted symbol, as
  // the window after the earliest path sees it
  function void record_channel(int s);
    vb_symbol_truth truth = test.source.truth[s];
    real sum_re;
    real sum_im;
    real re;
    real im;
    real at;
    $fwrite(fd, "C %0d %0d", s, test.channel.delays.size());
    foreach (test.channel.delays[t]) begin
      sum_re = 0.0;
      sum_im = 0.0;
      for (int p = 0; p < GAIN_POINTS; p++) begin
        at = real'(truth.start_sample + test.tx.guard_length) +
            (real'(p) + 0.5) * real'(test.tx.fft_size) / real'(GAIN_POINTS);
        test.channel.tap_gain(t, at, re, im);
        sum_re += re;
        sum_im += im;
      end
      $fwrite(fd, " %0d %.9e %.9e", test.channel.delays[t], sum_re / real'(GAIN_POINTS),
              sum_im / real'(GAIN_POINTS));
    end
    $fwrite(fd, "\n");
  endfunction

  function void record_sent(int s);
    vb_symbol_truth truth = test.source.truth[s];
    $fwrite(fd, "X %0d %0d", s, truth.carrier_re.size());
    foreach (truth.carrier_re[k])
    $fwrite(fd, " %.9e %.9e", truth.carrier_re[k], truth.carrier_im[k]);
    $fwrite(fd, "\n");
  endfunction

  // Parts go through variables of their own width, as in the model's record
  function void record_outputs();
    int written[int];
    logic [31:0] word;
    logic signed [11:0] re;
    logic signed [11:0] im;
    logic [7:0] reliability;
    foreach (test.board.items[i]) begin
      $fwrite(fd, "O %0d %0d %0d", int'(test.board.items[i].tag()), test.out_record[i],
              test.board.items[i].carriers.size());
      foreach (test.board.items[i].carriers[c]) begin
        word = test.board.items[i].carriers[c];
        re = word[11:0];
        im = word[23:12];
        reliability = word[31:24];
        $fwrite(fd, " %0d %0d %0d", int'(re), int'(im), int'(reliability));
      end
      $fwrite(fd, "\n");

      // The float model's neighbours need their own truth too
      for (int s = test.out_record[i] - 3; s <= test.out_record[i] + 3; s++) begin
        if (test.out_record[i] < 0 || s < 0 || s >= test.source.truth.size() || written.exists(s))
          continue;
        written[s] = 1;
        record_sent(s);
        record_channel(s);
      end
    end
  endfunction

  function void close();
    record_outputs();
    test.model.record_fd = 0;
    $fclose(fd);
    fd = 0;
  endfunction
endclass

// A DVB-T signal from cold through one channel, checked bit for bit against
// the model and recorded for dv/top/check.py, which runs the float model on
// the same received carriers and judges MSE, MER and reliability.
class float_test extends vb_datapath_test;
  localparam real USEFUL_US_PER_SAMPLE = 7.0 / 64.0;
  localparam real HIGHWAY_HZ = 100.0;

  // Tap path: every cap at its limit and a nearly constant threshold, so the
  // searches stop when no peak is left above it. Thresholds are fractions of
  // a unit path, which reads 8,192 K on the carrier scale and so 32 K counts
  // of START. The decision-directed response has a lower noise floor and
  // takes half the grid threshold.
  localparam int TAP_CAP_ON = 32;
  localparam int ITER_CAP_ON = 48;
  localparam real THRESH_PATH = 0.03;
  localparam logic [15:0] THRESH_FALL = 16'hFFFF;
  localparam int DD_SWEEPS = 1;

  // Decision-directed pseudo-pilots only where the carrier's own SNR reaches
  // 20 dB (2 LSB per dB), which a 64-QAM decision needs to be mostly right
  localparam int DD_REL_MIN = 40;

  // At 10 dB SNR a deep fade can leave the right record near 0 dB, so an
  // output is matched to the record that fits it best at any MER. The MER
  // bound comes from the float model, and dv/top/check.py rejects a record
  // whose truth does not fit the received carriers.
  localparam real MATCH_MIN_DB = -100.0;

  string test_name;
  string channel_name;
  int outputs_wanted = 16;
  real doppler_hz = 0.0;
  constellation_e constellation = CONST_64QAM;
  bit taps = 1'b0;
  bit dd = 1'b0;
  float_record record;

  function new(vb_env env, string test_name);
    super.new(env);
    this.test_name = test_name;
    mer_min_db = MATCH_MIN_DB;
    first_symbol = 48;
    signal_symbols = 40;
    salt = salt_of(test_name);
  endfunction

  static function int salt_of(string name);
    int sum = 0;
    for (int i = 0; i < name.len(); i++) sum += int'(name[i]) * (i + 1);
    return sum;
  endfunction

  function void set_limits();
    int fft_size = (mode == MODE_8K) ? 8192 : 2048;

    // 8K input runs at one sample in 20 cycles, above 10 Msps, to save
    // simulation time. The interpolation path's job list still fits a symbol.
    // The tap path's longer list gets a slower input at both sizes.
    if (mode == MODE_8K) begin
      rate_num = 1;
      rate_den = 20;
      poll_cycles = 20_000;
    end
    if (taps) rate_den = (mode == MODE_8K) ? 80 : 40;
    cycle_limit = longint'(real'(signal_symbols + 6) * real'(fft_size) *
                           (1.0 + 1.0 / real'(32 >> guard)) * real'(rate_den) / real'(rate_num));
  endfunction

  virtual function bit enough();
    return board.items.size() >= outputs_wanted;
  endfunction

  // Doppler in carrier spacings for a frequency in Hz
  function real doppler_carriers(real hz);
    return hz * real'(tx.fft_size) * USEFUL_US_PER_SAMPLE * 1e-6;
  endfunction

  function void make_transmitter();
    tx = new();
    tx.mode = mode;
    tx.guard = guard;
    tx.constellation = constellation;
    tx.first_symbol = first_symbol;
    tx.pattern_data = 1'b0;
    tx.pattern_seed = 1;
    tx.configure();
    period_samples = tx.fft_size + tx.guard_length;
  endfunction

  // Paths at delays relative to the main path with powers in dB, random
  // phases, total power one; pre-echoes move the earliest path to delay 0
  function void set_paths(int relative[$], real powers_db[$], real doppler);
    real total = 0.0;
    real amplitude;
    real phase;
    int  earliest = 0;
    foreach (relative[t]) if (relative[t] < earliest) earliest = relative[t];
    foreach (powers_db[t]) total += 10.0 ** (powers_db[t] / 10.0);
    channel.tap_count = relative.size();
    channel.delays = new[relative.size()];
    channel.gain_re = new[relative.size()];
    channel.gain_im = new[relative.size()];
    channel.angles = new[relative.size()];
    channel.phases = new[relative.size()];
    foreach (relative[t]) begin
      channel.delays[t] = relative[t] - earliest;
      amplitude = $sqrt(10.0 ** (powers_db[t] / 10.0) / total);
      phase = 2.0 * PI * vb_channel::uniform();
      channel.gain_re[t] = amplitude * $cos(phase);
      channel.gain_im[t] = amplitude * $sin(phase);
      channel.angles[t] = new[channel.sinusoids];
      channel.phases[t] = new[channel.sinusoids];
      foreach (channel.angles[t][m]) begin
        channel.angles[t][m] = 2.0 * PI * vb_channel::uniform();
        channel.phases[t][m] = 2.0 * PI * vb_channel::uniform();
      end
    end
    channel.doppler = doppler;
  endfunction

  // Channels of the named set, delays in fractions of the guard length G
  function void named_channel();
    int g = tx.guard_length;
    int relative[$];
    real powers_db[$];
    doppler_hz = 0.0;
    case (channel_name)
      "flat": begin
        relative  = '{0};
        powers_db = '{0.0};
      end
      "echo": begin
        relative  = '{0, g / 4};
        powers_db = '{0.0, -3.0};
      end
      "guardend": begin
        relative  = '{0, g * 9 / 10};
        powers_db = '{0.0, -3.0};
      end
      "preecho": begin
        relative  = '{0, -g / 8, g / 3};
        powers_db = '{0.0, -6.0, -10.0};
      end
      "highway": begin
        relative   = '{0, g / 16, g / 8, g / 4, g * 3 / 8, g / 2};
        powers_db  = '{0.0, -2.0, -4.0, -8.0, -12.0, -16.0};
        doppler_hz = HIGHWAY_HZ;
      end
      default: $fatal(1, "float test: unknown channel %s", channel_name);
    endcase
    set_paths(relative, powers_db, doppler_carriers(doppler_hz));
  endfunction

  // Offsets and noise from the base limits, channel from the subclass
  virtual function void draw_channel();
    channel.cfo_micro = int'($urandom_range(0, 16_000_000)) - 8_000_000;
    channel.ppm_milli = int'($urandom_range(0, 200_000)) - 100_000;
    channel.start_micro = $urandom_range(0, 999_999);
    channel.cfo = real'(channel.cfo_micro) * 1e-6;
    channel.cfo_phase = 2.0 * PI * vb_channel::uniform();
    channel.ppm = real'(channel.ppm_milli) * 1e-3;
    channel.start_time = real'(channel.start_micro) * 1e-6;
    channel.snr_db = real'(snr_centi) * 1e-2;
    channel.noise = 1'b1;
    named_channel();
  endfunction

  function void build_float_signal();
    make_transmitter();
    repeat (salt) void'($urandom());
    channel = new();
    channel.fft_size = tx.fft_size;
    draw_channel();
    channel.adc_gain = (mode == MODE_8K) ? 32768.0 : 16384.0;
    ref_scale = channel.ref_scale();
    source = new(tx, channel);
    source.run(signal_symbols);
    env.ddc.queued[0].delete();
    source.append_to(0, env.ddc.queued[0]);
    $display(
        "signal: %s %s guard 1/%0d, %0d symbols, %0d paths, Doppler %.1f Hz (%.4f carriers), carrier offset %.3f carriers, %.1f ppm, SNR %.2f dB, %0d ADC clips",
        channel_name, mode == MODE_8K ? "8K" : "2K", tx.guard_divisor(), signal_symbols,
        channel.delays.size(), doppler_hz, channel.doppler, channel.cfo, channel.ppm,
        channel.snr_db, channel.clip_count);
    foreach (channel.delays[t])
    $display(
        "signal: path %0d at %0d samples, power %.2f dB",
        t,
        channel.delays[t],
        10.0 * $log10(
            channel.gain_re[t] ** 2 + channel.gain_im[t] ** 2
        )
    );
  endfunction

  function logic [31:0] float_ctrl();
    logic [31:0] ctrl = '0;
    ctrl[8] = est_1d;
    ctrl[9] = dd;
    ctrl[11:10] = constellation;
    return ctrl;
  endfunction

  // Kernel, the gain table of scripts/gen_tapest_gain.py for the Lagrange
  // coefficients that load_tables() writes, and the search settings
  task load_estimator();
    logic [15:0] gain_words[TBL_GAIN_WORDS];
    int start = $rtoi(THRESH_PATH * 32.0 * real'(tx.carrier_count) + 0.5);
    gain_words[TBL_GAIN_WORDS-1] = 'x;
    $readmemh("tapest_gain.txt", gain_words);
    if ($isunknown(gain_words[TBL_GAIN_WORDS-1])) $fatal(1, "tapest_gain.txt is short or missing");
    for (int j = -KERNEL_HALF; j <= KERNEL_HALF; j++)
      env.write(TBL_KERNEL_BASE + 16'(4 * (j + KERNEL_HALF)), 32'(kernel_word(j)) & 32'h3_FFFF);
    for (int k = 0; k < TBL_GAIN_WORDS; k++)
      env.write(TBL_GAIN_BASE + 16'(4 * k), 32'(gain_words[k]));
    env.write(REG_EST_CTRL, {2'b0, 14'(tx.fft_size), 2'b0, 6'(ITER_CAP_ON), 2'b0, 6'(TAP_CAP_ON)});
    env.write(REG_TAP_THRESH, {THRESH_FALL, 16'(start)});
    env.write(REG_LSE_THRESH, 32'h0);
    env.write(REG_DD_TAP_THRESH, {THRESH_FALL, 16'(start / 2)});
    env.write(REG_DD_LSE_THRESH, 32'h0);
    env.write(REG_DD_CTRL, {20'h0, 4'(DD_SWEEPS), 8'(DD_REL_MIN)});
  endtask

  task acquire_recorded();
    build_float_signal();
    check_comparison();
    env.reset($urandom_range(1, 12));
    @(posedge env.vif.clk);
    env.expect_reg(REG_ID, ID_VALUE, "ID after reset");
    load_tables();
    if (taps) load_estimator();
    record = new(this);
    record.open(test_name, channel_name, doppler_hz, constellation, dd);
    start_watch();
    enable(float_ctrl());
    start_signal();
  endtask

  virtual function string describe();
    return $sformatf(
        "%s, %s %s 1/%0d%s",
        test_name,
        channel_name,
        mode == MODE_8K ? "8K" : "2K",
        32 >> guard,
        est_1d ? " one-dimensional" : ""
    );
  endfunction

  virtual task body();
    int drops;
    string what = describe();
    acquire_recorded();
    run_until_enough(what);
    settle();
    check_counters(0, what, drops);
    if (drops != 0) $fatal(1, "%s: %0d windows dropped", what, drops);
    check_outputs(0, what);
    record.close();
    $display("%s: float_record.txt written for dv/top/check.py", what);
    env.finish();
  endtask
endclass

// Transmitter and channel drawn by randomize() on the test's seed. Mode,
// guard and constellation come from the transmitter, tap count (1 to 32),
// delays with pre-echoes, Doppler up to highway speed, SNR and both offsets
// from the channel.
class rand_float_test extends float_test;
  bit any_mode;
  bit mode_8k = 1'b0;
  int snr_fixed_centi = -1;

  function new(vb_env env, string test_name, bit any_mode);
    super.new(env, test_name);
    this.any_mode = any_mode;
    channel_name  = "random";
  endfunction

  // The mode decides the cycle limit, so the transmitter is drawn here
  function void draw_transmitter();
    vb_tx draw;

    // An object takes its seed from the thread when it is made, so the name's
    // salt goes first, or every random test would draw the same transmitter
    repeat (salt) void'($urandom());
    draw = new();
    if (!draw.randomize()) $fatal(1, "%s: transmitter randomize() failed", test_name);
    if (!any_mode) draw.mode = mode_8k ? MODE_8K : MODE_2K;
    mode = draw.mode;
    guard = draw.guard;
    constellation = draw.constellation;
    set_limits();
  endfunction

  virtual function void draw_channel();
    // Late echoes reach 0.8 G and pre-echoes 0.2 G, so the span stays inside the guard
    channel.tap_limit = 32;
    channel.max_delay = tx.guard_length * 4 / 5;
    channel.doppler_limit_micro = int'(1e6 * doppler_carriers(HIGHWAY_HZ));
    if (!channel.randomize() with {noise_on == 1'b1;})
      $fatal(1, "%s: channel randomize() failed", test_name);

    // A fixed SNR replaces the drawn one after the draw, so that every SNR
    // of a name runs the same paths, offsets and Doppler
    if (snr_fixed_centi >= 0) begin
      channel.snr_centi = snr_fixed_centi;
      channel.snr_db = real'(snr_fixed_centi) * 1e-2;
    end
    doppler_hz = channel.doppler / (real'(tx.fft_size) * USEFUL_US_PER_SAMPLE * 1e-6);
    snr_centi  = int'(channel.snr_centi);
  endfunction
endclass

// tap_echo_2k with a record, on the same signal and settings, so that the
// float model reports what the specified search gives on its received
// carriers. The float comparison judges the output instead of the 15 dB bound
// of tap_echo_2k, which keeps that bound.
class tap_echo_float_test extends tap_echo_test;
  float_record record;

  function new(vb_env env);
    super.new(env);
    mer_bound = 1'b0;
  endfunction

  virtual task load_estimator();
    super.load_estimator();
    record = new(this);
    record.open("float_tap_echo_2k", "tap_echo", 0.0, CONST_64QAM, dd_enable);
  endtask

  virtual function void check_passes(string what);
    super.check_passes(what);
    record.close();
    $display("%s: float_record.txt written for dv/top/check.py", what);
  endfunction
endclass

function automatic vb_test create_float_test(string name, vb_env env);
  float_test named;
  rand_float_test random;
  tap_echo_float_test tap_echo;
  string parts[$];
  int start = 0;
  int divisor;
  int next;

  if (name == "float_tap_echo_2k") begin
    tap_echo = new(env);
    return tap_echo;
  end

  for (int i = 0; i <= name.len(); i++) begin
    if (i == name.len() || name[i] == "_") begin
      parts.push_back(name.substr(start, i - 1));
      start = i + 1;
    end
  end

  // rand_2k_NAME draws a 2K signal, rand_8k_NAME an 8K one and rand_any_NAME
  // either mode. A number after the name fixes the SNR in dB on the same
  // draw, and the suffixes _1d, _taps and _dd switch on one-dimensional
  // estimation, the tap search and the decision-directed pass, in that order,
  // on the signal that the name without them draws.
  if (parts.size() >= 3 && parts.size() <= 7 && parts[0] == "rand" &&
      (parts[1] == "2k" || parts[1] == "8k" || parts[1] == "any")) begin
    random = new(env, name, parts[1] == "any");
    random.mode_8k = parts[1] == "8k";
    random.salt = float_test::salt_of({parts[0], "_", parts[1], "_", parts[2]});
    next = 3;
    if (next < parts.size() && parts[next].len() > 0 && parts[next][0] >= "0" &&
        parts[next][0] <= "9") begin
      random.snr_fixed_centi = 100 * parts[next].atoi();
      next++;
    end
    if (next < parts.size() && parts[next] == "1d") begin
      random.est_1d = 1'b1;
      next++;
    end
    if (next < parts.size() && parts[next] == "taps") begin
      random.taps = 1'b1;
      next++;
      if (next < parts.size() && parts[next] == "dd") begin
        random.dd = 1'b1;
        next++;
      end
    end
    if (next != parts.size()) return null;
    random.draw_transmitter();
    return random;
  end

  // float_MODE_gDIV_CHANNEL_SNR, then _1d for one-dimensional estimation,
  // _taps for the tap search and _dd for the decision-directed pass
  if (parts.size() >= 5 && parts.size() <= 8 && parts[0] == "float" && parts[2][0] == "g") begin
    named = new(env, name);
    if (parts[1] == "2k") named.mode = MODE_2K;
    else if (parts[1] == "8k") named.mode = MODE_8K;
    else return null;
    divisor = parts[2].substr(1, parts[2].len() - 1).atoi();
    case (divisor)
      4: named.guard = GUARD_1_4;
      8: named.guard = GUARD_1_8;
      16: named.guard = GUARD_1_16;
      32: named.guard = GUARD_1_32;
      default: return null;
    endcase
    named.channel_name = parts[3];
    named.snr_centi = 100 * parts[4].atoi();
    for (int i = 5; i < parts.size(); i++) begin
      if (parts[i] == "1d") named.est_1d = 1'b1;
      else if (parts[i] == "taps") named.taps = 1'b1;
      else if (parts[i] == "dd") named.dd = 1'b1;
      else return null;
    end
    if (named.dd && !named.taps) return null;
    named.set_limits();
    return named;
  end
  return null;
endfunction
