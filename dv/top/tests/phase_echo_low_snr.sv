// Pilot phase behind a strong echo at exactly N/12, at the lowest specified SNR

// 2K 1/8, QPSK at 10 dB SNR, TAP_CAP 0 and one input sample every 8 cycles,
// with no carrier or sampling offset. The main path sits on the sample grid
// and the echo lies exactly 2,048/12 samples after it, which the integer
// delays of vb_channel cannot give. We send the echo through a channel of
// its own at 171 samples whose resampler samples a third of a sample late,
// which puts it at 170 2/3 samples with a response flat to 0.001 dB over the
// band, and add it to the main path before the ADC. Scattered-pilot class p
// then sees one gain over the whole band, 1 + a exp(j (theta - p pi/2)),
// theta being the echo phase against the main path at carrier 0.
//
// Zero forcing lifts the noise of the carriers near the echo's notches far
// above the SNR, so the plain MER of a right symbol says little. We judge
// every output by its MER weighted with the channel power of each carrier,
// sum |H|^2 |x|^2 over sum |H|^2 |x' - x|^2, which is the SNR less the
// estimate's own error, and hold it to the SNR less 6 dB as the noise tests
// do. A symbol equalized against the wrong pilot map stays far below.
// The run must also count no slip, keep lock from lock to the end, drop no
// window, step its tags and its sent symbols by one together, and match the
// model bit for bit.
class phase_echo_low_snr_test extends path_test;
  localparam int OUTPUTS = 26;
  localparam int ECHO_WHOLE = 171;
  localparam real ECHO_LEAD = 1.0 / 3.0;
  localparam real ALLOWANCE_DB = 6.0;

  // At 180 degrees the class of carrier 0 sits in the echo's notch, so
  // whenever it is the sent class its pilots lie 19 dB under the mean channel
  // power. With the notch between two classes (45 or 135 degrees) no class
  // falls that deep.
  real echo_degrees = 180.0;
  real echo_db = -1.4;

  // Slips upstream that CNT_SLIP must count, the outputs the run must reach,
  // and whether the share of right decisions is judged
  int slips_expected = 0;
  int outputs_min = OUTPUTS;
  bit judge_decisions = 1'b0;
  real echo_gain_re;
  real echo_gain_im;
  real main_gain_re;
  real main_gain_im;
  real weight[];

  // Acquisition as seen through STATUS, in samples accepted at the input
  localparam int STATE_DETECT = 1;
  localparam int STATE_TRACK = 6;
  longint detect_accepted = -1;
  longint track_accepted = -1;
  int restarts = 0;

  // Bound on input symbols from detection to lock, 0 where lock time is only reported
  int lock_bound = 0;

  // Per output symbol
  int matched[$];
  real weighted_db[$];
  real decisions_right[$];
  real decisions_bound[$];

  function new(vb_env env);
    super.new(env, MODE_2K, GUARD_1_8, 1);
    salt = 173;
    snr_centi = 1000;
    rate_den = 8;
    outputs_wanted = OUTPUTS;
    signal_symbols = OUTPUTS + 20;
    mer_min_db = 10.0 - ALLOWANCE_DB;
    cycle_limit = longint'(real'(signal_symbols + 6) * 2304.0 * real'(rate_den));
  endfunction

  virtual function string test_name();
    return "phase_echo_low_snr_2k";
  endfunction

  virtual function string name();
    return $sformatf(
        "%s: 2K 1/8 QPSK at %.0f dB, echo %.2f dB at N/12 at %.0f degrees",
        test_name(),
        real'(snr_centi) / 100.0,
        echo_db,
        echo_degrees
    );
  endfunction

  // One main path on the grid, total power one with the echo, no offsets
  virtual function void shape_signal();
    real amplitude = 10.0 ** (echo_db / 20.0);
    real scale = 1.0 / $sqrt(1.0 + amplitude * amplitude);
    real main_angle = $atan2(channel.gain_im[0], channel.gain_re[0]);
    real echo_angle;

    tx.constellation = CONST_QPSK;
    tx.configure();
    channel.cfo = 0.0;
    channel.cfo_phase = 0.0;
    channel.ppm = 0.0;
    channel.start_time = 0.0;
    main_gain_re = scale * $cos(main_angle);
    main_gain_im = scale * $sin(main_angle);
    channel.gain_re[0] = main_gain_re;
    channel.gain_im[0] = main_gain_im;

    // Carrier 0 lies 852 carriers below the centre, a whole number of turns of N/12
    echo_angle = main_angle + echo_degrees * PI / 180.0;
    echo_gain_re = amplitude * scale * $cos(echo_angle);
    echo_gain_im = amplitude * scale * $sin(echo_angle);

    weight = new[tx.carrier_count];
    foreach (weight[k]) begin
      real re;
      real im;
      response(k, re, im);
      weight[k] = re * re + im * im;
    end
  endfunction

  // Channel at carrier k, on the signed frequency the fractional delay needs
  function void response(int k, output real re, output real im);
    real angle = -2.0 * PI * real'(k - (tx.carrier_count - 1) / 2) / 12.0;
    re = main_gain_re + echo_gain_re * $cos(angle) - echo_gain_im * $sin(angle);
    im = main_gain_im + echo_gain_re * $sin(angle) + echo_gain_im * $cos(angle);
  endfunction

  // Echo added to the main path of branch 0 before the ADC
  virtual function void shape_input();
    vb_channel echo = new();
    real echo_re[];
    real echo_im[];
    real sum_re[];
    real sum_im[];
    cplx12_t codes[];

    echo.fft_size = tx.fft_size;
    echo.delays = '{ECHO_WHOLE};
    echo.gain_re = '{echo_gain_re};
    echo.gain_im = '{echo_gain_im};
    echo.angles = new[1];
    echo.phases = new[1];
    echo.doppler = 0.0;
    echo.cfo = 0.0;
    echo.cfo_phase = 0.0;
    echo.ppm = 0.0;
    echo.start_time = ECHO_LEAD;
    echo.noise = 1'b0;
    echo.propagate(source.tx_re, source.tx_im, echo_re, echo_im);

    sum_re = new[echo_re.size()];
    sum_im = new[echo_re.size()];
    foreach (sum_re[n]) begin
      sum_re[n] = source.received_re[n] + echo_re[n];
      sum_im[n] = source.received_im[n] + echo_im[n];
    end
    channel.clip_count = 0;
    channel.adc(sum_re, sum_im, codes);
    env.ddc.queued[0].delete();
    foreach (codes[n]) env.ddc.queued[0].push_back(codes[n]);
    $display(
        "signal: echo %.2f dB at %0d - 1/3 samples, %.0f degrees against the main path at carrier 0, %0d ADC clips",
        echo_db, ECHO_WHOLE, echo_degrees, channel.clip_count);
  endfunction

  // Channel-weighted MER of an output against sent record s, and the share
  // of its QPSK decisions that are right
  function void judge_record(vb_sym_item item, int s, output real mer, output real right);
    vb_symbol_truth truth = source.truth[s];
    real signal_sum = 0.0;
    real error_sum = 0.0;
    real got_i;
    real got_q;
    real want_i;
    real want_q;
    int correct = 0;
    int n = 0;
    mer   = -100.0;
    right = 0.0;
    if (truth.level_i.size() != item.carriers.size()) return;
    foreach (truth.kind[k]) begin
      if (truth.kind[k] != CARRIER_DATA) continue;
      got_i  = real'(int'($signed(item.carriers[n][11:0])));
      got_q  = real'(int'($signed(item.carriers[n][23:12])));
      want_i = OUT_UNIT * real'(truth.level_i[n]) / tx.divisor;
      want_q = OUT_UNIT * real'(truth.level_q[n]) / tx.divisor;
      signal_sum += weight[k] * (want_i * want_i + want_q * want_q);
      error_sum += weight[k] * ((got_i - want_i) ** 2 + (got_q - want_q) ** 2);
      if ((got_i >= 0.0) == (want_i > 0.0) && (got_q >= 0.0) == (want_q > 0.0)) correct++;
      n++;
    end
    mer   = (error_sum > 0.0) ? 10.0 * $log10(signal_sum / error_sum) : 99.0;
    right = real'(correct) / real'(n);
  endfunction

  // Best sent record of every output by the weighted MER
  function void match_outputs();
    foreach (board.items[i]) begin
      int  best = -1;
      real best_mer = -1000.0;
      real best_right = 0.0;
      real mer;
      real right;
      foreach (source.truth[s]) begin
        if (source.truth[s].copies == 0) continue;
        judge_record(board.items[i], s, mer, right);
        if (mer > best_mer) begin
          best = s;
          best_mer = mer;
          best_right = right;
        end
      end
      matched.push_back(best);
      weighted_db.push_back(best_mer);
      decisions_right.push_back(best_right);
      decisions_bound.push_back((best >= 0) ? right_bound(best) : 1.0);
    end
  endfunction

  // Tags and sent symbols step together: a symbol lost upstream leaves its
  // record out and the tag steps by two, a symbol sent twice leaves twice and
  // the tag steps by four, as a slip of three
  function bit in_step(int i);
    int records;
    int tag_step;
    if (i == 0) return 1'b1;
    records  = matched[i] - matched[i-1];
    tag_step = int'(16'(board.items[i].tag() - board.items[i-1].tag()));
    if (records == 0) return source.truth[matched[i]].copies == 2 && tag_step == 4;
    if (records < 0 || tag_step != records) return 1'b0;
    for (int s = matched[i-1] + 1; s < matched[i]; s++) if (source.truth[s].copies != 0) return 1'b0;
    return 1'b1;
  endfunction

  // Gaussian tail Q(x) for x >= 0, by the erfc fit of Abramowitz and Stegun 7.1.26
  static function real q_tail(real x);
    real z = x / $sqrt(2.0);
    real t = 1.0 / (1.0 + 0.3275911 * z);
    real poly = t * (0.254829592 + t * (-0.284496736 + t * (1.421413741 + t * (-1.453152027 +
        t * 1.061405429))));
    return 0.5 * poly * $exp(-z * z);
  endfunction

  // Least share of right QPSK decisions on the data carriers of record s. A
  // carrier of channel power |H|^2 at the SNR less the allowance is right with
  // (1 - Q(sqrt(SNR |H|^2)))^2, and we allow five standard deviations of the
  // count under the expected share.
  function real right_bound(int s);
    vb_symbol_truth truth = source.truth[s];
    real snr = 10.0 ** ((real'(snr_centi) / 100.0 - ALLOWANCE_DB) / 10.0);
    real expected = 0.0;
    real variance = 0.0;
    real p;
    int n = 0;
    foreach (truth.kind[k]) begin
      if (truth.kind[k] != CARRIER_DATA) continue;
      p = (1.0 - q_tail($sqrt(snr * weight[k]))) ** 2;
      expected += p;
      variance += p * (1.0 - p);
      n++;
    end
    return (expected - 5.0 * $sqrt(variance)) / real'(n);
  endfunction


  // Detection, start of tracking and restarts from STATUS until lock, while
  // start_watch takes the lock edge itself from o_lock
  task follow_acquisition();
    logic [31:0] status;
    int state;
    int last_state = 0;
    while (lock_cycle < 0 && signal_left()) begin
      env.read(REG_STATUS, status);
      state = int'(status[11:9]);
      if (state > STATE_DETECT && detect_accepted < 0) detect_accepted = env.ddc.accepted;
      if (state == STATE_TRACK && track_accepted < 0) track_accepted = env.ddc.accepted;
      if (state == STATE_DETECT && last_state > STATE_DETECT) restarts++;
      last_state = state;
      env.cycles(128);
    end
  endtask

  // Input symbols from detection to lock, or -1 without lock
  function real lock_symbols_taken();
    if (lock_cycle < 0 || detect_accepted < 0) return -1.0;
    return real'(lock_accepted - detect_accepted) / real'(period_samples);
  endfunction

  // Checks of a derived case after the common ones
  virtual task check_run(string what);
  endtask

  virtual task body();
    string what;
    logic [31:0] ctrl;
    logic [31:0] slips;
    int drops;
    int low = 0;
    int off_step = 0;
    int wrong = 0;
    real lowest = 1000.0;

    build_signal();
    what = name();
    check_comparison();
    env.reset($urandom_range(1, 12));
    @(posedge env.vif.clk);
    env.expect_reg(REG_ID, ID_VALUE, "ID after reset");
    load_tables();
    start_watch();
    watch_lock();
    ctrl = ctrl_value();
    ctrl[11:10] = CONST_QPSK;
    enable(ctrl);
    start_signal();
    follow_acquisition();
    run_until_enough(what);
    settle();
    analyse();

    // Every output printed before any check
    match_outputs();
    foreach (board.items[i]) begin
      bit stepped = in_step(i);
      bit right = decisions_right[i] >= decisions_bound[i];
      string note = "";
      if (!stepped) note = ", out of step";
      if (!right) note = {note, judge_decisions ? ", too few decisions right" : ""};
      $display(
          "%s: tag %0d, sent symbol %0d, weighted MER %.2f dB (bound %.1f dB), %.1f%% of decisions right (bound %.1f%%), plain MER %.2f dB%s",
          what, tag_of(i), matched[i], weighted_db[i], mer_min_db, 100.0 * decisions_right[i],
          100.0 * decisions_bound[i], out_mer[i], note);
      if (weighted_db[i] < mer_min_db) low++;
      if (!stepped) off_step++;
      if (!right) wrong++;
      if (weighted_db[i] < lowest) lowest = weighted_db[i];
    end
    env.read(REG_CNT_SLIP, slips);
    $display(
        "%s: %0d outputs, %0d slips counted (%0d sent), %0d outputs under the bound (lowest %.2f dB), %0d with too few decisions right, %0d out of step, %0d lock falls",
        what, board.items.size(), slips, slips_expected, low, lowest, wrong, off_step, lock_falls);

    if (track_accepted >= 0 && detect_accepted >= 0)
      $display(
          "%s: detection after %.2f input symbols, tracking %.2f and lock %.2f input symbols after detection (%s), %0d restarts",
          what, real'(detect_accepted) / real'(period_samples),
          real'(track_accepted - detect_accepted) / real'(period_samples), lock_symbols_taken(),
          (lock_bound > 0) ? $sformatf("bound %0d", lock_bound) : "not judged", restarts);

    check_model(what);
    check_counters(slips_expected, what, drops);
    if (drops != 0) $fatal(1, "%s: %0d windows dropped", what, drops);
    if (lock_falls != 0) $fatal(1, "%s: lock fell %0d times after lock", what, lock_falls);
    foreach (board.items[i]) begin
      if (weighted_db[i] < mer_min_db)
        $fatal(
            1,
            "%s: tag %0d reads %.2f dB weighted against its best sent symbol, bound %.1f dB",
            what,
            tag_of(
                i
            ),
            weighted_db[i],
            mer_min_db
        );
      if (judge_decisions && decisions_right[i] < decisions_bound[i])
        $fatal(
            1,
            "%s: tag %0d has %.1f%% of its decisions right against sent symbol %0d, bound %.1f%%",
            what,
            tag_of(
                i
            ),
            100.0 * decisions_right[i],
            matched[i],
            100.0 * decisions_bound[i]
        );
      if (!in_step(i))
        $fatal(
            1,
            "%s: tag steps from %0d to %0d while the sent symbol steps from %0d to %0d",
            what,
            tag_of(
                i - 1
            ),
            tag_of(
                i
            ),
            matched[i-1],
            matched[i]
        );
    end
    if (lock_bound > 0) begin
      if (lock_symbols_taken() < 0.0)
        $fatal(1, "%s: no lock in %0d input symbols", what, env.ddc.accepted / period_samples);
      if (lock_symbols_taken() > real'(lock_bound))
        $fatal(1, "%s: lock %.2f input symbols after detection, bound %0d", what,
               lock_symbols_taken(), lock_bound);
    end
    if (board.items.size() < outputs_min)
      $fatal(1, "%s: %0d outputs, %0d wanted", what, board.items.size(), outputs_min);
    check_run(what);
    env.finish();
  endtask
endclass

// The same channel with an echo as strong as the main path, so the class of
// carrier 0 gets no pilot power at all, at the lowest and highest specified SNR
class phase_echo_notch_lock_test extends phase_echo_low_snr_test;
  // Lock bound in input symbols after detection, from the loops chapter:
  // one symbol until the first window after detection, eight windows until
  // tracking, one more when the phase of the offset symbol is refused (the
  // next class lies outside the notch), LOCK_SYMBOLS at reset, and two
  // notch symbols among those, since every fourth tracked symbol carries the
  // notch class and has no phase of its own to count. One symbol of margin
  // covers the measurement and ack after the last window.
  localparam int LOCK_SYMBOLS = 4;
  localparam int NOTCH_SYMBOLS = 2;
  localparam int MARGIN_SYMBOLS = 1;

  function new(vb_env env, int snr_db);
    super.new(env);
    echo_db = 0.0;
    snr_centi = 100 * snr_db;
    mer_min_db = real'(snr_db) - ALLOWANCE_DB;
    lock_bound = 1 + 8 + 1 + LOCK_SYMBOLS + NOTCH_SYMBOLS + MARGIN_SYMBOLS;
  endfunction

  virtual function string test_name();
    return (snr_centi == 1000) ? "phase_echo_notch_lock_2k" : "phase_echo_notch_lock_30_2k";
  endfunction
endclass

// A -1.5 dB echo at N/12 with the class of carrier 0 in its notch, six
// outputs after the first, then symbols lost and repeated upstream in turn,
// one every EVENT_SPACING sent symbols. Every event must count exactly one
// slip, and every output must match the sent symbol its tag names with the
// weighted MER and the share of right decisions of a right pilot map.
class phase_echo_events_test extends phase_echo_low_snr_test;
  // The first output is sent symbol 9 or 10 at seeds 1 to 3
  localparam int FIRST_EVENT = 18;
  localparam int EVENTS = 8;
  localparam int EVENT_SPACING = 6;
  localparam int OUTPUTS_BEFORE = 6;
  localparam int OUTPUTS_AFTER = 6;

  function new(vb_env env);
    super.new(env);
    salt = 197;
    echo_db = -1.5;
    judge_decisions = 1'b1;
    slips_expected = EVENTS;
    for (int e = 0; e < EVENTS; e++) begin
      if (e % 2 == 0) dropped.push_back(FIRST_EVENT + e * EVENT_SPACING);
      else repeated.push_back(FIRST_EVENT + e * EVENT_SPACING);
    end
    signal_symbols = last_event() + OUTPUTS_AFTER + 8;
    outputs_min = OUTPUTS_BEFORE + (EVENTS - 1) * EVENT_SPACING + OUTPUTS_AFTER;
    cycle_limit = longint'(real'(signal_symbols + 6) * 2304.0 * real'(rate_den));
  endfunction

  function int last_event();
    return FIRST_EVENT + (EVENTS - 1) * EVENT_SPACING;
  endfunction

  virtual function string test_name();
    return "phase_echo_events_2k";
  endfunction

  // Echo phases drawn from seeds 1 to 3 (353, 38 and 24 degrees) keep every
  // class well clear of the notch, so the phase is fixed at 180 degrees
  // unless +echo_degrees gives another one
  virtual function void shape_signal();
    if ($value$plusargs("echo_degrees=%f", echo_degrees))
      $display("echo phase %.1f degrees from the command line", echo_degrees);
    super.shape_signal();
  endfunction

  virtual function bit enough();
    foreach (out_record[i]) if (out_record[i] >= last_event() + OUTPUTS_AFTER) return 1'b1;
    return 1'b0;
  endfunction

  virtual task check_run(string what);
    int ahead = 0;
    foreach (matched[i]) if (matched[i] < FIRST_EVENT) ahead++;
    $display("%s: %0d outputs before the first event at sent symbol %0d", what, ahead, FIRST_EVENT);
    if (ahead < OUTPUTS_BEFORE)
      $fatal(1, "%s: %0d outputs before the first event, %0d wanted", what, ahead, OUTPUTS_BEFORE);
  endtask
endclass

function automatic vb_test create_phase_echo_low_snr_test(string name, vb_env env);
  phase_echo_low_snr_test test;
  phase_echo_notch_lock_test notch;
  phase_echo_events_test events;
  case (name)
    "phase_echo_low_snr_2k": test = new(env);
    "phase_echo_notch_lock_2k": begin
      notch = new(env, 10);
      test  = notch;
    end
    "phase_echo_notch_lock_30_2k": begin
      notch = new(env, 30);
      test  = notch;
    end
    "phase_echo_events_2k": begin
      events = new(env);
      test   = events;
    end
    default: return null;
  endcase
  return test;
endfunction
