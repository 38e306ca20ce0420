// Restarts while the signal goes on

// The channel fades out completely for LOST_SYMBOLS symbols while locked,
// and its noise goes on, so the receiver sees noise alone. The lock test
// fails on every symbol of the loss, LOSS_SYMBOLS bad symbols end in a lock
// loss and a restart, and the receiver acquires and locks again once the
// signal is back. A fade of 9 dB would not do, because lock is meant to hold
// through a fade of 10 dB. No window is started while the correlator
// detects, so the tags after the restart step by more input symbols than the
// outputs before it suggest. The outputs are judged with the plain truth
// board, whose record search must follow that step. Every output must match
// the model bit for bit, and every output whose estimate takes no pilot of
// the loss must reach the MER bound.
class restart_fade_test extends status_test;
  localparam int BEFORE = 20;
  localparam int LOST_SYMBOLS = 20;
  localparam int AFTER = 30;
  localparam int OUTPUTS_AFTER = 8;
  localparam int CLEAN_SPAN = 3;

  int fade_end;
  string test_name;

  function new(vb_env env, string test_name, bit est_1d);
    super.new(env);
    this.test_name = test_name;
    this.est_1d = est_1d;
    salt = 131;
    check_restarts = 1'b1;
    restarts_min = 1;
    mode = MODE_2K;
    guard = GUARD_1_8;
    first_symbol = 48;
    loss_symbols = 4;
    fade_end = BEFORE + LOST_SYMBOLS;
    signal_symbols = fade_end + AFTER;
    cycle_limit = longint'(real'(signal_symbols + 8) * 2560.0 * real'(rate_den) /
                           real'(rate_num));
  endfunction

  virtual function void shape_signal();
    channel.symbol_period = period_samples;
    channel.symbol_gain   = new[signal_symbols];
    foreach (channel.symbol_gain[s])
    channel.symbol_gain[s] = (s >= BEFORE && s < fade_end) ? 0.0 : 1.0;
    $display("signal: sent symbols %0d to %0d lost, noise only", BEFORE, fade_end - 1);
  endfunction

  // Records whose estimate may take a pilot of the loss through the data
  // delay or the interpolation are not judged on MER
  function bit clean(int record);
    return record + CLEAN_SPAN < BEFORE || record >= fade_end + CLEAN_SPAN;
  endfunction

  function int outputs_after();
    int count = 0;
    if (restart_item < 0) return 0;
    for (int i = restart_item; i < board.items.size(); i++)
    if (out_record[i] >= fade_end + CLEAN_SPAN) count++;
    return count;
  endfunction

  virtual function bit enough();
    analyse();
    return outputs_after() >= OUTPUTS_AFTER;
  endfunction

  virtual task body();
    int judged_before = 0;
    int judged_after = 0;
    int last_record = -1;
    int last_tag = -1;
    real mer_low = 1000.0;
    string what = test_name;

    build_signal();
    note_records();
    acquire_with(32'(1 << IRQ_LOCK_LOSS));
    while (lock_cycle < 0 || board.items.size() < 3) poll_step(what);
    wait_lock_fall(what);
    $display("%s: lock fell at cycle %0d after %0d outputs", what, lock_fall_cycle, restart_item);
    run_until_enough(what);
    settle();
    check_model(what);

    // Outputs near the loss after the restart are left out only up to the first one judged
    foreach (board.items[i]) begin
      int record = out_record[i];
      if (record >= 0 && !clean(record) && (i < restart_item || judged_after == 0)) begin
        $display("%s: tag %0d, sent symbol %0d, %.2f dB, estimated with pilots of the loss, not judged",
                 what, tag_of(i), record, out_mer[i]);
        continue;
      end
      if (record < 0 || !clean(record) || out_mer[i] < mer_min_db)
        $fatal(1, "%s: tag %0d (%s the restart) matches sent symbol %0d at %.2f dB, bound %.1f dB",
               what, tag_of(i), (i < restart_item) ? "before" : "after", record, out_mer[i],
               mer_min_db);
      if (last_record >= 0 && (record <= last_record ||
          (!(i >= restart_item && judged_after == 0) && tag_of(i) - last_tag != record - last_record)))
        $fatal(1, "%s: tag %0d holds sent symbol %0d after tag %0d with symbol %0d", what,
               tag_of(i), record, last_tag, last_record);
      last_record = record;
      last_tag = tag_of(i);
      if (out_mer[i] < mer_low) mer_low = out_mer[i];
      if (i < restart_item) judged_before++;
      else judged_after++;
    end
    $display("%s: %0d outputs judged before the restart and %0d after, lowest %.2f dB, bound %.1f dB",
             what, judged_before, judged_after, mer_low, mer_min_db);
    if (judged_before == 0 || judged_after < OUTPUTS_AFTER)
      $fatal(1, "%s: %0d outputs judged before the restart and %0d after", what, judged_before,
             judged_after);
    env.finish();
  endtask
endclass

function automatic vb_test create_restart_fade_test(string name, vb_env env);
  restart_fade_test fade;
  case (name)
    "restart_fade_2k": fade = new(env, name, 1'b0);
    "restart_fade_1d_2k": fade = new(env, name, 1'b1);
    default: return null;
  endcase
  return fade;
endfunction
