// Tap list, interpolation centre and window placement against a model of the loops chapter
module tb_place;

  import vb_pkg::*;
  import vb_loops_pkg::*;

  localparam int NB = 2;
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int BACKOFF = 16;
  localparam int MARGIN = 24;
  localparam int SAMPLE_SPACING = 2;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = !clk;

  // Window timing
  logic arm;
  logic disarm;
  logic valid;
  logic sym_start;
  fft_mode_e mode;
  guard_e guard;
  logic armed;
  logic win_start;
  logic [FFT_LOG2_MAX-1:0] win_offset;
  logic start_valid;
  logic [FFT_LOG2_MAX-1:0] start_offset;

  // Tap list
  logic taps_on;
  logic taps_next;
  logic [NB-1:0] search_start;
  logic search_grid;
  logic [NB-1:0] search_done;
  sym_desc_t search_desc;
  logic signed [TAU_W-1:0] search_tau_c;
  logic [NB-1:0] commit;
  logic [NB-1:0][FFT_LOG2_MAX-1:0] commit_delay;
  logic [NB-1:0] branch_ok;
  logic keep;
  logic [FFT_LOG2_MAX-1:0] keep_offset;
  logic [TAG_W-1:0] keep_tag;
  logic [RAMP_W-1:0] keep_ramp;
  logic signed [TAU_W-1:0] list_target;
  logic list_new;
  logic list_valid;
  logic [TAG_W-1:0] list_tag;
  logic [EPOCH_W-1:0] list_epoch;
  fft_mode_e list_mode;
  logic [FFT_LOG2_MAX-1:0] list_offset;
  logic signed [TAU_W-1:0] list_earliest;
  logic signed [TAU_W-1:0] list_latest;
  logic [TAP_W-1:0] list_count;
  logic signed [TAU_W-1:0] tau_c;
  logic signed [TAU_W-1:0] tau_c_1d;

  // Alias trial
  logic alias_pending;
  logic alias_armed;
  logic [ALIAS_FROM_W-1:0] alias_from;
  logic alias_done;
  logic alias_wins;

  vb_loops_place #(
      .NUM_BRANCHES(NB)
  ) u_place (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_clear        (disarm),
      .i_taps_on      (taps_on),
      .i_taps_next    (taps_next),
      .i_backoff      (12'(BACKOFF)),
      .i_start_valid  (start_valid),
      .i_start_offset (start_offset),
      .i_mode         (mode),
      .i_guard        (guard),
      .i_search_start (search_start),
      .i_search_grid  (search_grid),
      .i_search_done  (search_done),
      .i_search_desc  (search_desc),
      .i_search_tau_c (search_tau_c),
      .i_commit       (commit),
      .i_commit_delay (commit_delay),
      .i_branch_ok    (branch_ok),
      .o_alias_pending(alias_pending),
      .o_alias_armed  (alias_armed),
      .o_alias_from   (alias_from),
      .i_alias_done   (alias_done),
      .i_alias_wins   (alias_wins),
      .i_keep         (keep),
      .i_keep_offset  (keep_offset),
      .i_keep_tag     (keep_tag),
      .i_keep_ramp    (keep_ramp),
      .o_list_new     (list_new),
      .o_list_valid   (list_valid),
      .o_list_tag     (list_tag),
      .o_list_epoch   (list_epoch),
      .o_list_mode    (list_mode),
      .o_list_offset  (list_offset),
      .o_list_earliest(list_earliest),
      .o_list_latest  (list_latest),
      .o_list_count   (list_count),
      .o_list_target  (list_target),
      .o_tau_c        (tau_c),
      .o_tau_c_1d     (tau_c_1d)
  );

  vb_loops_window u_window (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_arm          (arm),
      .i_disarm       (disarm),
      .i_valid        (valid),
      .i_sym_start    (sym_start),
      .i_mode         (mode),
      .i_guard        (guard),
      .i_backoff      (12'(BACKOFF)),
      .i_margin       (12'(MARGIN)),
      .i_taps_on      (taps_on),
      .i_list_new     (list_new),
      .i_list_mode    (list_mode),
      .i_list_offset  (list_offset),
      .i_list_earliest(list_target),
      .o_armed        (armed),
      .o_win_start    (win_start),
      .o_win_offset   (win_offset),
      .o_start_valid  (start_valid),
      .o_start_offset (start_offset)
  );

  // Model state
  int useful;
  int guard_samples;
  int half_span;
  int kept_offsets[$];
  int kept_tags[$];
  int kept_ramps[$];
  int model_drift = 0;
  int target = -1;
  int centre_abs = -1;
  int mid_abs = -1;
  int errors = 0;

  // Alias model of the held list
  bit model_armed = 1'b0;
  int model_group_first;
  int model_rest_last;
  int model_offset;
  int model_count;
  int grid_span;

  // Samples since the last window start, window periods and their moves
  int sample_count = 0;
  int windows = 0;
  int period_seen[$];
  int offset_seen[$];

  function automatic int wrap(int value);
    int m = value % useful;
    if (m < 0) m += useful;
    return (m >= useful / 2) ? m - useful : m;
  endfunction

  function automatic int modn(int value);
    int m = value % useful;
    return (m < 0) ? m + useful : m;
  endfunction

  task automatic fail(string text);
    $display("ERROR: %s", text);
    errors++;
    if (errors >= 4) $fatal(1, "tb_place: too many errors");
  endtask

  task automatic set_mode(fft_mode_e new_mode, guard_e new_guard);
    mode = new_mode;
    guard = new_guard;
    useful = (new_mode == MODE_8K) ? 8192 : 2048;
    guard_samples = useful >> (5 - int'(new_guard));
    grid_span = (new_mode == MODE_8K) ? 2731 : 683;
    half_span = grid_span / 2;
  endtask

  // A sample every other cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      valid <= 1'b0;
      sample_count = 0;
    end else begin
      valid <= !valid;
      if (win_start) begin
        if (windows > 0) period_seen.push_back(sample_count);
        offset_seen.push_back(int'(win_offset));
        windows++;
        sample_count = 0;
      end
      if (valid) sample_count++;
    end
  end

  // The guard correlator gives only the start that fixes the first window,
  // so it never asks for a move
  logic start_sent = 1'b0;

  always @(posedge clk) begin
    if (!armed) start_sent <= 1'b0;
    else if (sym_start) start_sent <= 1'b1;
  end

  assign sym_start = valid && armed && !start_sent;

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_windows(int n);
    int last_window = windows + n;
    while (windows < last_window) @(posedge clk);
  endtask

  // One grid search on both branches; delays[b] are the committed indices of branch b
  task automatic search(int tag, int offset, int centre, int delays0[$], int delays1[$],
                        bit clear_midway = 1'b0);
    @(posedge clk);
    model_drift = drift_of(tag);
    search_desc <= '0;
    search_desc.tag <= 16'(tag);
    search_desc.epoch <= 4'(tag % 16);
    search_desc.win_offset <= 13'(offset);
    search_desc.mode <= mode;
    search_desc.guard <= guard;
    search_tau_c <= 14'(centre);
    search_grid <= 1'b1;
    search_start <= '1;
    @(posedge clk);
    search_start <= '0;
    wait_cycles(5);
    for (int i = 0; i < 32; i++) begin
      if (i >= delays0.size() && i >= delays1.size()) break;
      commit <= {i < delays1.size(), i < delays0.size()};
      commit_delay[0] <= (i < delays0.size()) ? 13'(delays0[i]) : '0;
      commit_delay[1] <= (i < delays1.size()) ? 13'(delays1[i]) : '0;
      @(posedge clk);
      commit <= '0;
      wait_cycles(7);
    end
    if (clear_midway) begin
      disarm <= 1'b1;
      @(posedge clk);
      disarm <= 1'b0;
    end
    search_done <= 2'b01;
    @(posedge clk);
    search_done <= '0;
    wait_cycles(3);
    search_done <= 2'b10;
    @(posedge clk);
    search_done <= '0;
    wait_cycles(12);
  endtask

  // Drift that the timing ramp of the searched symbol hides, from the last
  // four kept symbols since the last clear
  function automatic int drift_of(int tag);
    int shift = (mode == MODE_8K) ? 15 : 17;
    longint ramp;
    for (int i = 0; i < kept_tags.size() && i < 4; i++) begin
      if (kept_tags[i] == (tag & 16'hffff)) begin
        ramp = longint'(kept_ramps[i]);
        return -int'((ramp + (longint'(1) << (shift - 1))) >>> shift);
      end
    end
    return 0;
  endfunction

  always @(posedge clk) begin
    if (disarm) begin
      kept_tags.delete();
      kept_ramps.delete();
    end
  end

  // Expected list of one search, from the loops chapter
  task automatic expect_list(int offset, int centre, int delays0[$], int delays1[$], bit use0,
                             bit use1, int tag);
    int first = 1 << 20;
    int last = -(1 << 20);
    int count = 0;
    int s = centre - half_span;
    int p;
    int positions[$];
    int group_first;
    int rest_last;
    bit rest_found = 1'b0;
    bit armed_want;
    if (use0)
      foreach (delays0[i]) begin
        p = s + modn(delays0[i] - s);
        positions.push_back(p);
        if (p < first) first = p;
        if (p > last) last = p;
        count++;
      end
    if (use1)
      foreach (delays1[i]) begin
        p = s + modn(delays1[i] - s);
        positions.push_back(p);
        if (p < first) first = p;
        if (p > last) last = p;
        count++;
      end

    // Alias group: every tap within ALIAS_NEAR of the latest, and the latest tap before it
    group_first = last;
    foreach (positions[i]) begin
      if (positions[i] >= last - ALIAS_NEAR) begin
        if (positions[i] < group_first) group_first = positions[i];
      end else if (!rest_found || positions[i] > rest_last) begin
        rest_last  = positions[i];
        rest_found = 1'b1;
      end
    end
    armed_want = rest_found && (group_first - rest_last >= grid_span - guard_samples);
    if (alias_armed !== armed_want)
      fail($sformatf("list of tag %0d: alias armed %0b, expected %0b", tag, alias_armed,
                     armed_want));
    else if (armed_want && int'(alias_from) != group_first - s)
      fail($sformatf("list of tag %0d: alias from %0d, expected %0d", tag, alias_from,
                     group_first - s));
    else if (armed_want)
      $display("list of tag %0d: armed, group from %0d, rest up to %0d", tag, group_first,
               rest_last);
    model_armed = armed_want;
    model_group_first = group_first;
    model_rest_last = rest_last;
    model_offset = offset;
    model_count = count;
    if (!list_valid) begin
      fail($sformatf("no list after the search of tag %0d", tag));
      return;
    end
    if (int'(list_earliest) != first || int'(list_latest) != last || int'(list_count) != count ||
        int'(list_tag) != tag || int'(list_offset) != offset || list_mode != mode)
      fail($sformatf(
           "list of tag %0d: earliest %0d latest %0d count %0d offset %0d, expected %0d %0d %0d %0d",
           list_tag,
           list_earliest,
           list_latest,
           list_count,
           list_offset,
           first,
           last,
           count,
           offset
           ));
    model_place(tag, offset, first, last);
  endtask

  // Target and centres of a list, from the loops chapter
  task automatic model_place(int tag, int offset, int first, int last);
    int mid;
    int low;
    int high;
    int c;
    target = modn(offset + first + model_drift - MARGIN);
    mid = (first + last) >>> 1;
    low = first + guard_samples - half_span + 1;
    high = first + half_span - 1;
    c = (mid < low) ? low : (mid > high) ? high : mid;
    centre_abs = modn(offset + c);
    mid_abs = modn(offset + mid);
    $display("list of tag %0d: taps %0d to %0d, drift %0d, centre %0d, target offset %0d", tag,
             first, last, model_drift, c, target);
    if (int'(list_target) != first + model_drift)
      fail($sformatf("list of tag %0d: target tap %0d, expected %0d", tag, list_target,
                     first + model_drift));
  endtask

  // Trial result from the sequencer. A winning trial moves the group one span
  // earlier, and a result for a list that is not armed changes nothing.
  int list_new_count = 0;

  always @(posedge clk) if (list_new) list_new_count++;

  task automatic trial_result(bit wins, int tag);
    int first;
    int last;
    int offers = list_new_count;
    bit fresh;
    @(posedge clk);
    alias_done <= 1'b1;
    alias_wins <= wins;
    @(posedge clk);
    alias_done <= 1'b0;
    alias_wins <= 1'b0;
    wait_cycles(10);
    fresh = (list_new_count != offers);
    if (alias_armed) fail($sformatf("tag %0d: list still armed after a trial result", tag));
    if (model_armed && wins) begin
      // The moved list keeps the drift of its search
      first = model_group_first - grid_span;
      last  = model_rest_last;
      if (!fresh) fail($sformatf("tag %0d: moved list not offered again", tag));
      model_place(tag, model_offset, first, last);
    end else begin
      if (fresh) fail($sformatf("tag %0d: list offered again without a winning trial", tag));
      first = int'(list_earliest);
      last  = int'(list_latest);
    end
    if (!list_valid || int'(list_earliest) != first || int'(list_latest) != last ||
        int'(list_count) != model_count || int'(list_offset) != model_offset)
      fail($sformatf("tag %0d after the trial: list %0d to %0d count %0d, expected %0d to %0d",
                     tag, list_earliest, list_latest, list_count, first, last));
    model_armed = 1'b0;
  endtask

  task automatic kept(int offset, int tag = -1, int ramp = 0);
    @(posedge clk);
    keep <= 1'b1;
    keep_offset <= 13'(offset);
    keep_tag <= 16'(tag);
    keep_ramp <= 28'(ramp);
    @(posedge clk);
    keep <= 1'b0;
    kept_offsets.push_front(offset);
    kept_tags.push_front(tag & 16'hffff);
    kept_ramps.push_front(ramp);
    wait_cycles(8);
  endtask

  task automatic expect_tau_c(string what);
    int want;
    int raise = guard_samples - half_span + 1;
    int oldest;
    int backoff_centre;
    wait_cycles(8);

    // The only symbol start falls at the back-off of window offset 0, so
    // without a list the centre is the back-off less the oldest kept offset
    oldest = (kept_offsets.size() >= 4) ? kept_offsets[3] : 0;
    backoff_centre = start_sent ? wrap(BACKOFF - oldest) : BACKOFF;
    if (!taps_on && !taps_next) want = backoff_centre;
    else if (centre_abs < 0) want = (raise > 0) ? backoff_centre + raise : backoff_centre;
    else want = wrap(centre_abs - oldest);
    if (int'(tau_c) != want) fail($sformatf("%s: tau_c %0d, expected %0d", what, tau_c, want));
    else $display("%s: tau_c %0d", what, tau_c);

    // Centre of the kept estimate, the list middle without the clamp
    if (centre_abs < 0) want = backoff_centre;
    else want = wrap(mid_abs - oldest);
    if (int'(tau_c_1d) != want)
      fail($sformatf("%s: unclamped tau_c %0d, expected %0d", what, tau_c_1d, want));
    else $display("%s: unclamped tau_c %0d", what, tau_c_1d);
  endtask

  // Every period after the list: its move is the error to the target clipped
  // to a quarter guard, and the offset follows
  task automatic expect_moves(string what, int periods);
    int step_max = guard_samples / 4;
    int first = offset_seen.size();
    int offset;
    int error;
    int move;
    wait_windows(periods);
    for (int w = first; w < offset_seen.size() - 1; w++) begin
      offset = offset_seen[w];
      error  = wrap(target - offset);
      move   = (error > step_max) ? step_max : (error < -step_max) ? -step_max : error;
      if (period_seen[w] != useful + guard_samples + move)
        fail($sformatf(
             "%s: window %0d lasts %0d samples, expected %0d",
             what,
             w,
             period_seen[w],
             useful + guard_samples + move
             ));
      if (offset_seen[w+1] != modn(offset + move))
        fail($sformatf(
             "%s: window %0d offset %0d, expected %0d",
             what,
             w + 1,
             offset_seen[w+1],
             modn(
                 offset + move
             )
             ));
    end
    if (offset_seen[$] != target)
      fail($sformatf(
           "%s: window offset %0d after %0d periods, target %0d",
           what,
           offset_seen[$],
           periods,
           target
           ));
    else $display("%s: window offset %0d reached", what, offset_seen[$]);
  endtask

  initial begin
    int none[$];
    int list0[$];
    int list1[$];
    int offset;
    int target_kept;

    rst_n = 1'b0;
    arm = 1'b0;
    disarm = 1'b0;
    taps_on = 1'b0;
    taps_next = 1'b0;
    search_start = '0;
    search_grid = 1'b0;
    search_done = '0;
    search_desc = '0;
    search_tau_c = '0;
    commit = '0;
    commit_delay = '0;
    branch_ok = '1;
    keep = 1'b0;
    keep_offset = '0;
    alias_done = 1'b0;
    alias_wins = 1'b0;
    set_mode(MODE_2K, GUARD_1_8);
    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(2);

    // Tap cap 0: the back-off is the centre
    expect_tau_c("tap cap 0");
    @(posedge clk);
    arm <= 1'b1;
    @(posedge clk);
    arm <= 1'b0;
    wait_windows(3);
    taps_next = 1'b1;
    expect_tau_c("tap cap programmed, not yet applied");
    taps_on = 1'b1;
    expect_tau_c("taps on, no list");

    // Pre-echo 48 samples before the main path at the back-off, found at the end of the buffer
    for (int k = 0; k < 4; k++) kept(int'(win_offset));
    offset = int'(win_offset);
    list0  = '{16, 2048 - 32, 116};
    list1  = '{16, 2048 - 30};
    search(7, offset, BACKOFF, list0, list1);
    expect_list(offset, BACKOFF, list0, list1, 1, 1, 7);
    expect_tau_c("pre-echo list, symbol interpolated in the list's own timing");
    expect_moves("pre-echo", 4);

    // The same channel, seen from a window captured before the move and
    // from one after it: the target stays
    search(8, offset, BACKOFF, list0, none);
    if (target != modn(offset - 32 - MARGIN)) fail("target of an older window differs");
    list0 = '{MARGIN + 48, MARGIN, MARGIN + 148};
    search(9, modn(offset - 56), BACKOFF, list0, none);
    if (target != modn(offset - 32 - MARGIN)) fail("target of a moved window differs");
    expect_moves("lists of older and moved windows", 2);
    kept(offset);
    for (int k = 0; k < 3; k++) kept(int'(win_offset));
    expect_tau_c("oldest kept symbol from before the move");
    kept(int'(win_offset));
    expect_tau_c("four kept symbols at the new offset");

    // A drift hidden by the timing ramp of the searched symbol moves the
    // target but neither the list nor the centre: 3.5 samples later rounds
    // to 4, and a searched symbol that is not among the last four kept gives
    // none
    offset = int'(win_offset);
    kept(offset, 40, 7 << 16);
    kept(offset, 41, -(21 << 15));
    kept(offset, 42, 5 << 17);
    kept(offset, 43, 1 << 16);
    list0 = '{MARGIN + 10, MARGIN + 60};
    search(40, offset, BACKOFF, list0, none);
    expect_list(offset, BACKOFF, list0, none, 1, 0, 40);
    if (model_drift != -4) fail($sformatf("model drift %0d for tag 40", model_drift));
    expect_tau_c("drifted list, centre without the drift");
    expect_moves("drift of 3.5 samples", 3);
    search(41, int'(win_offset), BACKOFF, list0, none);
    expect_list(int'(win_offset), BACKOFF, list0, none, 1, 0, 41);
    if (model_drift != 5) fail($sformatf("model drift %0d for tag 41", model_drift));
    expect_moves("drift of -5.25 samples", 3);
    search(39, int'(win_offset), BACKOFF, list0, none);
    expect_list(int'(win_offset), BACKOFF, list0, none, 1, 0, 39);
    if (model_drift != 0) fail($sformatf("model drift %0d for tag 39", model_drift));
    expect_moves("searched symbol no longer kept", 3);
    for (int k = 0; k < 4; k++) kept(int'(win_offset));

    // A branch below the lock threshold is left out of the list
    branch_ok = 2'b01;
    offset = int'(win_offset);
    list0 = '{MARGIN, MARGIN + 100};
    list1 = '{2048 - 30};
    search(10, offset, 300, list0, list1);
    expect_list(offset, 300, list0, list1, 1, 0, 10);
    branch_ok = 2'b00;
    search(11, offset, 300, list0, list1);
    expect_list(offset, 300, list0, list1, 1, 1, 11);
    branch_ok = 2'b11;

    // A pre-echo 150 samples early takes three periods at a quarter guard each
    offset = int'(win_offset);
    list0 = '{16, 2048 - 134};
    search(12, offset, BACKOFF, list0, none);
    expect_list(offset, BACKOFF, list0, none, 1, 0, 12);
    expect_moves("pre-echo beyond a quarter guard", 4);

    // A wide list keeps the centre where the span covers a guard from the earliest tap
    set_mode(MODE_2K, GUARD_1_4);
    wait_windows(2);
    offset = int'(win_offset);
    list0  = '{2048 - 41, 641};
    search(13, offset, 300, list0, none);
    expect_list(offset, 300, list0, none, 1, 0, 13);
    for (int k = 0; k < 4; k++) kept(offset);
    expect_tau_c("wide list in 1/4, clamped from above");
    list0 = '{MARGIN};
    search(14, offset, 200, list0, none);
    expect_list(offset, 200, list0, none, 1, 0, 14);
    expect_tau_c("single path in 1/4, clamped from below");
    if (int'(tau_c_1d) != MARGIN || int'(tau_c) == MARGIN)
      fail($sformatf("single path at %0d in 1/4: centres %0d and %0d", MARGIN, tau_c, tau_c_1d));

    // Every grid search empties the list, and a search without taps leaves it empty
    search_grid  <= 1'b1;
    search_start <= '1;
    @(posedge clk);
    search_start <= '0;
    @(posedge clk);
    if (list_valid) fail("list still valid after a grid search started");
    wait_cycles(10);
    search_done <= '1;
    @(posedge clk);
    search_done <= '0;
    wait_cycles(10);
    if (list_valid || list_new) fail("a search without taps gave a list");

    // A restart empties the list, and a search running through it is ignored
    list0 = '{MARGIN, MARGIN + 40};
    search(15, offset, 200, list0, none);
    if (!list_valid) fail("no list before the restart");
    target_kept = target;
    list0 = '{2048 - 100};
    search(16, offset, 200, list0, none, 1'b1);
    if (list_valid) fail("a search running through a restart gave a list");
    if (int'(tau_c) != BACKOFF + guard_samples - half_span + 1)
      fail($sformatf("centre %0d after the restart, no-list rule expected", tau_c));
    if (target_kept != target) fail("model target changed");

    // The window timing restarts from a fresh arm; a list from before can not move it
    @(posedge clk);
    arm <= 1'b1;
    @(posedge clk);
    arm <= 1'b0;
    windows = 0;
    period_seen.delete();
    offset_seen.delete();
    kept_offsets.delete();
    centre_abs = -1;
    wait_windows(4);
    foreach (period_seen[w])
    if (period_seen[w] != useful + guard_samples)
      fail($sformatf("window %0d after the restart lasts %0d samples", w, period_seen[w]));

    // A tap cap of 0 empties the list and hands back the centre
    list0 = '{MARGIN};
    search(17, int'(win_offset), 200, list0, none);
    if (!list_valid) fail("no list after the restart");
    taps_on = 1'b0;
    centre_abs = -1;
    wait_cycles(4);
    if (list_valid) fail("list still valid with the tap cap at 0");
    expect_tau_c("tap cap at 0, still programmed above 0");
    taps_next = 1'b0;
    expect_tau_c("tap cap back to 0");

    // Symbols captured 100 samples later than the start hold the path 100
    // samples earlier
    for (int k = 0; k < 4; k++) kept(100);
    expect_tau_c("tap cap 0, kept symbols 100 samples later");
    taps_next = 1'b1;
    expect_tau_c("tap cap programmed, kept symbols 100 samples later");
    taps_next = 1'b0;

    // In 1/4 a programmed cap already moves the centre off the back-off, so
    // that the first search does not run around it
    set_mode(MODE_2K, GUARD_1_4);
    taps_next = 1'b1;
    expect_tau_c("1/4, tap cap programmed, not yet applied");
    if (int'(tau_c) == BACKOFF) fail("centre at the back-off with a tap cap programmed in 1/4");

    // Alias trial in 8K with a 1/4 guard: a pre-echo 1,000 samples before the
    // main path at the back-off is committed as two taps at its alias
    set_mode(MODE_8K, GUARD_1_4);
    @(posedge clk);
    arm <= 1'b1;
    @(posedge clk);
    arm <= 1'b0;
    windows = 0;
    period_seen.delete();
    offset_seen.delete();
    kept_offsets.delete();
    centre_abs = -1;
    taps_on = 1'b1;
    wait_windows(2);
    offset = int'(win_offset);
    list0 = '{1747, 16, 1746};
    list1 = '{16, 1747};
    // The searched symbol drifted 1.5 samples early, which rounds to 1, and
    // the moved list keeps that drift
    kept(offset, 20, -(3 << 14));
    search(20, offset, 700, list0, list1);
    expect_list(offset, 700, list0, list1, 1, 1, 20);
    if (!alias_armed) fail("8K pre-echo alias not armed");
    trial_result(1'b1, 20);
    expect_moves("pre-echo from its alias", 4);

    // The same list when the trial keeps it
    offset = int'(win_offset);
    search(21, offset, 700, list0, list1);
    expect_list(offset, 700, list0, list1, 1, 1, 21);
    trial_result(1'b0, 21);

    // A tap fifteen samples behind the latest joins the group, one sixteen
    // behind does not, and a cluster tap pushed out by a later commit leaves
    // for the rest
    list0 = '{1746, 16, 1731};
    search(22, offset, 700, list0, none);
    expect_list(offset, 700, list0, none, 1, 0, 22);
    list0 = '{1730, 1746, 16};
    search(23, offset, 700, list0, none);
    expect_list(offset, 700, list0, none, 1, 0, 23);
    list0 = '{1732, 1745, 1748, 16};
    search(24, offset, 700, list0, none);
    expect_list(offset, 700, list0, none, 1, 0, 24);
    list0 = '{1748, 16, 1745, 1744, 1738, 1300, 1740};
    search(25, offset, 700, list0, none);
    expect_list(offset, 700, list0, none, 1, 0, 25);
    list0 = '{16, 700, 1500};
    search(26, offset, 700, list0, none);
    expect_list(offset, 700, list0, none, 1, 0, 26);

    // A result for a list that is not armed changes nothing
    list0 = '{16, 100};
    search(27, offset, 700, list0, none);
    expect_list(offset, 700, list0, none, 1, 0, 27);
    trial_result(1'b1, 27);

    // A branch below the lock threshold does not break the gap
    branch_ok = 2'b01;
    list0 = '{16, 1747};
    list1 = '{1500, 1747};
    search(28, offset, 700, list0, list1);
    expect_list(offset, 700, list0, list1, 1, 0, 28);
    branch_ok = 2'b11;
    search(29, offset, 700, list0, list1);
    expect_list(offset, 700, list0, list1, 1, 1, 29);

    // A restart disarms the list, and the result that follows is ignored
    list0 = '{16, 1747};
    search(30, offset, 700, list0, none);
    expect_list(offset, 700, list0, none, 1, 0, 30);
    @(posedge clk);
    disarm <= 1'b1;
    @(posedge clk);
    disarm <= 1'b0;
    wait_cycles(2);
    if (alias_armed || list_valid) fail("list still armed after a restart");
    begin
      int offers;
      offers = list_new_count;
      @(posedge clk);
      alias_done <= 1'b1;
      alias_wins <= 1'b1;
      @(posedge clk);
      alias_done <= 1'b0;
      alias_wins <= 1'b0;
      wait_cycles(10);
      if (list_new_count != offers || list_valid)
        fail($sformatf("a trial result after a restart gave a list (%0d offers, valid %0b)",
                       list_new_count - offers, list_valid));
    end

    // The pending flag covers the search and the check of its list
    @(posedge clk);
    arm <= 1'b1;
    @(posedge clk);
    arm <= 1'b0;
    wait_windows(2);
    fork
      search(31, int'(win_offset), 700, list0, none);
      begin
        int pending_cycles = 0;
        while (!alias_pending) @(posedge clk);
        while (alias_pending) begin
          pending_cycles++;
          @(posedge clk);
        end
        if (!alias_armed) fail("list not armed when the pending flag fell");
        $display("pending for %0d cycles", pending_cycles);
      end
    join

    // A winning result in the cycle of a restart gives no list and no centre
    list0 = '{16, 1747};
    offset = int'(win_offset);
    search(32, offset, 700, list0, none);
    expect_list(offset, 700, list0, none, 1, 0, 32);
    if (!alias_armed) fail("list of tag 32 not armed before the restart");
    begin
      int offers;
      logic signed [TAU_W-1:0] earliest;
      offers = list_new_count;
      earliest = list_earliest;
      @(posedge clk);
      disarm <= 1'b1;
      alias_done <= 1'b1;
      alias_wins <= 1'b1;
      @(posedge clk);
      disarm <= 1'b0;
      alias_done <= 1'b0;
      alias_wins <= 1'b0;
      wait_cycles(10);
      if (list_new_count != offers || list_valid || u_place.centre_valid_r ||
          list_earliest != earliest)
        fail($sformatf(
             "a trial result in the cycle of a restart gave a list (%0d offers, valid %0b, centre %0b, earliest %0d from %0d)",
             list_new_count - offers, list_valid, u_place.centre_valid_r, list_earliest, earliest));
    end

    if (errors != 0) $fatal(1, "tb_place: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    wait_cycles(WATCHDOG_CYCLES);
    $fatal(1, "watchdog: tb_place still running after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
