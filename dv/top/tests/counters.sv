// Statistics counters read while the receiver runs, against the events the test causes

// One 2K run with, in this order: a symbol lost upstream, a symbol sent twice,
// the output held long enough to drop windows, a counter clear, and a cut of
// the signal that ends in a lock loss. After each event the counters are read
// while the receiver runs on:
//
// * CNT_SLIP counts each upstream loss or repeat once;
// * CNT_DROP equals the received symbols that never left, and SYM_DROP is set;
// * CNT_SYMBOLS lies between the output symbols seen before and after the read;
// * CNT_SAT stays 0, because no carrier comes near the 18-bit carrier scale;
// * CNT_CLEAR zeroes every counter and OCC_PEAK, and counting restarts;
// * CNT_LOSS counts the lock loss once;
// * CNT_SLIP does not move during the cut, because a silent window passes no
//   branch and is never taken as a slip, although its phase energies tie at 0.
class counters_test extends status_test;
  localparam int LOST_AT = 16;
  localparam int REPEATED_AT = 22;
  localparam int HOLD_FROM = 27;
  localparam int HOLD_HALF_PERIODS = 8;
  localparam int CLEAR_FROM = 36;
  localparam int CUT_AT = 42;

  int slips = 0;
  int outputs_at_clear = 0;

  function new(vb_env env);
    super.new(env);
    salt = 81;
    mode = MODE_2K;
    guard = GUARD_1_32;
    first_symbol = 48;
    signal_symbols = CUT_AT;
    loss_symbols = 4;
    dropped.push_back(LOST_AT);
    repeated.push_back(REPEATED_AT);
    cycle_limit = longint'(real'(signal_symbols + 24) * 2112.0 * real'(rate_den) / real'(rate_num));
  endfunction

  // Newest sent record on the output
  function int last_record();
    analyse();
    return (out_record.size() == 0) ? -1 : out_record[$];
  endfunction

  task wait_record(int record, string what);
    while (last_record() < record) begin
      if (!signal_left()) begin
        report_state(what);
        $fatal(1, "%s: the signal ran out before sent symbol %0d left", what, record);
      end
      env.cycles(poll_cycles);
      poll();
    end
  endtask

  // Received symbols that never left among the outputs so far
  function int missing_records();
    int missing = 0;
    for (int i = 1; i < out_record.size(); i++)
    for (int s = out_record[i-1] + 1; s < out_record[i]; s++)
    if (source.truth[s].copies != 0) missing++;
    return missing;
  endfunction

  task check_symbols(int since, string what);
    int low = board.items.size() - since;
    int high;
    logic [31:0] value;
    env.read(REG_CNT_SYMBOLS, value);
    high = board.items.size() - since + ((open_carriers != 0) ? 1 : 0);
    if (int'(value) < low || int'(value) > high + 1)
      $fatal(
          1, "%s: CNT_SYMBOLS %0d with %0d to %0d output symbols counted", what, value, low, high
      );
  endtask

  task check_all(int drops, int losses, int since, string what);
    env.expect_reg(REG_CNT_SLIP, 32'(slips), {what, ": CNT_SLIP"});
    env.expect_reg(REG_CNT_DROP, 32'(drops), {what, ": CNT_DROP"});
    env.expect_reg(REG_CNT_LOSS, 32'(losses), {what, ": CNT_LOSS"});
    env.expect_reg(REG_CNT_SAT, 32'h0, {what, ": CNT_SAT"});
    check_symbols(since, what);
    $display("%s: CNT_SLIP %0d, CNT_DROP %0d, CNT_LOSS %0d, CNT_SAT 0, CNT_SYMBOLS as counted",
             what, slips, drops, losses);
  endtask

  virtual task body();
    logic [31:0] value;
    int drops;
    int slips_in_cut;
    string what = "counters";

    build_signal();
    model = null;
    note_records();
    append_gap(loss_symbols + 6, 1'b0);
    acquire_with(32'h0);
    drops_allowed = 1'b1;

    // Record r leaves during the job list of the window three later, so
    // record LOST_AT - 4 is the last to leave before the loss is measured
    wait_record(LOST_AT - 4, what);
    check_all(0, 0, 0, {what, " in tracking"});

    // Symbol lost upstream, then one sent twice
    wait_record(LOST_AT + 2, what);
    slips = 1;
    check_all(0, 0, 0, {what, " after the lost symbol"});
    wait_record(REPEATED_AT + 2, what);
    slips = 2;
    check_all(0, 0, 0, {what, " after the repeated symbol"});

    // Output held across several window starts
    wait_record(HOLD_FROM, what);
    env.monitor.ready_percent = 0;
    repeat (HOLD_HALF_PERIODS) begin
      env.cycles(int'(period_cycles() / 2.0));
      poll();
    end
    env.monitor.ready_percent = 70;
    wait_record(HOLD_FROM + HOLD_HALF_PERIODS / 2 + 3, what);
    drops = missing_records();
    if (drops <= 0) $fatal(1, "%s: no window dropped while the output was held", what);
    check_all(drops, 0, 0, {what, " after the held output"});
    env.read(REG_IRQ_STATUS, value);
    if (!value[IRQ_SYM_DROP]) $fatal(1, "%s: SYM_DROP not set after %0d drops", what, drops);

    // Clear in mid-run
    wait_record(CLEAR_FROM, what);
    env.read(REG_OCC_PEAK, value);
    if (value == 0) $fatal(1, "%s: OCC_PEAK reads 0 before the clear", what);
    outputs_at_clear = board.items.size();
    env.write(REG_CNT_CLEAR, 32'h1);
    env.expect_reg(REG_CNT_CLEAR, 32'h0, {what, ": CNT_CLEAR reads 0"});
    slips = 0;
    check_all(0, 0, outputs_at_clear, {what, " after the clear"});
    env.read(REG_OCC_PEAK, value);
    if (value != 0) begin
      // A symbol's job list may have ended since the clear
      logic [31:0] last;
      env.read(REG_OCC_LAST, last);
      if (value != last)
        $fatal(1, "%s: OCC_PEAK %0d after the clear, OCC_LAST %0d", what, value, last);
    end
    // Record CUT_AT - 4 leaves before the first window of the cut is measured
    wait_record(CUT_AT - 4, what);
    check_all(0, 0, outputs_at_clear, {what, " two symbols after the clear"});

    // Cut to a lock loss
    wait_lock_fall(what);
    env.cycles(int'(period_cycles()));
    env.read(REG_CNT_SLIP, value);
    slips_in_cut = int'(value);
    $display("%s: CNT_SLIP %0d after the cut of %0d windows", what, slips_in_cut, loss_symbols + 6);
    if (slips_in_cut != 0)
      $fatal(
          1,
          "%s: CNT_SLIP %0d counted in a cut of %0d silent windows",
          what,
          slips_in_cut,
          loss_symbols + 6
      );
    check_all(0, 1, outputs_at_clear, {what, " after the lock loss"});
    env.finish(1'b1);
  endtask
endclass
