// Lock with LOCK_CTRL at its reset value on a signal at the lowest specified SNR

// Quality is judged per symbol, so a signal at 10 dB SNR must lock after
// LOCK_SYMBOLS good symbols and never lose it, with THRESH, LOCK_SYMBOLS and
// LOSS_SYMBOLS all left at reset. The output is not judged on MER here.
class lock_low_snr_test extends status_test;
  localparam int SYMBOLS = 40;

  function new(vb_env env);
    super.new(env);
    salt = 93;
    mode = MODE_2K;
    guard = GUARD_1_8;
    first_symbol = 48;
    signal_symbols = SYMBOLS;
    paths = 2;
    snr_centi = 1000;
    cycle_limit = longint'(real'(SYMBOLS + 8) * 2304.0 * real'(rate_den) / real'(rate_num));
  endfunction

  virtual task body();
    logic [31:0] status;
    longint lock_rise = -1;
    int lock_falls_seen = 0;
    bit lock_before = 1'b0;
    string what = "lock_snr10";

    start_without_model();

    while (env.ddc.produced + period_samples < env.ddc.queued[0].size()) begin
      env.cycles(poll_cycles);
      poll();
      if (env.vif.lock && lock_rise < 0) lock_rise = longint'(env.vif.cycle);
      if (lock_before && !env.vif.lock) lock_falls_seen++;
      lock_before = env.vif.lock;
    end
    $display("%s: lock at cycle %0d, %0d lock falls, %0d symbols out", what, lock_rise,
             lock_falls_seen, board.items.size());
    if (lock_rise < 0) $fatal(1, "%s: no lock at 10 dB SNR with LOCK_CTRL at reset", what);
    if (lock_falls_seen != 0) $fatal(1, "%s: lock fell %0d times", what, lock_falls_seen);
    env.read(REG_STATUS, status);
    if (!status[1]) $fatal(1, "%s: STATUS 0x%08h shows no lock at the end", what, status);
    env.expect_reg(REG_CNT_LOSS, 32'h0, {what, ": CNT_LOSS"});
    env.finish(1'b1);
  endtask
endclass
