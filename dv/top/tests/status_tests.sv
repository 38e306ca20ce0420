// Status, interrupts, statistics and diversity at the top level

// Every output symbol is searched over the whole signal, because a cut or a
// change of the signal leaves outputs that belong to no neighbouring record
class vb_search_board extends vb_truth_board;
  function new(virtual vb_top_if vif);
    super.new(vif);
  endfunction

  virtual function void observe(vb_sym_item item);
    segment++;
    super.observe(item);
  endfunction
endclass

class status_test extends vb_datapath_test;
  // Lock ratio of LOCK_CTRL.THRESH at reset, which tells pilots from data or
  // noise at any level
  localparam int QUALITY_THRESH = 2560;

  int lock_symbols = 4;
  int loss_symbols = 8;

  // Queue position of the start of every truth record
  longint record_sample[$];

  // Port events
  longint lock_fall_cycle = -1;
  longint irq_rise_cycle = -1;
  int irq_rises = 0;
  bit lock_was_set = 1'b0;
  int restart_item = -1;
  longint cut_sample = -1;
  longint cut_cycle = -1;

  function new(vb_env env);
    super.new(env);
  endfunction

  function void use_search_board();
    vb_search_board search = new(env.vif);
    board = search;
    env.scoreboard = board;
    env.monitor.scoreboard = board;
  endfunction

  function logic [31:0] lock_ctrl();
    return {8'(loss_symbols), 8'(lock_symbols), 16'(QUALITY_THRESH)};
  endfunction

  function void note_records();
    record_sample.delete();
    foreach (source.truth[s]) record_sample.push_back(longint'(source.truth[s].start_sample));
  endfunction

  // Silence or channel noise alone on every branch, gap_periods symbol periods long
  function void append_gap(int gap_periods, bit with_noise);
    real deviation = $sqrt((10.0 ** (-channel.snr_db / 10.0)) / real'(tx.fft_size) / 2.0);
    cplx12_t sample;
    cut_sample = env.ddc.queued[0].size();
    for (int b = 0; b < env.branches; b++) begin
      repeat (gap_periods * period_samples) begin
        sample = '0;
        if (with_noise) begin
          sample.re = SAMPLE_W'(channel.quantize(vb_channel::gaussian() * deviation));
          sample.im = SAMPLE_W'(channel.quantize(vb_channel::gaussian() * deviation));
        end
        env.ddc.queued[b].push_back(sample);
      end
    end
  endfunction

  // A second run of the transmitter behind the gap, through the same channels.
  // Its records follow the first run's in the truth.
  function int append_run(vb_tx transmitter, int symbols);
    vb_source after = new(transmitter, source.channels[0]);
    longint base = env.ddc.queued[0].size();
    int first = source.truth.size();
    for (int b = 1; b < env.branches; b++) after.add_branch(source.channels[b]);
    after.run(symbols);
    for (int b = 0; b < env.branches; b++) after.append_to(b, env.ddc.queued[b]);
    foreach (after.truth[s]) begin
      source.truth.push_back(after.truth[s]);
      record_sample.push_back(base + longint'(after.truth[s].start_sample));
    end
    $display("signal: %0d more symbols from symbol %0d, %s guard 1/%0d, from queue position %0d",
             symbols, after.truth[0].index, transmitter.mode == MODE_8K ? "8K" : "2K",
             transmitter.guard_divisor(), base);
    return first;
  endfunction

  // Lock, interrupt and cut seen at the ports, cycle by cycle
  task start_events();
    fork
      begin
        bit irq_before = 1'b0;
        forever begin
          @(posedge env.vif.clk);
          if (cut_sample >= 0 && cut_cycle < 0 && env.ddc.accepted >= cut_sample)
            cut_cycle = longint'(env.vif.cycle);
          if (env.vif.rst_n && env.vif.lock) lock_was_set = 1'b1;
          if (env.vif.rst_n && lock_was_set && !env.vif.lock) begin
            lock_falls++;
            lock_was_set = 1'b0;
            if (lock_fall_cycle < 0) begin
              lock_fall_cycle = longint'(env.vif.cycle);
              restart_item = board.items.size() + ((open_carriers != 0) ? 1 : 0);
            end
          end
          if (env.vif.irq && !irq_before) begin
            irq_rises++;
            if (irq_rise_cycle < 0) irq_rise_cycle = longint'(env.vif.cycle);
          end
          irq_before = env.vif.irq;
        end
      end
    join_none
  endtask

  // Acquisition from cold as in the datapath tests, with lock thresholds
  // programmed and the chosen interrupts enabled
  task acquire_with(logic [31:0] irq_enable);
    check_comparison();
    env.reset($urandom_range(1, 12));
    @(posedge env.vif.clk);
    env.expect_reg(REG_ID, ID_VALUE, "ID after reset");
    load_tables();
    env.write(REG_LOCK_CTRL, lock_ctrl());
    env.write(REG_IRQ_ENABLE, irq_enable);
    start_watch();
    start_events();
    enable(ctrl_value());
    start_signal();
  endtask

  task wait_lock_fall(string what);
    while (lock_fall_cycle < 0) poll_step({what, ", waiting for lock to fall"});
  endtask

  // Frame fields of a synchronized output against its sent record
  function void check_frame_fields(int i, string what);
    logic [31:0] user = board.items[i].user;
    vb_symbol_truth truth = source.truth[out_record[i]];
    if (!user[16]) return;
    if (int'(user[23:17]) != truth.symbol_in_frame)
      $fatal(1, "%s: tag %0d has symbol index %0d, sent symbol has %0d", what, tag_of(i),
             user[23:17], truth.symbol_in_frame);
    if (int'(user[24]) != (truth.index / SYMBOLS_PER_FRAME) % 2)
      $fatal(1, "%s: tag %0d has frame counter %0d, sent frame %0d", what, tag_of(i), user[31:24],
             truth.index / SYMBOLS_PER_FRAME);
  endfunction
endclass

// Signal cut while locked, then back. The cut is silence, or channel noise
// alone; with a new guard interval behind it the receiver must report the new
// mode and guard once it has reacquired.
class lock_loss_test extends status_test;
  localparam int BEFORE = 20;
  localparam int AFTER = 28;
  localparam int OUTPUTS_AFTER = 6;
  bit with_noise;
  guard_e guard_after;
  int gap_periods;
  int cut_record;
  vb_tx tx_after;

  function new(vb_env env, bit with_noise, guard_e guard_after);
    super.new(env);
    this.with_noise = with_noise;
    this.guard_after = guard_after;
    use_search_board();
    salt = 41 + int'(with_noise) + 2 * int'(guard_after);
    mode = MODE_2K;
    guard = GUARD_1_32;
    first_symbol = 48;
    signal_symbols = BEFORE;
    loss_symbols = 4;
    gap_periods = loss_symbols + 6;
    check_restarts = 1'b1;
    restarts_min = 1;
    cycle_limit = longint'(real'(BEFORE + gap_periods + AFTER + 8) * 2048.0 * 1.25 *
                           real'(rate_den) / real'(rate_num));
  endfunction

  function int outputs_after();
    return (restart_item < 0) ? 0 : board.items.size() - restart_item;
  endfunction

  virtual function bit enough();
    return outputs_after() >= OUTPUTS_AFTER;
  endfunction

  function string name();
    return $sformatf("lock loss by %s, 2K 1/32 then 2K 1/%0d", with_noise ? "noise" : "silence",
                     32 >> guard_after);
  endfunction

  // Outputs before the cut step with the sent records and reach the bound,
  // except the last three, whose estimates take pilots of symbols in the cut
  // through the three-symbol data delay. Outputs of windows in the cut (at
  // most LOSS_SYMBOLS) are not judged. After the restart every output reaches
  // the bound again, its tag is past every earlier tag by no more than the
  // windows that fit in the input since plus three per slip, and tags step
  // with the records.
  function void check_runs(string what, int slips);
    int offset_before = 0;
    int offset_after = 0;
    int last_record = -1;
    int last_tag = -1;
    int cut_outputs = 0;
    int spoilt_outputs = 0;
    int after_count = 0;
    int tag;
    int record;
    int expected;
    int step;
    int windows_max;
    int last_before = -1;
    bit have_before = 1'b0;
    bit good;
    analyse();
    foreach (board.items[i]) begin
      tag = tag_of(i);
      record = out_record[i];
      good = record >= 0 && out_mer[i] >= mer_min_db;
      if (i < restart_item) begin
        if (!have_before) begin
          if (!good || record >= cut_record - 3)
            $fatal(1, "%s: first output tag %0d at %.2f dB, bound %.1f dB", what, tag, out_mer[i],
                   mer_min_db);
          offset_before = tag - record;
          have_before = 1'b1;
        end
        expected = tag - offset_before;
        if (expected < cut_record - 3) begin
          if (!good || record != expected)
            $fatal(1, "%s: tag %0d matches sent symbol %0d at %.2f dB, symbol %0d at %.1f dB expected",
                   what, tag, record, out_mer[i], expected, mer_min_db);
          check_frame_fields(i, what);
        end else if (expected < cut_record) begin
          spoilt_outputs++;
          $display("%s: tag %0d, sent symbol %0d, %.2f dB, estimated with pilots of the cut, not judged",
                   what, tag, expected, data_mer(board.items[i], expected));
        end else begin
          cut_outputs++;
          $display("%s: tag %0d is a window in the cut, not judged", what, tag);
        end
        if (expected <= last_before) $fatal(1, "%s: tag %0d does not advance", what, tag);
        last_before = expected;
      end else begin
        if (!good || record < cut_record)
          $fatal(1, "%s: tag %0d after the restart matches sent symbol %0d at %.2f dB, bound %.1f dB",
                 what, tag, record, out_mer[i], mer_min_db);
        if (after_count == 0) begin
          step = tag - last_tag;
          windows_max = int'((record_sample[record] - record_sample[last_before]) /
                             longint'(tx.fft_size)) + 1 + 3 * slips;
          $display("%s: tag steps by %0d across the loss, at most %0d windows and slip moves fit",
                   what, step, windows_max);
          if (step < 1 || step > windows_max)
            $fatal(1, "%s: tag steps by %0d from %0d across the lock loss, 1 to %0d expected", what,
                   step, last_tag, windows_max);
          offset_after = tag - record;
        end else if (tag - record != offset_after || record != last_record + 1) begin
          $fatal(1, "%s: tag %0d holds sent symbol %0d after tag %0d with symbol %0d", what, tag,
                 record, last_tag, last_record);
        end
        check_frame_fields(i, what);
        after_count++;
        last_record = record;
      end
      last_tag = tag;
    end
    if (last_before < cut_record - 4)
      $fatal(1, "%s: the sent symbols before the cut did not leave", what);
    if (cut_outputs > loss_symbols)
      $fatal(1, "%s: %0d windows of the cut left, LOSS_SYMBOLS is %0d", what, cut_outputs,
             loss_symbols);
    if (after_count < OUTPUTS_AFTER)
      $fatal(1, "%s: %0d outputs after the restart", what, after_count);
    $display("%s: %0d outputs judged before the cut, %0d spoilt by it, %0d in it, %0d after the restart",
             what, restart_item - cut_outputs - spoilt_outputs, spoilt_outputs, cut_outputs,
             after_count);
  endfunction

  virtual task body();
    logic [31:0] status;
    logic [31:0] value;
    longint earliest;
    longint latest;
    int slips;
    string what = name();

    build_signal();
    note_records();
    append_gap(gap_periods, with_noise);
    cut_record = source.truth.size();
    if (guard_after == guard) begin
      tx_after = tx;
    end else begin
      tx_after = new();
      tx_after.mode = mode;
      tx_after.guard = guard_after;
      tx_after.constellation = CONST_64QAM;
      tx_after.first_symbol = tx.next_symbol;
      tx_after.pattern_data = 1'b0;
      tx_after.pattern_seed = 1;
      tx_after.configure();
    end
    void'(append_run(tx_after, AFTER));
    acquire_with(32'(1 << IRQ_LOCK_LOSS));

    // Locked on the first run
    while (lock_cycle < 0 || board.items.size() < 3) begin
      if (cut_cycle >= 0) $fatal(1, "%s: the cut came before lock and three outputs", what);
      env.cycles(poll_cycles);
      poll();
    end
    env.read(REG_STATUS, status);
    if (status[2] != mode || status[4:3] != guard || env.vif.mode !== mode ||
        env.vif.guard !== guard)
      $fatal(1, "%s: STATUS 0x%08h, o_mode %0d o_guard %0d before the cut", what, status,
             env.vif.mode, env.vif.guard);

    // Lock falls once LOSS_SYMBOLS windows of the cut have been measured
    wait_lock_fall(what);
    earliest = cut_cycle + longint'(real'(loss_symbols - 1) * period_cycles());
    latest = cut_cycle + longint'(real'(loss_symbols + 4) * period_cycles());
    $display("%s: cut at cycle %0d, lock fell at %0d (%.2f symbol periods), o_irq rose at %0d",
             what, cut_cycle, lock_fall_cycle,
             real'(lock_fall_cycle - cut_cycle) / period_cycles(), irq_rise_cycle);
    if (cut_cycle < 0 || lock_fall_cycle < earliest || lock_fall_cycle > latest)
      $fatal(1, "%s: lock fell at cycle %0d, %0d to %0d expected", what, lock_fall_cycle, earliest,
             latest);
    if (irq_rise_cycle < lock_fall_cycle - 2 || irq_rise_cycle > lock_fall_cycle + 8)
      $fatal(1, "%s: o_irq rose at cycle %0d, lock fell at %0d", what, irq_rise_cycle,
             lock_fall_cycle);

    // Status, counter and clear
    env.read(REG_IRQ_STATUS, value);
    if (!value[IRQ_LOCK_LOSS]) $fatal(1, "%s: IRQ_STATUS 0x%08h after the lock loss", what, value);
    env.expect_reg(REG_CNT_LOSS, 32'h1, {what, ": CNT_LOSS after the loss"});
    env.read(REG_STATUS, status);
    if (status[1] || env.vif.lock) $fatal(1, "%s: STATUS 0x%08h after the loss", what, status);
    if (!env.vif.irq) $fatal(1, "%s: o_irq low with LOCK_LOSS pending and enabled", what);
    env.write(REG_IRQ_STATUS, 32'(1 << IRQ_LOCK_LOSS));
    env.read(REG_IRQ_STATUS, value);
    if (value[IRQ_LOCK_LOSS]) $fatal(1, "%s: LOCK_LOSS not cleared by W1C", what);
    env.cycles(2);
    if (env.vif.irq) $fatal(1, "%s: o_irq high after the clear", what);

    // Reacquisition on the second run
    run_until_enough(what);
    settle();
    env.read(REG_STATUS, status);
    if (!status[1] || !status[5] || status[2] != mode || status[4:3] != guard_after)
      $fatal(1, "%s: STATUS 0x%08h after reacquisition, mode %0d guard %0d sent", what, status,
             mode, guard_after);
    if (env.vif.mode !== mode || env.vif.guard !== guard_after || !env.vif.lock)
      $fatal(1, "%s: o_lock %0d o_mode %0d o_guard %0d after reacquisition", what, env.vif.lock,
             env.vif.mode, env.vif.guard);
    env.expect_reg(REG_CNT_LOSS, 32'h1, {what, ": CNT_LOSS at the end"});
    // The specification checks the pilot phase of every tracked symbol, so
    // windows of the cut may count as slips; only those can
    env.read(REG_CNT_SLIP, value);
    slips = int'(value);
    $display("%s: CNT_SLIP %0d after the cut", what, slips);
    if (slips > gap_periods) $fatal(1, "%s: CNT_SLIP %0d, the cut holds %0d windows", what, slips,
                                    gap_periods);
    env.expect_reg(REG_CNT_DROP, 32'h0, {what, ": CNT_DROP"});
    env.expect_reg(REG_CNT_SYMBOLS, 32'(board.items.size()), {what, ": CNT_SYMBOLS"});
    if (lock_falls != 1 || irq_rises != 1)
      $fatal(1, "%s: lock fell %0d times and o_irq rose %0d times", what, lock_falls, irq_rises);

    check_model(what);
    check_runs(what, slips);
    env.finish();
  endtask
endclass

// Latched TPS frames: the frame in which sync is found and the next one,
// whole, each raising TPS_READY once
class tps_ready_test extends status_test;
  localparam int FRAMES = 2;

  function new(vb_env env);
    super.new(env);
    salt = 45;
    mode = MODE_2K;
    guard = GUARD_1_32;

    // Frame 1 starts 14 symbols into the run, after tracking has started
    first_symbol = SYMBOLS_PER_FRAME - 14;
    signal_symbols = 14 + FRAMES * SYMBOLS_PER_FRAME + 12;
    cycle_limit = longint'(real'(signal_symbols + 6) * 2112.0 * real'(rate_den) /
                           real'(rate_num));
  endfunction

  function int frame_ends();
    int count = 0;
    foreach (board.items[i])
    if (board.items[i].user[16] && int'(board.items[i].user[23:17]) == SYMBOLS_PER_FRAME - 1)
      count++;
    return count;
  endfunction

  virtual function bit enough();
    return tps_bits.size() >= FRAMES && frame_ends() >= FRAMES;
  endfunction

  // Every latched frame against the sent frame whose received symbols give
  // its mask. In the frame where sync is found bit 0 is not valid.
  function int match_frame(int n, string what);
    int sync_frames[$];
    logic [SYMBOLS_PER_FRAME-1:0] want_mask;
    logic [SYMBOLS_PER_FRAME-1:0] want_bits;
    foreach (board.items[i])
    if (board.items[i].user[16] && (i == 0 || !board.items[i-1].user[16]))
      sync_frames.push_back(source.truth[out_record[i]].index / SYMBOLS_PER_FRAME);
    for (int f = first_symbol / SYMBOLS_PER_FRAME;
         f <= (first_symbol + signal_symbols) / SYMBOLS_PER_FRAME; f++) begin
      for (int i = 0; i < SYMBOLS_PER_FRAME; i++) begin
        int index = f * SYMBOLS_PER_FRAME + i;
        want_bits[i] = sent_tps_bit(index);
        want_mask[i] = left(index) && left(index - 1) && !(f inside {sync_frames} && i == 0);
      end
      if (tps_mask[n] == want_mask && ((tps_bits[n] ^ want_bits) & want_mask) == 0) return f;
    end
    $fatal(1, "%s: latched TPS bits %h mask %h match no sent frame with the symbols received",
           what, tps_bits[n], tps_mask[n]);
    return -1;
  endfunction

  virtual task body();
    int drops;
    int frame;
    logic [31:0] word;
    string what = "tps_ready 2K 1/32";
    build_signal();
    acquire_with(32'(1 << IRQ_TPS_READY));
    run_until_enough(what);
    settle();
    check_counters(0, what, drops);
    check_outputs(0, what);
    foreach (tps_bits[n]) begin
      frame = match_frame(n, what);
      $display("%s: TPS frame %0d latched with the expected bits and mask", what, frame);
    end

    // One latch and one interrupt per frame whose last symbol was received in sync
    if (tps_bits.size() != frame_ends() || irq_rises != tps_bits.size())
      $fatal(1, "%s: %0d frames ended in sync, %0d latched, o_irq rose %0d times", what,
             frame_ends(), tps_bits.size(), irq_rises);
    if (tps_mask[FRAMES-1] != '1)
      $fatal(1, "%s: mask %h of the second frame is not whole", what, tps_mask[FRAMES-1]);

    // Registers of the last frame, bit s in bit s mod 32 of word s / 32
    for (int w = 0; w < 3; w++) begin
      word = '0;
      for (int i = 32 * w; i < SYMBOLS_PER_FRAME && i < 32 * w + 32; i++)
        word[i%32] = sent_tps_bit(frame * SYMBOLS_PER_FRAME + i);
      env.expect_reg(REG_TPS_BITS0 + 16'(4 * w), word, {what, ": TPS_BITS of the last frame"});
      env.expect_reg(REG_TPS_MASK0 + 16'(4 * w), (w == 2) ? 32'hF : 32'hFFFF_FFFF,
                     {what, ": TPS_MASK of the last frame"});
    end
    $display("%s: %0d frames latched, each with one TPS_READY", what, tps_bits.size());
    env.finish();
  endtask
endclass

// Two branches with their own channels. Maximum-ratio combining of perfect
// estimates gives every carrier the SNR of |H_0|^2 + |H_1|^2, which is never
// below that of either branch, so the combined MER is at least the better
// branch's zero-forcing MER. The pilot-based estimates add error power: an LS
// pilot at 4/3 amplitude carries 9/16 of the noise, and interpolation does not
// raise it, so the error grows by at most a factor of 1.56 (1.9 dB). We allow
// 3 dB. A dead branch (silent input) must leave lock and the output of the
// other branch intact.
class diversity_test extends path_test;
  localparam real MRC_MARGIN_DB = 3.0;
  localparam int DEAD_FROM = 20;

  // Records around the death whose estimates mix pilots from both sides
  localparam int SETTLE = 3;
  int dead_symbols;
  longint lock_lost_cycle = -1;

  function new(vb_env env, int dead_symbols);
    super.new(env, MODE_2K, dead_symbols > 0 ? GUARD_1_32 : GUARD_1_8, 2);
    this.dead_symbols = dead_symbols;
    salt = 51 + int'(dead_symbols > 0);
    if (dead_symbols > 0) begin
      signal_symbols = DEAD_FROM + dead_symbols + 14;
      cycle_limit = longint'(real'(signal_symbols + 6) * 2112.0 * real'(rate_den) /
                             real'(rate_num));
    end
  endfunction

  virtual function string name();
    if (dead_symbols > 0) return $sformatf("dead branch for %0d symbols", dead_symbols);
    return "combining 2K 1/8";
  endfunction

  virtual function bit enough();
    analyse();
    if (dead_symbols == 0) return board.items.size() >= outputs_wanted;
    foreach (out_record[i]) if (out_record[i] >= DEAD_FROM + dead_symbols) return 1'b1;

    // Outputs that match no record still count towards the run
    return board.items.size() > 0 &&
        board.items.size() >= DEAD_FROM + dead_symbols - out_record[0] + 1;
  endfunction

  // Zero-forcing MER of a perfect estimate, branch -1 for both combined
  function real ideal_mer(int record, int branch);
    vb_symbol_truth truth = source.truth[record];
    real noise = 10.0 ** (-channel.snr_db / 10.0);
    real sum = 0.0;
    real power;
    real re;
    real im;
    int count = 0;
    foreach (truth.kind[k]) begin
      if (truth.kind[k] != CARRIER_DATA) continue;
      power = 0.0;
      for (int b = 0; b < env.branches; b++) begin
        if (branch >= 0 && b != branch) continue;
        source.channels[b].symbol_response(record, tx.bin_of(k), re, im);
        power += re * re + im * im;
      end
      sum += noise / power;
      count++;
    end
    return -10.0 * $log10(sum / real'(count));
  endfunction

  virtual task body();
    int drops;
    int record;
    int offset;
    real best;
    real bound;
    logic [31:0] status;
    logic [1:0] branches_before = '0;
    string what = name();
    if (env.branches != 2) $fatal(1, "%s needs the two-branch build", what);

    build_signal();
    if (dead_symbols > 0) begin
      for (int n = source.truth[DEAD_FROM].start_sample; n < env.ddc.queued[1].size(); n++)
        env.ddc.queued[1][n] = '0;
      $display("%s: branch 1 silent from sent symbol %0d", what, DEAD_FROM);
    end
    check_comparison();
    env.reset($urandom_range(1, 12));
    @(posedge env.vif.clk);
    load_tables();
    env.write(REG_LOCK_CTRL, {8'd8, 8'd4, 16'(status_test::QUALITY_THRESH)});
    start_watch();
    fork
      forever begin
        @(posedge env.vif.clk);
        if (lock_cycle >= 0 && !env.vif.lock && lock_lost_cycle < 0)
          lock_lost_cycle = longint'(env.vif.cycle);
      end
    join_none
    enable(ctrl_value());
    start_signal();

    // Both branches above the quality threshold while both are alive
    while (!enough()) begin
      if (!signal_left()) begin
        report_state(what);
        $fatal(1, "%s: the signal ran out with %0d symbols out", what, board.items.size());
      end
      env.cycles(poll_cycles);
      poll();
      if (lock_cycle >= 0 && env.ddc.accepted < source.truth[DEAD_FROM].start_sample) begin
        env.read(REG_STATUS, status);
        branches_before |= status[13:12];
      end
    end
    settle();
    if (lock_lost_cycle >= 0) $fatal(1, "%s: lock fell at cycle %0d", what, lock_lost_cycle);
    check_counters(0, what, drops);
    if (drops != 0) $fatal(1, "%s: %0d windows dropped", what, drops);
    check_model(what);
    env.read(REG_STATUS, status);
    if (branches_before != 2'b11)
      $fatal(1, "%s: STATUS.BRANCH_OK never showed both branches while both were alive", what);
    if (dead_symbols > 0 && status[13:12] != 2'b01)
      $fatal(1, "%s: STATUS.BRANCH_OK %b with branch 1 dead", what, status[13:12]);

    // The sent record of every output follows from its tag, then its MER is
    // judged and the record it matches best must be that one
    offset = tag_of(0) - out_record[0];
    foreach (board.items[i]) begin
      real mer;
      record = tag_of(i) - offset;
      if (record < 0 || record >= source.truth.size())
        $fatal(1, "%s: tag %0d is outside the signal", what, tag_of(i));
      mer = data_mer(board.items[i], record);
      best = ideal_mer(record, 0);
      if (dead_symbols == 0 && ideal_mer(record, 1) > best) best = ideal_mer(record, 1);
      bound = best - MRC_MARGIN_DB;
      if (bound < mer_min_db) bound = mer_min_db;
      $display(
          "%s: tag %0d, sent symbol %0d, MER %.2f dB, perfect-estimate MER %.2f and %.2f dB per branch, %.2f dB combined, bound %.2f dB",
          what, tag_of(i), record, mer, ideal_mer(record, 0), ideal_mer(record, 1),
          ideal_mer(record, -1), bound);
      if (dead_symbols > 0 && record >= DEAD_FROM - SETTLE && record <= DEAD_FROM + SETTLE) begin
        $display("%s: tag %0d is within %0d symbols of the death, not judged", what, tag_of(i),
                 SETTLE);
        continue;
      end
      if (mer < bound)
        $fatal(1, "%s: tag %0d, sent symbol %0d, at %.2f dB, bound %.2f dB", what, tag_of(i), record,
               mer, bound);
      if (out_record[i] != record)
        $fatal(1, "%s: tag %0d matches sent symbol %0d best, %0d expected", what, tag_of(i),
               out_record[i], record);
      check_frame_fields(i, what);
    end
    env.finish();
  endtask

  function void check_frame_fields(int i, string what);
    logic [31:0] user = board.items[i].user;
    vb_symbol_truth truth = source.truth[out_record[i]];
    if (!user[16]) return;
    if (int'(user[23:17]) != truth.symbol_in_frame)
      $fatal(1, "%s: tag %0d has symbol index %0d, sent symbol has %0d", what, tag_of(i),
             user[23:17], truth.symbol_in_frame);
  endfunction
endclass

// Reset while a symbol is on the output, an APB write in the first cycle
// after it, then a restart on the tables loaded before the reset
class reset_running_test extends vb_datapath_test;
  int outputs_wanted;

  function new(vb_env env);
    super.new(env);
    salt = 61;
    check_restarts = 1'b1;
    guard = GUARD_1_32;
    first_symbol = 48;
    signal_symbols = 48;
    cycle_limit = longint'(real'(signal_symbols + 8) * 2112.0 * real'(rate_den) /
                           real'(rate_num));
  endfunction

  virtual function bit enough();
    return board.items.size() >= outputs_wanted;
  endfunction

  virtual task body();
    int continual[$];
    int tps[$];
    int length;
    int at_reset;
    int record;
    int last;
    int offset;
    longint wait_start;
    longint accepted_at_reset;
    string what = "reset_running";

    acquire();

    // The model follows one run from reset, so it is left out here; the
    // output is judged against the transmitted points
    model = null;
    outputs_wanted = 3;
    run_until_enough(what);

    // Reset in mid-symbol
    env.monitor.ready_percent = 5;
    wait_start = longint'(env.vif.cycle);
    while (open_carriers < 20) begin
      @(posedge env.vif.clk);
      if (longint'(env.vif.cycle) - wait_start > longint'(4.0 * period_cycles()))
        $fatal(1, "%s: no symbol started on the output", what);
    end
    at_reset = board.items.size();
    length = $urandom_range(1, 12);
    env.vif.rst_n <= 1'b0;
    repeat (length) begin
      @(posedge env.vif.clk);
      if (env.vif.pready !== 1'b0 || env.vif.m_tvalid !== 1'b0)
        $fatal(1, "%s: pready %b tvalid %b in reset", what, env.vif.pready, env.vif.m_tvalid);
    end
    env.vif.rst_n <= 1'b1;
    env.write(REG_IRQ_ENABLE, 32'h6);
    env.expect_reg(REG_IRQ_ENABLE, 32'h6, "IRQ_ENABLE written in the first cycle after reset");
    env.write(REG_IRQ_ENABLE, 32'h0);
    accepted_at_reset = env.ddc.accepted;
    open_carriers = 0;
    env.monitor.ready_percent = 70;
    board.segment++;
    env.check_reset_values($sformatf("%s after a %0d-cycle reset", what, length));
    if (board.items.size() != at_reset) $fatal(1, "%s: the open symbol completed", what);

    // Tables kept their contents
    read_positions(continual, tps);
    foreach (continual[n])
      env.expect_reg(TBL_CP_BASE + 16'(4 * n), 32'(continual[n]), "continual pilot after reset");
    foreach (tps[n]) env.expect_reg(TBL_TPS_BASE + 16'(4 * n), 32'(tps[n]), "TPS carrier after reset");
    env.write(REG_TABLE_SIZE, {9'b0, 7'(tps.size()), 8'b0, 8'(continual.size())});
    env.write(REG_SCALE, 32'(ref_scale) & 32'h3F);

    // Restart on the running signal
    lock_cycle = -1;
    drops_at_lock = -1;
    enable(ctrl_value());
    outputs_wanted = at_reset + 4;
    run_until_enough(what);
    settle();
    analyse();

    // Tags restart with the windows since reset and then step with the records
    last = -1;
    for (int i = 0; i < board.items.size(); i++) begin
      record = out_record[i];
      if (record < 0 || out_mer[i] < mer_min_db)
        $fatal(1, "%s: tag %0d at %.2f dB, bound %.1f dB", what, tag_of(i), out_mer[i], mer_min_db);
      if (i == at_reset) begin
        if (longint'(tag_of(i)) > (env.ddc.accepted - accepted_at_reset) / 2048 + 1)
          $fatal(1, "%s: first tag after reset is %0d", what, tag_of(i));
        last = -1;
      end
      if (last < 0) offset = tag_of(i) - record;
      else if (tag_of(i) - record != offset || record != last + 1)
        $fatal(1, "%s: tag %0d holds sent symbol %0d after symbol %0d", what, tag_of(i), record,
               last);
      last = record;
    end
    env.expect_reg(REG_CNT_SYMBOLS, 32'(board.items.size() - at_reset), {what, ": CNT_SYMBOLS"});
    env.expect_reg(REG_CNT_LOSS, 32'h0, {what, ": CNT_LOSS"});
    $display("%s: %0d outputs before the reset, %0d after, first tag after it %0d", what, at_reset,
             board.items.size() - at_reset, tag_of(at_reset));
    env.finish();
  endtask
endclass

function automatic vb_test create_status_test(string name, vb_env env);
  lock_loss_test lock_loss;
  tps_ready_test tps_ready;
  diversity_test diversity;
  reset_running_test reset_running;
  case (name)
    "lock_loss": lock_loss = new(env, 1'b0, GUARD_1_32);
    "lock_loss_guard": lock_loss = new(env, 1'b1, GUARD_1_8);
    "tps_ready": tps_ready = new(env);
    "mrc_2k_g8": diversity = new(env, 0);
    "dead_branch": diversity = new(env, 12);
    "dead_branch_long": diversity = new(env, 200);
    "reset_running": reset_running = new(env);
    default: return null;
  endcase
  if (lock_loss != null) return lock_loss;
  if (tps_ready != null) return tps_ready;
  if (diversity != null) return diversity;
  return reset_running;
endfunction
