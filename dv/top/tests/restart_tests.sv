// Restarts while running: a cut, a change of the transmitter, a false first
// acquisition, and one branch of two fading out and back

// Every run is compared with the model bit for bit from cold to the end, and
// the outputs of the last acquisition are judged against the transmitted
// points at mer_min_db, the bound of the datapath tests (25 dB SNR, an echo
// at -3 dB costs at most 4.8 dB of noise enhancement in zero forcing, and
// about 5 dB more is allowed for the pilot-based estimate, so 15 dB). The
// last acquisition starts at the last poll that finds the receiver in an
// acquisition state after the change. From there every output must match
// the next record of the second run, with tags stepping by one, and lock must
// be set at the end. Outputs before the change are judged as in the lock-loss
// test, up to three records before the change, whose estimates take pilots
// of the symbols after it.
class restart_test extends status_test;
  localparam int BEFORE = 20;
  localparam int AFTER = 30;
  localparam int OUTPUTS_AFTER = 6;
  localparam int GAP_PERIODS = 10;
  localparam int PREAMBLE = 7;
  localparam int LOCK_THRESH_RESET = 2560;
  // A path between samples spreads over several taps, so the tap search runs
  // with room for four taps per path, and a cap of 8 is not judged here
  localparam int TAP_CAP_ON = 32;
  localparam int ITER_CAP = 48;
  localparam logic [15:0] THRESH_START = 16'd2048;
  localparam logic [15:0] THRESH_FALL = 16'hE000;
  localparam int STATE_DETECT = 1;
  localparam int STATE_TRACK = 6;

  // Branch fade: down by FADE_STEP_DB per symbol, out for FADE_OUT symbols, back up
  localparam int FADE_FROM = 16;
  localparam real FADE_STEP_DB = 3.0;
  localparam int FADE_STEPS = 10;
  localparam int FADE_OUT = 8;
  localparam int FADE_TAIL = 12;

  string test_name;
  string kind;
  int tap_cap = 0;
  int after_symbols = AFTER;
  fft_mode_e mode_final;
  guard_e guard_final;
  vb_tx tx_after;
  int change_record = -1;
  longint change_sample = -1;
  int after_item = -1;
  bit change_seen = 1'b0;
  bit other_mode_seen = 1'b0;
  int states[$];
  longint lock_rise_last = -1;
  int fade_end = 0;
  int faded_branch = 1;
  bit branch_out_seen = 1'b0;
  bit branch_back_seen = 1'b0;
  bit thresh_restored = 1'b0;

  // kind is cut, mode_change, false_acq or branch_fade, mode the mode of the
  // signal that the receiver must end on
  function new(vb_env env, string test_name, string kind, fft_mode_e mode, bit est_1d, bit taps);
    real first_period;
    real final_period;
    super.new(env);
    use_search_board();
    this.test_name = test_name;
    this.kind = kind;
    this.est_1d = est_1d;
    tap_cap = taps ? TAP_CAP_ON : 0;
    salt = 151 + 3 * int'(mode) + 5 * int'(est_1d) + 7 * int'(taps) + kind.len();
    paths = 2;
    echo_fixed = 1'b1;
    echo_db = -3.0;
    first_symbol = 48;
    lock_symbols = 4;
    loss_symbols = 4;
    drops_allowed = 1'b1;
    check_restarts = 1'b1;
    restarts_min = (kind == "branch_fade") ? 0 : 1;
    mode_final = mode;
    guard_final = GUARD_1_8;
    this.mode = mode;
    guard = GUARD_1_8;
    signal_symbols = BEFORE;

    case (kind)
      "mode_change": begin
        // 2K 1/32 to 2K 1/4 in CI, 2K 1/32 to 8K 1/8 in make long
        this.mode = MODE_2K;
        guard = GUARD_1_32;
        guard_final = (mode == MODE_8K) ? GUARD_1_8 : GUARD_1_4;
      end
      "false_acq": begin
        // A short run of the other mode ahead of the signal. In 2K the wrong
        // 8K acquisition lasts about ten 8K windows, some 40 2K symbols.
        this.mode = (mode == MODE_8K) ? MODE_2K : MODE_8K;
        guard = GUARD_1_32;
        signal_symbols = PREAMBLE;
        if (mode == MODE_2K) after_symbols = 80;
      end
      "no_lock": begin
        // The first acquisition tracks with THRESH above any pilot quality,
        // so it restarts without lock after LOSS_SYMBOLS symbols. Eight of
        // them let the first outputs leave before the restart.
        signal_symbols = BEFORE + AFTER;
        loss_symbols = 8;
      end
      "branch_fade": begin
        fade_end = FADE_FROM + 2 * FADE_STEPS + FADE_OUT;
        signal_symbols = fade_end + FADE_TAIL;
        after_symbols = 0;
      end
      default: ;
    endcase

    // The echo stays within half of the smallest guard of the run. In
    // one-dimensional mode the own pilots 12 carriers apart reach N/24 each
    // side of the centre, which sits at BACKOFF without a list, so the echo
    // stays within N/64.
    echo_delay_max = 2048 / 32 / 2;
    if (kind == "cut" || kind == "branch_fade")
      echo_delay_max = ((mode == MODE_8K) ? 8192 : 2048) / 8 / 2;
    if (est_1d) echo_delay_max = ((mode == MODE_8K) ? 8192 : 2048) / 64;

    // The tap jobs need a sample every 20 cycles in 2K. A run that ends in 8K
    // goes at 10 Msps, and the 8K preamble of a 2K run may drop windows.
    if (taps) rate_den = 20;
    if (mode == MODE_8K) begin
      rate_num = 10;
      rate_den = 533;
      poll_cycles = 20_000;
    end
    first_period = real'(this.mode == MODE_8K ? 8192 : 2048) * (1.0 + 1.0 / real'(32 >> guard));
    final_period = real'(mode == MODE_8K ? 8192 : 2048) * (1.0 + 1.0 / real'(32 >> guard_final));
    cycle_limit = longint'((real'(signal_symbols + GAP_PERIODS) * first_period +
                            real'(after_symbols + 8) * final_period) * real'(rate_den) /
                           real'(rate_num));
  endfunction

  virtual function string name();
    string text = {test_name, ": ", kind, (mode_final == MODE_8K) ? " 8K" : " 2K"};
    if (est_1d) text = {text, " one-dimensional"};
    text = {text, (tap_cap > 0) ? " tap search on" : " tap search off"};
    if (env.branches > 1) text = {text, $sformatf(", %0d branches", env.branches)};
    return text;
  endfunction

  function vb_tx new_transmitter(fft_mode_e tx_mode, guard_e tx_guard, int first);
    vb_tx made = new();
    made.mode = tx_mode;
    made.guard = tx_guard;
    made.constellation = CONST_64QAM;
    made.first_symbol = first;
    made.pattern_data = 1'b0;
    made.pattern_seed = 1;
    made.configure();
    return made;
  endfunction

  // The ADC gain of a mode keeps the same input level in both modes
  function void set_adc_gain(fft_mode_e gain_mode);
    foreach (source.channels[b]) source.channels[b].adc_gain = (gain_mode == MODE_8K) ? 32768.0 :
        16384.0;
  endfunction

  // Branch fade, constant within each symbol
  function real fade_db(int record);
    if (record < FADE_FROM || record >= fade_end) return 0.0;
    if (record < FADE_FROM + FADE_STEPS) return -FADE_STEP_DB * real'(record - FADE_FROM + 1);
    if (record < FADE_FROM + FADE_STEPS + FADE_OUT) return -1000.0;
    return -FADE_STEP_DB * real'(fade_end - record);
  endfunction

  virtual function void shape_signal();
    vb_channel faded;
    if (kind != "branch_fade") return;
    faded = source.channels[faded_branch];
    faded.symbol_period = period_samples;
    faded.symbol_gain = new[signal_symbols];
    foreach (faded.symbol_gain[s])
      faded.symbol_gain[s] = (fade_db(s) < -100.0) ? 0.0 : 10.0 ** (fade_db(s) / 20.0);
    $display("signal: branch %0d fades by %.0f dB per symbol from sent symbol %0d, is out for %0d symbols and is back at symbol %0d",
             faded_branch, FADE_STEP_DB, FADE_FROM, FADE_OUT, fade_end);
  endfunction

  // Second part of the signal behind the first run
  function void build_change();
    int cfo_micro;
    int ppm_milli;
    int start_micro;
    note_records();
    case (kind)
      "cut": begin
        append_gap(GAP_PERIODS, 1'b0);
        change_sample = cut_sample;
        cfo_micro = int'($urandom_range(0, 16_000_000)) - 8_000_000;
        ppm_milli = int'($urandom_range(0, 200_000)) - 100_000;
        start_micro = $urandom_range(0, 999_999);
        source.channels[0].retune(cfo_micro, ppm_milli, start_micro);
        $display("signal: back after the cut at %.3f carriers, %.1f ppm, resampler start %.3f",
                 source.channels[0].cfo, source.channels[0].ppm, source.channels[0].start_time);
        // The transmitter went on during the cut
        tx.next_symbol += GAP_PERIODS;
        change_record = append_run(tx, after_symbols);
      end
      "no_lock": begin
        change_sample = 0;
        change_record = 0;
      end
      "mode_change", "false_acq": begin
        change_sample = env.ddc.queued[0].size();
        tx_after = new_transmitter(mode_final, guard_final, 0);
        set_adc_gain(mode_final);
        change_record = append_run(tx_after, after_symbols);
        // Firmware programs REF_SCALE for the mode it expects
        if (kind == "false_acq") ref_scale = source.channels[0].ref_scale();
      end
      default: ;
    endcase
  endfunction

  // Acquisition state, lock and the branches, at every poll
  task watch_state();
    logic [31:0] status;
    int state;
    env.read(REG_STATUS, status);
    state = int'(status[11:9]);
    if (states.size() == 0 || states[$] != state) states.push_back(state);
    if (change_sample >= 0 && env.ddc.accepted >= change_sample) change_seen = 1'b1;
    if (status[5] && status[2] != mode_final) other_mode_seen = 1'b1;
    if (change_seen && state >= STATE_DETECT && state < STATE_TRACK)
      after_item = board.items.size() + ((open_carriers != 0) ? 1 : 0);
    if (kind == "no_lock" && !thresh_restored && states.size() > 1 && states[$-1] == STATE_TRACK &&
        state < STATE_TRACK) begin
      env.write(REG_LOCK_CTRL, {8'(loss_symbols), 8'(lock_symbols), 16'(LOCK_THRESH_RESET)});
      thresh_restored = 1'b1;
      $display("%s: restart without lock at cycle %0d, THRESH back to %0d", test_name,
               env.vif.cycle, LOCK_THRESH_RESET);
    end
    if (kind == "branch_fade" && lock_cycle >= 0) begin
      int record = input_record();
      if (fade_db(record) < -100.0 && status[13:12] == 2'(1 << (1 - faded_branch)))
        branch_out_seen = 1'b1;
      if (record >= fade_end + 1 && status[13:12] == 2'b11) branch_back_seen = 1'b1;
    end
  endtask

  // Record of the newest symbol whose measurement the status can show
  function int input_record();
    int record = 0;
    foreach (record_sample[s])
    if (record_sample[s] + longint'(period_samples) <= env.ddc.accepted) record = s;
    return record;
  endfunction

  task start_lock_watch();
    fork
      begin
        bit lock_seen = 1'b0;
        forever begin
          @(posedge env.vif.clk);
          if (env.vif.rst_n && env.vif.lock && !lock_seen) lock_rise_last = longint'(env.vif.cycle);
          lock_seen = env.vif.rst_n && env.vif.lock;
        end
      end
    join_none
  endtask

  function int outputs_after();
    return (after_item < 0) ? 0 : board.items.size() - after_item;
  endfunction

  virtual function bit enough();
    if (kind == "branch_fade") begin
      foreach (out_record[i]) if (out_record[i] >= fade_end + 3) return 1'b1;
      return 1'b0;
    end
    return change_seen && after_item >= 0 && outputs_after() >= OUTPUTS_AFTER && env.vif.lock &&
        lock_rise_last >= 0;
  endfunction

  // Outputs before the change, up to three records before it
  function void check_before(string what, output int last_tag);
    int offset = 0;
    bit have = 1'b0;
    int expected;
    int limit = (after_item < 0) ? board.items.size() : after_item;
    last_tag = -1;
    if (kind == "false_acq" || kind == "branch_fade" || kind == "no_lock") return;
    for (int i = 0; i < limit; i++) begin
      if (!have) begin
        if (out_record[i] < 0 || out_mer[i] < mer_min_db || out_record[i] >= change_record - 3)
          $fatal(1, "%s: first output tag %0d matches sent symbol %0d at %.2f dB, bound %.1f dB",
                 what, tag_of(i), out_record[i], out_mer[i], mer_min_db);
        offset = tag_of(i) - out_record[i];
        have = 1'b1;
      end
      expected = tag_of(i) - offset;
      last_tag = tag_of(i);
      if (expected >= change_record - 3) begin
        $display("%s: tag %0d before the restart, best match sent symbol %0d at %.2f dB, not judged",
                 what, tag_of(i), out_record[i], out_mer[i]);
        continue;
      end
      if (out_record[i] != expected || out_mer[i] < mer_min_db)
        $fatal(1, "%s: tag %0d matches sent symbol %0d at %.2f dB, symbol %0d at %.1f dB expected",
               what, tag_of(i), out_record[i], out_mer[i], expected, mer_min_db);
      check_frame_fields(i, what);
    end
  endfunction

  // Outputs of the last acquisition
  function void check_after(string what, int last_tag);
    int lowest_record = (kind == "branch_fade") ? 0 : change_record;
    int first = (kind == "branch_fade") ? 0 : after_item;
    real low = 1000.0;
    real sum = 0.0;
    int step;
    for (int i = first; i < board.items.size(); i++) begin
      if (out_record[i] < lowest_record || out_mer[i] < mer_min_db)
        $fatal(1, "%s: tag %0d after the restart matches sent symbol %0d at %.2f dB, a symbol from %0d at %.1f dB expected (%0d outputs after the restart, lock %0d)",
               what, tag_of(i), out_record[i], out_mer[i], lowest_record, mer_min_db,
               board.items.size() - first, env.vif.lock);
      if (i == first) begin
        step = int'(16'(tag_of(i) - last_tag));
        if (last_tag >= 0 && step <= 0)
          $fatal(1, "%s: tag %0d after the restart does not follow tag %0d", what, tag_of(i),
                 last_tag);
      end else if (out_record[i] != out_record[i-1] + 1 || tag_of(i) != tag_of(i - 1) + 1) begin
        $fatal(1, "%s: tag %0d holds sent symbol %0d after tag %0d with symbol %0d", what,
               tag_of(i), out_record[i], tag_of(i - 1), out_record[i-1]);
      end
      check_frame_fields(i, what);
      if (out_mer[i] < low) low = out_mer[i];
      sum += out_mer[i];
    end
    $display("%s: %0d outputs judged after the restart, MER %.2f dB lowest, %.2f dB mean, bound %.1f dB",
             what, board.items.size() - first, low, sum / real'(board.items.size() - first),
             mer_min_db);
  endfunction

  virtual task body();
    logic [31:0] status;
    logic [31:0] value;
    int last_tag;
    string what = name();
    if (kind == "branch_fade" && env.branches != 2) $fatal(1, "%s needs two branches", what);

    build_signal();
    build_change();
    check_comparison();
    env.reset($urandom_range(1, 12));
    @(posedge env.vif.clk);
    env.expect_reg(REG_ID, ID_VALUE, "ID after reset");
    load_tables();
    if (tap_cap > 0) load_estimator_tables(8192, ITER_CAP, tap_cap, THRESH_START, THRESH_FALL);
    env.write(REG_LOCK_CTRL, {8'(loss_symbols), 8'(lock_symbols),
                              16'((kind == "no_lock") ? 16'hFFFF : LOCK_THRESH_RESET)});
    env.write(REG_IRQ_ENABLE, 32'(1 << IRQ_LOCK_LOSS));
    start_watch();
    start_events();
    start_lock_watch();
    enable(ctrl_value());
    start_signal();

    while (!enough()) begin
      if (!signal_left()) begin
        report_state(what);
        analyse();
        $fatal(1, "%s: the signal ran out, acquisition states %p, lock %0d, %0d lock falls, %0d outputs, %0d after the restart",
               what, states, env.vif.lock, lock_falls, board.items.size(), outputs_after());
      end
      env.cycles(poll_cycles);
      poll();
      watch_state();
    end
    settle();
    $display("%s: acquisition states %p, %0d lock falls, last lock rise at cycle %0d, last acquisition from output %0d",
             what, states, lock_falls, lock_rise_last, after_item);

    env.read(REG_STATUS, status);
    if (!status[1] || !status[5] || status[2] != mode_final || status[4:3] != guard_final)
      $fatal(1, "%s: STATUS 0x%08h at the end, lock with mode %0d guard %0d expected", what,
             status, mode_final, guard_final);
    env.read(REG_CNT_LOSS, value);
    $display("%s: CNT_LOSS %0d", what, value);
    case (kind)
      "cut", "mode_change":
      if (value != 1 || lock_falls != 1)
        $fatal(1, "%s: CNT_LOSS %0d and %0d lock falls, one loss expected", what, value, lock_falls);
      "no_lock":
      if (value != 0 || !thresh_restored)
        $fatal(1, "%s: CNT_LOSS %0d, restart without lock seen %0d", what, value, thresh_restored);
      "false_acq":
      if (!other_mode_seen)
        $fatal(1, "%s: the receiver never reported the other mode, no false acquisition", what);
      "branch_fade": begin
        if (value != 0 || lock_falls != 0)
          $fatal(1, "%s: CNT_LOSS %0d and %0d lock falls while branch %0d held", what, value,
                 lock_falls, 1 - faded_branch);
        if (!branch_out_seen)
          $fatal(1, "%s: BRANCH_OK never left branch %0d out while it was silent", what,
                 faded_branch);
        if (!branch_back_seen)
          $fatal(1, "%s: BRANCH_OK did not take branch %0d back", what, faded_branch);
      end
      default: ;
    endcase

    check_model(what);
    check_before(what, last_tag);
    check_after(what, last_tag);
    env.finish(1'b1);
  endtask
endclass

// restart_KIND[_1d][_taps]_2k or _8k, KIND one of cut, mode_change,
// false_acq and branch_fade
function automatic vb_test create_restart_test(string name, vb_env env);
  restart_test restart;
  string rest;
  string kinds[5] = '{"cut", "mode_change", "false_acq", "no_lock", "branch_fade"};
  fft_mode_e mode;
  bit est_1d = 1'b0;
  bit taps = 1'b0;
  if (name.len() < 12 || name.substr(0, 7) != "restart_") return null;
  rest = name.substr(8, name.len() - 1);
  if (rest.substr(rest.len() - 3, rest.len() - 1) == "_2k") mode = MODE_2K;
  else if (rest.substr(rest.len() - 3, rest.len() - 1) == "_8k") mode = MODE_8K;
  else return null;
  rest = rest.substr(0, rest.len() - 4);
  if (rest.len() > 5 && rest.substr(rest.len() - 5, rest.len() - 1) == "_taps") begin
    taps = 1'b1;
    rest = rest.substr(0, rest.len() - 6);
  end
  if (rest.len() > 3 && rest.substr(rest.len() - 3, rest.len() - 1) == "_1d") begin
    est_1d = 1'b1;
    rest = rest.substr(0, rest.len() - 4);
  end
  foreach (kinds[k]) begin
    if (rest == kinds[k]) begin
      restart = new(env, name, rest, mode, est_1d, taps);
      return restart;
    end
  end
  return null;
endfunction
