// Alias trial on paths that change after lock, and on a real late echo

// A second transmitter comes into range after lock: a pre-echo at -3 dB, LEAD
// samples ahead of the main path, fades in over FADE_SYMBOLS symbols from
// transmitted symbol FADE_FROM on. The window is then placed on the main
// path, so the pre-echo lies beyond the grid span before the window start
// and the grid first sees it S samples later, as a late echo. Once the fade
// has ended and SETTLE_SYMBOLS more symbols have been searched, we take a
// snapshot and require what the placement tests require, with every path
// found within one sample of its delay: the earliest tap at MARGIN, no
// strong stray and TAU_C by the centre rule. The output
// symbols after the snapshot must reach the 15 dB bound, every output must
// match the model bit for bit, and lock must hold from lock to the end. In
// two-dimensional mode at least one trial must have moved the list. The
// symbols during the fade and the move are printed and not judged.
class alias_after_lock_test extends place_test;
  localparam int FADE_FROM = 28;
  localparam int FADE_SYMBOLS = 4;
  localparam int SETTLE_SYMBOLS = 14;

  int lead;
  vb_ramp_channel ramped;
  int fade_begin_sample;

  function new(vb_env env, fft_mode_e mode, bit one_dim, int lead);
    super.new(env, "single_path", mode, GUARD_1_4);
    this.lead = lead;
    est_1d = one_dim;
    relative = '{0, -lead};
    powers_db = '{0.0, -3.0};
    paths = 2;
    salt = 131;

    // When the pre-echo comes in, the timing loop follows the channel's new
    // centre by a fraction of a sample and each path leaves a weaker tap
    // beside it, so a path counts as found within one sample
    path_slack = 1;
    after_snapshot = 8;
    signal_symbols = FADE_FROM + FADE_SYMBOLS + SETTLE_SYMBOLS + after_snapshot + 16;
    cycle_limit = longint'(real'(signal_symbols + 8) * ((mode == MODE_8K) ? 8192.0 : 2048.0) *
                           1.25 * real'(rate_den) / real'(rate_num));
  endfunction

  virtual function string name();
    string estimation = est_1d ? " one-dimensional" : "";
    return $sformatf("alias after lock %s 1/4%s, pre-echo %0d samples early fading in",
                     (mode == MODE_8K) ? "8K" : "2K", estimation, lead);
  endfunction

  // The placement tests' fixed paths on one branch, the pre-echo silent up
  // to the fade
  virtual function void build_signal();
    real total = 0.0;
    real amplitude;
    real phase;
    tx = new();
    tx.mode = mode;
    tx.guard = guard;
    tx.constellation = CONST_64QAM;
    tx.first_symbol = first_symbol;
    tx.pattern_data = 1'b0;
    tx.pattern_seed = 1;
    tx.configure();
    period_samples = tx.fft_size + tx.guard_length;

    repeat (salt) void'($urandom());
    ramped = new();
    channel = ramped;
    channel.fft_size = tx.fft_size;
    channel.tap_count = paths;
    channel.doppler_micro = 0;
    channel.cfo_micro = int'($urandom_range(0, 16_000_000)) - 8_000_000;
    channel.ppm_milli = 0;
    channel.start_micro = 0;
    channel.snr_centi = snr_centi;
    channel.noise_on = 1'b1;
    channel.pre_echo = 1'b0;
    channel.max_delay = 2;
    channel.post_randomize();

    foreach (powers_db[t]) total += 10.0 ** (powers_db[t] / 10.0);
    channel.delays = new[paths];
    channel.gain_re = new[paths];
    channel.gain_im = new[paths];
    channel.angles = new[paths];
    channel.phases = new[paths];
    foreach (relative[t]) begin
      channel.delays[t] = relative[t] + lead;
      amplitude = $sqrt(10.0 ** (powers_db[t] / 10.0) / total);
      phase = 2.0 * PI * vb_channel::uniform();
      channel.gain_re[t] = amplitude * $cos(phase);
      channel.gain_im[t] = amplitude * $sin(phase);
    end
    branch_delays.delete();
    branch_delays.push_back('{lead, 0});

    fade_begin_sample = FADE_FROM * period_samples;
    ramped.ramp_begin = '{-1, fade_begin_sample};
    ramped.ramp_end = '{-1, fade_begin_sample + FADE_SYMBOLS * period_samples};
    channel.adc_gain = (mode == MODE_8K) ? 32768.0 : 16384.0;
    ref_scale = channel.ref_scale();
    source = new(tx, channel);
    source.run(signal_symbols);
    env.ddc.queued[0].delete();
    source.append_to(0, env.ddc.queued[0]);

    $display(
        "signal: %s guard 1/%0d, %0d symbols, carrier offset %.3f carriers, SNR %.1f dB, %0d ADC clips",
        (mode == MODE_8K) ? "8K" : "2K", tx.guard_divisor(), signal_symbols, channel.cfo,
        channel.snr_db, channel.clip_count);
    $display(
        "signal: main path at %0d, pre-echo at %0d (-3 dB) silent up to sample %0d and full from sample %0d (symbols %0d to %0d)",
        channel.delays[0], channel.delays[1], ramped.ramp_begin[1], ramped.ramp_end[1], FADE_FROM,
        FADE_FROM + FADE_SYMBOLS);
  endfunction

  // Whether the last output symbol is at least this far into the signal
  function bit out_past(int record);
    return board.items.size() != 0 && analysed == board.items.size() &&
        out_record[board.items.size()-1] >= record;
  endfunction

  virtual task body();
    string what = name();
    int first_judged;
    int low_count = 0;
    int drops;
    int trials_before;
    int wins_before;
    real mer_low = 1000.0;

    start_placement();
    watch_lock();

    // Lock on the main path alone
    while (lock_cycle < 0 || env.ddc.produced < fade_begin_sample) poll_step(what);
    if (lock_accepted >= fade_begin_sample)
      $fatal(1, "%s: lock came after %0d samples, after the fade began at %0d", what,
             lock_accepted, fade_begin_sample);
    trials_before = vb_alias_pkg::alias_count::results;
    wins_before = vb_alias_pkg::alias_count::wins;
    $display("%s: locked after %0d samples, %0d trial results and %0d moves before the fade", what,
             lock_accepted, trials_before, wins_before);

    // Fade, move and settling
    while (!out_past(FADE_FROM + FADE_SYMBOLS + SETTLE_SYMBOLS)) poll_step(what);

    check_placement(what);

    // Output after the snapshot against the transmitted points
    first_judged = board.items.size();
    while (board.items.size() < first_judged + after_snapshot) poll_step(what);
    settle();
    check_counters(0, what, drops);
    if (drops != 0) $fatal(1, "%s: %0d windows dropped", what, drops);
    if (lock_falls != 0) $fatal(1, "%s: o_lock fell %0d times after lock", what, lock_falls);
    for (int i = first_judged; i < board.items.size(); i++) begin
      if (out_mer[i] < mer_low) mer_low = out_mer[i];
      if (out_record[i] < 0 || out_mer[i] < mer_min_db) low_count++;
    end
    $display("%s: %0d symbols judged after the snapshot, lowest MER %.2f dB, bound %.1f dB", what,
             board.items.size() - first_judged, mer_low, mer_min_db);
    check_model(what);
    check_alias_counters(what);
    $display("%s: %0d alias trials taken, %0d results, %0d moved the list", what,
             vb_alias_pkg::alias_count::trials, vb_alias_pkg::alias_count::results,
             vb_alias_pkg::alias_count::wins);
    if (low_count != 0)
      $fatal(1, "%s: %0d output symbols below %.1f dB against the transmitted points", what,
             low_count, mer_min_db);
    if (!est_1d && vb_alias_pkg::alias_count::wins == wins_before)
      $fatal(1, "%s: no alias trial moved the list after the fade", what);
    env.finish();
  endtask
endclass

// A real late echo at -3 dB, LATE samples after the main path and more than
// S - G, so every list is armed and a trial is taken on every searched
// symbol. No trial may move the list: the placement checks must find the main
// path at MARGIN and the echo at its own delay, and at least MIN_TRIALS
// trials must have reported. The output after the snapshot is held to the
// 15 dB bound and every output to the model.
class alias_late_echo_test extends place_test;
  localparam int MIN_TRIALS = 5;

  function new(vb_env env, fft_mode_e mode, bit one_dim, int late);
    super.new(env, "single_path", mode, GUARD_1_4);
    est_1d = one_dim;
    relative = '{0, late};
    powers_db = '{0.0, -3.0};
    paths = 2;
    salt = 137;
    before_snapshot = 14;
    after_snapshot = 8;
    signal_symbols = before_snapshot + after_snapshot + 20;
    cycle_limit = longint'(real'(signal_symbols + 8) * ((mode == MODE_8K) ? 8192.0 : 2048.0) *
                           1.25 * real'(rate_den) / real'(rate_num));
  endfunction

  virtual function string name();
    string estimation = est_1d ? " one-dimensional" : "";
    return $sformatf("alias trial %s 1/4%s, real echo %0d samples late",
                     (mode == MODE_8K) ? "8K" : "2K", estimation, relative[1]);
  endfunction

  virtual task body();
    string what = name();
    super.body();
    check_alias_counters(what);
    $display("%s: %0d alias trials taken, %0d results, %0d moved the list", what,
             vb_alias_pkg::alias_count::trials, vb_alias_pkg::alias_count::results,
             vb_alias_pkg::alias_count::wins);
    if (vb_alias_pkg::alias_count::results < MIN_TRIALS)
      $fatal(1, "%s: %0d trial results, at least %0d wanted", what,
             vb_alias_pkg::alias_count::results, MIN_TRIALS);
    if (vb_alias_pkg::alias_count::wins != 0)
      $fatal(1, "%s: %0d trials moved the list off a real late echo", what,
             vb_alias_pkg::alias_count::wins);
  endtask
endclass

function automatic vb_test create_alias_after_lock_test(string name, vb_env env);
  alias_after_lock_test after_lock;
  alias_late_echo_test late_echo;
  case (name)
    "alias_after_lock_2k": after_lock = new(env, MODE_2K, 1'b0, 400);
    "alias_after_lock_1d_2k": after_lock = new(env, MODE_2K, 1'b1, 400);
    "alias_after_lock_8k": after_lock = new(env, MODE_8K, 1'b0, 1600);
    "alias_after_lock_1d_8k": after_lock = new(env, MODE_8K, 1'b1, 1600);
    "alias_late_echo_2k": late_echo = new(env, MODE_2K, 1'b0, 400);
    "alias_late_echo_1d_2k": late_echo = new(env, MODE_2K, 1'b1, 400);
    "alias_late_echo_8k": late_echo = new(env, MODE_8K, 1'b0, 1600);
    default: return null;
  endcase
  if (after_lock != null) return after_lock;
  return late_echo;
endfunction
