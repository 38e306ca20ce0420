// One-dimensional mode at highway Doppler, and a mode change each way in CI size

// Six Rayleigh paths with a classical (Jakes) spectrum at 100 Hz, which is
// 130 km/h near 830 MHz, received in one-dimensional mode without the tap
// search. Lock must hold without a drop or a slip, tags must step by one, the
// output must match the model bit for bit, and every output symbol must reach
// a MER bound that we derive below from the inter-carrier interference of
// this Doppler.
//
// We judge the output weighted by the channel power of each carrier, sum
// |H|^2 |x|^2 over sum |H|^2 |x' - x|^2. Zero forcing divides the noise of
// a faded carrier by its small |H|, so the plain MER of a Rayleigh channel is
// set by its deepest notch and has no bound. The weighted figure is the SINR
// of the received carriers as the estimate leaves it, which is what noise,
// ICI and the estimate's own error set.
//
// The bound of symbol s, with E_s its mean |H|^2 over the data carriers and
// the noise N0 = 10^(-SNR/10) against a unit carrier:
//   1 / ((N0 / E_s + 2 P_ICI) (1 + beta)) less 2 dB
// P_ICI is the exact Jakes mean, 1 - 2 * integral over 0..1 of (1 - x) J0(2 pi fd Tu x),
// printed next to the small-fd form (pi fd Tu)^2 / 6. One symbol of a sum of
// sinusoids can see more than the mean, so we allow twice it, which is also
// the (pi fd Tu)^2 / 3 of a single tone at fd. beta is the noise that the
// one-dimensional estimate carries into every data carrier, the mean power of
// the inner cubic row over its data phases divided by the pilot boost
// (4/3)^2. The 2 dB is kept for the front end, the fixed-point chain and the
// loops. The paths lie within N/128 of the main path. There we estimate the
// error of the cubic filter on the twelve-carrier grid at about -50 dB and
// that of the band-edge hold at about -36 dB, so neither enters the bound.
class highway_test extends path_test;
  localparam real HIGHWAY_HZ = 100.0;
  localparam real USEFUL_US_PER_SAMPLE = 7.0 / 64.0;
  localparam real ICI_ALLOWANCE = 2.0;
  localparam real IMPLEMENTATION_DB = 2.0;
  localparam int SINUSOIDS = 16;
  localparam int GAIN_POINTS = 64;
  localparam int INNER_1D_ROW = 21;
  localparam int GRID_1D = 12;
  localparam int INTEGRAL_STEPS = 2000;

  // Profile in 2K samples, scaled by N / 2048 in 8K
  int profile_delays[$] = '{0, 2, 4, 8, 12, 16};
  real profile_db[$] = '{0.0, -2.0, -4.0, -8.0, -12.0, -16.0};

  real fd_tu;
  real ici_small;
  real ici_jakes;
  real estimate_noise;

  // Per output symbol
  real weighted_db[$];
  real bound_db[$];
  real power_db[$];
  real ici_seen[$];

  function new(vb_env env, fft_mode_e mode);
    super.new(env, mode, GUARD_1_32, 6);
    est_1d = 1'b1;
    salt = (mode == MODE_8K) ? 103 : 101;
    snr_centi = 2500;

    // The record search only has to tell a symbol from its neighbours here
    mer_min_db = 0.0;
    if (mode == MODE_8K) begin
      signal_symbols = 40;
      outputs_wanted = 16;
    end else begin
      signal_symbols = 80;
      outputs_wanted = 40;
    end
    cycle_limit = longint'(real'(signal_symbols + 6) * real'(period_of(mode)) * real'(rate_den) /
                           real'(rate_num));
  endfunction

  static function int period_of(fft_mode_e mode);
    return (mode == MODE_8K) ? 8192 + 256 : 2048 + 64;
  endfunction

  virtual function string name();
    return {super.name(), ", Rayleigh paths at 100 Hz Doppler"};
  endfunction

  // Bessel J0 by its series, ample for the arguments below 1 used here
  static function real bessel_j0(real z);
    real term = 1.0;
    real sum = 1.0;
    for (int k = 1; k < 40; k++) begin
      term = -term * (z / (2.0 * real'(k))) * (z / (2.0 * real'(k)));
      sum += term;
    end
    return sum;
  endfunction

  // Jakes ICI share by Simpson's rule
  static function real jakes_ici(real fd_tu);
    real h = 1.0 / real'(INTEGRAL_STEPS);
    real sum = 0.0;
    real x;
    real weight;
    for (int i = 0; i <= INTEGRAL_STEPS; i++) begin
      x = real'(i) * h;
      weight = (i == 0 || i == INTEGRAL_STEPS) ? 1.0 : ((i % 2 == 1) ? 4.0 : 2.0);
      sum += weight * (1.0 - x) * bessel_j0(2.0 * PI * fd_tu * x);
    end
    return 1.0 - 2.0 * sum * h / 3.0;
  endfunction

  // Noise of the one-dimensional estimate against that of a data carrier
  function real one_dim_estimate_noise();
    logic signed [COEF_W-1:0] coef[4];
    real sum = 0.0;
    for (int phase = 1; phase < GRID_1D; phase++) begin
      lagrange_row(INNER_1D_ROW + phase, coef);
      foreach (coef[t]) sum += (real'(coef[t]) / 16384.0) ** 2;
    end
    return sum / real'(GRID_1D - 1) / (PILOT_AMPLITUDE * PILOT_AMPLITUDE);
  endfunction

  // The profile on one channel, each path a sum of sinusoids at random angles
  // of arrival
  function void draw_paths(vb_channel paths);
    real total = 0.0;
    real amplitude;
    real phase;
    int scale = tx.fft_size / 2048;
    foreach (profile_db[t]) total += 10.0 ** (profile_db[t] / 10.0);
    paths.sinusoids = SINUSOIDS;
    paths.tap_count = profile_delays.size();
    paths.delays = new[profile_delays.size()];
    paths.gain_re = new[profile_delays.size()];
    paths.gain_im = new[profile_delays.size()];
    paths.angles = new[profile_delays.size()];
    paths.phases = new[profile_delays.size()];
    foreach (profile_delays[t]) begin
      paths.delays[t] = scale * profile_delays[t];
      amplitude = $sqrt(10.0 ** (profile_db[t] / 10.0) / total);
      phase = 2.0 * PI * vb_channel::uniform();
      paths.gain_re[t] = amplitude * $cos(phase);
      paths.gain_im[t] = amplitude * $sin(phase);
      paths.angles[t] = new[SINUSOIDS];
      paths.phases[t] = new[SINUSOIDS];
      foreach (paths.angles[t][m]) begin
        paths.angles[t][m] = 2.0 * PI * vb_channel::uniform();
        paths.phases[t][m] = 2.0 * PI * vb_channel::uniform();
      end
    end
  endfunction

  // Highway paths in place of the drawn ones
  virtual function void shape_signal();
    draw_paths(channel);
    fd_tu = HIGHWAY_HZ * real'(tx.fft_size) * USEFUL_US_PER_SAMPLE * 1e-6;
    channel.doppler = fd_tu;

    ici_small = (PI * fd_tu) ** 2 / 6.0;
    ici_jakes = jakes_ici(fd_tu);
    estimate_noise = one_dim_estimate_noise();
    $display(
        "highway: %0d paths up to %0d samples, Doppler %.0f Hz, fd Tu %.4f, Jakes ICI %.2f dB exact, %.2f dB by (pi fd Tu)^2/6, allowed %.2f dB",
        profile_delays.size(), channel.delays[profile_delays.size()-1], HIGHWAY_HZ, fd_tu,
        10.0 * $log10(ici_jakes), 10.0 * $log10(ici_small),
        10.0 * $log10(ICI_ALLOWANCE * ici_jakes));
    $display(
        "highway: one-dimensional estimate noise %.3f of the carrier noise (%.2f dB of loss), %.1f dB kept for the implementation",
        estimate_noise, 10.0 * $log10(1.0 + estimate_noise), IMPLEMENTATION_DB);
  endfunction

  // Taps of one channel averaged over the useful part of a record, their
  // variance about those means, and their total power
  function void path_taps(vb_channel paths, int record, output real mean_re[],
                          output real mean_im[], output real varying, output real total);
    vb_symbol_truth truth = source.truth[record];
    real re;
    real im;
    real at;
    real power;
    total = 0.0;
    varying = 0.0;
    mean_re = new[paths.delays.size()];
    mean_im = new[paths.delays.size()];
    foreach (paths.delays[t]) begin
      mean_re[t] = 0.0;
      mean_im[t] = 0.0;
      power = 0.0;
      for (int p = 0; p < GAIN_POINTS; p++) begin
        at = real'(truth.start_sample + tx.guard_length + paths.delays[t]) +
            (real'(p) + 0.5) * real'(tx.fft_size) / real'(GAIN_POINTS);
        paths.tap_gain(t, at, re, im);
        mean_re[t] += re / real'(GAIN_POINTS);
        mean_im[t] += im / real'(GAIN_POINTS);
        power += (re * re + im * im) / real'(GAIN_POINTS);
      end
      total += power;
      varying += power - (mean_re[t] ** 2 + mean_im[t] ** 2);
    end
  endfunction

  // Tap gains of one symbol, averaged over its useful part, and the ICI
  // share that this realization puts on it
  function void symbol_taps(int record, output real mean_re[], output real mean_im[],
                            output real ici);
    real varying;
    real total;
    path_taps(channel, record, mean_re, mean_im, varying, total);
    ici = varying / total;
  endfunction

  // Weighted MER of one output symbol against its record, its bound, and the
  // mean channel power of its data carriers
  function void judge(int i);
    vb_symbol_truth truth = source.truth[out_record[i]];
    vb_sym_item item = board.items[i];
    real mean_re[];
    real mean_im[];
    real ici;
    real angle;
    real h_re;
    real h_im;
    real weight;
    real got_i;
    real got_q;
    real want_i;
    real want_q;
    real signal_sum = 0.0;
    real error_sum = 0.0;
    real power_sum = 0.0;
    real noise;
    real power;
    int n = 0;

    symbol_taps(out_record[i], mean_re, mean_im, ici);
    foreach (truth.kind[k]) begin
      if (truth.kind[k] != CARRIER_DATA) continue;
      h_re = 0.0;
      h_im = 0.0;
      foreach (channel.delays[t]) begin
        angle = -2.0 * PI * real'(tx.bin_of(k)) * real'(channel.delays[t]) / real'(tx.fft_size);
        h_re += mean_re[t] * $cos(angle) - mean_im[t] * $sin(angle);
        h_im += mean_re[t] * $sin(angle) + mean_im[t] * $cos(angle);
      end
      weight = h_re * h_re + h_im * h_im;
      got_i  = real'(int'($signed(item.carriers[n][11:0])));
      got_q  = real'(int'($signed(item.carriers[n][23:12])));
      want_i = OUT_UNIT * real'(truth.level_i[n]) / tx.divisor;
      want_q = OUT_UNIT * real'(truth.level_q[n]) / tx.divisor;
      signal_sum += weight * (want_i * want_i + want_q * want_q);
      error_sum += weight * ((got_i - want_i) ** 2 + (got_q - want_q) ** 2);
      power_sum += weight;
      n++;
    end
    if (n != item.carriers.size())
      $fatal(1, "highway: tag %0d has %0d carriers, its record %0d data carriers", tag_of(i),
             item.carriers.size(), n);

    power = power_sum / real'(n);
    noise = (10.0 ** (-channel.snr_db / 10.0) / power + ICI_ALLOWANCE * ici_jakes) *
        (1.0 + estimate_noise);
    weighted_db.push_back((error_sum > 0.0) ? 10.0 * $log10(signal_sum / error_sum) : 99.0);
    bound_db.push_back(-10.0 * $log10(noise) - IMPLEMENTATION_DB);
    power_db.push_back(10.0 * $log10(power));
    ici_seen.push_back(ici);
  endfunction

  virtual task body();
    string what = name();
    int drops;
    int misses = 0;
    int worst = 0;
    int step;

    acquire();
    watch_lock();
    run_until_enough(what);
    settle();
    check_counters(0, what, drops);
    if (drops != 0) $fatal(1, "%s: %0d windows dropped", what, drops);
    if (lock_falls != 0) $fatal(1, "%s: o_lock fell %0d times after lock", what, lock_falls);

    // Model, record order and frame fields
    check_outputs(0, what);

    foreach (board.items[i]) begin
      if (i > 0) begin
        step = int'(16'(board.items[i].tag() - board.items[i-1].tag()));
        if (step != 1 || out_record[i] != out_record[i-1] + 1)
          $fatal(1, "%s: tag %0d follows tag %0d, record %0d after %0d", what, tag_of(i),
                 tag_of(i - 1), out_record[i], out_record[i-1]);
      end
      judge(i);
      $display(
          "%s: tag %0d, channel power %.2f dB, realized ICI %.2f dB, weighted MER %.2f dB, bound %.2f dB, plain MER %.2f dB",
          what, tag_of(i), power_db[i], 10.0 * $log10(ici_seen[i]), weighted_db[i], bound_db[i],
          out_mer[i]);
      if (weighted_db[i] - bound_db[i] < weighted_db[worst] - bound_db[worst]) worst = i;
      if (weighted_db[i] < bound_db[i]) misses++;
    end
    $display("%s: worst symbol tag %0d at %.2f dB against its bound of %.2f dB, %0d of %0d below",
             what, tag_of(worst), weighted_db[worst], bound_db[worst], misses, board.items.size());
    if (misses != 0)
      $fatal(1, "%s: %0d output symbols below the weighted MER bound", what, misses);
    env.finish();
  endtask
endclass

function automatic vb_test create_highway_test(string name, vb_env env);
  highway_test highway;
  case (name)
    "highway_1d_2k": begin
      highway = new(env, MODE_2K);
      return highway;
    end
    "highway_1d_8k": begin
      highway = new(env, MODE_8K);
      return highway;
    end
    default: return null;
  endcase
endfunction
