// Noise estimate against the noise put in, per constellation and SNR

// One path of unit power in 2K with 1/8 guard, at a fixed SNR and
// constellation, compared bit for bit with the model. The noise estimate is
// read from the reliability of the output carriers: with one path the true
// channel-to-noise ratio of every carrier is the SNR of the channel, so the
// mean reliability over 2 LSB per dB is the SNR that the block reports. It
// must come within 1 dB of the MER of the output points against the sent
// points, which is the noise the decisions see. With the tap path the channel
// estimate's own error is far below the noise at low SNR, so the report must
// also come within 1 dB of the SNR of the channel. With the interpolated
// estimate that error adds about 1.4 dB to what the decisions see, which the
// estimate rightly includes, so there the SNR of the channel is printed only.
class noise_test extends float_test;
  localparam real BOUND_DB = 1.0;
  localparam int SKIPPED = 6;
  localparam int JUDGED = 10;
  localparam int AVG_SHIFT = 2;

  int snr_db;

  function new(vb_env env, string test_name, constellation_e constellation, int snr_db, bit taps);
    super.new(env, test_name);
    this.constellation = constellation;
    this.snr_db = snr_db;
    this.taps = taps;
    channel_name = "flat";
    mode = MODE_2K;
    guard = GUARD_1_8;
    snr_centi = 100 * snr_db;
    signal_symbols = 40;
    outputs_wanted = SKIPPED + JUDGED;

    // A symbol is wrong at 6 dB below the SNR, so the record match stays meaningful
    mer_min_db = real'(snr_db) - 6.0;
    set_limits();
  endfunction

  virtual task body();
    int drops;
    int count;
    real reliability_sum;
    real reported_db = 0.0;
    real decision_db = 0.0;
    real awgn_error;
    real decision_error;
    logic [31:0] mer;
    string what = describe();

    build_float_signal();
    check_comparison();
    env.reset($urandom_range(1, 12));
    @(posedge env.vif.clk);
    load_tables();
    if (taps) load_estimator();
    env.write(REG_NOISE_CTRL, 32'(AVG_SHIFT));
    start_watch();
    enable(float_ctrl());
    start_signal();

    run_until_enough(what);
    settle();
    check_counters(0, what, drops);
    if (drops != 0) $fatal(1, "%s: %0d windows dropped", what, drops);
    check_outputs(0, what);

    // Mean reliability and MER of the judged symbols, in dB
    for (int i = SKIPPED; i < SKIPPED + JUDGED; i++) begin
      reliability_sum = 0.0;
      count = board.items[i].carriers.size();
      foreach (board.items[i].carriers[c])
      reliability_sum += real'(board.items[i].carriers[c][31:24]);
      reported_db += reliability_sum / real'(2 * count);
      decision_db += out_mer[i];
    end
    reported_db /= real'(JUDGED);
    decision_db /= real'(JUDGED);

    // Positive where the estimate reads more noise than there is
    awgn_error = real'(snr_db) - reported_db;
    decision_error = decision_db - reported_db;
    env.read(REG_MER, mer);
    $display(
        "%s: SNR %0d dB, reliability gives %.2f dB, MER against the sent points %.2f dB, MER register %.2f dB",
        what, snr_db, reported_db, decision_db, real'(mer[15:0]) / 16.0);
    $display(
        "%s: noise estimate over the AWGN %.2f dB, over the noise at the decision %.2f dB, which is %.2f dB over the AWGN",
        what, awgn_error, decision_error, real'(snr_db) - decision_db);
    if (decision_error > BOUND_DB || decision_error < -BOUND_DB)
      $fatal(
          1,
          "%s: noise estimate %.2f dB from the noise at the decision, bound %.1f dB",
          what,
          decision_error,
          BOUND_DB
      );
    if (taps && (awgn_error > BOUND_DB || awgn_error < -BOUND_DB))
      $fatal(
          1, "%s: noise estimate %.2f dB from the AWGN, bound %.1f dB", what, awgn_error, BOUND_DB
      );
    env.finish();
  endtask
endclass

// noise_2k_CONSTELLATION_SNR on the tap path and the same with _interp on the
// interpolated estimate, as in noise_2k_64qam_10 and noise_2k_64qam_10_interp
function automatic vb_test create_noise_test(string name, vb_env env);
  noise_test test;
  constellation_e constellation;
  string rest;
  string parts[$];
  int start = 0;
  int snr_db;
  bit taps;
  if (name.len() < 14 || name.substr(0, 8) != "noise_2k_") return null;
  rest = name.substr(9, name.len() - 1);
  for (int i = 0; i <= rest.len(); i++) begin
    if (i == rest.len() || rest[i] == "_") begin
      parts.push_back(rest.substr(start, i - 1));
      start = i + 1;
    end
  end
  if (parts.size() == 3 && parts[2] == "interp") taps = 1'b0;
  else if (parts.size() == 2) taps = 1'b1;
  else return null;
  if (parts[0] == "qpsk") constellation = CONST_QPSK;
  else if (parts[0] == "16qam") constellation = CONST_16QAM;
  else if (parts[0] == "64qam") constellation = CONST_64QAM;
  else return null;
  snr_db = parts[1].atoi();
  if (!(snr_db inside {10, 15, 20, 25, 30}) || parts[1].len() != 2) return null;
  test = new(env, name, constellation, snr_db, taps);
  return test;
endfunction
