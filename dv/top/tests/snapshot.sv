// Channel snapshot of both branches read over APB while the receiver runs

// Each branch has its own two paths, branch 0 with its echo at -3 dB and
// branch 1 at -6 dB, at delays drawn independently. The tap search runs on
// every symbol. A request during the run must give, for each branch, a list
// that starts with the main path near τc and holds the echo at that branch's
// own spacing, with the echo-to-main value ratio of that branch's channel.
// The chain model ends at the interpolated estimate and has no tap search, so
// the lists are judged against the channels. The snapshot must then stay
// frozen while the receiver runs on, and a second request must clear READY
// and capture a later symbol.
class snapshot_test extends tap_echo_test;
  localparam real ECHO_DB_BRANCH1 = -6.0;

  // The tap value of a path off the sample grid is spread over neighbouring
  // delays, so we allow the ratio of the two largest values 3 dB either way
  localparam real RATIO_TOLERANCE_DB = 3.0;
  localparam int REQUEST_WAIT_SYMBOLS = 4;

  function new(vb_env env);
    super.new(env);
    salt = 73;
    chain_model = 1'b0;
  endfunction

  virtual function string name();
    return "snapshot of two branches, 2K 1/4 tap search";
  endfunction

  // Branch 1 gets a fixed echo level too, so its echo is found as surely as branch 0's
  virtual function void shape_signal();
    vb_channel other = source.channels[1];
    real drawn_db;
    real scale;
    drawn_db = 10.0 * $log10((other.gain_re[1] ** 2 + other.gain_im[1] ** 2) /
                             (other.gain_re[0] ** 2 + other.gain_im[0] ** 2));
    scale = $sqrt(10.0 ** ((ECHO_DB_BRANCH1 - drawn_db) / 10.0));
    other.gain_re[1] *= scale;
    other.gain_im[1] *= scale;
    scale = 1.0 / $sqrt(other.gain_re[0] ** 2 + other.gain_im[0] ** 2 +
                        other.gain_re[1] ** 2 + other.gain_im[1] ** 2);
    foreach (other.gain_re[t]) begin
      other.gain_re[t] *= scale;
      other.gain_im[t] *= scale;
    end
  endfunction

  task request_and_wait(string what, output logic [31:0] info[2]);
    logic [31:0] value;
    longint waited = 0;
    longint limit = longint'(real'(REQUEST_WAIT_SYMBOLS) * period_cycles());
    env.write(REG_SNAP_CTRL, 32'h1);
    env.read(REG_SNAP_CTRL, value);
    if (value[1:0] != 2'b01) $fatal(1, "%s: SNAP_CTRL reads 0x%08h after the request", what, value);
    wait_snapshot(what, limit, 1'b1, value, waited);
    if (value[0]) $fatal(1, "%s: SNAP_CTRL reads 0x%08h, REQ still set with READY", what, value);
    env.read(REG_SNAP_INFO0, info[0]);
    env.read(REG_SNAP_INFO1, info[1]);
    $display("%s: snapshot ready %0d cycles after the request, tags %0d and %0d, %0d and %0d taps",
             what, waited, info[0][31:16], info[1][31:16], info[0][5:0], info[1][5:0]);
  endtask

  task read_words(int branch, int count, ref logic [31:0] words[$]);
    logic [31:0] value;
    words.delete();
    for (int i = 0; i < 2 * count; i++) begin
      env.read(TBL_SNAP_BASE + 16'(branch * 'h100 + 4 * i), value);
      words.push_back(value);
    end
  endtask

  // One branch's list against its own channel
  function void check_list(int branch, int count, logic [31:0] words[$], int tau_c, string what);
    vb_channel path = source.channels[branch];
    int spacing = wrap_signed(path.delays[1] - path.delays[0]);
    int delay[$];
    real magnitude[$];
    int found = -1;
    int seen;
    real want_db;
    real got_db;
    if (count < 2 || count > TAP_CAP)
      $fatal(1, "%s: branch %0d snapshot holds %0d taps", what, branch, count);
    for (int i = 0; i < count; i++) begin
      int re = int'($signed(words[2*i+1][15:0]));
      int im = int'($signed(words[2*i+1][31:16]));
      if (words[2*i][31:13] != 0)
        $fatal(1, "%s: branch %0d delay word %0d reads 0x%08h", what, branch, i, words[2*i]);
      delay.push_back(int'(words[2*i][12:0]));
      magnitude.push_back($sqrt(real'(re) ** 2 + real'(im) ** 2));
      $display("%s: branch %0d tap %0d at delay %0d, value %0d %0d", what, branch, i, delay[i], re,
               im);
    end
    if (wrap_signed(
            delay[0] - tau_c
        ) < -GRID_HALF_SPAN_2K || wrap_signed(
            delay[0] - tau_c
        ) > GRID_HALF_SPAN_2K)
      $fatal(
          1,
          "%s: branch %0d first tap at %0d lies outside the grid span around %0d",
          what,
          branch,
          delay[0],
          tau_c
      );
    for (int i = 1; i < count; i++) begin
      seen = wrap_signed(delay[i] - delay[0]);
      if (found < 0 && seen >= spacing - 1 && seen <= spacing + 1) found = i;
    end
    if (found < 0)
      $fatal(
          1,
          "%s: branch %0d has no tap at its spacing %0d from the first tap",
          what,
          branch,
          spacing
      );
    want_db = 10.0 * $log10((path.gain_re[1] ** 2 + path.gain_im[1] ** 2) /
                            (path.gain_re[0] ** 2 + path.gain_im[0] ** 2));
    got_db = 20.0 * $log10(magnitude[found] / magnitude[0]);
    $display(
        "%s: branch %0d echo as tap %0d at spacing %0d, %.2f dB below the first tap, channel %.2f dB",
        what, branch, found, wrap_signed(delay[found] - delay[0]), -got_db, -want_db);
    if (got_db < want_db - RATIO_TOLERANCE_DB || got_db > want_db + RATIO_TOLERANCE_DB)
      $fatal(
          1,
          "%s: branch %0d echo at %.2f dB against the main tap, the channel's is %.2f dB",
          what,
          branch,
          got_db,
          want_db
      );
  endfunction

  virtual task body();
    string what = name();
    logic [31:0] info[2];
    logic [31:0] later[2];
    logic [31:0] tau_word;
    logic [31:0] words[2][$];
    logic [31:0] again[$];
    int tag_at_request;
    int outputs_at_ready;
    int drops;
    bit tag_left[2];
    if (env.branches != 2) $fatal(1, "%s needs the two-branch build", what);

    acquire_with_estimator();
    if (channel.delays[1] - channel.delays[0] ==
        source.channels[1].delays[1] - source.channels[1].delays[0])
      $display("%s: both branches drew the same echo spacing", what);
    run_until_outputs(2, what);

    // First request
    tag_at_request = tag_of(board.items.size() - 1);
    request_and_wait(what, info);
    env.read(REG_TAU_C, tau_word);
    outputs_at_ready = board.items.size();
    for (int b = 0; b < 2; b++) begin
      if (16'(info[b][31:16] - 16'(tag_at_request)) == 0 ||
          16'(info[b][31:16] - 16'(tag_at_request)) > 16'(REQUEST_WAIT_SYMBOLS + 4))
        $fatal(
            1,
            "%s: branch %0d snapshot of tag %0d, the last output before the request was %0d",
            what,
            b,
            info[b][31:16],
            tag_at_request
        );
      if (info[b][15:14] != 0 || info[b][7:6] != 0)
        $fatal(1, "%s: SNAP_INFO%0d reads 0x%08h", what, b, info[b]);
      read_words(b, int'(info[b][5:0]), words[b]);
      check_list(b, int'(info[b][5:0]), words[b], int'($signed(tau_word[13:0])), what);
    end
    if (16'(info[1][31:16] - info[0][31:16]) > 1 && 16'(info[0][31:16] - info[1][31:16]) > 1)
      $fatal(
          1, "%s: the branches took lists of tags %0d and %0d", what, info[0][31:16], info[1][31:16]
      );

    // Frozen while the receiver runs on
    while (board.items.size() < outputs_at_ready + 3) begin
      if (!signal_left()) $fatal(1, "%s: the signal ran out after the snapshot", what);
      env.cycles(poll_cycles);
      poll();
    end
    for (int b = 0; b < 2; b++) begin
      env.expect_reg(b == 0 ? REG_SNAP_INFO0 : REG_SNAP_INFO1, info[b], {
                     what, ": SNAP_INFO after three more symbols"});
      read_words(b, int'(info[b][5:0]), again);
      foreach (again[i])
      if (again[i] != words[b][i])
        $fatal(
            1,
            "%s: branch %0d snapshot word %0d changed from 0x%08h to 0x%08h",
            what,
            b,
            i,
            words[b][i],
            again[i]
        );
    end
    env.expect_reg(REG_SNAP_CTRL, 32'h2, {what, ": SNAP_CTRL while frozen"});

    // The tags name output symbols
    foreach (board.items[i])
      for (int b = 0; b < 2; b++) if (board.items[i].tag() == info[b][31:16]) tag_left[b] = 1'b1;
    if (!tag_left[0] || !tag_left[1])
      $fatal(
          1,
          "%s: snapshot tags %0d and %0d, not both among the outputs",
          what,
          info[0][31:16],
          info[1][31:16]
      );

    // Second request
    tag_at_request = tag_of(board.items.size() - 1);
    request_and_wait(what, later);
    for (int b = 0; b < 2; b++) begin
      if (16'(later[b][31:16] - info[b][31:16]) == 0 ||
          16'(later[b][31:16] - 16'(tag_at_request)) == 0 ||
          16'(later[b][31:16] - 16'(tag_at_request)) > 16'(REQUEST_WAIT_SYMBOLS + 4))
        $fatal(
            1,
            "%s: branch %0d second snapshot of tag %0d, first %0d, last output %0d",
            what,
            b,
            later[b][31:16],
            info[b][31:16],
            tag_at_request
        );
      read_words(b, int'(later[b][5:0]), words[b]);
      check_list(b, int'(later[b][5:0]), words[b], int'($signed(tau_word[13:0])), what);
    end

    settle();
    check_counters(0, what, drops);
    $display("%s: %0d windows dropped", what, drops);
    env.finish();
  endtask
endclass
