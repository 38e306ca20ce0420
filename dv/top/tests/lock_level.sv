// Lock at every input level, through a long fade, and never without pilots

// Input level of each sent symbol in dB below the level the test was built for.
// The ADC samples of every branch are scaled and rounded again, so the signal
// and its noise move together as after a tuner gain change, while REG_SCALE
// stays at the full-scale value. Each step lands in the middle of the guard
// after the main path, so no transform window holds two levels.
function automatic void scale_levels(vb_env env, vb_source source, vb_channel channel,
                                     int guard_length, real level_db[]);
  int boundary[$];
  int record = 0;
  real gain;
  foreach (source.truth[s])
    boundary.push_back(source.truth[s].start_sample + channel.delays[0] + guard_length / 2);
  for (int b = 0; b < env.branches; b++) begin
    record = 0;
    foreach (env.ddc.queued[b][n]) begin
      cplx12_t sample = env.ddc.queued[b][n];
      while (record + 1 < boundary.size() && n >= boundary[record+1]) record++;
      gain = 10.0 ** (level_db[(record < level_db.size()) ? record : level_db.size() - 1] / 20.0);
      sample.re = SAMPLE_W'($rtoi($floor(real'(sample.re) * gain + 0.5)));
      sample.im = SAMPLE_W'($rtoi($floor(real'(sample.im) * gain + 0.5)));
      env.ddc.queued[b][n] = sample;
    end
  end
endfunction

// LOCK_CTRL at reset. The receiver acquires from cold 30 dB below full scale,
// the level then rises to full scale and falls back by 1.5 dB per symbol, and
// lock must be set at the low level and never fall. Every output symbol is
// compared with the model and judged at the MER bound. Along the ramp, time
// interpolation across four symbols misses 2 c^2 of the amplitude with
// c = 0.173 per symbol, 24 dB under the signal, but where the ramp starts or
// ends it misses more.
class lock_level_sweep_test extends vb_datapath_test;
  localparam real LOW_DB = -30.0;
  localparam real STEP_DB = 1.5;
  localparam int LOW_FIRST = 24;
  localparam int TOP_HOLD = 4;
  localparam int LOW_LAST = 8;

  int ramp;
  real level_db[];
  longint lock_fall = -1;

  function new(vb_env env);
    super.new(env);
    salt = 121;
    mode = MODE_2K;
    guard = GUARD_1_8;
    first_symbol = 48;
    paths = 2;
    echo_fixed = 1'b1;
    echo_db = -3.0;
    echo_delay_max = 2048 / 8 / 2;
    ramp = int'(-LOW_DB / STEP_DB);
    signal_symbols = LOW_FIRST + 2 * ramp + TOP_HOLD + LOW_LAST;
    cycle_limit = longint'(real'(signal_symbols + 8) * 2304.0 * real'(rate_den) / real'(rate_num));
    level_db = new[signal_symbols];
    foreach (level_db[s]) begin
      if (s < LOW_FIRST) level_db[s] = LOW_DB;
      else if (s < LOW_FIRST + ramp) level_db[s] = LOW_DB + STEP_DB * real'(s - LOW_FIRST + 1);
      else if (s < LOW_FIRST + ramp + TOP_HOLD) level_db[s] = 0.0;
      else if (s < LOW_FIRST + 2 * ramp + TOP_HOLD)
        level_db[s] = -STEP_DB * real'(s - LOW_FIRST - ramp - TOP_HOLD + 1);
      else level_db[s] = LOW_DB;
    end
  endfunction

  virtual function void shape_input();
    scale_levels(env, source, channel, tx.guard_length, level_db);
    $display("signal: %0d symbols at %.1f dB, up to full scale and back by %.1f dB per symbol",
             LOW_FIRST, LOW_DB, STEP_DB);
  endfunction

  virtual task body();
    int drops;
    int rise_start;
    string what = "lock_level_sweep_2k";
    acquire();
    fork
      forever begin
        @(posedge env.vif.clk);
        if (lock_cycle >= 0 && !env.vif.lock && lock_fall < 0) lock_fall = longint'(env.vif.cycle);
      end
    join_none
    while (signal_left()) begin
      env.cycles(poll_cycles);
      poll();
    end
    settle();
    rise_start = source.truth[LOW_FIRST].start_sample;
    $display("%s: lock at cycle %0d after %0d samples, the rise starts at sample %0d", what,
             lock_cycle, lock_accepted, rise_start);
    if (lock_cycle < 0) $fatal(1, "%s: no lock with LOCK_CTRL at reset", what);
    if (lock_accepted >= rise_start)
      $fatal(1, "%s: no lock while the input was %.0f dB below full scale", what, LOW_DB);
    if (lock_fall >= 0) $fatal(1, "%s: lock fell at cycle %0d", what, lock_fall);
    check_counters(0, what, drops);
    if (drops != 0) $fatal(1, "%s: %0d windows dropped", what, drops);
    check_outputs(0, what);
    env.finish();
  endtask
endclass

// A flat channel at 30 dB SNR fades by 1 dB per symbol to 10 dB down, stays
// there for a whole frame and comes back. The noise does not fade, so the
// faded symbols are at 20 dB SNR. Lock is set before the fade and must never
// fall, every symbol of the held fade must leave, and every output symbol is
// compared with the model and judged at the MER bound.
class lock_fade_frame_test extends vb_datapath_test;
  localparam real FADE_DB = 10.0;
  localparam real STEP_DB = 1.0;
  localparam int LEAD = 22;
  localparam int HOLD = SYMBOLS_PER_FRAME;
  localparam int TAIL = 8;

  int ramp;
  int hold_from;
  longint lock_fall = -1;

  function new(vb_env env);
    super.new(env);
    salt = 123;
    mode = MODE_2K;
    guard = GUARD_1_32;
    first_symbol = 48;
    paths = 1;
    snr_centi = 3000;
    ramp = int'(FADE_DB / STEP_DB);
    hold_from = LEAD + ramp;
    signal_symbols = LEAD + 2 * ramp + HOLD + TAIL;
    cycle_limit = longint'(real'(signal_symbols + 8) * 2112.0 * real'(rate_den) / real'(rate_num));
  endfunction

  virtual function void shape_signal();
    channel.symbol_period = period_samples;
    channel.symbol_gain   = new[signal_symbols];
    foreach (channel.symbol_gain[s]) begin
      real gain_db = 0.0;
      if (s >= LEAD && s < hold_from) gain_db = -STEP_DB * real'(s - LEAD + 1);
      else if (s >= hold_from && s < hold_from + HOLD) gain_db = -FADE_DB;
      else if (s >= hold_from + HOLD && s < hold_from + HOLD + ramp)
        gain_db = -FADE_DB + STEP_DB * real'(s - hold_from - HOLD + 1);
      channel.symbol_gain[s] = 10.0 ** (gain_db / 20.0);
    end
    $display("signal: sent symbols %0d to %0d faded by %.0f dB", hold_from, hold_from + HOLD - 1,
             FADE_DB);
  endfunction

  virtual task body();
    int drops;
    int held = 0;
    string what = "lock_fade_frame_2k";
    acquire();
    fork
      forever begin
        @(posedge env.vif.clk);
        if (lock_cycle >= 0 && !env.vif.lock && lock_fall < 0) lock_fall = longint'(env.vif.cycle);
      end
    join_none
    while (signal_left()) begin
      env.cycles(poll_cycles);
      poll();
    end
    settle();
    if (lock_cycle < 0) $fatal(1, "%s: no lock", what);
    if (lock_accepted >= source.truth[LEAD].start_sample)
      $fatal(1, "%s: lock came after the fade began", what);
    if (lock_fall >= 0) $fatal(1, "%s: lock fell at cycle %0d", what, lock_fall);
    check_counters(0, what, drops);
    if (drops != 0) $fatal(1, "%s: %0d windows dropped", what, drops);
    check_outputs(0, what);
    foreach (out_record[i]) if (out_record[i] >= hold_from && out_record[i] < hold_from + HOLD) held++;
    $display("%s: %0d of the %0d symbols of the held fade left", what, held, HOLD);
    if (held != HOLD) $fatal(1, "%s: %0d of %0d faded symbols left", what, held, HOLD);
    env.finish();
  endtask
endclass

// The pilotless signal of no_pilots with LOCK_CTRL at reset, at input levels
// from full scale down to 30 dB below in steps of 6 dB, each held for
// LEVEL_SYMBOLS symbols. Lock must never be set, tracking must be reached and
// left for DETECT at every level, and no lock loss may be counted.
class no_pilots_levels_test extends no_pilots_test;
  localparam int LEVELS = 6;
  localparam int LEVEL_SYMBOLS = 24;
  localparam real LEVEL_STEP_DB = 6.0;

  real level_db[];

  function new(vb_env env);
    super.new(env);
    salt = 125;
    thresh_reset = 1'b1;
    signal_symbols = LEVELS * LEVEL_SYMBOLS;
    cycle_limit = longint'(real'(signal_symbols + 8) * 2112.0 * real'(rate_den) / real'(rate_num));
    level_db = new[signal_symbols];
    foreach (level_db[s]) level_db[s] = -LEVEL_STEP_DB * real'(s / LEVEL_SYMBOLS);
  endfunction

  virtual function void shape_input();
    scale_levels(env, source, channel, tx.guard_length, level_db);
  endfunction

  function int level_at(longint sample);
    int record = 0;
    foreach (source.truth[s]) if (source.truth[s].start_sample <= sample) record = s;
    return record / LEVEL_SYMBOLS;
  endfunction

  virtual task body();
    logic [31:0] status;
    logic [31:0] value;
    int state_before = -1;
    int left_tracking[LEVELS];
    string what = "no_pilots_levels_2k";

    start_without_model();

    foreach (left_tracking[l]) left_tracking[l] = 0;
    while (env.ddc.produced + period_samples < env.ddc.queued[0].size()) begin
      env.cycles(poll_cycles);
      poll();
      env.read(REG_STATUS, status);
      if (state_before == 6 && int'(status[11:9]) == 1) left_tracking[level_at(env.ddc.accepted)]++;
      state_before = int'(status[11:9]);
    end
    $display("%s: tracking left for DETECT %p times at the levels 0 to -%.0f dB", what,
             left_tracking, LEVEL_STEP_DB * real'(LEVELS - 1));
    if (lock_cycle >= 0)
      $fatal(1, "%s: lock set at cycle %0d on a signal without pilots", what, lock_cycle);
    env.read(REG_STATUS, status);
    if (status[1]) $fatal(1, "%s: STATUS 0x%08h shows lock", what, status);
    foreach (left_tracking[l])
      if (left_tracking[l] == 0)
        $fatal(1, "%s: tracking never went back to DETECT at %.0f dB", what,
               -LEVEL_STEP_DB * real'(l));
    env.expect_reg(REG_CNT_LOSS, 32'h0, {what, ": CNT_LOSS"});
    env.read(REG_IRQ_STATUS, value);
    if (value[IRQ_LOCK_LOSS]) $fatal(1, "%s: LOCK_LOSS set without lock", what);
    env.finish(1'b1);
  endtask
endclass
