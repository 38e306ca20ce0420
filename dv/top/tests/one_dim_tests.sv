// One-dimensional mode: an echo beyond the twelve-carrier grid, and mode changes

// A -3 dB echo 250 samples late at 2K 1/4 in one-dimensional mode with the tap
// search on. The symbol's own scattered pilots lie 12 carriers apart, so they
// alias the echo to 250 - 2048/12 = 79 samples, while the third-carrier grid
// that the search runs on reaches ±341. We check through the snapshot that
// the echo is held at its own spacing and not at the alias, that its value
// against the main path's matches the channel's within 1.5 dB (a ratio, so
// the scale of the list plays no part), and then that every output symbol
// reaches the MER bound against the transmitted points.
class echo_1d_test extends tap_echo_test;
  localparam int ECHO_SAMPLES = 250;
  localparam int ALIAS_SAMPLES = 79;
  localparam real RATIO_TOLERANCE_DB = 1.5;

  function new(vb_env env);
    super.new(env);
    est_1d = 1'b1;
    echo_delay = ECHO_SAMPLES;
    zero_ppm = 1'b1;
    salt = 77;
    chain_model = 1'b0;
  endfunction

  virtual function string name();
    return "echo_1d_2k: 2 paths 2K 1/4 one-dimensional, echo beyond the twelve-carrier grid";
  endfunction

  // Power of the snapshot taps within one sample of a delay
  function real power_near(int delay[$], int value_re[$], int value_im[$], int at);
    real power = 0.0;
    foreach (delay[i]) begin
      if (wrap_signed(delay[i] - at) >= -1 && wrap_signed(delay[i] - at) <= 1)
        power += real'(value_re[i]) ** 2 + real'(value_im[i]) ** 2;
    end
    return power;
  endfunction

  virtual task body();
    string what = name();
    logic [31:0] value;
    logic [31:0] info;
    int count;
    int delay[$];
    int value_re[$];
    int value_im[$];
    int main_delay;
    int seen;
    int drops;
    int step;
    longint waited = 0;
    longint limit;
    real main_power;
    real echo_power;
    real got_db;
    real want_db;

    acquire_with_estimator();
    run_until_outputs(2, what);

    // Snapshot of the next tap vector
    env.write(REG_SNAP_CTRL, 32'h1);
    limit = longint'(4.0 * period_cycles());
    wait_snapshot(what, limit, 1'b1, value, waited);

    env.read(REG_SNAP_INFO0, info);
    count = int'(info[5:0]);
    for (int i = 0; i < count; i++) begin
      env.read(TBL_SNAP_BASE + 16'(8 * i), value);
      delay.push_back(int'(value[12:0]));
      env.read(TBL_SNAP_BASE + 16'(8 * i + 4), value);
      value_re.push_back(int'($signed(value[15:0])));
      value_im.push_back(int'($signed(value[31:16])));
      $display("%s: snapshot tap %0d at delay %0d, value %0d %0d", what, i, delay[i], value_re[i],
               value_im[i]);
    end
    if (count < 2) $fatal(1, "%s: snapshot holds %0d taps", what, count);

    // The first tap is the main path, the echo must sit at its own spacing
    main_delay = delay[0];
    for (int i = 1; i < count; i++) begin
      seen = wrap_signed(delay[i] - main_delay);
      if (seen >= ALIAS_SAMPLES - 2 && seen <= ALIAS_SAMPLES + 2)
        $fatal(
            1,
            "%s: tap %0d at spacing %0d, the echo's alias on the twelve-carrier grid",
            what,
            i,
            seen
        );
    end
    main_power = power_near(delay, value_re, value_im, main_delay);
    echo_power = power_near(delay, value_re, value_im, main_delay + ECHO_SAMPLES);
    if (echo_power == 0.0)
      $fatal(1, "%s: no tap within one sample of spacing %0d", what, ECHO_SAMPLES);
    got_db = 10.0 * $log10(echo_power / main_power);
    want_db = 10.0 * $log10((channel.gain_re[1] ** 2 + channel.gain_im[1] ** 2) /
        (channel.gain_re[0] ** 2 + channel.gain_im[0] ** 2));
    $display("%s: echo at spacing %0d reads %.2f dB against the main path, channel %.2f dB", what,
             ECHO_SAMPLES, got_db, want_db);
    if (got_db < want_db - RATIO_TOLERANCE_DB || got_db > want_db + RATIO_TOLERANCE_DB)
      $fatal(1, "%s: echo power ratio %.2f dB, channel %.2f dB", what, got_db, want_db);

    // Every output symbol against the transmitted points
    run_until_enough(what);
    settle();
    check_counters(0, what, drops);
    analyse();
    foreach (board.items[i]) begin
      if (out_record[i] < 0 || out_mer[i] < mer_min_db)
        $fatal(
            1,
            "%s: output tag %0d reaches %.2f dB against the sent symbols, bound %.1f dB",
            what,
            tag_of(
                i
            ),
            out_mer[i],
            mer_min_db
        );
      if (i > 0 && board.item_segment[i] == board.item_segment[i-1]) begin
        step = int'(16'(board.items[i].tag() - board.items[i-1].tag()));
        if (step != out_record[i] - out_record[i-1])
          $fatal(
              1,
              "%s: tag steps by %0d while the sent symbols step by %0d",
              what,
              step,
              out_record[i] - out_record[i-1]
          );
      end
    end
    $display("%s: %0d symbols out at the MER bound, %0d windows dropped", what, board.items.size(),
             drops);
    env.finish();
  endtask
endclass

// Estimation mode changed by register while frame sync holds, from two- to
// one-dimensional and back, with the tap search off so that the chain model
// follows every output bit for bit. The shadow copy must take each new mode
// at the first output symbol of the next frame, and no carrier may be lost or
// repeated across the change. The mode of every output symbol is read from the
// interpolation job that built its estimate.
class mode_change_test extends path_test;
  localparam int WRITE_AT = 30;

  // Outputs after the last write: the rest of its frame and a few more
  localparam int OUTPUTS_AFTER_LAST = 45;

  int changes_wanted = 2;
  int outputs_at_last_write = 0;

  // Window of frame symbols in which a write may go, and the least gap between writes
  int write_from = WRITE_AT;
  int write_to = WRITE_AT + 8;
  int write_gap_periods = 70;
  int outputs_after_last = OUTPUTS_AFTER_LAST;
  int first_after_change[$];
  longint write_cycle[$];
  est_mode_e written[$];

  function new(vb_env env);
    super.new(env, MODE_2K, GUARD_1_32, 2);
    salt = 83;
    echo_delay = 40;
    signal_symbols = 340;
    outputs_wanted = 1000;
    cycle_limit = longint'(real'(signal_symbols + 6) * 2112.0 * real'(rate_den) / real'(rate_num));
  endfunction

  virtual function string name();
    return "mode_change_1d: 2 paths 2K 1/32, two- to one-dimensional and back at frame starts";
  endfunction

  // CI size: each write goes early in a frame, the second one in the first
  // frame of the new mode once its first three symbols are out, so the run
  // needs about three frames after frame sync
  function void shorten();
    write_from = 3;
    write_to = 10;
    write_gap_periods = 60;
    outputs_after_last = SYMBOLS_PER_FRAME + 6;
    signal_symbols = 280;
    cycle_limit = longint'(real'(signal_symbols + 6) * 2112.0 * real'(rate_den) / real'(rate_num));
  endfunction

  // Writes the next mode once an output symbol well inside a frame has left
  task maybe_write();
    logic [31:0] user;
    est_mode_e next;
    if (board.items.size() == 0 || written.size() >= changes_wanted) return;
    user = board.items[board.items.size()-1].user;
    if (!user[16] || int'(user[23:17]) < write_from || int'(user[23:17]) > write_to) return;
    if (write_cycle.size() > 0 &&
        env.vif.cycle < write_cycle[$] + longint'(write_gap_periods) * longint'(period_cycles()))
      return;
    next   = (written.size() % 2 == 0) ? EST_1D : EST_2D;
    est_1d = (next == EST_1D);
    enable(ctrl_value());
    write_cycle.push_back(longint'(env.vif.cycle));
    written.push_back(next);
    outputs_at_last_write = board.items.size();
    $display(
        "%s: CTRL.EST_MODE %0d written at cycle %0d after output tag %0d (symbol %0d of its frame)",
        name(), next, env.vif.cycle, tag_of(board.items.size() - 1), user[23:17]);
  endtask

  virtual task body();
    int drops;
    int change = 0;
    int switched = 0;
    string what = name();
    vb_model_pkg::vb_unit_job job;
    est_mode_e expected = EST_2D;
    est_mode_e used;
    bit found;

    acquire();
    while (written.size() < changes_wanted ||
           board.items.size() < outputs_at_last_write + outputs_after_last) begin
      if (!signal_left()) begin
        report_state(what);
        $fatal(1, "%s: the signal ran out with %0d changes written and %0d symbols out", what,
               written.size(), board.items.size());
      end
      env.cycles(poll_cycles);
      poll();
      maybe_write();
    end
    settle();
    check_counters(0, what, drops);
    if (drops != 0) $fatal(1, "%s: %0d windows dropped", what, drops);
    check_outputs(0, what);

    // The mode of every output symbol from its interpolation job
    foreach (board.items[i]) begin
      found = 1'b0;
      foreach (vb_model_pkg::vb_probes::jobs[n]) begin
        job = vb_model_pkg::vb_probes::jobs[n];
        if (job.kind == vb_model_pkg::JOB_INTERP && job.desc.tag == board.items[i].tag()) begin
          used  = job.est_mode;
          found = 1'b1;
        end
      end
      if (!found) $fatal(1, "%s: no interpolation job for output tag %0d", what, tag_of(i));
      if (change < written.size() && board.items[i].user[16] &&
          board.items[i].user[23:17] == '0 && board.item_cycle[i] > write_cycle[change]) begin
        expected = written[change];
        change++;
        switched++;
        first_after_change.push_back(i);
        $display("%s: output tag %0d starts a frame in mode %0d", what, tag_of(i), expected);
      end
      if (used != expected)
        $fatal(
            1,
            "%s: output tag %0d (symbol %0d of its frame, sync %0d) used mode %0d, expected %0d",
            what,
            tag_of(
                i
            ),
            board.items[i].user[23:17],
            board.items[i].user[16],
            used,
            expected
        );
    end
    if (switched != changes_wanted)
      $fatal(1, "%s: %0d of %0d mode changes reached the output", what, switched, changes_wanted);

    // First three symbols after each change, at the same bound as the rest
    foreach (first_after_change[c]) begin
      for (int i = first_after_change[c]; i < first_after_change[c] + 3; i++) begin
        if (i >= board.items.size())
          $fatal(1, "%s: only %0d symbols left after change %0d", what,
                 board.items.size() - first_after_change[c], c);
        $display("%s: symbol %0d after change %0d (tag %0d) at %.2f dB, bound %.1f dB", what,
                 i - first_after_change[c], c, tag_of(i), out_mer[i], mer_min_db);
        if (out_mer[i] < mer_min_db)
          $fatal(1, "%s: tag %0d after change %0d at %.2f dB, bound %.1f dB", what, tag_of(i), c,
                 out_mer[i], mer_min_db);
      end
    end
    env.finish();
  endtask

endclass

function automatic vb_test create_one_dim_test(string name, vb_env env);
  echo_1d_test echo_1d;
  mode_change_test mode_change;
  case (name)
    "echo_1d_2k": begin
      echo_1d = new(env);
      return echo_1d;
    end
    "mode_change_1d": begin
      mode_change = new(env);
      return mode_change;
    end
    "mode_change_1d_2k": begin
      mode_change = new(env);
      mode_change.shorten();
      return mode_change;
    end
    default: return null;
  endcase
endfunction
