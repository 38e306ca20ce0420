// Main-path tests: one and two paths in every guard, and an echo that turns between symbols

// One or two paths inside the guard, checked a few symbols after lock. The
// echo is 3 dB below the main path.
class path_test extends vb_datapath_test;
  int outputs_wanted = 6;

  function new(vb_env env, fft_mode_e mode, guard_e guard, int paths);
    int fft_size;
    super.new(env);
    fft_size = (mode == MODE_8K) ? 8192 : 2048;
    this.mode = mode;
    this.guard = guard;
    this.paths = paths;
    echo_fixed = 1'b1;
    echo_db = -3.0;
    salt = 11 + 4 * int'(guard) + paths + ((mode == MODE_8K) ? 40 : 0);

    // Echoes up to half the guard stay clear of the back-off
    echo_delay_max = fft_size / (32 >> guard) / 2;
    first_symbol = 48;
    signal_symbols = 30;
    if (mode == MODE_8K) begin
      rate_num = 10;
      rate_den = 533;
      poll_cycles = 20_000;
    end
    cycle_limit = longint'(real'(signal_symbols + 6) * real'(fft_size) *
                           (1.0 + 1.0 / real'(32 >> guard)) * real'(rate_den) / real'(rate_num));
  endfunction

  virtual function bit enough();
    return board.items.size() >= outputs_wanted;
  endfunction

  virtual function string name();
    string text;
    text = $sformatf("%0d path", paths);
    if (paths > 1) text = {text, "s"};
    text = {text, (mode == MODE_8K) ? " 8K" : " 2K", $sformatf(" 1/%0d", 32 >> guard)};
    if (est_1d) text = {text, " one-dimensional"};
    return text;
  endfunction

  // Diagnostics printed before the checks, and checks of the channel after them
  virtual function void report_channel();
  endfunction

  virtual function void check_channel();
  endfunction

  virtual task body();
    int drops;
    string what = name();
    acquire();
    run_until_enough(what);
    settle();
    check_counters(0, what, drops);
    if (drops != 0) $fatal(1, "%s: %0d windows dropped", what, drops);
    report_channel();
    check_outputs(0, what);
    check_channel();
    env.finish();
  endtask
endclass

// Two paths at -3 dB whose echo turns by a fixed step from each symbol to
// the next, so the channel of every symbol differs from its neighbours'. An
// estimate taken from a neighbouring symbol leaves Y_s / H_(s+d) = X H_s /
// H_(s+d), which we test for d from -3 to 3 on every output symbol. The
// common phase of a symbol is fitted out first, because the receiver removes
// it on its own. We judge the output rather than the estimate that the
// equalizer read, because the estimate also carries the response of the front
// end, which the output cancels. The sampling offset and the start phase of
// the resampler are zero, so that response stays the same from symbol to
// symbol.
class step_test extends path_test;
  localparam int SHIFT_MAX = 3;
  localparam real MARGIN_DB = 3.0;

  // Best shift and its margin over the next best for every output symbol
  int  output_shift [$];
  real output_margin[$];

  function new(vb_env env, guard_e guard, bit est_1d);
    super.new(env, MODE_2K, guard, 2);
    this.est_1d = est_1d;
    salt = 31 + int'(guard) + int'(est_1d);
    echo_fixed = 1'b1;
    echo_db = -3.0;
    echo_step_degrees = 10.0;
    zero_ppm = 1'b1;
  endfunction

  virtual function string name();
    return {super.name(), " stepped echo"};
  endfunction

  // Sent points of a record carried through H_s / H_(s+d), on the output scale
  function void expected_points(int record, int d, output real want_re[], output real want_im[]);
    vb_symbol_truth truth = source.truth[record];
    real h_re;
    real h_im;
    real g_re;
    real g_im;
    real x_re;
    real x_im;
    real power;
    int n = 0;
    want_re = new[truth.level_i.size()];
    want_im = new[truth.level_i.size()];
    foreach (truth.kind[k]) begin
      if (truth.kind[k] != CARRIER_DATA) continue;
      x_re = OUT_UNIT * real'(truth.level_i[n]) / tx.divisor;
      x_im = OUT_UNIT * real'(truth.level_q[n]) / tx.divisor;
      channel.symbol_response(record, tx.bin_of(k), h_re, h_im);
      channel.symbol_response(record + d, tx.bin_of(k), g_re, g_im);
      power = g_re * g_re + g_im * g_im;
      want_re[n] = (x_re * (h_re * g_re + h_im * g_im) - x_im * (h_im * g_re - h_re * g_im)) / power;
      want_im[n] = (x_re * (h_im * g_re - h_re * g_im) + x_im * (h_re * g_re + h_im * g_im)) / power;
      n++;
    end
  endfunction

  // MER of the points after the best common complex gain
  static function real fitted_mer(real got_re[], real got_im[], real want_re[], real want_im[]);
    real cross_re = 0.0;
    real cross_im = 0.0;
    real power = 0.0;
    real fitted_re;
    real fitted_im;
    real signal_power = 0.0;
    real error_power = 0.0;
    foreach (got_re[c]) begin
      cross_re += got_re[c] * want_re[c] + got_im[c] * want_im[c];
      cross_im += got_im[c] * want_re[c] - got_re[c] * want_im[c];
      power += want_re[c] * want_re[c] + want_im[c] * want_im[c];
    end
    foreach (got_re[c]) begin
      fitted_re = (cross_re * want_re[c] - cross_im * want_im[c]) / power;
      fitted_im = (cross_re * want_im[c] + cross_im * want_re[c]) / power;
      signal_power += fitted_re * fitted_re + fitted_im * fitted_im;
      error_power += (got_re[c] - fitted_re) ** 2 + (got_im[c] - fitted_im) ** 2;
    end
    if (error_power == 0.0) return 99.0;
    return 10.0 * $log10(signal_power / error_power);
  endfunction

  // Best shift d for one set of output points, and the margin over the next best
  function int best_shift(int record, real got_re[], real got_im[], output real mer[],
                          output real margin);
    real want_re[];
    real want_im[];
    real runner_up = -1000.0;
    int best = 0;
    mer = new[2 * SHIFT_MAX + 1];
    for (int d = -SHIFT_MAX; d <= SHIFT_MAX; d++) begin
      mer[d+SHIFT_MAX] = -1000.0;
      if (record + d < 0 || record + d >= source.truth.size()) continue;
      expected_points(record, d, want_re, want_im);
      mer[d+SHIFT_MAX] = fitted_mer(got_re, got_im, want_re, want_im);
      if (mer[d+SHIFT_MAX] > mer[best+SHIFT_MAX]) best = d;
    end
    foreach (mer[j]) if (j != best + SHIFT_MAX && mer[j] > runner_up) runner_up = mer[j];
    margin = mer[best+SHIFT_MAX] - runner_up;
    return best;
  endfunction

  // The test must see a one-symbol slip, so we feed it ideal points of an
  // estimate one symbol late first
  function void check_power();
    real want_re[];
    real want_im[];
    real mer[];
    real margin;
    int found;
    expected_points(4, -1, want_re, want_im);
    found = best_shift(4, want_re, want_im, mer, margin);
    if (found != -1 || margin < MARGIN_DB)
      $fatal(
          1,
          "stepped echo: an estimate one symbol late reads as shift %0d, margin %.1f dB",
          found,
          margin
      );
    $display("stepped echo: a one-symbol slip reads %.1f dB better than no slip",
             mer[SHIFT_MAX-1] - mer[SHIFT_MAX]);
  endfunction

  // Printed before the MER check, so a failing run still shows the shifts
  virtual function void report_channel();
    real got_re[];
    real got_im[];
    real mer[];
    real margin;
    int found;
    check_power();
    analyse();
    foreach (board.items[i]) begin
      output_shift.push_back(-100);
      output_margin.push_back(0.0);
      if (out_record[i] < 0) continue;
      got_re = new[board.items[i].carriers.size()];
      got_im = new[board.items[i].carriers.size()];
      foreach (got_re[c]) begin
        got_re[c] = real'(int'($signed(board.items[i].carriers[c][11:0])));
        got_im[c] = real'(int'($signed(board.items[i].carriers[c][23:12])));
      end
      found = best_shift(out_record[i], got_re, got_im, mer, margin);
      output_shift[i] = found;
      output_margin[i] = margin;
      $display(
          "%s: tag %0d, sent symbol %0d, output MER fitted to an estimate from symbol s-3 to s+3: %.1f %.1f %.1f [%.1f] %.1f %.1f %.1f dB",
          name(), tag_of(i), out_record[i], mer[0], mer[1], mer[2], mer[3], mer[4], mer[5], mer[6]);
    end
  endfunction

  virtual function void check_channel();
    foreach (board.items[i]) begin
      if (output_shift[i] != 0 || output_margin[i] < MARGIN_DB)
        $fatal(
            1,
            "%s: tag %0d output fits an estimate from symbol s + (%0d) best, margin %.1f dB",
            name(),
            tag_of(
                i
            ),
            output_shift[i],
            output_margin[i]
        );
    end
  endfunction
endclass
