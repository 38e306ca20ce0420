// Lock against the input level, with LOCK_CTRL at its reset value

// Lock is judged here by its behaviour at the ports and in STATUS, never by
// the metric behind it. The top of the level range is the ADC gain of the
// datapath tests plus 6 dB, which puts the complex RMS of the signal about
// 9.8 dB under the ADC's full scale, so that about one sample component in
// 10^5 clips. REF_SCALE stays at the value for the datapath tests' gain,
// as firmware does not follow the level.
//
// sweep       locked at the top, the input (signal and noise) falls 1 dB per
//             symbol down 30 dB and stays there; lock must hold
// rise        acquisition from cold 30 dB under the top, then 1 dB per symbol
//             up to the top; lock must come and hold
// fade_frame  a 10 dB channel fade (SNR 25 dB down to 15 dB) held for a
//             whole frame of 68 symbols; lock must hold
// fade_step   a 13 dB channel fade at once (SNR 25 dB down to 12 dB) held
//             to the end; lock must hold
// no_pilots   the guard-repeated signal of no_pilots, 20 symbols at each of
//             0, -10, -20 and -30 dB; acquisition must reach tracking at
//             every level and lock must never be set
// tone_cut    locked at the top, the input is then cut to noise and a tone
//             on the continual pilot 873, each at half the signal's power,
//             as a gain control would restore it; lock must fall within
//             TONE_FALL symbols and never come back
// tone_start  the signal of no_pilots with that tone 6 dB under it from the
//             start; tracking must be reached and lock must never be set
// tone_drop   VOTE 0, locked at the top, the signal is then lost, leaving
//             the channel noise and that tone 20 dB under the former power
//             of the continual pilots; lock must fall within TONE_FALL
//             symbols
class level_test extends status_test;
  localparam real SPAN_DB = 30.0;
  localparam real STEP_DB = 1.0;
  localparam int SWEEP_FROM = 24;
  localparam int HOLD = 10;
  localparam real FADE_DB = 10.0;
  localparam int FADE_FROM = SWEEP_FROM;
  localparam int FADE_SYMBOLS = SYMBOLS_PER_FRAME;
  localparam real FADE_STEP_DB = 13.0;
  localparam int FADE_STEP_SYMBOLS = 30;
  localparam int TAIL = 8;
  localparam int PILOTLESS_LEVELS = 4;
  localparam real PILOTLESS_STEP_DB = 10.0;
  localparam int PILOTLESS_HOLD = 20;
  localparam int STATE_TRACK = 6;
  localparam int TONE_CARRIER = 873;
  localparam int TONE_FROM = SWEEP_FROM;
  localparam int TONE_SYMBOLS = 40;
  localparam int TONE_FALL = 14;
  localparam real TONE_START_DB = -6.0;
  localparam real TONE_DROP_DB = -20.0;
  localparam real DROP_NOISE_DB = -25.0;

  // Continual pilots' share of a 2K symbol's power: 45 pilots boosted to
  // 16/9 against 1,512 data and 17 TPS carriers at 1 and 131 more pilots
  localparam real PILOT_SHARE = 45.0 * 16.0 / 9.0 / (1529.0 + 176.0 * 16.0 / 9.0);

  string test_name;
  string kind;
  real level_db[];
  real fade[];
  longint lock_rise_cycle = -1;
  longint lock_rise_sample = -1;
  int tracked_at_level[PILOTLESS_LEVELS];
  int tone_sample = 0;
  int lock_rises = 0;
  longint lock_fall_sample = -1;
  bit lock_now = 1'b0;

  function new(vb_env env, string test_name, string kind, fft_mode_e mode);
    real period;
    super.new(env);
    this.test_name = test_name;
    this.kind = kind;
    this.mode = mode;
    guard = GUARD_1_32;
    paths = 2;
    echo_fixed = 1'b1;
    echo_db = -3.0;
    echo_delay_max = ((mode == MODE_8K) ? 8192 : 2048) / 32 / 2;
    first_symbol = 48;
    salt = 171 + kind.len() + ((mode == MODE_8K) ? 20 : 0);
    case (kind)
      "sweep": signal_symbols = SWEEP_FROM + int'(SPAN_DB / STEP_DB) + HOLD;
      "rise": signal_symbols = SWEEP_FROM + int'(SPAN_DB / STEP_DB) + HOLD;
      "fade_frame": signal_symbols = FADE_FROM + FADE_SYMBOLS + TAIL;
      "fade_step": signal_symbols = FADE_FROM + FADE_STEP_SYMBOLS;
      "tone_cut", "tone_drop": signal_symbols = TONE_FROM + TONE_SYMBOLS;
      "tone_start": begin
        signal_symbols = TONE_FROM + TONE_SYMBOLS;
        paths = 1;
      end
      default: begin
        signal_symbols = PILOTLESS_LEVELS * PILOTLESS_HOLD;
        paths = 1;
      end
    endcase
    if (mode == MODE_8K) begin
      rate_num = 10;
      rate_den = 533;
      poll_cycles = 20_000;
    end
    period = real'((mode == MODE_8K) ? 8192 : 2048) * (1.0 + 1.0 / 32.0);
    cycle_limit = longint'(real'(signal_symbols + 8) * period * real'(rate_den) /
                           real'(rate_num));
  endfunction

  virtual function string name();
    return {test_name, ": level ", kind, (mode == MODE_8K) ? " 8K 1/32" : " 2K 1/32"};
  endfunction

  // Level of every transmitted symbol in dB under the top
  function void plan_levels();
    level_db = new[signal_symbols];
    fade = new[signal_symbols];
    foreach (level_db[s]) begin
      fade[s] = 0.0;
      case (kind)
        "sweep":
        level_db[s] = (s < SWEEP_FROM) ? 0.0 : -STEP_DB * real'(s - SWEEP_FROM + 1);
        "rise":
        level_db[s] = (s < SWEEP_FROM) ? -SPAN_DB : -SPAN_DB + STEP_DB * real'(s - SWEEP_FROM + 1);
        "fade_frame": begin
          level_db[s] = 0.0;
          if (s >= FADE_FROM && s < FADE_FROM + FADE_SYMBOLS) fade[s] = -FADE_DB;
        end
        "fade_step": begin
          level_db[s] = 0.0;
          if (s >= FADE_FROM) fade[s] = -FADE_STEP_DB;
        end
        "tone_cut", "tone_start", "tone_drop": level_db[s] = 0.0;
        default: level_db[s] = -PILOTLESS_STEP_DB * real'(s / PILOTLESS_HOLD);
      endcase
      if (level_db[s] < -SPAN_DB) level_db[s] = -SPAN_DB;
      if (level_db[s] > 0.0) level_db[s] = 0.0;
    end
  endfunction

  // REF_SCALE was taken from the datapath tests' ADC gain in build_signal;
  // the ADC then runs 6 dB above it and the level follows the plan symbol by
  // symbol
  virtual function void shape_signal();
    real rms;
    plan_levels();
    if (kind == "no_pilots" || kind == "tone_start") tx.pilots_off = 1'b1;
    foreach (source.channels[b]) begin
      vb_channel path = source.channels[b];
      path.adc_gain = 2.0 * path.adc_gain;
      path.level_period = period_samples;
      path.input_level = new[signal_symbols];
      foreach (path.input_level[s]) path.input_level[s] = 10.0 ** (level_db[s] / 20.0);
      if (kind == "fade_frame" || kind == "fade_step") begin
        path.symbol_period = period_samples;
        path.symbol_gain = new[signal_symbols];
        foreach (path.symbol_gain[s]) path.symbol_gain[s] = 10.0 ** (fade[s] / 20.0);
      end
    end
    rms = $sqrt(real'(tx.carrier_count)) / real'(tx.fft_size) * source.channels[0].adc_gain;
    $display("signal: top level %.1f dB under full scale (complex RMS %.0f), %s", 20.0 * $log10(
             rms / 2047.0), rms, describe_plan());
  endfunction

  // Noise and the tone after the ADC. The tone sits on the carrier's bin
  // shifted by the channel's carrier offset, on the channel's sampling clock.
  virtual function void shape_input();
    real signal_power = 0.0;
    real tone_db;
    real tone_amplitude;
    real noise_sigma;
    real phase0;
    real bin;
    real t;
    real re;
    real im;
    int from;
    int to;
    vb_channel path = source.channels[0];
    if (kind != "tone_cut" && kind != "tone_start" && kind != "tone_drop") return;
    from = source.truth[TONE_FROM-8].start_sample;
    to = source.truth[TONE_FROM].start_sample;
    for (int n = from; n < to; n++) begin
      signal_power += real'(env.ddc.queued[0][n].re) ** 2 + real'(env.ddc.queued[0][n].im) ** 2;
    end
    signal_power /= real'(to - from);
    if (kind == "tone_cut") begin
      tone_sample = to + path.delays[0];
      tone_db = -3.0;
      noise_sigma = $sqrt(signal_power / 4.0);
    end else if (kind == "tone_drop") begin
      tone_sample = to + path.delays[0];
      tone_db = 10.0 * $log10(PILOT_SHARE) + TONE_DROP_DB;
      noise_sigma = $sqrt(signal_power * 10.0 ** (DROP_NOISE_DB / 10.0) / 2.0);
    end else begin
      tone_sample = 0;
      tone_db = TONE_START_DB;
      noise_sigma = 0.0;
    end
    tone_amplitude = $sqrt(signal_power * 10.0 ** (tone_db / 10.0));
    bin = real'(TONE_CARRIER - (tx.carrier_count - 1) / 2) + path.cfo;
    phase0 = 2.0 * PI * vb_channel::uniform();
    for (int b = 0; b < env.branches; b++) begin
      for (int n = tone_sample; n < env.ddc.queued[b].size(); n++) begin
        t = path.start_time + real'(n) * (1.0 + path.ppm * 1e-6);
        re = tone_amplitude * $cos(2.0 * PI * bin * t / real'(tx.fft_size) + phase0);
        im = tone_amplitude * $sin(2.0 * PI * bin * t / real'(tx.fft_size) + phase0);
        if (kind != "tone_start") begin
          re += noise_sigma * vb_channel::gaussian();
          im += noise_sigma * vb_channel::gaussian();
        end else begin
          re += real'(env.ddc.queued[b][n].re);
          im += real'(env.ddc.queued[b][n].im);
        end
        env.ddc.queued[b][n].re = SAMPLE_W'(clip_sample(re));
        env.ddc.queued[b][n].im = SAMPLE_W'(clip_sample(im));
      end
    end
    $display("signal: tone on carrier %0d at %.1f dB against the signal's power %.0f from sample %0d%s",
             TONE_CARRIER, tone_db, signal_power, tone_sample,
             (kind == "tone_cut") ? ", with noise at -3 dB in place of the signal" :
             (kind == "tone_drop") ? $sformatf(", with noise at %.0f dB in place of the signal",
             DROP_NOISE_DB) : "");
  endfunction

  static function int clip_sample(real value);
    int rounded = $rtoi($floor(value + 0.5));
    if (rounded > 2047) return 2047;
    if (rounded < -2048) return -2048;
    return rounded;
  endfunction

  function string describe_plan();
    case (kind)
      "sweep":
      return $sformatf("from sent symbol %0d down %.0f dB per symbol to -%.0f dB", SWEEP_FROM,
                       STEP_DB, SPAN_DB);
      "rise":
      return $sformatf("-%.0f dB from cold, from sent symbol %0d up %.0f dB per symbol to 0 dB",
                       SPAN_DB, SWEEP_FROM, STEP_DB);
      "fade_frame":
      return $sformatf("channel fade of %.0f dB from sent symbol %0d for %0d symbols", FADE_DB,
                       FADE_FROM, FADE_SYMBOLS);
      "fade_step":
      return $sformatf(
          "channel fade of %.0f dB from sent symbol %0d to the end", FADE_STEP_DB, FADE_FROM
      );
      "tone_cut":
      return $sformatf("cut to noise and a tone with sent symbol %0d", TONE_FROM);
      "tone_start": return "no pilots, a tone on a continual pilot from the start";
      "tone_drop":
      return $sformatf("VOTE 0, signal lost with sent symbol %0d, a tone left", TONE_FROM);
      default:
      return $sformatf("no pilots, %0d symbols at each of 0 to -%.0f dB", PILOTLESS_HOLD,
                       PILOTLESS_STEP_DB * real'(PILOTLESS_LEVELS - 1));
    endcase
  endfunction

  // Sent symbol whose samples are at the ADC now
  function int input_record();
    int record = 0;
    foreach (source.truth[s])
    if (longint'(source.truth[s].start_sample) <= env.ddc.accepted) record = s;
    return record;
  endfunction

  // LOCK_CTRL at reset, and the lock rises and the first fall from then on
  virtual task after_tables();
    env.expect_reg(REG_LOCK_CTRL, 32'h0804_0A00, {name(), ": LOCK_CTRL at reset"});
    if (kind == "tone_drop") env.write(REG_LOCK_VOTE, 32'h0);
    fork
      forever begin
        @(posedge env.vif.clk);
        if (env.vif.lock && lock_rise_cycle < 0) begin
          lock_rise_cycle = longint'(env.vif.cycle);
          lock_rise_sample = env.ddc.accepted;
        end
        if (env.vif.rst_n && env.vif.lock === 1'b1 && !lock_now) lock_rises++;
        if (env.vif.rst_n && env.vif.lock !== 1'b1 && lock_now && lock_fall_sample < 0)
          lock_fall_sample = env.ddc.accepted;
        lock_now = env.vif.rst_n && env.vif.lock === 1'b1;
      end
    join_none
  endtask

  virtual task body();
    logic [31:0] status;
    logic [31:0] value;
    int record;
    int lock_record;
    int tracked = 0;
    string what = name();

    foreach (tracked_at_level[l]) tracked_at_level[l] = 0;
    start_without_model();

    while (env.ddc.produced + period_samples < env.ddc.queued[0].size()) begin
      env.cycles(poll_cycles);
      poll();
      env.read(REG_STATUS, status);
      record = input_record();
      if (kind == "no_pilots" && int'(status[11:9]) == STATE_TRACK)
        tracked_at_level[record/PILOTLESS_HOLD]++;
      if (int'(status[11:9]) == STATE_TRACK) tracked++;
      if (lock_falls != 0 && kind != "no_pilots" && kind != "tone_cut" && kind != "tone_drop") begin
        report_state(what);
        $fatal(1, "%s: lock fell at cycle %0d with sent symbol %0d at the ADC (%.1f dB, fade %.1f dB)",
               what, lock_fall_cycle, record, level_db[record], fade[record]);
      end
    end
    settle();
    env.read(REG_STATUS, status);
    env.read(REG_CNT_LOSS, value);

    if (kind == "tone_start") begin
      $display("%s: %0d polls in tracking, %0d lock rises, %0d symbols out", what, tracked,
               lock_rises, board.items.size());
      if (lock_rise_cycle >= 0)
        $fatal(1, "%s: lock set at cycle %0d with sent symbol %0d at the ADC", what,
               lock_rise_cycle, int'(lock_rise_sample / longint'(period_samples)));
      if (tracked == 0) $fatal(1, "%s: acquisition never reached tracking", what);
      if (status[1] || value != 0)
        $fatal(1, "%s: STATUS 0x%08h, CNT_LOSS %0d with the tone", what, status, value);
      env.finish(1'b1);
      return;
    end

    // With the vote off the tone may lock the receiver again after the
    // restart, so only the first fall is judged there
    if (kind == "tone_cut" || kind == "tone_drop") begin
      $display("%s: lock at sample %0d, cut at sample %0d, lock fell at sample %0d (%.2f symbol periods after the cut), %0d lock rises, CNT_LOSS %0d",
               what, lock_rise_sample, tone_sample, lock_fall_sample,
               real'(lock_fall_sample - longint'(tone_sample)) / real'(period_samples),
               lock_rises, value);
      if (lock_rise_cycle < 0 || lock_rise_sample >= longint'(tone_sample))
        $fatal(1, "%s: no lock before the cut", what);
      if (lock_fall_sample < 0) $fatal(1, "%s: lock held on the tone", what);
      if (lock_fall_sample < longint'(tone_sample))
        $fatal(1, "%s: lock fell before the cut", what);
      if (lock_fall_sample > longint'(tone_sample) + longint'(TONE_FALL * period_samples))
        $fatal(1, "%s: lock fell more than %0d symbol periods after the cut", what, TONE_FALL);
      if (kind == "tone_cut" && (lock_rises != 1 || status[1] || value != 1))
        $fatal(1, "%s: %0d lock rises, STATUS 0x%08h, CNT_LOSS %0d at the end", what,
               lock_rises, status, value);
      env.finish(1'b1);
      return;
    end

    if (kind == "no_pilots") begin
      $display("%s: polls in tracking per level %p, %0d symbols out", what, tracked_at_level,
               board.items.size());
      if (lock_rise_cycle >= 0) begin
        lock_record = int'(lock_rise_sample / longint'(period_samples));
        $fatal(1, "%s: lock set at cycle %0d with sent symbol %0d at the ADC (%.1f dB), %0d lock falls, CNT_LOSS %0d",
               what, lock_rise_cycle, lock_record, level_db[lock_record], lock_falls, value);
      end
      foreach (tracked_at_level[l])
      if (tracked_at_level[l] == 0)
        $fatal(1, "%s: acquisition never reached tracking at %.0f dB", what,
               -PILOTLESS_STEP_DB * real'(l));
      if (status[1] || value != 0)
        $fatal(1, "%s: STATUS 0x%08h, CNT_LOSS %0d without pilots", what, status, value);
      env.finish(1'b1);
      return;
    end

    if (lock_rise_cycle < 0) begin
      report_state(what);
      $fatal(1, "%s: lock never set (STATUS 0x%08h, %0d symbols out)", what, status,
             board.items.size());
    end
    lock_record = int'(lock_rise_sample / longint'(period_samples));
    $display("%s: lock at cycle %0d after %.2f input symbols (sent symbol %0d at %.1f dB), %0d symbols out, CNT_LOSS %0d",
             what, lock_rise_cycle, real'(lock_rise_sample) / real'(period_samples), lock_record,
             level_db[lock_record], board.items.size(), value);
    if (lock_record >= SWEEP_FROM)
      $fatal(1, "%s: lock came with sent symbol %0d, before the level moves at %0d expected", what,
             lock_record, SWEEP_FROM);
    if (!status[1] || value != 0 || lock_falls != 0)
      $fatal(1, "%s: STATUS 0x%08h, CNT_LOSS %0d, %0d lock falls at the end", what, status, value,
             lock_falls);
    env.finish(1'b1);
  endtask
endclass

// Two equal paths 64 samples apart, one Doppler tone each at +fd and -fd, 8K
// 1/4 at 20 dB SNR in one-dimensional mode. The lock metric of such a pair is
// about 4,096 cos(2 pi fd Ts), so the reset THRESH holds it to about 125 Hz.
// Lock must be set and never fall, no window may drop, tags must step by one
// and every output must match the model. The weighted MER is printed only,
// because a pair of tones puts the whole ICI of (pi fd Tu)^2 / 3 on every
// symbol. The metric of every symbol is in lock_metric.txt.
class level_doppler_test extends highway_test;
  localparam int ECHO_DELAY = 64;

  string test_name;
  real doppler_hz;

  function new(vb_env env, string test_name, real doppler_hz);
    super.new(env, MODE_8K);
    this.test_name = test_name;
    this.doppler_hz = doppler_hz;
    guard = GUARD_1_4;
    salt = 177;
    snr_centi = 2000;
    signal_symbols = 36;
    outputs_wanted = 14;
    cycle_limit = longint'(real'(signal_symbols + 6) * real'(8192 + 2048) * real'(rate_den) /
                           real'(rate_num));
  endfunction

  virtual function string name();
    return $sformatf("%s: two paths at +-%.0f Hz, 8K 1/4 one-dimensional", test_name,
                     doppler_hz);
  endfunction

  virtual function void shape_signal();
    real phase;
    channel.sinusoids = 1;
    channel.tap_count = 2;
    channel.delays = new[2];
    channel.gain_re = new[2];
    channel.gain_im = new[2];
    channel.angles = new[2];
    channel.phases = new[2];
    foreach (channel.delays[t]) begin
      channel.delays[t] = t * ECHO_DELAY;
      phase = 2.0 * PI * vb_channel::uniform();
      channel.gain_re[t] = $sqrt(0.5) * $cos(phase);
      channel.gain_im[t] = $sqrt(0.5) * $sin(phase);
      channel.angles[t] = new[1];
      channel.phases[t] = new[1];
      channel.angles[t][0] = (t == 0) ? 0.0 : PI;
      channel.phases[t][0] = 2.0 * PI * vb_channel::uniform();
    end
    fd_tu = doppler_hz * real'(tx.fft_size) * USEFUL_US_PER_SAMPLE * 1e-6;
    channel.doppler = fd_tu;
    ici_jakes = jakes_ici(fd_tu);
    estimate_noise = one_dim_estimate_noise();
    $display("%s: fd Tu %.4f, expected metric about %.0f", test_name, fd_tu,
             4096.0 * $cos(2.0 * PI * fd_tu * 1.25));
  endfunction

  virtual task body();
    string what = name();
    int drops;
    int step;

    acquire();
    watch_lock();
    run_until_enough(what);
    settle();
    if (lock_cycle < 0) $fatal(1, "%s: no lock with LOCK_CTRL at reset", what);
    check_counters(0, what, drops);
    if (drops != 0) $fatal(1, "%s: %0d windows dropped", what, drops);
    if (lock_falls != 0) $fatal(1, "%s: o_lock fell %0d times after lock", what, lock_falls);
    check_outputs(0, what);
    foreach (board.items[i]) begin
      if (i > 0) begin
        step = int'(16'(board.items[i].tag() - board.items[i-1].tag()));
        if (step != 1 || out_record[i] != out_record[i-1] + 1)
          $fatal(1, "%s: tag %0d follows tag %0d, record %0d after %0d", what, tag_of(i),
                 tag_of(i - 1), out_record[i], out_record[i-1]);
      end
      judge(i);
      $display("%s: tag %0d, realized ICI %.2f dB, weighted MER %.2f dB, plain MER %.2f dB",
               what, tag_of(i), 10.0 * $log10(ici_seen[i]), weighted_db[i], out_mer[i]);
    end
    env.finish();
  endtask
endclass

function automatic vb_test create_level_test(string name, vb_env env);
  level_test level;
  level_doppler_test doppler;
  fft_mode_e mode;
  string kind;
  if (name.len() < 10 || name.substr(0, 5) != "level_") return null;
  if (name.substr(name.len() - 3, name.len() - 1) == "_2k") mode = MODE_2K;
  else if (name.substr(name.len() - 3, name.len() - 1) == "_8k") mode = MODE_8K;
  else return null;
  kind = name.substr(6, name.len() - 4);
  if (mode == MODE_8K && kind.len() > 8 && kind.substr(0, 7) == "doppler_") begin
    doppler = new(env, name, real'(kind.substr(8, kind.len() - 1).atoi()));
    return doppler;
  end
  if (kind != "sweep" && kind != "rise" && kind != "fade_frame" && kind != "fade_step" &&
      kind != "no_pilots" && kind != "tone_cut" && kind != "tone_start" && kind != "tone_drop")
    return null;
  level = new(env, name, kind, mode);
  return level;
endfunction
