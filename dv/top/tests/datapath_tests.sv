// Datapath tests from cold: acquisition, drops, slips, stop and one-dimensional mode

// Acquisition and steady output, with tags checked across frame sync
class acq_test extends vb_datapath_test;
  int synced_wanted = 2;
  bit check_targets = 1'b0;

  function new(vb_env env, fft_mode_e mode, guard_e guard, bit est_1d);
    super.new(env);
    salt = 2 * int'(guard) + int'(est_1d);
    this.mode = mode;
    this.guard = guard;
    this.est_1d = est_1d;

    // Frame 1 starts 20 symbols into the signal, after tracking has started,
    // so sync is found on its bit 16 and several symbols leave on each side
    first_symbol = 48;
    signal_symbols = 50;
    if (mode == MODE_8K) begin
      rate_num = 10;
      rate_den = 533;
      poll_cycles = 20_000;
      check_targets = 1'b1;
      env.monitor.ready_percent = 100;
    end
    cycle_limit = longint'(real'(signal_symbols + 6) * real'((mode == MODE_8K ? 8192 : 2048) *
                                                             (1 + 1.0 / real'(32 >> guard))) *
                           real'(rate_den) / real'(rate_num));
  endfunction

  virtual function bit enough();
    int synced = 0;
    bit unsynced = 1'b0;
    foreach (board.items[i]) begin
      if (board.items[i].user[16]) synced++;
      else unsynced = 1'b1;
    end
    return unsynced && synced >= synced_wanted;
  endfunction

  virtual task body();
    logic [31:0] status;
    int drops;
    string what = (mode == MODE_8K) ? "acq 8K" : "acq 2K";
    what = {what, $sformatf(" 1/%0d", 32 >> guard)};
    if (est_1d) what = {what, " one-dimensional"};
    acquire();

    // The copied estimation mode stays at its reset value until the first output symbol
    env.read(REG_STATUS, status);
    if (status[7] != 1'b0) $fatal(1, "%s: STATUS.EST_MODE set before any symbol was out", what);

    run_until_enough(what);
    settle();
    check_counters(0, what, drops);
    if (drops != 0) $fatal(1, "%s: %0d windows dropped", what, drops);
    check_outputs(0, what);
    if (!sync_seen) $fatal(1, "%s: no output symbol crossed the start of frame sync", what);
    check_tps(what);

    if (check_targets) begin
      logic [31:0] peak;
      real budget = BUDGET_SHARE * real'(period_samples) * CYCLES_PER_SAMPLE_10MSPS;
      real first = real'(first_out_accepted) / real'(period_samples);
      env.read(REG_OCC_PEAK, peak);
      if (first > 16.0)
        $fatal(
            1,
            "%s: first carrier out after %.2f symbols, the specification's limit is 16",
            what,
            first
        );
      if (real'(peak) > budget)
        $fatal(1, "%s: OCC_PEAK %0d cycles above the budget of %.0f", what, peak, budget);
    end
    env.finish();
  endtask
endclass

// Output backpressure across window starts while both sample-buffer halves
// are owned. The long form holds the output once frame sync is established
// and runs on to the next latched TPS frame, which must show the dropped
// symbols and the symbol after them as invalid bits.
class backpressure_drop_test extends vb_datapath_test;
  int outputs_wanted;
  bit with_tps;

  function new(vb_env env, bit with_tps);
    super.new(env);
    this.with_tps = with_tps;
    salt = 3;
    first_symbol = 48;
    signal_symbols = with_tps ? 100 : 36;
    cycle_limit = longint'(real'(signal_symbols + 8) * real'(2560 * rate_den));
  endfunction

  virtual function bit enough();
    if (with_tps && tps_bits.size() == 0) return 1'b0;
    return board.items.size() >= outputs_wanted;
  endfunction

  task wait_outputs(int count, bit synced, string what);
    bit found = 1'b0;
    while (!found) begin
      if (!signal_left()) begin
        report_state(what);
        if (synced) $fatal(1, "%s: signal ran out before frame sync was found", what);
        $fatal(1, "%s: signal ran out before %0d symbols were out", what, count);
      end
      env.cycles(poll_cycles);
      poll();
      found = board.items.size() >= count;
      if (synced) begin
        found = 1'b0;
        foreach (board.items[i]) if (board.items[i].user[16]) found = 1'b1;
      end
    end
  endtask

  virtual task body();
    int drops;
    logic [31:0] value;
    string what = with_tps ? "backpressure_drop_tps" : "backpressure_drop";
    acquire();
    wait_outputs(4, with_tps, what);

    // Hold the output for four symbol periods, and allow drops until two
    // symbols have left after the release
    drops_allowed = 1'b1;
    env.monitor.ready_percent = 0;
    repeat (8) begin
      env.cycles(int'(period_cycles() / 2.0));
      poll();
    end
    env.read(REG_CNT_DROP, value);
    $display("%s: %0d windows dropped while the output was held", what, value);
    env.monitor.ready_percent = 70;
    wait_outputs(board.items.size() + 2, 1'b0, what);
    drops_allowed  = 1'b0;

    outputs_wanted = board.items.size() + 4;
    run_until_enough(what);
    settle();

    check_counters(0, what, drops);
    if (drops == 0) $fatal(1, "%s: no window dropped, the drop path was not reached", what);
    if (!irq_seen[IRQ_SYM_DROP]) $fatal(1, "%s: IRQ_STATUS.SYM_DROP never seen", what);
    check_outputs(drops, what);
    if (with_tps) begin
      if (tps_bits.size() == 0) $fatal(1, "%s: no TPS frame latched after the drop", what);
      check_tps(what);
    end
    env.finish();
  endtask
endclass

// A BACKOFF move while locked, then the output held until two windows are
// dropped in a row, and later until three are. The old epoch's last symbols
// leave after the new epoch's first pilots are stored, and must still be
// estimated from their own epoch at every grid position.
class epoch_drop_test extends vb_datapath_test;
  localparam int BACKOFF_MOVED = 50;
  int hold_drops[2] = '{2, 3};
  int outputs_wanted;

  function new(vb_env env, guard_e guard);
    super.new(env);
    salt = 13 + int'(guard);
    this.guard = guard;
    paths = 1;
    snr_centi = 3000;
    first_symbol = 48;
    signal_symbols = 54;

    // One flat path at 30 dB SNR leaves every symbol near 28.5 dB, so 26 dB
    // catches a symbol that lost part of its grid.
    mer_min_db = 26.0;
    cycle_limit = longint'(real'(signal_symbols + 8) * real'(2 * 2048 * rate_den));
  endfunction

  // Every branch shares the tuner and the ADC clock
  virtual function void shape_signal();
    channel.retune(1_200_000, -8_400, channel.start_micro);
    for (int b = 1; b < source.channels.size(); b++) begin
      source.channels[b].cfo = channel.cfo;
      source.channels[b].cfo_phase = channel.cfo_phase;
      source.channels[b].ppm = channel.ppm;
    end
  endfunction

  // Holds the output until the given number of windows more are dropped
  task hold_for_drops(int count, string what);
    logic [31:0] start;
    logic [31:0] value;
    drops_allowed = 1'b1;
    env.read(REG_CNT_DROP, start);
    env.monitor.ready_percent = 0;
    do begin
      poll_step(what);
      env.read(REG_CNT_DROP, value);
    end while (value < start + 32'(count));
    env.monitor.ready_percent = 100;
    $display("%s: output held at tag %0d until %0d windows were dropped", what, tag_of(
             board.items.size() - 1), value - start);
  endtask

  virtual function bit enough();
    return board.items.size() >= outputs_wanted;
  endfunction

  // No epoch of this run is shorter than four symbols, so every grid position
  // of every output symbol has a pilot of its own epoch and leaves valid
  function void check_grids(string what);
    bit out_tag[int];
    int jobs = 0;
    int short_jobs = 0;
    int invalid;
    foreach (board.items[i]) out_tag[tag_of(i)] = 1'b1;
    foreach (vb_model_pkg::vb_probes::jobs[n]) begin
      vb_model_pkg::vb_unit_job job = vb_model_pkg::vb_probes::jobs[n];
      if (job.kind != vb_model_pkg::JOB_INTERP || job.aborted || !job.closed) continue;
      if (!out_tag.exists(int'(job.desc.tag))) continue;
      jobs++;
      invalid = 0;
      foreach (job.grid[g]) if (!job.grid[g].valid) invalid++;
      if (invalid != 0) begin
        short_jobs++;
        $display("%s: tag %0d has %0d of %0d grid positions invalid in %s", what, job.desc.tag,
                 invalid, job.grid.size(), job.path);
      end
    end
    if (jobs != env.branches * board.items.size())
      $fatal(
          1,
          "%s: %0d interpolation jobs for %0d output symbols in %0d branches",
          what,
          jobs,
          board.items.size(),
          env.branches
      );
    if (short_jobs != 0)
      $fatal(
          1, "%s: %0d of %0d interpolation jobs with invalid grid positions", what, short_jobs, jobs
      );
    $display("%s: every grid position valid in the %0d interpolation jobs of the output symbols",
             what, jobs);
  endfunction

  virtual task body();
    int drops;
    string what = (guard == GUARD_1_16) ? "epoch_drop_2k_g16" : "epoch_drop_2k";
    acquire();
    env.monitor.ready_percent = 100;
    run_until_outputs(4, what);

    env.write(REG_WIN_CTRL, {4'b0, 12'(BACKOFF_MOVED), 4'b0, 12'(16)});
    foreach (hold_drops[n]) begin
      run_until_outputs(board.items.size() + 3 + 5 * n, what);
      hold_for_drops(hold_drops[n], what);
      run_until_outputs(board.items.size() + 4, what);
      drops_allowed = 1'b0;
    end

    outputs_wanted = board.items.size() + 4;
    run_until_enough(what);
    settle();

    check_counters(0, what, drops);
    if (drops < hold_drops[0] + hold_drops[1])
      $fatal(
          1, "%s: %0d windows dropped, %0d held for", what, drops, hold_drops[0] + hold_drops[1]
      );
    check_outputs(drops, what);
    check_grids(what);
    env.finish();
  endtask
endclass

// One sent symbol lost or repeated upstream in tracking. The long form runs
// on until frame sync is found again and a TPS frame is latched.
class slip_test extends vb_datapath_test;
  localparam int SLIP_AT = 16;
  int outputs_wanted;
  bit with_tps;

  function new(vb_env env, bit insert, bit with_tps);
    super.new(env);
    this.with_tps = with_tps;
    salt = insert ? 5 : 4;
    first_symbol = 48;
    signal_symbols = with_tps ? 100 : 36;

    // Symbol 16 of the run is well into tracking, and frame 1 (from symbol 20)
    // still gives frame sync and a latched frame after the slip
    if (insert) repeated.push_back(SLIP_AT);
    else dropped.push_back(SLIP_AT);
    cycle_limit = longint'(real'(signal_symbols + 8) * real'(2560 * rate_den));
  endfunction

  // Six symbols after the slip are out
  virtual function bit enough();
    if (with_tps && tps_bits.size() == 0) return 1'b0;
    analyse();
    foreach (out_record[i])
    if (out_record[i] >= SLIP_AT + 6) return board.items.size() >= outputs_wanted;
    return 1'b0;
  endfunction

  virtual task body();
    int drops;
    string what = repeated.size() > 0 ? "slip_insert" : "slip_drop";
    if (with_tps) what = {what, "_tps"};
    acquire();
    outputs_wanted = 0;
    run_until_enough(what);
    outputs_wanted = board.items.size() + 4;
    run_until_enough(what);
    settle();

    check_counters(1, what, drops);
    if (drops != 0) $fatal(1, "%s: %0d windows dropped", what, drops);
    check_outputs(0, what);
    if (with_tps) begin
      if (!sync_seen) $fatal(1, "%s: frame sync not found again after the slip", what);
      check_tps(what);
    end
    env.finish();
  endtask
endclass

// Clearing ENABLE while a symbol is on the output, table write before the
// stop completes, then a restart
class stop_running_test extends vb_datapath_test;
  int outputs_wanted;

  function new(vb_env env);
    super.new(env);
    salt = 7;
    check_restarts = 1'b1;
    first_symbol = 48;
    signal_symbols = 48;
    cycle_limit = longint'(real'(signal_symbols + 8) * real'(2560 * rate_den));
  endfunction

  virtual function bit enough();
    return board.items.size() >= outputs_wanted;
  endfunction

  virtual task body();
    logic [31:0] ctrl;
    logic [31:0] status;
    longint took;
    longint wait_start;
    int drops;
    int at_stop;
    int carriers_at_stop;
    string what = "stop_running";
    localparam logic [15:0] SPARE_COEF = TBL_COEF_BASE + 16'(4 * (TBL_COEF_WORDS - 1));

    acquire();
    outputs_wanted = 3;
    run_until_enough(what);

    // Slow output so that the stop meets a symbol in mid-output
    env.monitor.ready_percent = 2;
    wait_start = longint'(env.vif.cycle);
    while (open_carriers < 20) begin
      @(posedge env.vif.clk);
      if (longint'(env.vif.cycle) - wait_start > longint'(4.0 * period_cycles()))
        $fatal(1, "%s: no symbol started on the output", what);
    end
    env.read(REG_CTRL, ctrl);
    env.write(REG_CTRL, ctrl & ~32'h1);
    carriers_at_stop = open_carriers;
    env.write_refused(SPARE_COEF, 32'h0, 4'hF, "table write before STATUS.STOPPED");
    env.read(REG_STATUS, status);
    if (status[0])
      $fatal(1, "%s: STOPPED set with %0d carriers of the symbol out", what, open_carriers);
    $display("%s: ENABLE cleared with %0d carriers of tag %0d's successor out, table write refused",
             what, carriers_at_stop, tag_of(board.items.size() - 1));

    env.monitor.ready_percent = 70;
    env.wait_stopped(int'(2.0 * period_cycles()), took);
    if (open_carriers != 0)
      $fatal(1, "%s: stopped with %0d carriers of a symbol out", what, open_carriers);
    at_stop = board.items.size();
    $display("%s: stopped %0d cycles after ENABLE cleared, the symbol finished", what, took);

    // Nothing leaves while stopped, the input is still accepted
    repeat (int'(2.0 * period_cycles())) begin
      @(posedge env.vif.clk);
      if (env.vif.m_tvalid) $fatal(1, "%s: output valid while stopped", what);
    end
    analyse();
    if (board.items.size() != at_stop) $fatal(1, "%s: a symbol left while stopped", what);
    env.write(SPARE_COEF, 32'h0);
    env.expect_reg(SPARE_COEF, 32'h0, "spare coefficient written once stopped");

    // Restart on the running signal; tags are compared within each run only
    board.segment++;
    enable(ctrl_value());
    outputs_wanted = at_stop + 3;
    run_until_enough(what);
    settle();

    check_counters(0, what, drops);
    if (drops != 0) $fatal(1, "%s: %0d windows dropped", what, drops);
    check_outputs(0, what);
    env.finish();
  endtask
endclass
