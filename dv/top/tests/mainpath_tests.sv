// Main-path tests: one and two paths in every guard, and an echo that turns between symbols

// One or two paths inside the guard, checked a few symbols after lock
class path_test extends vb_datapath_test;
  int outputs_wanted = 6;

  function new(vb_env env, fft_mode_e mode, guard_e guard, int paths);
    int fft_size;
    super.new(env);
    fft_size = (mode == MODE_8K) ? 8192 : 2048;
    this.mode = mode;
    this.guard = guard;
    this.paths = paths;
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
    return $sformatf(
        "%0d path%s %s 1/%0d%s",
        paths,
        paths > 1 ? "s" : "",
        mode == MODE_8K ? "8K" : "2K",
        32 >> guard,
        est_1d ? " one-dimensional" : ""
    );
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
// it on its own. The estimate that the equalizer read for the symbol is
// tested the same way against H_(s+d). The sampling offset is zero, so the
// front end's response stays the same from symbol to symbol.
class step_test extends path_test;
  localparam int SHIFT_MAX = 3;
  localparam real MARGIN_DB = 3.0;

  // Carrier index of every data carrier of the last expected_points call
  int data_carrier[$];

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

  // Sent points of a record carried through H_s / H_(s+d) on the output
  // scale, or the channel H_(s+d) itself
  function void expected_points(int record, int d, bit of_estimate, output real want_re[],
                                output real want_im[]);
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
    data_carrier.delete();
    foreach (truth.kind[k]) begin
      if (truth.kind[k] != CARRIER_DATA) continue;
      x_re = OUT_UNIT * real'(truth.level_i[n]) / tx.divisor;
      x_im = OUT_UNIT * real'(truth.level_q[n]) / tx.divisor;
      channel.symbol_response(record, tx.bin_of(k), h_re, h_im);
      channel.symbol_response(record + d, tx.bin_of(k), g_re, g_im);
      power = g_re * g_re + g_im * g_im;
      data_carrier.push_back(k);
      if (of_estimate) begin
        want_re[n] = g_re;
        want_im[n] = g_im;
        n++;
        continue;
      end
      want_re[n] = (x_re * (h_re * g_re + h_im * g_im) - x_im * (h_im * g_re - h_re * g_im)) / power;
      want_im[n] = (x_re * (h_im * g_re - h_re * g_im) + x_im * (h_re * g_re + h_im * g_im)) / power;
      n++;
    end
  endfunction

  // The estimate carries the linear phase of the window position, which we
  // take from neighbouring carriers and apply to the expected channel
  function void remove_slope(real got_re[], real got_im[], ref real want_re[], ref real want_im[]);
    real r_re[];
    real r_im[];
    real acc_re = 0.0;
    real acc_im = 0.0;
    real slope;
    real angle;
    real turned;
    r_re = new[got_re.size()];
    r_im = new[got_re.size()];
    foreach (r_re[n]) begin
      r_re[n] = got_re[n] * want_re[n] + got_im[n] * want_im[n];
      r_im[n] = got_im[n] * want_re[n] - got_re[n] * want_im[n];
    end
    for (int n = 0; n + 1 < r_re.size(); n++) begin
      if (data_carrier[n+1] - data_carrier[n] != 1) continue;
      acc_re += r_re[n+1] * r_re[n] + r_im[n+1] * r_im[n];
      acc_im += r_im[n+1] * r_re[n] - r_re[n+1] * r_im[n];
    end
    slope = $atan2(acc_im, acc_re);
    foreach (want_re[n]) begin
      angle = slope * real'(data_carrier[n]);
      turned = want_re[n] * $cos(angle) - want_im[n] * $sin(angle);
      want_im[n] = want_re[n] * $sin(angle) + want_im[n] * $cos(angle);
      want_re[n] = turned;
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
  function int best_shift(int record, bit of_estimate, real got_re[], real got_im[],
                          output real mer[], output real margin);
    real want_re[];
    real want_im[];
    real runner_up = -1000.0;
    int best = 0;
    mer = new[2 * SHIFT_MAX + 1];
    for (int d = -SHIFT_MAX; d <= SHIFT_MAX; d++) begin
      mer[d+SHIFT_MAX] = -1000.0;
      if (record + d < 0 || record + d >= source.truth.size()) continue;
      expected_points(record, d, of_estimate, want_re, want_im);
      if (of_estimate) remove_slope(got_re, got_im, want_re, want_im);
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
    expected_points(4, -1, 1'b0, want_re, want_im);
    found = best_shift(4, 1'b0, want_re, want_im, mer, margin);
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

  virtual function void check_channel();
    real got_re[];
    real got_im[];
    real mer[];
    real margin;
    int found;
    string what = name();
    check_power();
    foreach (board.items[i]) begin
      got_re = new[board.items[i].carriers.size()];
      got_im = new[board.items[i].carriers.size()];
      foreach (got_re[c]) begin
        got_re[c] = real'(int'($signed(board.items[i].carriers[c][11:0])));
        got_im[c] = real'(int'($signed(board.items[i].carriers[c][23:12])));
      end
      found = best_shift(out_record[i], 1'b0, got_re, got_im, mer, margin);
      $display(
          "%s: tag %0d, sent symbol %0d, fitted MER for an estimate from symbol s-3 to s+3: %.1f %.1f %.1f [%.1f] %.1f %.1f %.1f dB",
          what, tag_of(i), out_record[i], mer[0], mer[1], mer[2], mer[3], mer[4], mer[5], mer[6]);
      if (found != 0 || margin < MARGIN_DB)
        $fatal(
            1,
            "%s: tag %0d fits an estimate from symbol s + (%0d) best (margin %.1f dB, %.1f dB needed for its own)",
            what,
            tag_of(
                i
            ),
            found,
            margin,
            MARGIN_DB
        );
      check_estimate(i);
    end
  endfunction

  // Estimate read by the equalizer for output symbol i, at its data carriers
  function void check_estimate(int i);
    vb_model_pkg::vb_unit_job job;
    vb_symbol_truth truth = source.truth[out_record[i]];
    real got_re[];
    real got_im[];
    real mer[];
    real margin;
    int found;
    int n = 0;
    foreach (vb_model_pkg::vb_probes::jobs[j]) begin
      vb_model_pkg::vb_unit_job candidate = vb_model_pkg::vb_probes::jobs[j];
      if (candidate.kind == vb_model_pkg::JOB_EQ && candidate.final_pass &&
          candidate.desc.tag == board.items[i].tag())
        job = candidate;
    end
    if (job == null) $fatal(1, "%s: no equalizer job seen for tag %0d", name(), tag_of(i));
    got_re = new[truth.level_i.size()];
    got_im = new[truth.level_i.size()];
    foreach (truth.kind[k]) begin
      if (truth.kind[k] != CARRIER_DATA) continue;
      got_re[n] = real'(job.memory[0][tx.bin_of(k)].re);
      got_im[n] = real'(job.memory[0][tx.bin_of(k)].im);
      n++;
    end
    found = best_shift(out_record[i], 1'b1, got_re, got_im, mer, margin);
    $display(
        "%s: tag %0d estimate, fitted MER against the channel of symbol s-3 to s+3: %.1f %.1f %.1f [%.1f] %.1f %.1f %.1f dB",
        name(), tag_of(i), mer[0], mer[1], mer[2], mer[3], mer[4], mer[5], mer[6]);
    if (found != 0 || margin < MARGIN_DB)
      $fatal(1, "%s: tag %0d estimate fits the channel of symbol s + (%0d) best (margin %.1f dB)",
             name(), tag_of(i), found, margin);
  endfunction
endclass
