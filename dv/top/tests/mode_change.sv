// Mode and guard reported after a lock loss and reacquisition on another mode

// The transmitter runs in 2K with a 1/32 guard, the signal is cut until lock
// is lost, and it comes back in 8K with a 1/16 guard through the same
// channel. o_mode and o_guard, and the STATUS fields they mirror, must show
// the first mode and guard while locked on the first run and the new ones
// once the receiver has locked again. The outputs after the restart must be
// 8K symbols of the second run at the MER bound, with tags stepping with the
// sent symbols. The 8K part runs at 10 Msps, so the test is a long one.
class mode_loss_change_test extends lock_loss_test;
  localparam int AFTER_8K = 30;
  localparam int OUTPUTS_8K = 4;
  localparam int RATE_8K_NUM = 10;
  localparam int RATE_8K_DEN = 533;

  function new(vb_env env);
    super.new(env, 1'b0, GUARD_1_16);
    salt = 95;
    cycle_limit = longint'(real'(BEFORE + gap_periods) * 2112.0 * real'(rate_den) /
                           real'(rate_num) +
                           real'(AFTER_8K + 4) * 8704.0 * real'(RATE_8K_DEN) / real'(RATE_8K_NUM));
  endfunction

  virtual function bit enough();
    return outputs_after() >= OUTPUTS_8K;
  endfunction

  virtual task body();
    logic [31:0] status;
    int first_after;
    int last = -1;
    int count = 0;
    string what = "mode change from 2K 1/32 to 8K 1/16";

    build_signal();
    note_records();
    append_gap(gap_periods, 1'b0);
    cut_record = source.truth.size();
    tx_after = new();
    tx_after.mode = MODE_8K;
    tx_after.guard = guard_after;
    tx_after.constellation = CONST_64QAM;
    tx_after.first_symbol = 0;
    tx_after.pattern_data = 1'b0;
    tx_after.pattern_seed = 1;
    tx_after.configure();
    first_after = append_run(tx_after, AFTER_8K);
    model = null;
    acquire_with(32'(1 << IRQ_LOCK_LOSS));

    // Locked on the first run
    while (lock_cycle < 0 || board.items.size() < 3) begin
      if (cut_cycle >= 0) $fatal(1, "%s: the cut came before lock and three outputs", what);
      env.cycles(poll_cycles);
      poll();
    end
    env.read(REG_STATUS, status);
    if (status[2] != MODE_2K || status[4:3] != guard || !status[5] ||
        env.vif.mode !== MODE_2K || env.vif.guard !== guard)
      $fatal(
          1,
          "%s: STATUS 0x%08h, o_mode %0d o_guard %0d before the cut",
          what,
          status,
          env.vif.mode,
          env.vif.guard
      );

    // The rest of the gap and the 8K run come at 10 Msps
    wait_lock_fall(what);
    env.ddc.set_rate(RATE_8K_NUM, RATE_8K_DEN);
    poll_cycles = 20_000;
    $display("%s: lock fell at cycle %0d, input rate now %0d/%0d", what, lock_fall_cycle,
             RATE_8K_NUM, RATE_8K_DEN);

    while (!enough()) begin
      if (env.ddc.produced + 2 * 8704 >= env.ddc.queued[0].size()) begin
        report_state(what);
        $fatal(1, "%s: the signal ran out with %0d outputs after the restart", what,
               outputs_after());
      end
      env.cycles(poll_cycles);
      poll();
    end
    env.read(REG_STATUS, status);
    if (!status[1] || !status[5] || status[2] != MODE_8K || status[4:3] != guard_after)
      $fatal(1, "%s: STATUS 0x%08h after reacquisition", what, status);
    if (env.vif.lock !== 1'b1 || env.vif.mode !== MODE_8K || env.vif.guard !== guard_after)
      $fatal(
          1,
          "%s: o_lock %0d o_mode %0d o_guard %0d after reacquisition",
          what,
          env.vif.lock,
          env.vif.mode,
          env.vif.guard
      );

    // Outputs after the restart are the 8K symbols in order
    analyse();
    for (int i = restart_item; i < board.items.size(); i++) begin
      int record = out_record[i];
      if (record < first_after || out_mer[i] < mer_min_db)
        $fatal(
            1,
            "%s: tag %0d after the restart matches sent symbol %0d at %.2f dB",
            what,
            tag_of(
                i
            ),
            record,
            out_mer[i]
        );
      if (last >= 0 && (record != last + 1 || tag_of(i) - tag_of(i - 1) != 1))
        $fatal(
            1, "%s: tag %0d holds sent symbol %0d after symbol %0d", what, tag_of(i), record, last
        );
      last = record;
      count++;
    end
    env.expect_reg(REG_CNT_LOSS, 32'h1, {what, ": CNT_LOSS"});
    $display("%s: STATUS 0x%08h, o_mode %0d o_guard %0d, %0d 8K outputs at the bound", what,
             status, env.vif.mode, env.vif.guard, count);
    env.finish(1'b1);
  endtask
endclass
