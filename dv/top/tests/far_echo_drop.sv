// Dropped windows behind an echo beyond the own-pilot reach, on the tap path and at TAP_CAP 0

// Both paths lie beyond N/24 of any centre, so a kept symbol estimated from
// its own pilots alone sees them at their aliases. EST_CTRL is shadowed, so the
// TAP_CAP 0 outputs are counted from the first output symbol that copies it.
class far_echo_drop_test extends tap_drop_test;
  localparam int SETTLE_OUTPUTS = 3;
  localparam int JUDGED_OUTPUTS = 8;
  localparam int COPY_WAIT_OUTPUTS = 12;

  // Output index of the first judged symbol of each phase, and the cycle of the EST_CTRL write
  int tap_first = -1;
  int cap0_first = -1;
  int copy_index = -1;
  int copy_from = -1;
  longint cap0_write_cycle = -1;

  function new(vb_env env, string test_name, int delay);
    super.new(env, test_name, 1'b1, 1'b0);
    salt = delay;
    guard = GUARD_1_8;
    echo_delay = delay;
    echo_delay_max = delay;
    rate_num = 1;
    rate_den = 12;
    signal_symbols = 84;
    cycle_limit = longint'(real'(signal_symbols + 8) * 2304.0 * 53.3);
  endfunction

  // No carrier or sampling offset, and the resampler starts on a whole sample
  // so that both paths stay on the sample grid. Between samples each path
  // spreads over more taps than TAP_CAP 8 holds.
  virtual function void shape_signal();
    real cross_re;
    real cross_im;
    super.shape_signal();
    channel.retune(0, 0, 0);
    cross_re = channel.gain_re[1] * channel.gain_re[0] + channel.gain_im[1] * channel.gain_im[0];
    cross_im = channel.gain_im[1] * channel.gain_re[0] - channel.gain_re[1] * channel.gain_im[0];
    $display("signal: echo at %.1f degrees to the main path", $atan2(cross_im, cross_re)
             * 180.0 / PI);
  endfunction

  // Cold start at 16-QAM with the estimator loaded and the output always ready
  task start_up();
    logic [31:0] ctrl;
    build_signal();
    check_comparison();
    env.reset($urandom_range(1, 12));
    @(posedge env.vif.clk);
    env.expect_reg(REG_ID, ID_VALUE, "ID after reset");
    load_tables();
    load_estimator();
    start_watch();
    watch_lock();
    env.monitor.ready_percent = 100;
    ctrl = ctrl_value();
    ctrl[11:10] = CONST_16QAM;
    enable(ctrl);
    start_signal();
  endtask

  // Epoch of every stored symbol of branch 0, by tag
  function void stored_epochs(ref int epoch_of[int]);
    foreach (vb_model_pkg::vb_probes::jobs[n]) begin
      vb_model_pkg::vb_unit_job job = vb_model_pkg::vb_probes::jobs[n];
      if (job.kind == vb_model_pkg::JOB_STORE && !job.aborted && model.branch(job.path) == 0)
        epoch_of[int'(job.desc.tag)] = int'(job.desc.epoch);
    end
  endfunction

  function bit alone_in_epoch(int i, ref int epoch_of[int]);
    int tag = tag_of(i);
    if (!epoch_of.exists(tag)) return 1'b0;
    for (int t = tag - 3; t <= tag + 3; t++)
    if (t != tag && epoch_of.exists(t) && epoch_of[t] == epoch_of[tag]) return 1'b0;
    return 1'b1;
  endfunction

  function int tag_step(int i);
    return (i == 0) ? 1 : int'(16'(board.items[i].tag() - board.items[i-1].tag()));
  endfunction

  // First interpolation job of branch 0 for each output tag
  function void interp_starts(ref longint start_of[int]);
    foreach (vb_model_pkg::vb_probes::jobs[n]) begin
      vb_model_pkg::vb_unit_job job = vb_model_pkg::vb_probes::jobs[n];
      int tag = int'(job.desc.tag);
      if (job.kind != vb_model_pkg::JOB_INTERP || job.aborted || model.branch(job.path) != 0)
        continue;
      if (!start_of.exists(tag) || job.start_cycle < start_of[tag]) start_of[tag] = job.start_cycle;
    end
  endfunction

  // The new cap is copied for the first output symbol whose estimate starts
  // after the write and that has no frame sync or is symbol 0 of its frame
  function int find_copy();
    longint start_of[int];
    interp_starts(start_of);
    for (int i = copy_from; i < board.items.size(); i++) begin
      logic [31:0] user = board.items[i].user;
      if (!start_of.exists(tag_of(i)) || start_of[tag_of(i)] <= cap0_write_cycle) continue;
      if (!user[16] || user[23:17] == 0) return i;
    end
    return -1;
  endfunction

  task run_until_copy(string what);
    while (copy_index < 0) begin
      if (board.items.size() > copy_from + COPY_WAIT_OUTPUTS)
        $fatal(
            1,
            "%s: no output symbol copied TAP_CAP 0 within %0d outputs of the write",
            what,
            COPY_WAIT_OUTPUTS
        );
      poll_step(what);
      copy_index = find_copy();
    end
  endtask

  // Slow input and slow output
  function void start_drops();
    drops_allowed = 1'b1;
    rate_num = drop_rate_num;
    rate_den = drop_rate_den;
    env.ddc.set_rate(rate_num, rate_den);
    env.monitor.ready_period = 141;
  endfunction

  // TAP_CAP 0 with the rest of EST_CTRL kept, up to the first output that copies it
  task write_cap0(string what);
    env.write(REG_EST_CTRL, {2'b0, 14'(search_win), 2'b0, 6'(iter_cap), 2'b0, 6'(0)});
    cap0_write_cycle = longint'($time / 2);
    run_until_copy(what);
    $display("%s: tag %0d is the first output at TAP_CAP 0 (frame sync %0d, symbol %0d)", what,
             tag_of(copy_index), board.items[copy_index].user[16],
             board.items[copy_index].user[23:17]);
  endtask

  // Back to the first rate with the output always ready. Symbols kept after
  // the last drop are still in the data delay when two more have left, so we
  // wait for six more to put every drop between two outputs.
  task end_drops(string what);
    rate_num = 1;
    rate_den = 12;
    env.ddc.set_rate(rate_num, rate_den);
    env.monitor.ready_period = 0;
    run_until_outputs(board.items.size() + 2, what);
    drops_allowed = 1'b0;
    run_until_outputs(board.items.size() + 6, what);
    settle();
  endtask

  // Tap jobs run at the cap of the phase: 8 before the write, none from the copy on
  task check_tap_jobs(string what);
    int earlier = 0;
    int copy_tag = tag_of(copy_index);
    foreach (vb_model_pkg::vb_probes::jobs[n]) begin
      vb_model_pkg::vb_unit_job job = vb_model_pkg::vb_probes::jobs[n];
      if (job.kind != vb_model_pkg::JOB_TAPEST || job.aborted) continue;
      if (int'(job.desc.tag) >= copy_tag)
        $fatal(
            1,
            "%s: tap job for tag %0d after tag %0d copied TAP_CAP 0",
            what,
            job.desc.tag,
            copy_tag
        );
      if (job.start_cycle < cap0_write_cycle) begin
        earlier++;
        if (job.tap_cap != tap_cap)
          $fatal(1, "%s: tap job for tag %0d runs with cap %0d", what, job.desc.tag, job.tap_cap);
      end
    end
    if (earlier == 0) $fatal(1, "%s: no tap job ran before TAP_CAP 0 was written", what);
    $display("%s: %0d tap jobs before the write, none from tag %0d on", what, earlier, copy_tag);
  endtask

  // One phase of judged outputs: a line for each, then MER, gaps and epochs
  function void judge_phase(string what, string phase, int first, int count, ref int epoch_of[int],
                            output int under, output int after_drop);
    int  missed = 0;
    int  alone = 0;
    real low = 1000.0;
    real high = -1000.0;
    under = 0;
    after_drop = 0;
    for (int i = first; i < first + count; i++) begin
      int step = tag_step(i);
      bit lone = alone_in_epoch(i, epoch_of);
      if (step > 1) after_drop++;
      missed += step - 1;
      alone += int'(lone);
      if (out_mer[i] < mer_min_db) under++;
      if (out_mer[i] < low) low = out_mer[i];
      if (out_mer[i] > high) high = out_mer[i];
      $display("%s: %s tag %0d, step %0d, %s, sent symbol %0d at %.2f dB", what, phase, tag_of(i),
               step, lone ? "alone in its epoch" : "shares its epoch", out_record[i], out_mer[i]);
    end
    $display(
        "%s: %s, %0d outputs from tag %0d: %.2f to %.2f dB, %0d under %.1f dB, %0d after a dropped window, %0d windows dropped between them, %0d alone in their epoch",
        what, phase, count, tag_of(first), low, high, under, mer_min_db, after_drop, missed, alone);
  endfunction

  virtual task body();
    string what = name();
    logic [31:0] value;
    int epoch_of[int];
    int drops;
    int tap_under;
    int cap0_under;
    int tap_after_drop;
    int cap0_after_drop;

    start_up();
    run_until_outputs(LOCKED_OUTPUTS, what);
    $display("%s: %0d symbols out before the drops", what, board.items.size());

    start_drops();
    tap_first = board.items.size() + SETTLE_OUTPUTS;
    run_until_outputs(tap_first + JUDGED_OUTPUTS, what);
    env.read(REG_CNT_DROP, value);
    $display("%s: CNT_DROP %0d after the tap-path outputs", what, value);

    copy_from = tap_first + JUDGED_OUTPUTS;
    write_cap0(what);
    cap0_first = copy_index + SETTLE_OUTPUTS;
    run_until_outputs(cap0_first + JUDGED_OUTPUTS, what);
    env.read(REG_CNT_DROP, value);
    $display("%s: CNT_DROP %0d after the TAP_CAP 0 outputs", what, value);

    end_drops(what);

    stored_epochs(epoch_of);
    judge_phase(what, "tap path", tap_first, JUDGED_OUTPUTS, epoch_of, tap_under, tap_after_drop);
    judge_phase(what, "TAP_CAP 0", cap0_first, JUDGED_OUTPUTS, epoch_of, cap0_under,
                cap0_after_drop);
    check_model(what);

    // Lock, counters and the cap of the tap jobs
    check_counters(dropped.size(), what, drops);
    if (lock_falls != 0) $fatal(1, "%s: o_lock fell %0d times after lock", what, lock_falls);
    check_tap_jobs(what);

    // Most kept symbols follow a drop when about every other window is dropped
    if (2 * tap_after_drop < JUDGED_OUTPUTS || 2 * cap0_after_drop < JUDGED_OUTPUTS)
      $fatal(
          1,
          "%s: %0d tap-path and %0d TAP_CAP 0 outputs of %0d each follow a dropped window",
          what,
          tap_after_drop,
          cap0_after_drop,
          JUDGED_OUTPUTS
      );

    if (tap_under != 0 || cap0_under != 0)
      $fatal(
          1,
          "%s: %0d tap-path and %0d TAP_CAP 0 outputs of %0d each under %.1f dB",
          what,
          tap_under,
          cap0_under,
          JUDGED_OUTPUTS,
          mer_min_db
      );
    check_outputs(drops, what);
    env.finish();
  endtask
endclass

// The same channel on the tap path with symbols 22 and 24 of the run lost
// upstream. Both slips keep the epoch, so received symbol 23 shares its epoch
// with the symbols before it, and no output may be alone in its epoch.
class far_echo_slip_test extends far_echo_drop_test;
  localparam int SLIP_AT = 22;
  localparam int AFTER_SLIPS = 6;

  function new(vb_env env, string test_name, int delay);
    super.new(env, test_name, delay);
    dropped.push_back(SLIP_AT);
    dropped.push_back(SLIP_AT + 2);
    signal_symbols = 40;
    cycle_limit = longint'(real'(signal_symbols + 8) * 2304.0 * real'(rate_den));
  endfunction

  virtual function bit enough();
    analyse();
    foreach (out_record[i]) if (out_record[i] >= SLIP_AT + 2 + AFTER_SLIPS) return 1'b1;
    return 1'b0;
  endfunction

  virtual task body();
    string what = name();
    int epoch_of[int];
    int drops;
    int alone = 0;

    start_up();
    run_until_enough(what);
    settle();

    stored_epochs(epoch_of);
    foreach (board.items[i]) begin
      bit lone = alone_in_epoch(i, epoch_of);
      int step = tag_step(i);
      alone += int'(lone);
      $display("%s: tag %0d, step %0d, %s, sent symbol %0d at %.2f dB", what, tag_of(i), step,
               lone ? "alone in its epoch" : "shares its epoch", out_record[i], out_mer[i]);
    end
    $display("%s: %0d outputs alone in their epoch", what, alone);

    check_counters(2, what, drops);
    if (drops != 0) $fatal(1, "%s: %0d windows dropped", what, drops);
    if (lock_falls != 0) $fatal(1, "%s: o_lock fell %0d times after lock", what, lock_falls);
    if (alone != 0) $fatal(1, "%s: %0d output symbols alone in their epoch", what, alone);
    check_outputs(0, what);
    env.finish();
  endtask
endclass

typedef enum {
  FAR_EVENT_NONE,
  FAR_EVENT_LOSS,
  FAR_EVENT_STALL
} far_event_e;

// One event in each phase of the same channel, first on the tap path and then
// at TAP_CAP 0: a symbol lost upstream, or i_m_axis_tready held low for 10.5
// symbol periods. With drops on, the input runs at 10 Msps into one output
// carrier every 141 cycles from the fifth output after lock, so about every
// other window is dropped. Each event comes four outputs into its phase, and
// every output from then on is judged until ten symbols received after the
// event have left. Without drops the input stays at one sample every 12
// cycles into an output that is always ready, which gives the bound.
class far_echo_event_test extends far_echo_drop_test;
  localparam int EVENT_AFTER_OUTPUTS = 4;
  localparam int EVENT_KEPT = 10;
  localparam real STALL_PERIODS = 10.5;

  far_event_e kind;
  bit with_drops;

  // Per phase: first judged output, outputs judged, last symbol sent before
  // the event and the move of CNT_SLIP over it
  int event_first[2];
  int event_count[2];
  int event_record[2];
  int slip_moves[2];

  function new(vb_env env, string test_name, int delay, far_event_e kind, bit with_drops);
    super.new(env, test_name, delay);
    this.kind = kind;
    this.with_drops = with_drops;
    signal_symbols = (kind == FAR_EVENT_STALL) ? 125 : 100;
    cycle_limit = longint'(real'(signal_symbols + 8) * 2304.0 * 53.3);
  endfunction

  // Record of the symbol whose main path the input is in
  function int received_record();
    int record = 0;
    foreach (source.truth[s])
    if (source.truth[s].copies != 0 &&
        longint'(source.truth[s].start_sample + channel.delays[0]) <= env.ddc.produced)
      record = s;
    return record;
  endfunction

  // The input skips from the start of the next symbol on the main path to
  // the start of the one after it, and the truth follows
  function int lose_next_symbol();
    int start;
    for (int s = 0; s + 1 < source.truth.size(); s++) begin
      start = source.truth[s].start_sample + channel.delays[0];
      if (source.truth[s].copies != 1 || longint'(start) <= env.ddc.produced) continue;
      for (int b = 0; b < env.branches; b++)
      env.ddc.queued[b] = {env.ddc.queued[b][0:start-1], env.ddc.queued[b][start+period_samples:$]};
      source.truth[s].copies = 0;
      for (int t = s + 1; t < source.truth.size(); t++)
      source.truth[t].start_sample -= period_samples;
      $display("signal: symbol %0d of the run is lost upstream at sample %0d", s, start);
      return s;
    end
    $fatal(1, "%s: no symbol left to lose", name());
    return -1;
  endfunction

  function int kept_after(int phase, output int last);
    int kept = 0;
    last = -1;
    for (int i = event_first[phase]; i < out_record.size(); i++) begin
      if (out_record[i] <= event_record[phase]) continue;
      kept++;
      if (kept == EVENT_KEPT) last = i;
    end
    return kept;
  endfunction

  task run_event(int phase, string what);
    logic [31:0] slips_before;
    logic [31:0] slips_after;
    int last;
    longint stall_cycles = longint'(STALL_PERIODS * period_cycles());

    env.read(REG_CNT_SLIP, slips_before);
    event_first[phase] = board.items.size();
    case (kind)
      FAR_EVENT_LOSS: event_record[phase] = lose_next_symbol();
      FAR_EVENT_STALL: begin
        event_record[phase] = received_record();
        $display("%s: output stalled for %0d cycles from cycle %0d", what, stall_cycles,
                 env.vif.cycle);
        env.monitor.ready_period  = 0;
        env.monitor.ready_percent = 0;
        env.cycles(int'(stall_cycles));
        env.monitor.ready_percent = 100;
        if (with_drops) env.monitor.ready_period = 141;
      end
      default: event_record[phase] = received_record();
    endcase

    while (kept_after(phase, last) < EVENT_KEPT) poll_step(what);
    event_count[phase] = last - event_first[phase] + 1;
    env.read(REG_CNT_SLIP, slips_after);
    slip_moves[phase] = int'(slips_after - slips_before);
    $display("%s: CNT_SLIP moved by %0d over the event after sent symbol %0d", what,
             slip_moves[phase], event_record[phase]);
  endtask

  virtual task body();
    string what = name();
    logic [31:0] value;
    int epoch_of[int];
    int drops;
    int under[2];
    int after_drop[2];
    int slips_expected = (kind == FAR_EVENT_LOSS) ? 1 : 0;

    start_up();
    run_until_outputs(LOCKED_OUTPUTS, what);
    $display("%s: %0d symbols out before the first phase", what, board.items.size());
    if (with_drops) start_drops();
    run_until_outputs(board.items.size() + EVENT_AFTER_OUTPUTS, what);
    run_event(0, what);

    copy_from = board.items.size();
    write_cap0(what);
    run_until_outputs(copy_index + EVENT_AFTER_OUTPUTS, what);
    run_event(1, what);
    env.read(REG_CNT_DROP, value);
    $display("%s: CNT_DROP %0d after both events", what, value);
    if (with_drops) end_drops(what);
    else settle();

    stored_epochs(epoch_of);
    judge_phase(what, "tap path", event_first[0], event_count[0], epoch_of, under[0],
                after_drop[0]);
    judge_phase(what, "TAP_CAP 0", event_first[1], event_count[1], epoch_of, under[1],
                after_drop[1]);
    check_model(what);

    // Lock, counters, slips of each event and the cap of the tap jobs
    check_counters(2 * slips_expected, what, drops);
    if (slip_moves[0] != slips_expected || slip_moves[1] != slips_expected)
      $fatal(
          1,
          "%s: CNT_SLIP moved by %0d and %0d over the events, %0d expected",
          what,
          slip_moves[0],
          slip_moves[1],
          slips_expected
      );
    if (lock_falls != 0) $fatal(1, "%s: o_lock fell for %0d cycles after lock", what, lock_falls);
    check_tap_jobs(what);
    if (!with_drops && drops != 0) $fatal(1, "%s: %0d windows dropped", what, drops);

    foreach (under[p])
      if (with_drops && 2 * after_drop[p] < event_count[p])
        $fatal(
            1,
            "%s: %0d of %0d judged outputs in phase %0d follow a dropped window",
            what,
            after_drop[p],
            event_count[p],
            p
        );
    if (under[0] != 0 || under[1] != 0)
      $fatal(
          1,
          "%s: %0d of %0d tap-path and %0d of %0d TAP_CAP 0 outputs under %.1f dB",
          what,
          under[0],
          event_count[0],
          under[1],
          event_count[1],
          mer_min_db
      );
    check_outputs(drops, what);
    env.finish();
  endtask
endclass

function automatic vb_test create_far_echo_drop_test(string name, vb_env env);
  far_echo_drop_test  test;
  far_echo_slip_test  slip;
  far_echo_event_test event_test;
  case (name)
    "far_echo_drop_205_2k": test = new(env, name, 205);
    "far_echo_drop_155_2k": test = new(env, name, 155);

    // Symbol 35 of the run is lost upstream just after TAP_CAP 0 is copied, so
    // the judged TAP_CAP 0 outputs follow a slip as well as dropped windows
    "far_echo_slip_drop_205_2k": begin
      test = new(env, name, 205);
      test.dropped.push_back(35);
    end
    "far_echo_slip_205_2k": begin
      slip = new(env, name, 205);
      return slip;
    end
    "far_echo_loss_drop_199_2k": event_test = new(env, name, 199, FAR_EVENT_LOSS, 1'b1);
    "far_echo_loss_199_2k": event_test = new(env, name, 199, FAR_EVENT_LOSS, 1'b0);
    "far_echo_stall_drop_153_2k": event_test = new(env, name, 153, FAR_EVENT_STALL, 1'b1);
    "far_echo_steady_153_2k": event_test = new(env, name, 153, FAR_EVENT_NONE, 1'b0);
    default: return null;
  endcase
  if (event_test != null) return event_test;
  return test;
endfunction
