// One echo at 2K with the tap search on, checked through the channel snapshot

// The search runs on the grid response of every symbol with TAP_CAP = 8. We
// request a snapshot after the first outputs and check that its list starts
// with the main path inside the grid span around τc and holds the echo at the
// channel's own spacing. The resampler moves both paths by the same fraction
// of a sample, so a spacing one sample off the channel's is accepted where
// that fraction rounds the two peaks apart. Every output symbol is then
// compared with the model bit for bit and with the transmitted points.
class tap_echo_test extends path_test;
  localparam int TAP_CAP = 8;
  localparam int ITER_CAP = 8;
  localparam logic [15:0] THRESH_START = 16'd2048;
  localparam logic [15:0] THRESH_FALL = 16'hE000;
  localparam int GRID_HALF_SPAN_2K = 341;

  // Estimator settings of the run
  logic [15:0] thresh_start = THRESH_START;
  int tap_cap = TAP_CAP;
  int iter_cap = ITER_CAP;
  int search_win = -1;
  bit dd_enable = 1'b0;
  int rel_min = 0;
  int sweeps = 1;
  constellation_e constellation = CONST_64QAM;

  // Output symbols are held to the datapath MER bound unless the test is
  // about something else and another test covers the quality of its estimate
  bit mer_bound = 1'b1;

  // The chain model ends at the interpolated estimate, so tests that judge
  // the tap list against the channel run without it
  bit chain_model = 1'b1;

  function new(vb_env env);
    super.new(env, MODE_2K, GUARD_1_4, 2);
    salt = 71;
    echo_fixed = 1'b1;
    echo_db = -3.0;

    // The tap jobs take longer than the period at a sample every 10 cycles,
    // so the input runs at one sample every 20 cycles
    rate_num = 1;
    rate_den = 20;
    cycle_limit = longint'(real'(signal_symbols + 6) * 2560.0 * real'(rate_den) / real'(rate_num));
  endfunction

  function logic [31:0] tap_ctrl_value();
    logic [31:0] ctrl = ctrl_value();
    ctrl[9] = dd_enable;
    ctrl[11:10] = constellation;
    return ctrl;
  endfunction

  virtual function string name();
    return {super.name(), " tap search"};
  endfunction

  // Kernel, gain table and search settings, while the receiver is stopped. The
  // gain words come from scripts/gen_tapest_gain.py for the Lagrange
  // coefficients that the datapath test loads.
  virtual task load_estimator();
    logic [15:0] gain_words[TBL_GAIN_WORDS];
    gain_words[TBL_GAIN_WORDS-1] = 'x;
    $readmemh("tapest_gain.txt", gain_words);
    if ($isunknown(gain_words[TBL_GAIN_WORDS-1])) $fatal(1, "tapest_gain.txt is short or missing");
    for (int j = -KERNEL_HALF; j <= KERNEL_HALF; j++)
      env.write(TBL_KERNEL_BASE + 16'(4 * (j + KERNEL_HALF)), 32'(kernel_word(j)) & 32'h3_FFFF);
    for (int k = 0; k < TBL_GAIN_WORDS; k++)
      env.write(TBL_GAIN_BASE + 16'(4 * k), 32'(gain_words[k]));
    env.write(REG_EST_CTRL, {
              2'b0,
              14'((search_win >= 0) ? search_win : tx.fft_size),
              2'b0,
              6'(iter_cap),
              2'b0,
              6'(tap_cap)
              });
    env.write(REG_TAP_THRESH, {THRESH_FALL, thresh_start});
    env.write(REG_LSE_THRESH, 32'h0);
    env.write(REG_DD_CTRL, {20'h0, 4'(sweeps), 8'(rel_min)});
  endtask

  // Acquisition from cold with the estimator loaded before the enable
  task acquire_with_estimator();
    build_signal();
    check_comparison();
    env.reset($urandom_range(1, 12));
    @(posedge env.vif.clk);
    env.expect_reg(REG_ID, ID_VALUE, "ID after reset");
    load_tables();
    if (!chain_model) model = null;
    load_estimator();
    start_watch();
    enable(tap_ctrl_value());
    start_signal();
  endtask

  function int wrap_signed(int delay);
    int wrapped = delay % tx.fft_size;
    if (wrapped < 0) wrapped += tx.fft_size;
    return (wrapped >= tx.fft_size / 2) ? wrapped - tx.fft_size : wrapped;
  endfunction

  virtual task body();
    string what = name();
    logic [31:0] value;
    logic [31:0] info;
    logic [31:0] tau_word;
    int count;
    int tau_c;
    int delay[$];
    int value_re[$];
    int value_im[$];
    int spacing;
    int seen;
    int found = -1;
    int drops;
    int searches;
    longint waited = 0;
    longint limit;

    acquire_with_estimator();
    run_until_outputs(2, what);

    // Snapshot of the next tap vector
    env.write(REG_SNAP_CTRL, 32'h1);
    env.read(REG_SNAP_CTRL, value);
    if (value[1:0] != 2'b01) $fatal(1, "%s: SNAP_CTRL reads 0x%08h after the request", what, value);
    limit = longint'(4.0 * period_cycles());
    do begin
      if (waited > limit || !signal_left()) begin
        report_state(what);
        $fatal(1, "%s: no snapshot within %0d cycles of the request", what, waited);
      end
      env.cycles(poll_cycles);
      waited += poll_cycles;
      poll();
      env.read(REG_SNAP_CTRL, value);
    end while (!value[1]);
    if (value[0]) $fatal(1, "%s: SNAP_CTRL reads 0x%08h, REQ still set with READY", what, value);

    env.read(REG_SNAP_INFO0, info);
    env.read(REG_TAU_C, tau_word);
    count = int'(info[5:0]);
    tau_c = int'($signed(tau_word[13:0]));
    for (int i = 0; i < count; i++) begin
      env.read(TBL_SNAP_BASE + 16'(8 * i), value);
      delay.push_back(int'(value[12:0]));
      env.read(TBL_SNAP_BASE + 16'(8 * i + 4), value);
      value_re.push_back(int'($signed(value[15:0])));
      value_im.push_back(int'($signed(value[31:16])));
      $display("%s: snapshot tap %0d at delay %0d, value %0d %0d", what, i, delay[i], value_re[i],
               value_im[i]);
    end

    spacing = wrap_signed(channel.delays[1] - channel.delays[0]);
    $display(
        "%s: channel paths at %0d and %0d, echo %.1f dB, spacing %0d; snapshot of tag %0d holds %0d taps, tau_c %0d",
        what, channel.delays[0], channel.delays[1], echo_db, spacing, info[31:16], count, tau_c);

    if (count < 2 || count > tap_cap) $fatal(1, "%s: snapshot holds %0d taps", what, count);
    if (wrap_signed(
            delay[0] - tau_c
        ) < -GRID_HALF_SPAN_2K || wrap_signed(
            delay[0] - tau_c
        ) > GRID_HALF_SPAN_2K)
      $fatal(
          1, "%s: first tap at %0d lies outside the grid span around %0d", what, delay[0], tau_c
      );

    // The main path is committed first, the echo at its spacing later
    for (int i = 1; i < count; i++) begin
      seen = wrap_signed(delay[i] - delay[0]);
      if (found < 0 && seen >= spacing - 1 && seen <= spacing + 1) found = i;
    end
    if (found < 0) $fatal(1, "%s: no tap at spacing %0d from the first tap", what, spacing);
    $display("%s: echo found as tap %0d at spacing %0d", what, found, wrap_signed(
             delay[found] - delay[0]));

    run_until_enough(what);
    settle();
    check_counters(0, what, drops);
    if (drops != 0) $fatal(1, "%s: %0d windows dropped", what, drops);

    // Tap statistics: both searches of a symbol within the caps, peaks cleared
    searches = dd_enable ? 2 : 1;
    env.read(REG_TAP_STAT0, value);
    $display("%s: TAP_STAT0 0x%08h", what, value);
    if (value[6:0] == 0 || value[6:0] > searches * tap_cap || value[14:8] < value[6:0] ||
        value[14:8] > searches * iter_cap || value[22:16] < value[6:0] ||
        value[22:16] > searches * tap_cap || value[30:24] < value[14:8] ||
        value[30:24] > searches * iter_cap)
      $fatal(1, "%s: TAP_STAT0 reads 0x%08h", what, value);
    env.write(REG_CNT_CLEAR, 32'h1);
    env.read(REG_TAP_STAT0, value);
    if (!(value[30:16] == '0 || value[30:16] == value[14:0]))
      $fatal(1, "%s: TAP_STAT0 reads 0x%08h after a counter clear", what, value);

    check_model_taps(what);
    check_passes(what);
    if (mer_bound) check_outputs(0, what);
    env.finish();
  endtask

  // Checks of the two equalizer passes, for tests with the decision-directed pass
  virtual function void check_passes(string what);
  endfunction
endclass
