// Forced-mode lock, the stop rules of the grid search and whole TPS frames

// Acquisition from cold with CTRL.FORCE_MODE and FORCE_GUARD set to the sent
// mode and guard. A forced selection only narrows the guard search, so the
// receiver must lock and deliver the same symbols as in detection. With
// wrong_guard set, the run then stops, re-enables forced to a guard the
// signal does not have, and nothing may be detected or leave.
class lock_forced_test extends path_test;
  localparam int WRONG_GUARD_PERIODS = 10;
  localparam int OUTPUTS_8K = 3;
  bit wrong_guard;

  function new(vb_env env, bit wrong_guard, fft_mode_e mode = MODE_2K);
    super.new(env, mode, (mode == MODE_8K) ? GUARD_1_32 : GUARD_1_8, 2);
    this.wrong_guard = wrong_guard;
    salt = 131;
    signal_symbols = wrong_guard ? 30 + WRONG_GUARD_PERIODS + 4 : 30;

    // 8K keeps to a few output symbols, and its input runs at one sample in 10
    // cycles, above 10 Msps, to keep the run short. The interpolation path's
    // job list (60,496 cycles at seed 1) still fits a symbol at that rate.
    if (mode == MODE_8K) begin
      outputs_wanted = OUTPUTS_8K;
      signal_symbols = 24;
      rate_num = 1;
      rate_den = 10;
    end
    cycle_limit = longint'(real'(signal_symbols + 8) * real'(period_length()) * real'(rate_den) /
                           real'(rate_num));
  endfunction

  function int period_length();
    int fft_size = (mode == MODE_8K) ? 8192 : 2048;
    return fft_size + fft_size / (32 >> guard);
  endfunction

  virtual function string name();
    return {super.name(), " forced"};
  endfunction

  task check_wrong_guard(string what);
    logic [31:0] status;
    longint took;
    int at_stop;
    guard_e other = (guard == GUARD_1_4) ? GUARD_1_8 : GUARD_1_4;

    disable_and_wait(int'(2.0 * period_cycles()), took);
    at_stop = board.items.size();
    board.segment++;
    env.ddc.on = 1'b1;
    enable(ctrl_value() | forced(mode, other));
    $display("%s: re-enabled forced to guard 1/%0d on the 1/%0d signal", what, 32 >> other,
             32 >> guard);

    repeat (WRONG_GUARD_PERIODS) begin
      if (!signal_left()) $fatal(1, "%s: the signal ran out in the wrong-guard run", what);
      env.cycles(int'(period_cycles()));
      env.read(REG_STATUS, status);
      if (status[1] || status[11:9] != 3'd1 || env.vif.lock)
        $fatal(1, "%s: STATUS 0x%08h under the wrong forced guard, DETECT without lock expected",
               what, status);
    end
    if (board.items.size() != at_stop || open_carriers != 0)
      $fatal(1, "%s: %0d symbols left under the wrong forced guard", what,
             board.items.size() - at_stop);
    $display("%s: no detection in %0d symbol periods under the wrong forced guard", what,
             WRONG_GUARD_PERIODS);
  endtask

  virtual task body();
    int drops;
    string what = name();
    logic [31:0] ctrl = ctrl_value() | forced(mode, guard);

    build_signal();
    check_comparison();
    env.reset($urandom_range(1, 12));
    @(posedge env.vif.clk);
    env.expect_reg(REG_ID, ID_VALUE, "ID after reset");
    load_tables();
    start_watch();
    enable(ctrl);
    env.expect_reg(REG_CTRL, ctrl | 32'h1, {what, " CTRL"});
    start_signal();

    run_until_enough(what);
    settle();
    if (lock_cycle < 0) $fatal(1, "%s: o_lock never rose", what);
    check_counters(0, what, drops);
    if (drops != 0) $fatal(1, "%s: %0d windows dropped", what, drops);
    check_outputs(0, what);
    if (wrong_guard) check_wrong_guard(what);
    env.finish();
  endtask
endclass

// Grid searches that end on one stop rule. The model is stepped one job at a
// time, so each search's iterations, stop code and rejected picks are taken
// as the model ran it, and TAP_STAT0 is sampled between output symbols and
// compared with the search of the symbol that just left.
class tap_stop_test extends tap_echo_test;
  localparam int STOP_TAP_CAP = 1;
  localparam int STOP_LSE = 2;
  localparam int STOP_ITER_CAP = 3;
  localparam int OUTPUTS = 10;

  int stop_wanted = STOP_ITER_CAP;
  logic [31:0] lse_thresh = 32'h0;
  bit weak_kernel = 1'b0;
  string test_name;

  // Model figures of the grid searches of branch 0, by symbol tag
  int search_iterations[int];
  int search_stop[int];
  int search_taps[int];
  int search_rejects[int];
  int searches_recorded = 0;
  int rejects_recorded = 0;
  int written_delay[int][$];
  cplx18_t written_value[int][$];

  // TAP_STAT0 after each output symbol
  int stat_tag[$];
  logic [31:0] stat_value[$];
  int sampled_outputs = 0;

  function new(vb_env env, string test_name);
    super.new(env);
    this.test_name = test_name;
    salt = 137;
  endfunction

  virtual function string name();
    return {test_name, ": ", super.name()};
  endfunction

  // Halving the kernel puts its centre under 2^15, where the reciprocal and
  // every LS value are 0, so each pick leaves the energy unchanged.
  virtual task load_estimator();
    super.load_estimator();
    env.write(REG_LSE_THRESH, lse_thresh);
    if (weak_kernel)
      for (int j = -KERNEL_HALF; j <= KERNEL_HALF; j++)
        env.write(TBL_KERNEL_BASE + 16'(4 * (j + KERNEL_HALF)),
                  32'(kernel_word(j) / 2) & 32'h3_FFFF);
  endtask

  // Same order as the model's own process(), with the search results kept
  function void step_model();
    vb_model_pkg::vb_unit_job job;
    int unknown;
    int tag;
    while (model.next_job < vb_model_pkg::vb_probes::jobs.size() &&
           vb_model_pkg::vb_probes::jobs[model.next_job].closed) begin
      job = vb_model_pkg::vb_probes::jobs[model.next_job];
      unknown = model.unknown_jobs;
      model.run_job(job);
      model.next_job++;
      if (job.kind != vb_model_pkg::JOB_TAPEST || job.aborted || model.branch(job.path) != 0 ||
          model.unknown_jobs != unknown)
        continue;
      tag = int'(job.desc.tag);

      // List of every ordinary tap-vector write, for the snapshot
      if (job.tap_op == int'(vb_seq_pkg::TAP_OP_WRITE)) begin
        written_delay[tag] = model.tapest[0].tap_delay;
        written_value[tag] = model.tapest[0].tap_value;
        continue;
      end
      if (job.tap_op != int'(vb_seq_pkg::TAP_OP_SEARCH_GRID)) continue;
      search_iterations[tag] = model.tapest[0].iterations;
      search_stop[tag] = model.tapest[0].stop;
      search_taps[tag] = model.tapest[0].search_taps;
      search_rejects[tag] = 0;
      foreach (model.tapest[0].iter_commit[i])
      if (!model.tapest[0].iter_commit[i]) search_rejects[tag]++;
      searches_recorded++;
      rejects_recorded += search_rejects[tag];
    end
  endfunction

  // TAP_STAT0 while no symbol is on the output, kept only if none started during the read
  task sample_stat();
    logic [31:0] value;
    int count = board.items.size();
    if (count == 0 || count == sampled_outputs || open_carriers != 0 || env.vif.m_tvalid) return;
    env.read(REG_TAP_STAT0, value);
    if (board.items.size() != count || open_carriers != 0 || env.vif.m_tvalid) return;
    stat_tag.push_back(tag_of(count - 1));
    stat_value.push_back(value);
    sampled_outputs = count;
  endtask

  function void check_searches(string what);
    int iterations;
    int taps;
    int stops[4] = '{0, 0, 0, 0};
    foreach (search_stop[tag]) stops[search_stop[tag]]++;
    $display(
        "%s: %0d grid searches in the model, stop codes 0/1/2/3 seen %0d/%0d/%0d/%0d, %0d picks rejected",
        what, searches_recorded, stops[0], stops[1], stops[2], stops[3], rejects_recorded);
    if (searches_recorded < OUTPUTS / 2)
      $fatal(1, "%s: the model ran %0d grid searches, at least %0d expected", what,
             searches_recorded, OUTPUTS / 2);
    foreach (search_stop[tag])
    if (search_stop[tag] != stop_wanted)
      $fatal(1, "%s: grid search of tag %0d stopped with code %0d, %0d expected", what, tag,
             search_stop[tag], stop_wanted);

    if (stat_tag.size() < OUTPUTS / 2)
      $fatal(1, "%s: TAP_STAT0 sampled after only %0d of %0d symbols", what, stat_tag.size(),
             board.items.size());
    foreach (stat_tag[n]) begin
      taps = int'(stat_value[n][6:0]);
      iterations = int'(stat_value[n][14:8]);
      if (!search_stop.exists(stat_tag[n]))
        $fatal(1, "%s: tag %0d left without a grid search the model ran", what, stat_tag[n]);
      if (taps != search_taps[stat_tag[n]] || iterations != search_iterations[stat_tag[n]])
        $fatal(
            1,
            "%s: TAP_STAT0 0x%08h after tag %0d, the model's search committed %0d taps in %0d iterations",
            what,
            stat_value[n],
            stat_tag[n],
            search_taps[stat_tag[n]],
            search_iterations[stat_tag[n]]
        );
    end
    $display("%s: TAP_STAT0 after %0d output symbols matches the model's searches", what,
             stat_tag.size());
  endfunction

  // Snapshot taken after the request against the list the model wrote for
  // the same tag, values rounded to 16 bits as the snapshot holds them
  task check_snapshot(string what);
    logic [31:0] value;
    logic [31:0] info;
    longint waited = 0;
    int tag;
    int count;
    int want_re;
    int want_im;
    wait_snapshot(what, longint'(4.0 * period_cycles()), 1'b0, value, waited);
    env.read(REG_SNAP_INFO0, info);
    tag = int'(info[31:16]);
    count = int'(info[5:0]);
    if (!written_delay.exists(tag)) begin
      if (count != 0 || !search_taps.exists(tag) || search_taps[tag] != 0)
        $fatal(1, "%s: snapshot of tag %0d holds %0d taps, the model wrote no list for it", what,
               tag, count);
      $display("%s: snapshot of tag %0d is empty, as the model's search", what, tag);
      return;
    end
    if (count != written_delay[tag].size())
      $fatal(1, "%s: snapshot of tag %0d holds %0d taps, the model's list %0d", what, tag, count,
             written_delay[tag].size());
    for (int i = 0; i < count; i++) begin
      want_re = sat16_round(written_value[tag][i].re);
      want_im = sat16_round(written_value[tag][i].im);
      env.read(TBL_SNAP_BASE + 16'(8 * i), value);
      if (int'(value[12:0]) != written_delay[tag][i])
        $fatal(1, "%s: snapshot tap %0d at delay %0d, the model's at %0d", what, i,
               value[12:0], written_delay[tag][i]);
      env.read(TBL_SNAP_BASE + 16'(8 * i + 4), value);
      $display("%s: snapshot tap %0d at delay %0d, value %0d %0d", what, i, written_delay[tag][i],
               int'($signed(value[15:0])), int'($signed(value[31:16])));
      if (int'($signed(value[15:0])) != want_re || int'($signed(value[31:16])) != want_im)
        $fatal(1, "%s: snapshot tap %0d value %0d %0d, the model's %0d %0d", what, i,
               $signed(value[15:0]), $signed(value[31:16]), want_re, want_im);
    end
    $display("%s: snapshot of tag %0d holds the model's %0d taps", what, tag, count);
  endtask

  static function int sat16_round(int value);
    int rounded = (value + 2) >>> 2;
    return (rounded > 32767) ? 32767 : (rounded < -32768) ? -32768 : rounded;
  endfunction

  // Checks of the stop rule on the register figures alone
  virtual function void check_stats(string what);
  endfunction

  virtual task body();
    string what = name();
    int drops;
    bit snapshot_requested = 1'b0;
    logic [31:0] value;

    acquire_with_estimator();
    fork
      forever begin
        @(negedge env.vif.clk);
        step_model();
      end
    join_none

    // No poll() while running, because its model.process() would take jobs
    // out from under the stepping above
    while (board.items.size() < OUTPUTS) begin
      if (board.items.size() == OUTPUTS / 2 && !snapshot_requested) begin
        env.write(REG_SNAP_CTRL, 32'h1);
        snapshot_requested = 1'b1;
      end
      if (!signal_left()) begin
        report_state(what);
        $fatal(1, "%s: the signal ran out with %0d symbols out", what, board.items.size());
      end
      env.cycles(poll_cycles);
      sample_stat();
    end
    check_snapshot(what);
    settle();
    check_counters(0, what, drops);
    if (drops != 0) $fatal(1, "%s: %0d windows dropped", what, drops);

    // Jobs still open now never finish, as in the model's own finish()
    for (int n = model.next_job; n < vb_model_pkg::vb_probes::jobs.size(); n++)
    vb_model_pkg::vb_probes::abandon(vb_model_pkg::vb_probes::jobs[n],
                                     vb_model_pkg::vb_probes::jobs[n].start_cycle);
    step_model();

    env.read(REG_TAP_STAT0, value);
    $display("%s: TAP_STAT0 0x%08h at the end", what, value);
    check_searches(what);
    check_stats(what);

    check_model_taps(what);
    if (mer_bound) check_outputs(0, what);
    env.finish();
  endtask
endclass

// ITER_CAP 3 under TAP_CAP 8 with LSE_THRESH 0. The first two picks are the
// two paths, so the estimate must still meet the datapath MER bound.
class tap_iter_cap_test extends tap_stop_test;
  function new(vb_env env);
    super.new(env, "tap_iter_cap_2k");
    iter_cap = 3;
    tap_cap = 8;
  endfunction

  virtual function void check_stats(string what);
    foreach (stat_value[n])
    if (int'(stat_value[n][14:8]) != iter_cap || int'(stat_value[n][6:0]) > iter_cap ||
        int'(stat_value[n][30:24]) != iter_cap)
      $fatal(1, "%s: TAP_STAT0 0x%08h after tag %0d, every search should run %0d iterations",
             what, stat_value[n], stat_tag[n], iter_cap);
  endfunction
endclass

// Kernel centre under 2^15: every pick is rejected, nothing is committed and
// the search runs to ITER_CAP. The receiver then keeps the interpolated
// estimate, which must meet the MER bound. The near form fixes the echo 24
// samples after the main path, the drawn one lies 196 samples after it.
// Without a list the grid centre in 1/4 guard sits 172 samples past BACKOFF,
// but the kept estimate is interpolated around BACKOFF, as in the 1/32 form.
class tap_reject_test extends tap_stop_test;
  function new(vb_env env, string test_name, int echo_delay, guard_e guard);
    super.new(env, test_name);
    weak_kernel = 1'b1;
    iter_cap = 4;
    this.echo_delay = echo_delay;
    this.guard = guard;
    echo_delay_max = 2048 / (32 >> guard) / 2;
  endfunction

  virtual function void check_stats(string what);
    if (rejects_recorded != searches_recorded * iter_cap)
      $fatal(1, "%s: %0d picks rejected in %0d searches", what, rejects_recorded,
             searches_recorded);
    foreach (stat_value[n])
    if (stat_value[n][6:0] != 0 || int'(stat_value[n][14:8]) != iter_cap)
      $fatal(1, "%s: TAP_STAT0 0x%08h after tag %0d, 0 taps in %0d iterations expected", what,
             stat_value[n], stat_tag[n], iter_cap);
  endfunction
endclass

// LSE_THRESH at its largest, so the limit exceeds any energy the span can
// hold. The rules are first checked after iteration 1, so every search
// commits the strongest path and stops there. One tap cannot describe the
// two-path channel, so the outputs are held to the model only.
class tap_lse_stop_test extends tap_stop_test;
  function new(vb_env env);
    super.new(env, "tap_lse_stop_2k");
    lse_thresh = 32'hFFFF_FFFF;
    stop_wanted = STOP_LSE;
    mer_bound = 1'b0;
  endfunction

  virtual function void check_stats(string what);
    foreach (stat_value[n])
    if (stat_value[n][14:0] != 15'h0101)
      $fatal(1, "%s: TAP_STAT0 0x%08h after tag %0d, 1 tap in 1 iteration expected", what,
             stat_value[n], stat_tag[n]);
  endfunction
endclass

// A whole TPS frame with only TPS_READY enabled, on a signal whose
// constellation and high-priority rate the test names. Frame 1 starts 20
// symbols in, so its sync word is found and the frame is latched with bits 1
// to 67 valid.
class tps_frame_test extends vb_datapath_test;
  localparam int TPS_CONSTELLATION = 25;
  localparam int TPS_RATE_HP = 30;

  constellation_e sent_constellation;
  int sent_rate;
  string test_name;
  bit irq_raised = 1'b0;

  function new(vb_env env, string test_name, constellation_e constellation, int rate);
    super.new(env);
    this.test_name = test_name;
    sent_constellation = constellation;
    sent_rate = rate;
    salt = 139 + rate;
    guard = GUARD_1_32;
    echo_fixed = 1'b1;
    echo_db = -3.0;
    first_symbol = 48;
    signal_symbols = 104;
    cycle_limit = longint'(real'(signal_symbols + 8) * 2112.0 * real'(rate_den) / real'(rate_num));
  endfunction

  virtual function void shape_signal();
    tx.constellation = sent_constellation;
    tx.code_rate_hp = sent_rate;
    tx.configure();
  endfunction

  virtual function bit enough();
    return tps_bits.size() > 0;
  endfunction

  // Rate sent in the frame of the n-th latch
  virtual function int rate_of_latch(int n);
    return sent_rate;
  endfunction

  // Constellation and high-priority rate of every latched frame, as sent
  function void check_fields(string what);
    logic [1:0] constellation;
    logic [2:0] rate;
    foreach (tps_bits[n]) begin
      if (!(&tps_mask[n][TPS_CONSTELLATION+:2]) || !(&tps_mask[n][TPS_RATE_HP+:3]))
        $fatal(1, "%s: TPS frame %0d has the constellation or rate bits masked (mask %h)", what,
               n, tps_mask[n]);
      constellation = {tps_bits[n][TPS_CONSTELLATION], tps_bits[n][TPS_CONSTELLATION+1]};
      rate = {tps_bits[n][TPS_RATE_HP], tps_bits[n][TPS_RATE_HP+1], tps_bits[n][TPS_RATE_HP+2]};
      if (constellation != 2'(sent_constellation) || rate != 3'(rate_of_latch(n)))
        $fatal(1, "%s: TPS frame %0d gives constellation %0d and rate %0d, sent %0d and %0d", what,
               n, constellation, rate, sent_constellation, rate_of_latch(n));
    end
  endfunction

  virtual task body();
    int drops;
    logic [31:0] ctrl;
    string what = test_name;

    build_signal();
    check_comparison();
    env.reset($urandom_range(1, 12));
    @(posedge env.vif.clk);
    env.expect_reg(REG_ID, ID_VALUE, "ID after reset");
    load_tables();
    env.write(REG_IRQ_ENABLE, 32'(1 << IRQ_TPS_READY));
    start_watch();
    fork
      forever begin
        @(posedge env.vif.clk);
        if (env.vif.irq) irq_raised = 1'b1;
      end
    join_none
    ctrl = ctrl_value();
    ctrl[11:10] = sent_constellation;
    enable(ctrl);
    start_signal();

    // The frame latches before its last symbols leave, and the mask check
    // counts a symbol as received only once it has left
    run_until_enough(what);
    run_until_outputs(board.items.size() + 4, what);
    settle();
    check_counters(0, what, drops);
    if (drops != 0) $fatal(1, "%s: %0d windows dropped", what, drops);
    check_outputs(0, what);
    if (!sync_seen) $fatal(1, "%s: no output symbol crossed the start of frame sync", what);
    if (!irq_raised) $fatal(1, "%s: o_irq never rose with TPS_READY enabled", what);
    if (env.vif.irq) $fatal(1, "%s: o_irq still high after TPS_READY was cleared", what);
    check_tps(what);
    check_fields(what);
    env.finish();
  endtask
endclass

// Two whole frames in one run, the first at one high-priority rate and the
// second at another. Every frame is latched on its own, so the second latch
// must follow the rate change at the frame boundary.
class tps_rate_change_test extends tps_frame_test;
  int later_rate;

  function new(vb_env env, string test_name, int rate, int later_rate);
    super.new(env, test_name, CONST_64QAM, rate);
    this.later_rate = later_rate;
    signal_symbols = 104 + SYMBOLS_PER_FRAME;
    cycle_limit = longint'(real'(signal_symbols + 8) * 2112.0 * real'(rate_den) / real'(rate_num));
  endfunction

  // Frame 1 is the first latched one, frame 2 the second
  virtual function void shape_signal();
    super.shape_signal();
    tx.code_rate_hp = later_rate;
    for (int f = 2; f < FRAMES_PER_SUPERFRAME; f++) tx.build_tps_frame(f);
  endfunction

  virtual function bit enough();
    return tps_bits.size() >= 2;
  endfunction

  virtual function int rate_of_latch(int n);
    return (n == 0) ? sent_rate : later_rate;
  endfunction
endclass

function automatic vb_test create_cover_test(string name, vb_env env);
  lock_forced_test lock_forced;
  tps_frame_test tps_frame;
  tps_rate_change_test rate_change;
  tap_iter_cap_test iter_cap;
  tap_reject_test reject;
  tap_lse_stop_test lse_stop;
  case (name)
    "lock_forced_2k": begin
      lock_forced = new(env, 1'b0);
      return lock_forced;
    end
    "lock_forced_wrong_guard_2k": begin
      lock_forced = new(env, 1'b1);
      return lock_forced;
    end
    "lock_forced_8k": begin
      lock_forced = new(env, 1'b0, MODE_8K);
      return lock_forced;
    end
    "tap_iter_cap_2k": begin
      iter_cap = new(env);
      return iter_cap;
    end
    "tap_reject_2k": begin
      reject = new(env, name, 0, GUARD_1_4);
      return reject;
    end
    "tap_reject_near_2k": begin
      reject = new(env, name, 24, GUARD_1_4);
      return reject;
    end
    "tap_reject_g32_2k": begin
      reject = new(env, name, 0, GUARD_1_32);
      return reject;
    end
    "tap_lse_stop_2k": begin
      lse_stop = new(env);
      return lse_stop;
    end
    "tps_frame_2k": begin
      tps_frame = new(env, name, CONST_16QAM, 0);
      return tps_frame;
    end
    "tps_frame_qpsk_2k": begin
      tps_frame = new(env, name, CONST_QPSK, 4);
      return tps_frame;
    end
    "tps_rate_change_2k": begin
      rate_change = new(env, name, 2, 3);
      return rate_change;
    end
    default: return null;
  endcase
endfunction
