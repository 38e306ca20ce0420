// Window placement from the tap list, on fixed channels with the tap search on

typedef class float_record;

// Each test sends a fixed channel at 30 dB SNR with integer path delays and
// no sampling offset, so every path falls on one sample. After the first
// outputs we take a snapshot of the tap list and check it against the
// channel: the earliest path must sit exactly MARGIN after the window start,
// every path must be found at its own delay, no strong tap may lie off the
// paths, and TAU_C must follow the centre rule. The later output symbols are then
// judged against the transmitted points.
class place_test extends path_test;
  localparam int BACKOFF = 16;
  localparam int MARGIN = 24;
  localparam logic [15:0] THRESH_START = 16'd2048;
  localparam logic [15:0] THRESH_FALL = 16'hE000;
  localparam int GAIN_ONE = 16384;
  localparam int GRID_SPAN_2K = 683;
  localparam int GRID_SPAN_8K = 2731;
  localparam real STRAY_DB = 10.0;

  string corner;
  int relative[$];
  real powers_db[$];

  // Paths of branch 1 when they differ from branch 0's, and the delays of
  // every branch after the earliest path of all branches
  int relative_other[$];
  real powers_other_db[$];
  int branch_delays[$][$];
  int tap_cap = 8;
  int iter_cap = 16;
  int margin = MARGIN;

  // Samples by which a tap may miss its path and still find it
  int path_slack = 0;

  // A recorded run keeps the chain model and writes float_record.txt, and
  // dv/top/check.py then judges the output against the float model on the
  // same received carriers instead of the 15 dB bound. A deep notch of the
  // channel can hold even a perfect estimate under that bound, and the record
  // shows how far below it the channel itself allows.
  string record_name = "";
  float_record record;

  // Output symbols before the snapshot, and after it for the MER check
  int before_snapshot = 6;
  int after_snapshot = 4;

  // Sampling offset in 10^-3 ppm
  int ppm_milli = 0;

  function new(vb_env env, string corner, fft_mode_e mode, guard_e guard);
    super.new(env, mode, guard, 2);
    this.corner = corner;
    salt = 91;
    snr_centi = 3000;
    zero_ppm = 1'b1;

    // The job list with 48 iterations takes more than a 2K symbol at the
    // usual test rate, so the input comes at one sample every 20 cycles. 8K
    // runs at 10 Msps, as the path tests do.
    if (mode == MODE_2K) rate_den = 20;
    case (corner)
      "close_echoes": begin
        relative  = '{0, 1, 40};
        powers_db = '{0.0, -1.0, -6.0};
      end
      "wrapped_pre_echo": begin
        relative  = '{0, -48, 100};
        powers_db = '{0.0, -3.0, -10.0};
      end
      "pre_echo_one_branch": begin
        // Only branch 1 has the pre-echo, so the window must follow the union
        relative = '{0, 100};
        powers_db = '{0.0, -10.0};
        relative_other = '{0, -48, 100};
        powers_other_db = '{0.0, -3.0, -10.0};
      end
      "guard_end": begin
        relative  = '{0, 230};
        powers_db = '{0.0, -3.0};
      end
      "single_path": begin
        relative  = '{0};
        powers_db = '{0.0};
      end
      "late_echo": begin
        relative  = '{0, 1500};
        powers_db = '{0.0, -3.0};
      end
      "taps32": begin
        // Thirty-two paths 13 samples apart over 403 samples, from 0 dB down
        // to -9.3 dB in steps of 0.3 dB, so the earliest is the strongest
        for (int t = 0; t < 32; t++) begin
          relative.push_back(13 * t);
          powers_db.push_back(-0.3 * real'(t));
        end
        tap_cap  = 32;
        iter_cap = 48;
      end
      default: $fatal(1, "place_test: unknown channel %s", corner);
    endcase
    paths = relative.size();
    signal_symbols = before_snapshot + after_snapshot + 20;
    cycle_limit = longint'(real'(signal_symbols + 8) * ((mode == MODE_8K) ? 8192.0 : 2048.0) *
                           (1.0 + 1.0 / real'(32 >> guard)) *
                           real'(rate_den) / real'(rate_num));
  endfunction

  virtual function string name();
    return {
      "placement ", (mode == MODE_8K) ? "8K" : "2K", $sformatf(" 1/%0d, ", 32 >> guard), corner
    };
  endfunction

  virtual function bit enough();
    return board.items.size() >= before_snapshot;
  endfunction

  // The fixed paths, a random carrier offset and phase, no sampling offset
  // and a start on a whole sample
  virtual function void build_signal();
    real total = 0.0;
    real amplitude;
    real phase;
    int  earliest = 0;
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
    channel = new();
    channel.fft_size = tx.fft_size;
    channel.tap_count = paths;
    channel.doppler_micro = 0;
    channel.cfo_micro = int'($urandom_range(0, 16_000_000)) - 8_000_000;
    channel.ppm_milli = ppm_milli;
    channel.start_micro = 0;
    channel.snr_centi = snr_centi;
    channel.noise_on = 1'b1;
    channel.pre_echo = 1'b0;
    channel.max_delay = 2;
    channel.post_randomize();

    foreach (relative[t]) if (relative[t] < earliest) earliest = relative[t];
    foreach (relative_other[t]) if (relative_other[t] < earliest) earliest = relative_other[t];
    source = null;
    for (int b = 0; b < env.branches; b++) begin
      vb_channel own;
      int own_relative[$];
      real own_db[$];
      int own_delays[$];
      int count;
      if (b == 0) own = channel;
      else own = new();
      own_relative = relative;
      own_db = powers_db;
      if (b == 1 && relative_other.size() != 0) begin
        own_relative = relative_other;
        own_db = powers_other_db;
      end
      count = own_relative.size();
      total = 0.0;
      foreach (own_db[t]) total += 10.0 ** (own_db[t] / 10.0);
      if (b != 0) begin
        own.fft_size = tx.fft_size;
        own.tap_count = count;
        own.doppler_micro = 0;
        own.snr_centi = snr_centi;
        own.noise_on = 1'b1;
        own.pre_echo = 1'b0;
        own.max_delay = 2;
        own.post_randomize();
      end
      own.delays  = new[count];
      own.gain_re = new[count];
      own.gain_im = new[count];
      own.angles  = new[count];
      own.phases  = new[count];
      foreach (own_relative[t]) begin
        own.delays[t] = own_relative[t] - earliest;
        own_delays.push_back(own.delays[t]);
        amplitude = $sqrt(10.0 ** (own_db[t] / 10.0) / total);
        phase = 2.0 * PI * vb_channel::uniform();
        own.gain_re[t] = amplitude * $cos(phase);
        own.gain_im[t] = amplitude * $sin(phase);
      end
      branch_delays.push_back(own_delays);
      own.adc_gain = (mode == MODE_8K) ? 32768.0 : 16384.0;
      if (b == 0) begin
        ref_scale = channel.ref_scale();
        source = new(tx, channel);
      end else begin
        source.add_branch(own);
      end
    end
    source.run(signal_symbols);
    for (int b = 0; b < env.branches; b++) begin
      env.ddc.queued[b].delete();
      source.append_to(b, env.ddc.queued[b]);
    end

    $display(
        "signal: %s guard 1/%0d, %0d symbols, %0d paths, carrier offset %.3f carriers, SNR %.1f dB, %0d ADC clips",
        (mode == MODE_8K) ? "8K" : "2K", tx.guard_divisor(), signal_symbols, paths, channel.cfo,
        channel.snr_db, channel.clip_count);
    foreach (relative[t])
    $display(
        "signal: path %0d at %0d samples from the main path, %.1f dB", t, relative[t], powers_db[t]
    );
  endfunction

  // Unit gains only scale the tap values, so the delays are those of the
  // specified search
  task load_estimator();
    load_estimator_tables(tx.fft_size, iter_cap, tap_cap, THRESH_START, THRESH_FALL, GAIN_ONE);
    env.write(REG_WIN_CTRL, {4'b0, 12'(BACKOFF), 4'b0, 12'(margin)});
  endtask

  function int wrap_signed(int delay);
    int wrapped = delay % tx.fft_size;
    if (wrapped < 0) wrapped += tx.fft_size;
    return (wrapped >= tx.fft_size / 2) ? wrapped - tx.fft_size : wrapped;
  endfunction

  // Snapshot of every branch, delays as signed samples after the window start
  task take_snapshot(string what, output int delays[$][$], output real powers[$][$],
                     output int tags[$]);
    logic [31:0] value;
    logic [31:0] info;
    longint waited = 0;
    longint limit = longint'(4.0 * period_cycles());
    int count;
    env.write(REG_SNAP_CTRL, 32'h1);
    wait_snapshot(what, limit, 1'b1, value, waited);
    delays.delete();
    powers.delete();
    tags.delete();
    for (int b = 0; b < env.branches; b++) begin
      int  delay[$];
      real power[$];
      env.read(REG_SNAP_INFO0 + 16'(4 * b), info);
      count = int'(info[5:0]);
      tags.push_back(int'(info[31:16]));
      for (int i = 0; i < count; i++) begin
        env.read(TBL_SNAP_BASE + 16'(b * TBL_SNAP_STRIDE + 8 * i), value);
        delay.push_back(wrap_signed(int'(value[12:0])));
        env.read(TBL_SNAP_BASE + 16'(b * TBL_SNAP_STRIDE + 8 * i + 4), value);
        power.push_back(real'(int'($signed(value[15:0]))) ** 2 + real'(int'($signed(value[31:16]
                        ))) ** 2);
      end
      delays.push_back(delay);
      powers.push_back(power);
    end
  endtask

  // The list against the channel. A path is found when a tap sits at its
  // delay, or within path_slack samples of it. A tap at no path is a stray,
  // which fails the test when it lies before the earliest path (it would
  // place the window) or comes within STRAY_DB of the strongest tap.
  function void check_list(string what, int delay[$], real power[$], int tag, int path_delays[$]);
    int expected[$];
    int earliest_path;
    int found[$];
    int earliest = 1 << 20;
    int latest = -(1 << 20);
    int wanted = 0;
    int stray = 0;
    int bad = 0;
    int hit;
    real strongest = 0.0;
    real relative_db;
    foreach (power[i]) if (power[i] > strongest) strongest = power[i];
    foreach (path_delays[t]) expected.push_back(margin + path_delays[t]);
    foreach (expected[t]) found.push_back(0);
    earliest_path = 1 << 20;
    foreach (expected[t]) if (expected[t] < earliest_path) earliest_path = expected[t];
    foreach (delay[i]) begin
      hit = -1;
      foreach (expected[t])
        if (delay[i] >= expected[t] - path_slack && delay[i] <= expected[t] + path_slack) hit = t;
      relative_db = (power[i] > 0.0) ? 10.0 * $log10(power[i] / strongest) : -100.0;
      if (hit < 0) begin
        stray++;
        if (delay[i] < earliest_path || relative_db > -STRAY_DB) bad++;
        $display("%s: tap at %0d, %.1f dB, lies on no path", what, delay[i], relative_db);
      end else begin
        found[hit]++;
      end
      if (delay[i] < earliest) earliest = delay[i];
      if (delay[i] > latest) latest = delay[i];
    end
    foreach (expected[t]) begin
      $display("%s: path %0d expected at %0d, %0s", what, t, expected[t],
               found[t] != 0 ? "found" : "missing");
      if (found[t] != 0) wanted++;
    end
    $display(
        "%s: snapshot of tag %0d holds %0d taps from %0d to %0d, %0d of %0d paths found, %0d stray (%0d failing)",
        what, tag, delay.size(), earliest, latest, wanted, expected.size(), stray, bad);
    if (delay.size() == 0) $fatal(1, "%s: empty tap list", what);
    if (earliest != earliest_path)
      $fatal(
          1,
          "%s: earliest tap at %0d, the earliest path of this branch is at %0d",
          what,
          earliest,
          earliest_path
      );
    if (wanted < expected.size())
      $fatal(1, "%s: %0d of %0d paths in the list", what, wanted, expected.size());
    if (bad != 0)
      $fatal(
          1,
          "%s: %0d stray taps before the channel or within %.0f dB of the strongest",
          what,
          bad,
          STRAY_DB
      );
  endfunction

  // Centre of the list, clamped so that the grid span holds a guard
  // interval from the earliest tap
  function int centre_of(int delay[$]);
    int earliest = delay[0];
    int latest = delay[0];
    int middle;
    int half = ((mode == MODE_8K) ? GRID_SPAN_8K : GRID_SPAN_2K) / 2;
    int low;
    int high;
    foreach (delay[i]) begin
      if (delay[i] < earliest) earliest = delay[i];
      if (delay[i] > latest) latest = delay[i];
    end
    middle = (earliest + latest) >>> 1;
    low = earliest + tx.guard_length - half + 1;
    high = earliest + half - 1;
    return (middle < low) ? low : (middle > high) ? high : middle;
  endfunction

  // Timing ramp of every data extraction, and the drift in samples that it
  // takes out of the estimates of its epoch. The tap list is read in that
  // timing and placement does not add the drift back, which holds while it
  // stays under half a sample.
  function void check_drift(string what);
    real drift;
    real largest = 0.0;
    int extractions = 0;
    foreach (vb_model_pkg::vb_probes::jobs[n]) begin
      vb_model_pkg::vb_unit_job job = vb_model_pkg::vb_probes::jobs[n];
      int ramp;
      if (job.kind != vb_model_pkg::JOB_EXTRACT || !job.ext_data) continue;
      ramp = (job.ramp << 4) >>> 4;
      drift = -real'(ramp) * real'(tx.fft_size) / real'(1 << 28);
      extractions++;
      if (drift > largest) largest = drift;
      if (-drift > largest) largest = -drift;
      $display("%s: tag %0d epoch %0d window %0d ramp %0d, drift %.3f samples", what,
               int'(job.desc.tag), int'(job.desc.epoch), int'(job.desc.win_offset), ramp, drift);
    end
    $display("%s: largest drift %.3f samples over %0d extractions", what, largest, extractions);
    if (extractions == 0) $fatal(1, "%s: no data extraction seen", what);
    if (largest >= 0.5)
      $fatal(1, "%s: the timing ramp holds a drift of %.3f samples, which placement ignores", what,
             largest);
  endfunction

  // Trial counters against the sequencer's results as the probe saw them,
  // and the wins against the model's own decision errors
  task check_alias_counters(string what);
    logic [31:0] trials;
    logic [31:0] wins;
    env.read(REG_CNT_ALIAS, trials);
    env.read(REG_CNT_ALIAS_WIN, wins);
    $display("%s: CNT_ALIAS %0d, CNT_ALIAS_WIN %0d, model %0d results and %0d wins", what, trials,
             wins, model.alias_results_checked, model.alias_wins_expected);
    if (trials != 32'(vb_alias_pkg::alias_count::results) ||
        wins != 32'(vb_alias_pkg::alias_count::wins))
      $fatal(1, "%s: CNT_ALIAS %0d and CNT_ALIAS_WIN %0d, the sequencer reported %0d and %0d", what,
             trials, wins, vb_alias_pkg::alias_count::results, vb_alias_pkg::alias_count::wins);
    if (32'(model.alias_results_checked) != trials || 32'(model.alias_wins_expected) != wins)
      $fatal(1, "%s: CNT_ALIAS %0d and CNT_ALIAS_WIN %0d, model %0d and %0d", what, trials, wins,
             model.alias_results_checked, model.alias_wins_expected);
  endtask

  // Cold start with the tap estimator loaded. The signal is built here and
  // not by acquire(), whose build_signal() call does not reach the placement
  // channels.
  task start_placement();
    build_signal();
    check_comparison();
    env.reset($urandom_range(1, 12));
    @(posedge env.vif.clk);
    env.expect_reg(REG_ID, ID_VALUE, "ID after reset");
    load_tables();
    load_estimator();
    if (record_name != "") begin
      record = new(this);
      record.open(record_name, corner, 0.0, CONST_64QAM, 1'b0);
    end
    start_watch();
    enable(ctrl_value());
    start_signal();
  endtask

  // Snapshot against the channel: every path in the list, the earliest tap of
  // all branches at MARGIN and TAU_C by the centre rule. With a sampling
  // offset the paths fall between samples, so only the drift is judged.
  task check_placement(string what);
    int delays[$][$];
    real powers[$][$];
    int tags[$];
    int merged[$];
    int earliest_all = 1 << 20;
    int centre;
    int tau_c;
    logic [31:0] value;

    take_snapshot(what, delays, powers, tags);
    env.read(REG_TAU_C, value);
    tau_c = int'($signed(value[13:0]));
    foreach (delays[b]) foreach (delays[b][i]) merged.push_back(delays[b][i]);
    centre = centre_of(merged);
    env.read(REG_WINDOW, value);
    $display("%s: TAU_C %0d, centre of the snapshot's list %0d, window offset %0d", what, tau_c,
             centre, value[12:0]);
    if (ppm_milli != 0) return;
    foreach (delays[b])
      check_list($sformatf("%s, branch %0d", what, b), delays[b], powers[b], tags[b],
                 branch_delays[b]);
    foreach (merged[i]) if (merged[i] < earliest_all) earliest_all = merged[i];
    if (earliest_all != margin)
      $fatal(1, "%s: earliest tap of all branches at %0d, MARGIN is %0d", what, earliest_all, margin);
    if (tau_c != centre) $fatal(1, "%s: TAU_C %0d, centre rule gives %0d", what, tau_c, centre);
  endtask

  virtual task body();
    string what = name();
    int first_judged;
    int low_count = 0;
    int drops;
    real mer_low = 1000.0;

    start_placement();
    run_until_enough(what);

    check_placement(what);

    // Output after the snapshot against the transmitted points
    first_judged = board.items.size();
    while (board.items.size() < first_judged + after_snapshot) begin
      if (!signal_left()) begin
        report_state(what);
        $fatal(1, "%s: the signal ran out with %0d symbols out", what, board.items.size());
      end
      env.cycles(poll_cycles);
      poll();
    end
    settle();
    check_counters(0, what, drops);
    $display("%s: %0d windows dropped", what, drops);
    for (int i = first_judged; i < board.items.size(); i++) begin
      if (out_mer[i] < mer_low) mer_low = out_mer[i];
      if (out_record[i] < 0 || out_mer[i] < mer_min_db) low_count++;
    end
    $display("%s: %0d symbols judged after the snapshot, lowest MER %.2f dB, bound %.1f dB", what,
             board.items.size() - first_judged, mer_low, mer_min_db);
    if (ppm_milli != 0) check_drift(what);
    check_model(what);
    if (record_name != "") begin
      record.close();
      $display("%s: float_record.txt written for dv/top/check.py", what);
    end
    if (low_count != 0 && record_name == "" && ppm_milli == 0)
      $fatal(
          1,
          "%s: %0d output symbols below %.1f dB against the transmitted points",
          what,
          low_count,
          mer_min_db
      );
    env.finish();
  endtask
endclass

// A single path at 2K 1/4, with the tap search turned on by writing
// EST_CTRL.TAP_CAP in mid-frame while frame sync holds. The cap in use stays 0
// until the next frame starts, so the symbols up to then keep the interpolated
// estimate. In one-dimensional mode they are interpolated from their own
// pilots alone, whose grid passes only N/24 = 85 samples either side of the
// centre. The centre must stay on the path in both modes and not move to the
// clamped grid centre that the programmed cap already selects. We check the
// centre and mode of those interpolations and judge every symbol after the
// write, up to a few symbols into the next frame, against the transmitted
// points.
class centre_1d_test extends place_test;
  localparam int WRITE_FROM = 17;
  localparam int WRITE_TO = 30;
  localparam int NEXT_FRAME_OUTPUTS = 4;
  localparam int JUDGED_MIN = 30;

  function new(vb_env env);
    super.new(env, "single_path", MODE_2K, GUARD_1_4);
    est_1d = 1'b1;
    salt = 97;
    tap_cap = 32;
    iter_cap = 16;
    snr_centi = 2500;

    // Frame sync comes at symbol 16 of the first whole frame, so the write
    // falls into that frame or, on a slow acquisition, the next one
    first_symbol = 58;
    signal_symbols = 10 + 2 * SYMBOLS_PER_FRAME + 10;
    cycle_limit = longint'(real'(signal_symbols + 8) * 2560.0 * real'(rate_den) / real'(rate_num));
  endfunction

  virtual function string name();
    return est_1d ?
        "place_centre_1d_2k: single path 2K 1/4 one-dimensional, tap cap written in mid-frame" :
        "place_centre_2d_2k: single path 2K 1/4, tap cap written in mid-frame";
  endfunction

  // Centre and mode of the first frequency interpolation of an output symbol,
  // from the job that started with its first time interpolation
  function bit interp_of(int tag, output int tau_c, output est_mode_e est_mode);
    longint start = -1;
    foreach (vb_model_pkg::vb_probes::jobs[n]) begin
      vb_model_pkg::vb_unit_job job = vb_model_pkg::vb_probes::jobs[n];
      if (job.kind == vb_model_pkg::JOB_INTERP && int'(job.desc.tag) == tag && start < 0)
        start = job.start_cycle;
    end
    if (start < 0) return 1'b0;
    foreach (vb_model_pkg::vb_probes::jobs[n]) begin
      vb_model_pkg::vb_unit_job job = vb_model_pkg::vb_probes::jobs[n];
      if (job.kind == vb_model_pkg::JOB_FINT && job.start_cycle == start) begin
        tau_c = job.tau_c;
        est_mode = job.est_mode;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  virtual task body();
    string what = name();
    logic [31:0] user;
    logic [31:0] value;
    int written_at = -1;
    int frame_end = -1;
    int cap_later = tap_cap;
    int judged = 0;
    int low_count = 0;
    int centre_wrong = 0;
    int in_frame = 0;
    int tau_c;
    int drops;
    est_mode_e est_mode;
    real mer_low = 1000.0;

    build_signal();
    check_comparison();
    env.reset($urandom_range(1, 12));
    @(posedge env.vif.clk);
    env.expect_reg(REG_ID, ID_VALUE, "ID after reset");
    load_tables();

    tap_cap = 0;
    load_estimator();
    tap_cap = cap_later;
    start_watch();
    enable(ctrl_value());
    start_signal();

    // Write the cap after an output symbol well inside a synchronized frame
    while (written_at < 0) begin
      if (!signal_left()) begin
        report_state(what);
        $fatal(1, "%s: the signal ran out before a synchronized output at symbol %0d to %0d", what,
               WRITE_FROM, WRITE_TO);
      end
      env.cycles(poll_cycles);
      poll();
      if (board.items.size() == 0) continue;
      user = board.items[board.items.size()-1].user;
      if (user[16] && int'(user[23:17]) >= WRITE_FROM && int'(user[23:17]) <= WRITE_TO) begin
        env.write(REG_EST_CTRL, {2'b0, 14'(tx.fft_size), 2'b0, 6'(iter_cap), 2'b0, 6'(tap_cap)});
        written_at = board.items.size();
        env.read(REG_TAU_C, value);
        tau_c = int'($signed(value[13:0]));
        $display(
            "%s: TAP_CAP %0d written at cycle %0d after output tag %0d (symbol %0d), TAU_C %0d",
            what, tap_cap, env.vif.cycle, tag_of(written_at - 1), user[23:17], tau_c);
      end
    end

    // The rest of the frame and a few symbols of the next one
    while (frame_end < 0 || board.items.size() < frame_end + NEXT_FRAME_OUTPUTS) begin
      if (!signal_left()) begin
        report_state(what);
        $fatal(1, "%s: the signal ran out with %0d symbols out", what, board.items.size());
      end
      env.cycles(poll_cycles);
      poll();
      for (int i = written_at; i < board.items.size() && frame_end < 0; i++)
      if (board.items[i].user[16] && board.items[i].user[23:17] == '0) frame_end = i;
    end
    settle();
    check_counters(0, what, drops);
    if (drops != 0) $fatal(1, "%s: %0d windows dropped", what, drops);

    for (int i = written_at; i < board.items.size(); i++) begin
      user = board.items[i].user;

      // Symbols of the write's frame run without the tap search
      if (i < frame_end) begin
        in_frame++;
        if (!interp_of(tag_of(i), tau_c, est_mode))
          $fatal(1, "%s: no interpolation job for output tag %0d", what, tag_of(i));
        if (est_mode != (est_1d ? EST_1D : EST_2D) || tau_c != BACKOFF) begin
          centre_wrong++;
          $display("%s: output tag %0d (symbol %0d) interpolated in mode %0d around %0d", what,
                   tag_of(i), user[23:17], est_mode, tau_c);
        end
      end
      judged++;
      if (out_mer[i] < mer_low) mer_low = out_mer[i];
      if (out_record[i] < 0 || out_mer[i] < mer_min_db) begin
        low_count++;
        $display("%s: output tag %0d (symbol %0d) at %.2f dB", what, tag_of(i), user[23:17],
                 out_mer[i]);
      end
    end
    $display(
        "%s: %0d symbols judged after the write, %0d of them before the next frame, lowest MER %.2f dB, bound %.1f dB",
        what, judged, in_frame, mer_low, mer_min_db);
    if (in_frame < JUDGED_MIN)
      $fatal(1, "%s: only %0d symbols between the write and the frame end", what, in_frame);
    check_model(what);
    if (centre_wrong != 0 || low_count != 0)
      $fatal(
          1,
          "%s: %0d symbols of the frame not interpolated in their own mode around %0d, %0d output symbols below %.1f dB against the transmitted points",
          what,
          centre_wrong,
          BACKOFF,
          low_count,
          mer_min_db
      );
    env.finish();
  endtask
endclass

function automatic vb_test create_place_test(string name, vb_env env);
  place_test place;
  centre_1d_test centre_1d;
  if (name == "place_centre_1d_2k" || name == "place_centre_2d_2k") begin
    centre_1d = new(env);
    centre_1d.est_1d = (name == "place_centre_1d_2k");
    return centre_1d;
  end
  case (name)
    "place_close_2k": place = new(env, "close_echoes", MODE_2K, GUARD_1_8);
    "place_pre_echo_2k": place = new(env, "wrapped_pre_echo", MODE_2K, GUARD_1_8);
    "place_guard_end_2k": place = new(env, "guard_end", MODE_2K, GUARD_1_8);
    "place_taps32_2k": place = new(env, "taps32", MODE_2K, GUARD_1_4);
    "place_union_2k": place = new(env, "pre_echo_one_branch", MODE_2K, GUARD_1_8);
    "place_late_echo_8k": place = new(env, "late_echo", MODE_8K, GUARD_1_4);
    // The pre-echo channel at 60 ppm over a long epoch. The paths fall between
    // samples and the seed-1 phases give the channel a deep notch, so the list
    // and the output are printed and only the drift is judged. The epoch runs
    // 160 symbols past the snapshot.
    "place_drift_2k": begin
      place = new(env, "wrapped_pre_echo", MODE_2K, GUARD_1_8);
      place.ppm_milli = 60_000;
      place.after_snapshot = 160;
      place.signal_symbols = place.before_snapshot + place.after_snapshot + 20;
      place.cycle_limit = longint'(real'(place.signal_symbols + 8) * 2304.0 * 20.0);
    end
    "float_place_close_2k": place = new(env, "close_echoes", MODE_2K, GUARD_1_8);
    "float_place_pre_echo_2k": place = new(env, "wrapped_pre_echo", MODE_2K, GUARD_1_8);
    default: return null;
  endcase
  if (name.substr(0, 5) == "float_") place.record_name = name;
  return place;
endfunction
