// A guard-repeated OFDM signal without pilots must not give lock

// The signal has the 2K 1/32 symbol and guard structure, so the guard
// correlator detects it, but every active carrier carries 64-QAM data. The
// pilot quality of such a symbol is the magnitude of a sum of random products
// over the continual-pilot positions, about a sixth of its pilot power in 2K, so
// with LOCK_CTRL.THRESH at the lock ratio of its reset value no symbol is good and
// lock is never set, while every run of LOSS_SYMBOLS bad tracked symbols
// sends acquisition back to DETECT. As no_pilots_reset, or with +lock_ctrl_reset,
// the test leaves LOCK_CTRL at its reset value instead.
class no_pilots_test extends status_test;
  localparam int SYMBOLS = 40;

  bit thresh_reset = 1'b0;
  longint lock_rise_cycle = -1;
  bit branch_ok_before = 1'b0;
  int branch_ok_polls = 0;

  function new(vb_env env);
    super.new(env);
    salt = 91;
    mode = MODE_2K;
    guard = GUARD_1_32;
    first_symbol = 48;
    signal_symbols = SYMBOLS;
    paths = 1;
    cycle_limit = longint'(real'(SYMBOLS + 8) * 2112.0 * real'(rate_den) / real'(rate_num));
  endfunction

  virtual function void shape_signal();
    tx.pilots_off = 1'b1;
  endfunction

  virtual task body();
    logic [31:0] status;
    logic [31:0] value;
    int states[$];
    bit restarted;
    string what = "no_pilots";
    thresh_reset = thresh_reset || $test$plusargs("lock_ctrl_reset");

    build_signal();
    model = null;
    check_comparison();
    if (thresh_reset) begin
      what = {what, " with LOCK_CTRL at reset"};
      env.reset($urandom_range(1, 12));
      @(posedge env.vif.clk);
      load_tables();
      env.write(REG_IRQ_ENABLE, 32'(1 << IRQ_LOCK_LOSS));
      start_watch();
      start_events();
      enable(ctrl_value());
      start_signal();
    end else begin
      acquire_with(32'(1 << IRQ_LOCK_LOSS));
    end

    while (env.ddc.produced + period_samples < env.ddc.queued[0].size()) begin
      env.cycles(poll_cycles);
      poll();
      if (env.vif.lock && lock_rise_cycle < 0) lock_rise_cycle = longint'(env.vif.cycle);
      env.read(REG_STATUS, status);
      if (states.size() == 0 || states[$] != int'(status[11:9])) states.push_back(status[11:9]);
      // BRANCH_OK is printed, not judged. The quality of a symbol whose
      // differential reference is not clean is not specified, and it can pass
      // THRESH for one symbol after an NCO or Farrow load.
      if (status[12] && !branch_ok_before)
        $display(
            "%s: BRANCH_OK set at cycle %0d in acquisition state %0d, %0d samples in",
            what,
            env.vif.cycle,
            status[11:9],
            env.ddc.accepted
        );
      if (status[12] && !branch_ok_before) branch_ok_polls++;
      branch_ok_before = status[12];
    end
    $display("%s: acquisition states seen %p, BRANCH_OK rose %0d times, %0d symbols out", what,
             states, branch_ok_polls, board.items.size());
    if (lock_cycle >= 0)
      $fatal(1, "%s: lock set at cycle %0d on a signal without pilots", what, lock_cycle);
    env.read(REG_STATUS, status);
    if (status[1]) $fatal(1, "%s: STATUS 0x%08h shows lock", what, status);

    // A run of LOSS_SYMBOLS bad tracked symbols restarts acquisition, with or without lock
    restarted = 1'b0;
    for (int i = 1; i < states.size(); i++)
      if (states[i-1] == 6 && states[i] == 1) restarted = 1'b1;
    if (!restarted) $fatal(1, "%s: tracking never went back to DETECT", what);
    env.expect_reg(REG_CNT_LOSS, 32'h0, {what, ": CNT_LOSS"});
    env.read(REG_IRQ_STATUS, value);
    if (value[IRQ_LOCK_LOSS]) $fatal(1, "%s: LOCK_LOSS set without lock", what);
    $display("%s: no lock over %0d symbols", what, SYMBOLS);
    env.finish(1'b1);
  endtask
endclass
