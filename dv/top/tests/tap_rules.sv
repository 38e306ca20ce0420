// Rules of the tap estimator's own list at the top level

// Grid searches of branch 0 that ended, in start order
function automatic void grid_searches(ref vb_model_pkg::vb_unit_job searches[$]);
  searches.delete();
  foreach (vb_model_pkg::vb_probes::jobs[n]) begin
    vb_model_pkg::vb_unit_job job = vb_model_pkg::vb_probes::jobs[n];
    if (job.kind != vb_model_pkg::JOB_TAPEST || job.aborted || !job.closed) continue;
    if (job.tap_op == int'(vb_seq_pkg::TAP_OP_SEARCH_GRID)) searches.push_back(job);
  end
endfunction

function automatic int wrap_modulo(int value, int size);
  int wrapped = value % size;
  return (wrapped < 0) ? wrapped + size : wrapped;
endfunction

// A static channel with whole-sample paths, BACKOFF 16 and MARGIN 24, so
// the first list moves the window 8 samples earlier. The list's delays are
// in the timing of the window they were searched in, and the loops read them
// against that window's offset, so the move must reach the list exactly once.
// We check it two ways. Three snapshots in a row must each hold the earliest
// path at MARGIN. And every grid search after the first list must be centred
// on the same sample of the input, window offset plus TAU_C, while the
// window offsets of the searched symbols change. A list shifted twice would
// move the window again and show the paths 8 samples off in the next list.
class tap_window_move_test extends place_test;
  localparam int SNAPSHOTS = 3;

  function new(vb_env env);
    super.new(env, "guard_end", MODE_2K, GUARD_1_8);
    salt = 101;
    signal_symbols = before_snapshot + 2 * SNAPSHOTS + after_snapshot + 20;
    cycle_limit = longint'(real'(signal_symbols + 8) * 2304.0 * real'(rate_den) / real'(rate_num));
  endfunction

  virtual function string name();
    return {"tap_window_move_2k: ", super.name()};
  endfunction

  // Search centre while no list has arrived, from the loops chapter
  function int centre_before_list();
    int span = (mode == MODE_8K) ? GRID_SPAN_8K : GRID_SPAN_2K;
    int lift = tx.guard_length - span / 2 + 1;
    return BACKOFF + ((lift > 0) ? lift : 0);
  endfunction

  task run_outputs(string what, int count);
    int wanted = board.items.size() + count;
    while (board.items.size() < wanted) begin
      if (!signal_left()) begin
        report_state(what);
        $fatal(1, "%s: the signal ran out with %0d symbols out", what, board.items.size());
      end
      env.cycles(poll_cycles);
      poll();
    end
  endtask

  // Centre of every grid search in the input's own timing
  function void check_shift_once(string what);
    vb_model_pkg::vb_unit_job searches[$];
    int anchor = -1;
    int first_offset = -1;
    int offsets_seen = 0;
    int after_list = 0;
    int position;
    bit have_list = 1'b0;
    grid_searches(searches);
    foreach (searches[n]) begin
      vb_model_pkg::vb_unit_job job = searches[n];
      if (!have_list) begin
        if (job.tau_c != centre_before_list())
          $fatal(
              1,
              "%s: search of tag %0d before the first list centred at %0d, %0d expected",
              what,
              job.desc.tag,
              job.tau_c,
              centre_before_list()
          );
        have_list = job.search_taps != 0;
        continue;
      end
      position = wrap_modulo(int'(job.desc.win_offset) + job.tau_c, tx.fft_size);
      $display("%s: search of tag %0d, window offset %0d, TAU_C %0d, centre at input offset %0d",
               what, job.desc.tag, job.desc.win_offset, job.tau_c, position);
      if (anchor < 0) begin
        anchor = position;
        first_offset = int'(job.desc.win_offset);
      end else if (position != anchor) begin
        $fatal(1, "%s: search of tag %0d centred at input offset %0d, the first list gave %0d",
               what, job.desc.tag, position, anchor);
      end
      if (int'(job.desc.win_offset) != first_offset) offsets_seen++;
      if (job.search_taps == 0)
        $fatal(
            1, "%s: search of tag %0d on a static channel committed nothing", what, job.desc.tag
        );
      after_list++;
    end
    if (after_list < SNAPSHOTS || offsets_seen == 0)
      $fatal(
          1,
          "%s: %0d searches after the first list, %0d of them after a window move",
          what,
          after_list,
          offsets_seen
      );
    $display("%s: %0d searches after the first list share one centre, %0d after the move", what,
             after_list, offsets_seen);
  endfunction

  // Gain words from scripts/gen_tapest_gain.py, as the other tap tests load them
  task load_tap_estimator();
    load_estimator_tables(tx.fft_size, iter_cap, tap_cap, THRESH_START, THRESH_FALL);
    env.write(REG_WIN_CTRL, {4'b0, 12'(BACKOFF), 4'b0, 12'(margin)});
  endtask

  task start_run();
    build_signal();
    check_comparison();
    env.reset($urandom_range(1, 12));
    @(posedge env.vif.clk);
    env.expect_reg(REG_ID, ID_VALUE, "ID after reset");
    load_tables();
    load_tap_estimator();
    start_watch();
    enable(ctrl_value());
    start_signal();
  endtask

  // Output symbols from first on against the transmitted points
  function void judge_from(int first, string what);
    int  low_count = 0;
    real mer_low = 1000.0;
    for (int i = first; i < board.items.size(); i++) begin
      if (out_mer[i] < mer_low) mer_low = out_mer[i];
      if (out_record[i] < 0 || out_mer[i] < mer_min_db) low_count++;
    end
    $display("%s: %0d symbols judged, lowest MER %.2f dB, bound %.1f dB", what,
             board.items.size() - first, mer_low, mer_min_db);
    if (board.items.size() <= first) $fatal(1, "%s: no symbol to judge", what);
    if (low_count != 0)
      $fatal(
          1,
          "%s: %0d output symbols below %.1f dB against the transmitted points",
          what,
          low_count,
          mer_min_db
      );
  endfunction

  virtual task body();
    string what = name();
    int delays[$][$];
    real powers[$][$];
    int tags[$];
    int last_tag = -1;
    int first_judged;
    int drops;

    start_run();
    run_until_enough(what);
    for (int n = 0; n < SNAPSHOTS; n++) begin
      take_snapshot(what, delays, powers, tags);
      if (tags[0] == last_tag) $fatal(1, "%s: snapshot %0d repeats tag %0d", what, n, last_tag);
      check_list($sformatf("%s, snapshot %0d", what, n), delays[0], powers[0], tags[0],
                 branch_delays[0]);
      last_tag = tags[0];
    end
    first_judged = board.items.size();
    run_outputs(what, after_snapshot);
    settle();
    check_counters(0, what, drops);
    if (drops != 0) $fatal(1, "%s: %0d windows dropped", what, drops);
    check_model_taps(what);
    check_shift_once(what);
    judge_from(first_judged, what);
    env.finish();
  endtask
endclass

// A path 1,024 samples from the interpolation centre at 8K 1/4. Two paths
// 2,048 samples apart (the whole guard) put the centre half way, so both sit
// 1,024 samples from it, where cubic interpolation on the third-carrier grid
// passes 0.62 of a path and the CIR peak reads 0.75 of the tap. The tap
// values are corrected by the gain table of scripts/gen_tapest_gain.py. We
// check the list and TAU_C as the placement tests do, the path gains that the
// snapshot gives against the channel's, every output against the model bit
// for bit, and the output after the snapshot against the transmitted points,
// which is the MER against the true channel. Without the correction the
// snapshot's total power would read 2.5 dB low. The echo's guard ends
// MARGIN samples after the window start, which costs it 24 of 8,192 samples
// of the symbol before, about -28 dB of interference.
class tap_far_path_test extends tap_window_move_test;
  localparam real POWER_TOLERANCE_DB = 1.0;

  int far_distance = 1024;

  function new(vb_env env);
    super.new(env);
    mode = MODE_8K;
    guard = GUARD_1_4;
    corner = "far_paths";
    relative = '{0, 2048};
    powers_db = '{0.0, -3.0};
    paths = 2;
    salt = 107;
    rate_num = 10;
    rate_den = 533;
    poll_cycles = 20_000;
    signal_symbols = before_snapshot + after_snapshot + 20;
    cycle_limit = longint'(real'(signal_symbols + 8) * 10240.0 * real'(rate_den) / real'(rate_num));
  endfunction

  virtual function string name();
    return "tap_far_path_8k: 8K 1/4, paths 2,048 samples apart, each 1,024 from the centre";
  endfunction

  // Path gains of the snapshot against the channel's
  task check_gains(string what, int delays[$], int tag);
    logic [31:0] info;
    logic [31:0] value;
    real unit;
    real power[$];
    real total = 0.0;
    real want_total = 0.0;
    real ratio_db;
    real total_db;
    int exponent;
    env.read(REG_SNAP_INFO0, info);
    exponent = int'($signed(info[13:8]));
    unit = (2.0 ** (exponent + 2)) / (8192.0 * real'(tx.fft_size));
    for (int i = 0; i < delays.size(); i++) begin
      real re;
      real im;
      env.read(TBL_SNAP_BASE + 16'(8 * i + 4), value);
      re = real'(int'($signed(value[15:0]))) * unit;
      im = real'(int'($signed(value[31:16]))) * unit;
      power.push_back(re * re + im * im);
    end
    foreach (channel.gain_re[t]) want_total += channel.gain_re[t] ** 2 + channel.gain_im[t] ** 2;
    foreach (power[i]) total += power[i];
    if (power.size() < 2 || power[0] <= 0.0 || power[1] <= 0.0)
      $fatal(1, "%s: snapshot of tag %0d has no two paths to compare", what, tag);
    total_db = 10.0 * $log10(total / want_total);
    ratio_db = 10.0 * $log10(power[1] / power[0]);
    $display(
        "%s: snapshot of tag %0d, taps at %0d and %0d, %.2f dB of the channel's power, second %.2f dB from the first (channel %.2f dB)",
        what, tag, delays[0], delays[1], total_db, ratio_db, powers_db[1] - powers_db[0]);
    if (total_db > POWER_TOLERANCE_DB || total_db < -POWER_TOLERANCE_DB)
      $fatal(
          1,
          "%s: the taps carry %.2f dB of the channel's power, %.1f dB allowed",
          what,
          total_db,
          POWER_TOLERANCE_DB
      );
    if (ratio_db - (powers_db[1] - powers_db[0]) > POWER_TOLERANCE_DB ||
        ratio_db - (powers_db[1] - powers_db[0]) < -POWER_TOLERANCE_DB)
      $fatal(
          1,
          "%s: the two taps read %.2f dB apart, the channel's paths %.2f dB",
          what,
          ratio_db,
          powers_db[1] - powers_db[0]
      );
  endtask

  virtual task body();
    string what = name();
    int delays[$][$];
    real powers[$][$];
    int tags[$];
    int tau_c;
    int drops;
    int first_judged;
    logic [31:0] value;

    start_run();
    run_until_enough(what);
    take_snapshot(what, delays, powers, tags);
    env.read(REG_TAU_C, value);
    tau_c = int'($signed(value[13:0]));
    check_list(what, delays[0], powers[0], tags[0], branch_delays[0]);
    if (tau_c != centre_of(delays[0]))
      $fatal(1, "%s: TAU_C %0d, centre rule gives %0d", what, tau_c, centre_of(delays[0]));
    foreach (delays[0][i]) begin
      if (delays[0][i] - tau_c != far_distance && tau_c - delays[0][i] != far_distance)
        $fatal(
            1,
            "%s: tap at %0d lies %0d samples from TAU_C %0d",
            what,
            delays[0][i],
            delays[0][i] - tau_c,
            tau_c
        );
    end
    check_gains(what, delays[0], tags[0]);

    first_judged = board.items.size();
    run_outputs(what, after_snapshot);
    settle();
    check_counters(0, what, drops);
    if (drops != 0) $fatal(1, "%s: %0d windows dropped", what, drops);
    check_model_taps(what);
    judge_from(first_judged, what);
    env.finish();
  endtask
endclass

// The far-path check with the paths 2,040 samples apart, so that the guard
// correlator sees no 2K guard at a lag of 2,048. MARGIN is 4 so that the echo
// sits at 2,044 after the window start, inside the 2,048-sample guard, and
// neither path takes samples of the symbol before. The centre rule then gives
// (4 + 2,044) / 2 = 1,024, inside [688, 1,368], and each path lies 1,020
// samples from it.
class tap_far_path_2040_test extends tap_far_path_test;
  function new(vb_env env);
    super.new(env);
    relative = '{0, 2040};
    margin = 4;
    far_distance = 1020;
  endfunction

  virtual function string name();
    return "tap_far_path_2040_8k: 8K 1/4, paths 2,040 samples apart, each 1,020 from the centre";
  endfunction
endclass

// A deep fade after lock with the tap search on. One echo at 2K 1/4 fades by
// FADE_DB for FADE_HOLD symbols, long enough that at least one symbol is
// estimated from faded pilots alone. Its main path then lies 13 dB under the
// search threshold (2,048, or -28.5 dB of a unit path), so the grid search
// commits nothing and the job list must rebuild the interpolated estimate
// instead of writing a tap vector. LOSS_SYMBOLS is raised so that lock holds
// through the fade. Every output symbol must match the model, every empty
// search must be followed by the interpolation and no tap job before the
// next search, and the symbols whose estimates take no pilot within
// CLEAN_SPAN symbols of the fade must meet the MER bound.
class tap_deep_fade_test extends tap_echo_test;
  localparam int FADE_FROM = 22;
  localparam int FADE_HOLD = 9;
  localparam real FADE_DB = -40.0;
  localparam int CLEAN_SPAN = 3;
  localparam int AFTER_FADE = 4;
  localparam int LOSS_SYMBOLS = 16;

  int fade_end;

  function new(vb_env env);
    super.new(env);
    salt = 103;
    fade_end = FADE_FROM + FADE_HOLD;
    signal_symbols = fade_end + CLEAN_SPAN + AFTER_FADE + 10;
    cycle_limit = longint'(real'(signal_symbols + 6) * 2560.0 * real'(rate_den) / real'(rate_num));
  endfunction

  virtual function string name();
    return $sformatf("tap_deep_fade_2k: 2K 1/4 echo, faded by %.0f dB for %0d symbols", -FADE_DB,
                     FADE_HOLD);
  endfunction

  virtual function void shape_signal();
    channel.symbol_period = period_samples;
    channel.symbol_gain   = new[signal_symbols];
    foreach (channel.symbol_gain[s])
    channel.symbol_gain[s] = (s >= FADE_FROM && s < fade_end) ? 10.0 ** (FADE_DB / 20.0) : 1.0;
    $display("signal: sent symbols %0d to %0d faded by %.0f dB", FADE_FROM, fade_end - 1, -FADE_DB);
  endfunction

  virtual task load_estimator();
    super.load_estimator();
    env.write(REG_LOCK_CTRL, {8'(LOSS_SYMBOLS), 8'd4, 16'd2560});
  endtask

  function bit clean(int record);
    return record + CLEAN_SPAN < FADE_FROM || record - CLEAN_SPAN >= fade_end;
  endfunction

  // Faded outputs match no sent symbol, so records come from the tags, which
  // step with every received symbol while no window is dropped or slips
  function int record_of(int i);
    return tag_of(i) - (tag_of(0) - out_record[0]);
  endfunction

  virtual function bit enough();
    int after = 0;
    analyse();
    if (board.items.size() == 0 || out_record[0] < 0) return 1'b0;
    foreach (board.items[i]) if (record_of(i) - CLEAN_SPAN >= fade_end) after++;
    return after >= AFTER_FADE;
  endfunction

  // An empty grid search is followed by the interpolation that rebuilds the
  // estimate, and no tap job runs before the next search
  virtual function void check_rebuilt(string what);
    int empty = 0;
    vb_model_pkg::vb_unit_job jobs[$] = vb_model_pkg::vb_probes::jobs;
    foreach (jobs[n]) begin
      vb_model_pkg::vb_unit_job job = jobs[n];
      bit rebuilt = 1'b0;
      if (job.kind != vb_model_pkg::JOB_TAPEST || job.aborted || !job.closed) continue;
      if (job.tap_op != int'(vb_seq_pkg::TAP_OP_SEARCH_GRID) || job.search_taps != 0) continue;
      empty++;
      $display("%s: grid search of tag %0d committed nothing", what, job.desc.tag);
      for (int m = n + 1; m < jobs.size(); m++) begin
        if (jobs[m].aborted) continue;
        if (jobs[m].kind == vb_model_pkg::JOB_FINT) begin
          rebuilt = 1'b1;
        end else if (jobs[m].kind == vb_model_pkg::JOB_TAPEST) begin
          if (jobs[m].tap_op != int'(vb_seq_pkg::TAP_OP_SEARCH_GRID))
            $fatal(
                1,
                "%s: tap operation %0d after the empty search of tag %0d",
                what,
                jobs[m].tap_op,
                job.desc.tag
            );
          break;
        end
      end
      if (!rebuilt)
        $fatal(1, "%s: no interpolation rebuilt the estimate of tag %0d", what, job.desc.tag);
    end
    if (empty == 0) $fatal(1, "%s: every grid search committed a tap through the fade", what);
    $display("%s: %0d empty grid searches, each followed by the interpolation", what, empty);
  endfunction

  virtual task body();
    string what = name();
    int drops;
    int judged_before = 0;
    int judged_after = 0;
    int low_count = 0;
    real mer_low = 1000.0;

    acquire_with_estimator();
    run_until_enough(what);
    settle();
    check_counters(0, what, drops);
    if (drops != 0) $fatal(1, "%s: %0d windows dropped", what, drops);
    check_model_taps(what);
    check_rebuilt(what);

    if (out_record[0] < 0 || record_of(0) + CLEAN_SPAN >= FADE_FROM)
      $fatal(
          1,
          "%s: first output tag %0d matches sent symbol %0d at %.2f dB",
          what,
          tag_of(
              0
          ),
          out_record[0],
          out_mer[0]
      );
    foreach (board.items[i]) begin
      int  record = record_of(i);
      real mer;
      if (record >= source.truth.size())
        $fatal(
            1,
            "%s: output tag %0d beyond the %0d symbols sent",
            what,
            tag_of(
                i
            ),
            source.truth.size()
        );
      mer = data_mer(board.items[i], record);
      if (!clean(record)) begin
        $display("%s: tag %0d, sent symbol %0d, %.2f dB, estimated with faded pilots, not judged",
                 what, tag_of(i), record, mer);
        continue;
      end
      if (record < FADE_FROM) judged_before++;
      else judged_after++;
      if (mer < mer_low) mer_low = mer;
      if (mer < mer_min_db) begin
        low_count++;
        $display("%s: tag %0d, sent symbol %0d, at %.2f dB", what, tag_of(i), record, mer);
      end
    end
    $display(
        "%s: %0d symbols judged before the fade and %0d after, lowest MER %.2f dB, bound %.1f dB",
        what, judged_before, judged_after, mer_low, mer_min_db);
    if (judged_after < AFTER_FADE)
      $fatal(1, "%s: %0d symbols judged after the fade", what, judged_after);
    if (mer_bound && low_count != 0)
      $fatal(
          1,
          "%s: %0d symbols below %.1f dB against the transmitted points",
          what,
          low_count,
          mer_min_db
      );
    env.finish();
  endtask
endclass

// tap_deep_fade_2k on the same signal with caps that hold both paths. The
// paths fall between samples and each spreads over several taps, so eight
// taps do not hold both.
class tap_deep_fade_taps32_test extends tap_deep_fade_test;
  function new(vb_env env);
    super.new(env);
    tap_cap  = 32;
    iter_cap = 48;
  endfunction

  virtual function string name();
    return $sformatf(
        "tap_deep_fade_taps32_2k: 2K 1/4 echo, TAP_CAP 32, faded by %.0f dB for %0d symbols",
        -FADE_DB, FADE_HOLD);
  endfunction
endclass

// tap_deep_fade_2k with a record, on the same signal and settings, so that
// dv/top/check.py runs the float model of the specified search on its
// received carriers and can rerun it with other caps (top_float.py --caps).
// The float comparison judges the output in place of the 15 dB bound.
class tap_deep_fade_float_test extends tap_deep_fade_test;
  float_record record;

  function new(vb_env env);
    super.new(env);
    mer_bound = 1'b0;
  endfunction

  virtual task load_estimator();
    super.load_estimator();
    record = new(this);
    record.open("float_tap_deep_fade_2k", "deep_fade", 0.0, CONST_64QAM, dd_enable);
  endtask

  // Faded outputs match sent symbols by chance, and a symbol within
  // CLEAN_SPAN of the fade has faded neighbours, so only the clean symbols
  // keep a record for the float comparison
  virtual function void check_rebuilt(string what);
    int records[$];
    super.check_rebuilt(what);
    foreach (board.items[i]) records.push_back(record_of(i));
    foreach (records[i]) out_record[i] = clean(records[i]) ? records[i] : -1;
    record.close();
    $display("%s: float_record.txt written for dv/top/check.py", what);
  endfunction
endclass

// Reacquisition in the other mode with the tap search on. The receiver locks
// on 8K 1/32 with two paths, takes a snapshot of an 8K list, loses lock in a
// silent gap and reacquires on 2K 1/32 through the same channel. A snapshot
// requested at the lock loss must come from a 2K tap vector of a symbol after
// the restart. Every tap job after the restart must run in 2K in the new
// epoch, and the grid searches before the first 2K list must be centred on
// BACKOFF, as without a list, so no 8K tap reaches the centre or the window.
// The 2K outputs must match the model and reach the MER bound against the
// transmitted points. The 8K part runs at 10 Msps, so the test is a long one.
class tap_mode_change_test extends status_test;
  localparam int BEFORE = 20;
  localparam int AFTER = 30;
  localparam int OUTPUTS_AFTER = 6;
  localparam int TAP_CAP = 8;
  localparam int ITER_CAP = 16;
  localparam int BACKOFF = 16;
  localparam int MARGIN = 24;
  localparam int GRID_HALF_SPAN_2K = 341;
  localparam logic [15:0] THRESH_START = 16'd2048;
  localparam logic [15:0] THRESH_FALL = 16'hE000;
  localparam int RATE_2K_DEN = 20;

  int   gap_periods;
  int   cut_record;
  int   first_after;
  vb_tx tx_after;

  function new(vb_env env);
    super.new(env);
    use_search_board();
    salt = 109;
    mode = MODE_8K;
    guard = GUARD_1_32;
    paths = 2;
    echo_fixed = 1'b1;
    echo_db = -3.0;
    // The echo must stay inside the 2K guard as well
    echo_delay_max = 2048 / 32 / 2;
    signal_symbols = BEFORE;
    rate_num = 10;
    rate_den = 533;
    poll_cycles = 20_000;
    gap_periods = loss_symbols + 6;
    cycle_limit = longint'(real'(BEFORE + gap_periods) * 8448.0 * real'(rate_den) /
                           real'(rate_num) + real'(AFTER + 6) * 2112.0 * real'(RATE_2K_DEN));
  endfunction

  virtual function string name();
    return "tap_mode_change: tap search on, 8K 1/32 then 2K 1/32 after a lock loss";
  endfunction

  function int outputs_after();
    return (restart_item < 0) ? 0 : board.items.size() - restart_item;
  endfunction

  virtual function bit enough();
    return outputs_after() >= OUTPUTS_AFTER;
  endfunction

  task wait_lock_fall(string what);
    while (lock_fall_cycle < 0) begin
      if (env.ddc.produced + 2 * 8448 >= env.ddc.queued[0].size()) begin
        report_state(what);
        $fatal(1, "%s: lock never fell, %0d symbols out", what, board.items.size());
      end
      env.cycles(poll_cycles);
      poll();
    end
  endtask

  task load_tap_estimator();
    load_estimator_tables(8192, ITER_CAP, TAP_CAP, THRESH_START, THRESH_FALL);
    env.write(REG_WIN_CTRL, {4'b0, 12'(BACKOFF), 4'b0, 12'(MARGIN)});
  endtask

  // Request, wait for READY and read branch 0
  task snapshot(string what, output int delays[$], output int tag);
    logic [31:0] value;
    logic [31:0] info;
    env.write(REG_SNAP_CTRL, 32'h1);
    do begin
      if (env.ddc.produced + 2 * 8448 >= env.ddc.queued[0].size()) begin
        report_state(what);
        $fatal(1, "%s: the signal ran out before the snapshot", what);
      end
      env.cycles(poll_cycles);
      poll();
      env.read(REG_SNAP_CTRL, value);
    end while (!value[1]);
    env.read(REG_SNAP_INFO0, info);
    tag = int'(info[31:16]);
    delays.delete();
    for (int i = 0; i < int'(info[5:0]); i++) begin
      env.read(TBL_SNAP_BASE + 16'(8 * i), value);
      delays.push_back(int'(value[12:0]));
    end
    $display("%s: snapshot of tag %0d holds %0d taps, first at %0d", what, tag, delays.size(),
             (delays.size() != 0) ? delays[0] : -1);
  endtask

  // Tap jobs that started after the lock fell
  function void check_jobs(string what, int old_epoch);
    int searches = 0;
    int before_list = 0;
    bit have_list = 1'b0;
    foreach (vb_model_pkg::vb_probes::jobs[n]) begin
      vb_model_pkg::vb_unit_job job = vb_model_pkg::vb_probes::jobs[n];
      if (job.kind != vb_model_pkg::JOB_TAPEST || job.start_cycle < lock_fall_cycle) continue;
      if (job.aborted || !job.closed) continue;
      if (job.mode != MODE_2K || job.desc.mode != MODE_2K || int'(job.desc.epoch) == old_epoch)
        $fatal(
            1,
            "%s: tap operation %0d of tag %0d after the restart in mode %0d, epoch %0d",
            what,
            job.tap_op,
            job.desc.tag,
            job.mode,
            job.desc.epoch
        );
      if (job.tap_op != int'(vb_seq_pkg::TAP_OP_SEARCH_GRID)) continue;
      searches++;
      if (!have_list) begin
        before_list++;
        if (job.tau_c != BACKOFF)
          $fatal(
              1,
              "%s: 2K search of tag %0d before the first 2K list centred at %0d, not %0d",
              what,
              job.desc.tag,
              job.tau_c,
              BACKOFF
          );
        have_list = job.search_taps != 0;
      end
    end
    if (!have_list) $fatal(1, "%s: no 2K grid search committed a tap", what);
    $display("%s: %0d 2K grid searches after the restart, the first %0d centred without a list",
             what, searches, before_list);
  endfunction

  virtual task body();
    string what = name();
    logic [31:0] status;
    int delays[$];
    int tag;
    int old_tag;
    int old_epoch = -1;
    int tau_c;
    int judged = 0;
    logic [31:0] value;

    build_signal();
    note_records();
    append_gap(gap_periods, 1'b0);
    cut_record = source.truth.size();
    tx_after = new();
    tx_after.mode = MODE_2K;
    tx_after.guard = GUARD_1_32;
    tx_after.constellation = CONST_64QAM;
    tx_after.first_symbol = 0;
    tx_after.pattern_data = 1'b0;
    tx_after.pattern_seed = 1;
    tx_after.configure();
    first_after = append_run(tx_after, AFTER);

    check_comparison();
    env.reset($urandom_range(1, 12));
    @(posedge env.vif.clk);
    env.expect_reg(REG_ID, ID_VALUE, "ID after reset");
    load_tables();
    load_tap_estimator();
    env.write(REG_LOCK_CTRL, lock_ctrl());
    env.write(REG_IRQ_ENABLE, 32'(1 << IRQ_LOCK_LOSS));
    start_watch();
    start_events();
    enable(ctrl_value());
    start_signal();

    // An 8K list before the cut
    while (lock_cycle < 0 || board.items.size() < 2) begin
      if (cut_cycle >= 0) $fatal(1, "%s: the cut came before lock and two outputs", what);
      env.cycles(poll_cycles);
      poll();
    end
    snapshot(what, delays, old_tag);
    if (cut_cycle >= 0 || delays.size() == 0)
      $fatal(1, "%s: no 8K list before the cut (%0d taps)", what, delays.size());
    foreach (vb_model_pkg::vb_probes::jobs[n]) begin
      if (vb_model_pkg::vb_probes::jobs[n].kind == vb_model_pkg::JOB_TAPEST)
        old_epoch = int'(vb_model_pkg::vb_probes::jobs[n].desc.epoch);
    end

    // Lock loss, then a snapshot requested at once, answered in 2K
    wait_lock_fall(what);
    env.ddc.set_rate(1, RATE_2K_DEN);
    poll_cycles = 2000;
    snapshot(what, delays, tag);
    env.read(REG_TAU_C, value);
    tau_c = int'($signed(value[13:0]));
    if (delays.size() == 0) $fatal(1, "%s: the first snapshot after the restart is empty", what);
    if (int'(16'(tag - old_tag)) <= 0)
      $fatal(1, "%s: snapshot tag %0d after the restart, %0d before it", what, tag, old_tag);
    foreach (delays[i]) begin
      int offset = delays[i] - tau_c;
      if (delays[i] >= 2048 || offset < -GRID_HALF_SPAN_2K || offset > GRID_HALF_SPAN_2K)
        $fatal(
            1,
            "%s: tap at %0d after the restart, outside the 2K span around %0d",
            what,
            delays[i],
            tau_c
        );
    end

    run_until_enough(what);
    settle();
    env.read(REG_STATUS, status);
    if (!status[1] || status[2] != MODE_2K || status[4:3] != GUARD_1_32)
      $fatal(1, "%s: STATUS 0x%08h after reacquisition", what, status);
    env.expect_reg(REG_CNT_LOSS, 32'h1, {what, ": CNT_LOSS"});
    env.expect_reg(REG_CNT_DROP, 32'h0, {what, ": CNT_DROP"});
    check_jobs(what, old_epoch);
    check_model(what);

    analyse();
    for (int i = restart_item; i < board.items.size(); i++) begin
      if (out_record[i] < first_after) continue;
      judged++;
      if (out_mer[i] < mer_min_db)
        $fatal(
            1,
            "%s: tag %0d after the restart, sent symbol %0d, at %.2f dB",
            what,
            tag_of(
                i
            ),
            out_record[i],
            out_mer[i]
        );
    end
    if (judged < OUTPUTS_AFTER) $fatal(1, "%s: %0d 2K outputs judged", what, judged);
    $display("%s: %0d 2K outputs at the bound after the restart", what, judged);
    env.finish(1'b1);
  endtask
endclass

function automatic vb_test create_tap_rules_test(string name, vb_env env);
  tap_window_move_test window_move;
  tap_far_path_test far_path;
  tap_far_path_2040_test far_path_2040;
  tap_deep_fade_test deep_fade;
  tap_deep_fade_float_test deep_fade_float;
  tap_deep_fade_taps32_test deep_fade_taps32;
  tap_mode_change_test mode_change;
  case (name)
    "tap_window_move_2k": begin
      window_move = new(env);
      return window_move;
    end
    "tap_far_path_8k": begin
      far_path = new(env);
      return far_path;
    end
    "tap_far_path_2040_8k": begin
      far_path_2040 = new(env);
      return far_path_2040;
    end
    "tap_deep_fade_2k": begin
      deep_fade = new(env);
      return deep_fade;
    end
    "tap_deep_fade_taps32_2k": begin
      deep_fade_taps32 = new(env);
      return deep_fade_taps32;
    end
    "float_tap_deep_fade_2k": begin
      deep_fade_float = new(env);
      return deep_fade_float;
    end
    "tap_mode_change": begin
      mode_change = new(env);
      return mode_change;
    end
    default: return null;
  endcase
endfunction
