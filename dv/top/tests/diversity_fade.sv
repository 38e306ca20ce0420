// Two branches, one of which fades deeply during tracking and comes back

// The branch with the better channel fades by FADE_STEP_DB per symbol down
// to FADE_DEPTH_DB, stays
// there for FADE_HOLD symbols and rises again at the same rate. The fade is
// constant within each symbol, so a perfect estimate of every symbol exists
// and the combined MER is judged as in the diversity test, against the better
// branch's zero-forcing MER less MRC_MARGIN_DB.
//
// Besides the 1.9 dB that the pilot noise costs, linear time interpolation
// across four symbols misses the curvature of the fade. For an amplitude
// exp(c s) the error in the middle of the span is 2 c^2 of the amplitude. At
// 1 dB per symbol c is 0.115, so that error is -31.5 dB of the faded branch,
// well below the noise at 25 dB SNR, and the diversity test's 3 dB holds.
// Lock must hold throughout. The faded branch is still at 10 dB SNR in the
// bottom of the fade, and the lock ratio does not depend on the level, so
// STATUS.BRANCH_OK must show both branches before, in and after the fade.
class fade_test extends diversity_test;
  localparam int FADE_FROM = 16;
  localparam real FADE_STEP_DB = 1.0;
  localparam real FADE_DEPTH_DB = 15.0;
  localparam int FADE_HOLD = 3;
  localparam int TAIL = 10;

  int fade_down;
  int fade_end;
  int faded_branch;
  logic [1:0] branch_ok_seen[$];
  int branch_ok_record[$];

  function new(vb_env env);
    super.new(env, 0);
    salt = 57;
    fade_down = int'(FADE_DEPTH_DB / FADE_STEP_DB);
    fade_end = FADE_FROM + 2 * fade_down + FADE_HOLD;
    signal_symbols = fade_end + TAIL;
    cycle_limit = longint'(real'(signal_symbols + 6) * 2304.0 * real'(rate_den) / real'(rate_num));
  endfunction

  virtual function string name();
    return $sformatf("fade by %.0f dB at %.1f dB per symbol", FADE_DEPTH_DB, FADE_STEP_DB);
  endfunction

  function real fade_db(int record);
    if (record < FADE_FROM || record >= fade_end) return 0.0;
    if (record < FADE_FROM + fade_down) return -FADE_STEP_DB * real'(record - FADE_FROM + 1);
    if (record < FADE_FROM + fade_down + FADE_HOLD) return -FADE_DEPTH_DB;
    return -FADE_STEP_DB * real'(fade_end - record);
  endfunction

  // Mean of 1/|H|^2 over the active carriers, the noise enhancement of zero forcing
  function real enhancement(vb_channel path);
    real re;
    real im;
    real sum = 0.0;
    for (int k = 0; k < tx.carrier_count; k++) begin
      path.symbol_response(0, tx.bin_of(k), re, im);
      sum += 1.0 / (re * re + im * im);
    end
    return sum / real'(tx.carrier_count);
  endfunction

  virtual function void shape_signal();
    vb_channel faded;
    faded_branch = (enhancement(source.channels[1]) < enhancement(source.channels[0])) ? 1 : 0;
    faded = source.channels[faded_branch];
    faded.symbol_period = period_samples;
    faded.symbol_gain = new[signal_symbols];
    foreach (faded.symbol_gain[s]) faded.symbol_gain[s] = 10.0 ** (fade_db(s) / 20.0);
    $display(
        "signal: branch %0d, the better one, fades from sent symbol %0d to -%.0f dB, back at symbol %0d",
        faded_branch, FADE_FROM, FADE_DEPTH_DB, fade_end);
  endfunction

  virtual function bit enough();
    analyse();
    foreach (out_record[i]) if (out_record[i] >= fade_end + 2) return 1'b1;
    return 1'b0;
  endfunction

  virtual task body();
    int drops;
    int record;
    int offset;
    int judged = 0;
    real mer;
    real best;
    real bound;
    real worst_margin = 1000.0;
    logic [31:0] status;
    bit left_out = 1'b0;
    bit back = 1'b0;
    bit both_before = 1'b0;
    string what = name();
    if (env.branches != 2) $fatal(1, "%s needs the two-branch build", what);

    build_signal();
    check_comparison();
    env.reset($urandom_range(1, 12));
    @(posedge env.vif.clk);
    load_tables();
    env.write(REG_LOCK_CTRL, {8'd8, 8'd4, 16'(status_test::QUALITY_THRESH)});
    start_watch();
    fork
      forever begin
        @(posedge env.vif.clk);
        if (lock_cycle >= 0 && !env.vif.lock && lock_lost_cycle < 0)
          lock_lost_cycle = longint'(env.vif.cycle);
      end
    join_none
    enable(ctrl_value());
    start_signal();

    // BRANCH_OK shows the last measured symbol's branches
    while (!enough()) begin
      if (!signal_left()) begin
        report_state(what);
        $fatal(1, "%s: the signal ran out with %0d symbols out", what, board.items.size());
      end
      env.cycles(poll_cycles);
      poll();
      if (lock_cycle < 0) continue;
      env.read(REG_STATUS, status);
      record = measured_record();
      if (branch_ok_seen.size() == 0 || branch_ok_seen[$] != status[13:12]) begin
        branch_ok_seen.push_back(status[13:12]);
        branch_ok_record.push_back(record);
        $display("%s: BRANCH_OK %b with sent symbol %0d measured, branch %0d at %.1f dB", what,
                 status[13:12], record, faded_branch, fade_db(record));
      end
      if (record < FADE_FROM && status[13:12] == 2'b11) both_before = 1'b1;
      if (fade_db(record) <= -FADE_DEPTH_DB && status[13:12] != 2'b11) left_out = 1'b1;
      if (record >= fade_end + 1 && status[13:12] == 2'b11) back = 1'b1;
    end
    settle();
    if (lock_lost_cycle >= 0) $fatal(1, "%s: lock fell at cycle %0d", what, lock_lost_cycle);
    check_counters(0, what, drops);
    if (drops != 0) $fatal(1, "%s: %0d windows dropped", what, drops);
    check_model(what);
    if (!both_before) $fatal(1, "%s: BRANCH_OK never showed both branches before the fade", what);
    if (left_out)
      $fatal(1, "%s: BRANCH_OK left branch %0d out in the bottom of the fade", what, faded_branch);
    if (!back) $fatal(1, "%s: BRANCH_OK did not show both branches after the fade", what);

    // Every output against the better branch of its own symbol
    offset = tag_of(0) - out_record[0];
    foreach (board.items[i]) begin
      record = tag_of(i) - offset;
      if (record < 0 || record >= source.truth.size())
        $fatal(1, "%s: tag %0d is outside the signal", what, tag_of(i));
      mer  = data_mer(board.items[i], record);
      best = ideal_mer(record, 0);
      if (ideal_mer(record, 1) > best) best = ideal_mer(record, 1);
      bound = best - MRC_MARGIN_DB;
      if (bound < mer_min_db) bound = mer_min_db;
      $display(
          "%s: tag %0d, sent symbol %0d, branch %0d at %.1f dB, MER %.2f dB, perfect-estimate MER %.2f and %.2f dB per branch, %.2f dB combined, bound %.2f dB",
          what, tag_of(i), record, faded_branch, fade_db(record), mer, ideal_mer(record, 0),
          ideal_mer(record, 1), ideal_mer(record, -1), bound);
      if (mer < bound)
        $fatal(
            1,
            "%s: tag %0d, sent symbol %0d, at %.2f dB, bound %.2f dB",
            what,
            tag_of(
                i
            ),
            record,
            mer,
            bound
        );
      if (out_record[i] != record)
        $fatal(
            1,
            "%s: tag %0d matches sent symbol %0d best, %0d expected",
            what,
            tag_of(
                i
            ),
            out_record[i],
            record
        );
      if (mer - bound < worst_margin) worst_margin = mer - bound;
      if (fade_db(record) < 0.0) judged++;
      check_frame_fields(i, what);
    end
    if (judged < fade_end - FADE_FROM - 2)
      $fatal(1, "%s: only %0d outputs inside the fade", what, judged);
    $display("%s: %0d outputs, %0d inside the fade, lowest margin above the bound %.2f dB", what,
             board.items.size(), judged, worst_margin);
    env.finish();
  endtask
endclass

// Two branches, the better of which steps down in level once and stays down
//
// One path per branch. Branch 0 runs at 15 dB SNR and branch 1 at 30 dB
// until branch 1 loses STEP_DB at once in front of the noise, which leaves it
// at 17 dB and still the better branch. Its pilots stay clean, so after the
// step it must pass the lock floor again and be combined. The outputs after
// that are judged against the zero-forcing MER of perfect estimates combined
// over both branches at their own SNRs, less the diversity test's 3 dB.
//
// NOISE_CTRL.AVG_SHIFT is 0, so the combining weights follow each symbol's
// own noise. The symbols whose estimates straddle the step leave a large
// error in the stepped branch's noise average, and at a shift of 2 the
// outputs stayed under the bound for 12 symbols after the step, which would
// hide the floor behind the weights.
class branch_step_test extends diversity_test;
  localparam int STEP_FROM = 24;
  localparam real STEP_DB = 13.0;
  localparam real SNR_LOW_DB = 15.0;
  localparam real SNR_HIGH_DB = 30.0;
  localparam int TAIL = 30;
  localparam int AVG_SHIFT = 0;

  // The step symbol fails the ratio, the next fails the floor once (A / P is
  // about 20 against 16), and STATUS may show a symbol one period late. One
  // more symbol covers a second floor failure from noise in P.
  localparam int READMIT = 4;

  int stepped_branch = 1;

  function new(vb_env env);
    super.new(env, 0);
    salt = 59;
    guard = GUARD_1_32;
    paths = 1;
    signal_symbols = STEP_FROM + TAIL;
    cycle_limit = longint'(real'(signal_symbols + 6) * 2112.0 * real'(rate_den) / real'(rate_num));
  endfunction

  virtual function string name();
    return $sformatf("branch %0d steps down by %.0f dB", stepped_branch, STEP_DB);
  endfunction

  function real step_db(int record);
    return (record >= STEP_FROM) ? -STEP_DB : 0.0;
  endfunction

  virtual function void shape_signal();
    vb_channel stepped = source.channels[stepped_branch];
    tx.constellation = CONST_16QAM;
    tx.configure();
    source.channels[1-stepped_branch].snr_db = SNR_LOW_DB;
    stepped.snr_db = SNR_HIGH_DB;
    stepped.symbol_period = period_samples;
    stepped.symbol_gain = new[signal_symbols];
    foreach (stepped.symbol_gain[s]) stepped.symbol_gain[s] = 10.0 ** (step_db(s) / 20.0);
    $display(
        "signal: 16-QAM, branch %0d at %.1f dB SNR, branch %0d at %.1f dB down to %.1f dB from sent symbol %0d",
        1 - stepped_branch, SNR_LOW_DB, stepped_branch, SNR_HIGH_DB, SNR_HIGH_DB - STEP_DB,
        STEP_FROM);
  endfunction

  // Zero-forcing MER of perfect estimates with every branch at its own noise,
  // branch -1 for both combined
  function real branch_mer(int record, int branch);
    vb_symbol_truth truth = source.truth[record];
    real sum = 0.0;
    real ratio;
    real re;
    real im;
    int count = 0;
    foreach (truth.kind[k]) begin
      if (truth.kind[k] != CARRIER_DATA) continue;
      ratio = 0.0;
      for (int b = 0; b < 2; b++) begin
        if (branch >= 0 && b != branch) continue;
        source.channels[b].symbol_response(record, tx.bin_of(k), re, im);
        ratio += (re * re + im * im) * 10.0 ** (source.channels[b].snr_db / 10.0);
      end
      sum += 1.0 / ratio;
      count++;
    end
    return -10.0 * $log10(sum / real'(count));
  endfunction

  virtual function bit enough();
    analyse();
    foreach (out_record[i]) if (out_record[i] >= signal_symbols - 10) return 1'b1;
    return 1'b0;
  endfunction

  virtual task body();
    int drops;
    int record;
    int offset;
    int judged = 0;
    int polls_after = 0;
    real mer;
    real bound;
    real worst_margin = 1000.0;
    logic [31:0] status;
    logic [31:0] ctrl;
    logic [1:0] branch_ok_seen[$];
    bit both_before = 1'b0;
    bit out_after = 1'b0;
    string what = name();
    if (env.branches != 2) $fatal(1, "%s needs the two-branch build", what);

    build_signal();
    check_comparison();
    env.reset($urandom_range(1, 12));
    @(posedge env.vif.clk);
    load_tables();
    env.write(REG_LOCK_CTRL, {8'd8, 8'd4, 16'(status_test::QUALITY_THRESH)});
    env.write(REG_NOISE_CTRL, 32'(AVG_SHIFT));
    start_watch();
    fork
      forever begin
        @(posedge env.vif.clk);
        if (lock_cycle >= 0 && !env.vif.lock && lock_lost_cycle < 0)
          lock_lost_cycle = longint'(env.vif.cycle);
      end
    join_none
    ctrl = ctrl_value();
    ctrl[11:10] = CONST_16QAM;
    enable(ctrl);
    start_signal();

    // BRANCH_OK shows the last measured symbol's branches
    while (!enough()) begin
      if (!signal_left()) begin
        report_state(what);
        $fatal(1, "%s: the signal ran out with %0d symbols out", what, board.items.size());
      end
      env.cycles(poll_cycles);
      poll();
      if (lock_cycle < 0) continue;
      env.read(REG_STATUS, status);
      record = measured_record();
      if (branch_ok_seen.size() == 0 || branch_ok_seen[$] != status[13:12]) begin
        branch_ok_seen.push_back(status[13:12]);
        $display("%s: BRANCH_OK %b with sent symbol %0d measured", what, status[13:12], record);
      end
      if (record < STEP_FROM && status[13:12] == 2'b11) both_before = 1'b1;
      if (record >= STEP_FROM + READMIT) begin
        polls_after++;
        if (status[13:12] != 2'b11) out_after = 1'b1;
      end
    end
    settle();
    if (lock_lost_cycle >= 0) $fatal(1, "%s: lock fell at cycle %0d", what, lock_lost_cycle);
    check_counters(0, what, drops);
    if (drops != 0) $fatal(1, "%s: %0d windows dropped", what, drops);
    check_model(what);

    // Every output against its own sent symbol, from READMIT symbols after the
    // step on against both branches combined
    offset = tag_of(0) - out_record[0];
    foreach (board.items[i]) begin
      record = tag_of(i) - offset;
      if (record < 0 || record >= source.truth.size())
        $fatal(1, "%s: tag %0d is outside the signal", what, tag_of(i));
      if (out_record[i] != record)
        $fatal(
            1,
            "%s: tag %0d matches sent symbol %0d best, %0d expected",
            what,
            tag_of(
                i
            ),
            out_record[i],
            record
        );
      mer   = data_mer(board.items[i], record);
      bound = branch_mer(record, -1) - MRC_MARGIN_DB;
      $display(
          "%s: tag %0d, sent symbol %0d, branch %0d at %.1f dB, MER %.2f dB, perfect-estimate MER %.2f and %.2f dB per branch, %.2f dB combined, bound %.2f dB",
          what, tag_of(i), record, stepped_branch, step_db(record), mer, branch_mer(record, 0),
          branch_mer(record, 1), branch_mer(record, -1), bound);
      check_frame_fields(i, what);
      if (record < STEP_FROM + READMIT + SETTLE) continue;
      if (mer - bound < worst_margin) worst_margin = mer - bound;
      judged++;
    end
    $display("%s: %0d outputs, %0d judged after the step, lowest margin above the bound %.2f dB",
             what, board.items.size(), judged, worst_margin);
    if (!both_before) $fatal(1, "%s: BRANCH_OK never showed both branches before the step", what);
    if (polls_after == 0) $fatal(1, "%s: STATUS was not read after the step", what);
    if (out_after)
      $fatal(
          1,
          "%s: BRANCH_OK left branch %0d out more than %0d symbols after the step",
          what,
          stepped_branch,
          READMIT
      );
    if (judged < 8) $fatal(1, "%s: only %0d outputs judged after the step", what, judged);
    if (worst_margin < 0.0)
      $fatal(
          1, "%s: an output after the step is %.2f dB under its combined bound", what, -worst_margin
      );
    env.finish();
  endtask
endclass
