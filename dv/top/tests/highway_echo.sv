// Highway Doppler through long echoes, with the tap search and one decision-directed pass

// Six Rayleigh paths at 100 Hz in one-dimensional mode with a 1/4 guard: a
// pre-echo at -6 dB 60 samples ahead of the main path and late echoes up to
// 300 samples after it (both scaled by N / 2048 in 8K). The list then spans
// 360 samples, so with its middle as the one-dimensional centre the latest
// echo and the pre-echo lie 180 samples from it, beyond the ±85 that the
// symbol's own twelve-carrier pilots pass. Only the tap path can hold them.
// The last two echoes lie 150 samples apart, under S - G = 171, so no list is
// armed for the alias trial. The paths sit on whole samples (no sampling
// offset, a whole-sample start) so that the tap list can hold the channel
// exactly, and the bound below needs no term for a path between samples.
//
// The run must hold lock for a whole frame of output symbols after lock,
// with no drop and tags stepping by one, match the model bit for bit, and
// every output symbol must reach its own bound. One-branch runs also write
// float_record.txt, and dv/top/check.py compares MSE and MER with the float
// model on the same received carriers.
//
// Bound of one output symbol. We average every tap of every branch over
// the useful part of that symbol as the path delivers it, which gives the
// mean channel H_b(k) that the symbol's carriers see, and the variance v_b
// of the taps about their means, summed over the taps of branch b. When a
// tap changes within the window, the part that is not its mean spreads over
// the other carriers, so v_b is the inter-carrier interference that this
// realization puts on a unit carrier (exactly, with every carrier active,
// and slightly less at the band edges). Maximum-ratio combining of
// W(k) = sum_b |H_b(k)|^2 then leaves, on the channel-weighted output,
//   E[W |z - x|^2] = (N0 + sum_b |H_b|^2 v_b / W) (1 + beta)
// against W |x|^2 of signal, with N0 = 10^(-SNR/10) for a unit carrier. For
// one branch this is E_s / ((N0 + v)(1 + beta)). beta is the share that a
// tap estimate by single-tap LS on the symbol's own scattered pilots carries,
// one tap per path over P pilots boosted to 16/9: paths / (P 16/9). The
// decision-directed pass can only lower it. We keep 2 dB for the front end,
// the fixed-point chain and the loops, as highway_1d_* do, and the weighted
// MER is that of highway_1d_*.
class highway_echo_test extends highway_test;
  localparam int TAP_CAP_ON = 32;
  localparam int ITER_CAP_ON = 48;
  localparam real THRESH_PATH = 0.03;
  localparam logic [15:0] THRESH_FALL = 16'hFFFF;
  localparam int DD_SWEEPS = 1;
  localparam int DD_REL_MIN = 40;
  localparam real PILOT_POWER = 16.0 / 9.0;

  string test_name;
  float_record record;
  real realized_db[$];

  function new(vb_env env, fft_mode_e mode, string test_name);
    super.new(env, mode);
    this.test_name = test_name;
    guard = GUARD_1_4;
    salt = (mode == MODE_8K) ? 113 : 111;
    profile_delays = '{0, 60, 80, 120, 210, 360};
    profile_db = '{-6.0, 0.0, -3.0, -6.0, -9.0, -10.0};

    // The run is paced at 10 Msps, the rate of the specification's occupancy target
    rate_num = 10;
    rate_den = 533;
    poll_cycles = (mode == MODE_8K) ? 20_000 : 4_000;
    outputs_wanted = SYMBOLS_PER_FRAME + 2;
    signal_symbols = outputs_wanted + 30;
    cycle_limit = longint'(real'(signal_symbols + 6) * real'(period_of(mode)) * real'(rate_den) /
                           real'(rate_num));
  endfunction

  static function int period_of(fft_mode_e mode);
    return (mode == MODE_8K) ? 8192 + 2048 : 2048 + 512;
  endfunction

  virtual function string name();
    string branches = (env.branches > 1) ? "two branches" : "one branch";
    string size = (mode == MODE_8K) ? "8K" : "2K";
    return $sformatf("%s: %0d paths %s 1/4 one-dimensional, taps and decision-directed pass, %s, 100 Hz",
                     test_name, profile_delays.size(), size, branches);
  endfunction

  // Output symbols that left after lock
  virtual function bit enough();
    int after = 0;
    if (lock_cycle < 0) return 1'b0;
    foreach (board.item_cycle[i]) if (longint'(board.item_cycle[i]) > lock_cycle) after++;
    return after >= outputs_wanted;
  endfunction

  // The profile on one branch, with its own path phases and angles of arrival
  function void shape_paths(vb_channel paths);
    draw_paths(paths);
    paths.doppler = fd_tu;
    paths.ppm = 0.0;
    paths.ppm_milli = 0;
    paths.start_time = 0.0;
    paths.start_micro = 0;
  endfunction

  virtual function void shape_signal();
    fd_tu = HIGHWAY_HZ * real'(tx.fft_size) * USEFUL_US_PER_SAMPLE * 1e-6;
    foreach (source.channels[b]) shape_paths(source.channels[b]);
    ici_jakes = jakes_ici(fd_tu);
    $display("highway echo: %0d paths from 0 to %0d samples on each of %0d branches, fd Tu %.4f, Jakes ICI %.2f dB",
             profile_delays.size(), channel.delays[profile_delays.size()-1],
             source.channels.size(), fd_tu, 10.0 * $log10(ici_jakes));
  endfunction

  // Kernel, gain table and search settings of the float tests' tap path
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

  // Weighted MER of one output symbol and its bound
  function void judge_echo(int i);
    vb_symbol_truth truth = source.truth[out_record[i]];
    vb_sym_item item = board.items[i];
    int branches = source.channels.size();
    real mean_re[][];
    real mean_im[][];
    real varying[];
    real total;
    real angle;
    real h_re;
    real h_im;
    real own;
    real weight;
    real spread;
    real got_i;
    real got_q;
    real want_i;
    real want_q;
    real n0 = 10.0 ** (-channel.snr_db / 10.0);
    real beta;
    real signal_sum = 0.0;
    real error_sum = 0.0;
    real expected_sum = 0.0;
    real power_sum = 0.0;
    real spread_sum = 0.0;
    int pilots = 0;
    int n = 0;

    mean_re = new[branches];
    mean_im = new[branches];
    varying = new[branches];
    foreach (source.channels[b])
      path_taps(source.channels[b], out_record[i], mean_re[b], mean_im[b], varying[b], total);
    foreach (truth.kind[k]) if (truth.kind[k] == CARRIER_SP) pilots++;
    beta = real'(profile_delays.size()) / (real'(pilots) * PILOT_POWER);

    foreach (truth.kind[k]) begin
      if (truth.kind[k] != CARRIER_DATA) continue;
      weight = 0.0;
      spread = 0.0;
      foreach (source.channels[b]) begin
        h_re = 0.0;
        h_im = 0.0;
        foreach (source.channels[b].delays[t]) begin
          angle = -2.0 * PI * real'(tx.bin_of(k)) * real'(source.channels[b].delays[t]) /
              real'(tx.fft_size);
          h_re += mean_re[b][t] * $cos(angle) - mean_im[b][t] * $sin(angle);
          h_im += mean_re[b][t] * $sin(angle) + mean_im[b][t] * $cos(angle);
        end
        own = h_re * h_re + h_im * h_im;
        weight += own;
        spread += own * varying[b];
      end
      got_i  = real'(int'($signed(item.carriers[n][11:0])));
      got_q  = real'(int'($signed(item.carriers[n][23:12])));
      want_i = OUT_UNIT * real'(truth.level_i[n]) / tx.divisor;
      want_q = OUT_UNIT * real'(truth.level_q[n]) / tx.divisor;
      signal_sum += weight * (want_i * want_i + want_q * want_q);
      error_sum += weight * ((got_i - want_i) ** 2 + (got_q - want_q) ** 2);
      expected_sum += (n0 + spread / weight) * (1.0 + beta) * OUT_UNIT * OUT_UNIT;
      power_sum += weight;
      spread_sum += spread / weight;
      n++;
    end
    if (n != item.carriers.size())
      $fatal(1, "highway echo: tag %0d has %0d carriers, its record %0d data carriers", tag_of(i),
             item.carriers.size(), n);

    weighted_db.push_back((error_sum > 0.0) ? 10.0 * $log10(signal_sum / error_sum) : 99.0);
    bound_db.push_back(10.0 * $log10(signal_sum / expected_sum) - IMPLEMENTATION_DB);
    power_db.push_back(10.0 * $log10(power_sum / real'(n)));
    realized_db.push_back(10.0 * $log10(spread_sum / real'(n)));
  endfunction

  virtual task body();
    string what = name();
    int drops;
    int misses = 0;
    int worst = 0;
    int step;
    int after = 0;

    build_signal();
    check_comparison();
    env.reset($urandom_range(1, 12));
    @(posedge env.vif.clk);
    env.expect_reg(REG_ID, ID_VALUE, "ID after reset");
    load_tables();
    load_estimator();

    // The float model has one branch, so only one-branch runs are recorded
    if (env.branches == 1) begin
      record = new(this);
      record.open(test_name, "highway_echo", HIGHWAY_HZ, CONST_64QAM, 1'b1);
    end
    start_watch();
    enable(ctrl_value() | 32'h200);
    start_signal();
    watch_lock();
    run_until_enough(what);
    settle();
    check_counters(0, what, drops);
    if (drops != 0) $fatal(1, "%s: %0d windows dropped", what, drops);
    if (lock_falls != 0) $fatal(1, "%s: o_lock fell %0d times after lock", what, lock_falls);
    check_outputs(0, what);
    if (record != null) begin
      record.close();
      $display("%s: float_record.txt written for dv/top/check.py", what);
    end

    foreach (board.items[i]) begin
      if (longint'(board.item_cycle[i]) > lock_cycle) after++;
      if (i > 0) begin
        step = int'(16'(board.items[i].tag() - board.items[i-1].tag()));
        if (step != 1 || out_record[i] != out_record[i-1] + 1)
          $fatal(1, "%s: tag %0d follows tag %0d, record %0d after %0d", what, tag_of(i),
                 tag_of(i - 1), out_record[i], out_record[i-1]);
      end
      judge_echo(i);
      $display(
          "%s: tag %0d, channel power %.2f dB, realized ICI %.2f dB, weighted MER %.2f dB, bound %.2f dB, plain MER %.2f dB",
          what, tag_of(i), power_db[i], realized_db[i], weighted_db[i], bound_db[i], out_mer[i]);
      if (weighted_db[i] - bound_db[i] < weighted_db[worst] - bound_db[worst]) worst = i;
      if (weighted_db[i] < bound_db[i]) misses++;
    end
    $display("%s: %0d symbols out after lock, lock held throughout", what, after);
    $display("%s: worst symbol tag %0d at %.2f dB against its bound of %.2f dB, %0d of %0d below",
             what, tag_of(worst), weighted_db[worst], bound_db[worst], misses, board.items.size());
    if (after < outputs_wanted)
      $fatal(1, "%s: %0d output symbols after lock, %0d wanted", what, after, outputs_wanted);
    if (misses != 0)
      $fatal(1, "%s: %0d output symbols below their weighted MER bound", what, misses);
    env.finish();
  endtask
endclass

function automatic vb_test create_highway_echo_test(string name, vb_env env);
  highway_echo_test highway;
  case (name)
    "highway_echo_1d_2k": highway = new(env, MODE_2K, name);
    "highway_echo_1d_8k": highway = new(env, MODE_8K, name);
    default: return null;
  endcase
  return highway;
endfunction
