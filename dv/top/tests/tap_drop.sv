// Dropped windows on the tap path, from a slow downstream and from a fast input

// Both runs lock at 2K 1/32, 16-QAM and 30 dB SNR on paths of 0.9 and 0.45, 20
// samples apart, with TAP_CAP 8, ITER_CAP 16 and SEARCH_WIN 683, and then lose
// windows. tap_drop_slow_out_2k feeds 10 Msps and takes one output carrier
// every 141 cycles, so about every other window finds no free half.
// tap_drop_fast_in_2k feeds one sample every 5.2 cycles into an output that is
// always ready. Dropped windows keep the epoch, so at least one output symbol
// must follow a drop inside its epoch. tap_drop_fast_in_1d_2k runs the fast input in
// one-dimensional mode and tap_drop_fast_in_2k_2b on two branches, the second
// with its own paths. The first rate then returns, and no window may drop once
// two more symbols have left. Every output is judged as in the other datapath
// tests, against its sent symbol at the MER bound, by its tag step, with lock
// held, and bit for bit against the model.
class tap_drop_test extends tap_echo_test;
  localparam int LOCKED_OUTPUTS = 4;
  localparam int DROP_OUTPUTS = 12;
  localparam logic [15:0] DROP_THRESH_START = 16'd2728;
  localparam logic [15:0] DROP_THRESH_FALL = 16'd55705;
  localparam logic [31:0] DROP_LSE_THRESH = 32'd546;
  localparam real ECHO_AMPLITUDE = 0.45;
  localparam real MAIN_AMPLITUDE = 0.9;

  bit slow_out;
  string test_name;
  int drop_rate_num;
  int drop_rate_den;

  function new(vb_env env, string test_name, bit slow_out, bit est_1d);
    super.new(env);
    this.test_name = test_name;
    this.slow_out = slow_out;
    this.est_1d = est_1d;
    salt = slow_out ? 151 : 152;
    guard = GUARD_1_32;
    echo_delay = 20;
    echo_delay_max = 32;
    echo_db = 20.0 * $log10(ECHO_AMPLITUDE / MAIN_AMPLITUDE);
    snr_centi = 3000;
    iter_cap = 16;
    search_win = 683;
    thresh_start = DROP_THRESH_START;

    // Acquisition and the first outputs at a sample every 20 cycles, then the
    // rate of the case
    drop_rate_num = slow_out ? 10 : 5;
    drop_rate_den = slow_out ? 533 : 26;
    signal_symbols = 56;
    cycle_limit = longint'(real'(signal_symbols + 8) * 2112.0 * 53.3);
  endfunction

  virtual function string name();
    return test_name;
  endfunction

  virtual function void shape_signal();
    set_path_magnitude(0, MAIN_AMPLITUDE);
    set_path_magnitude(1, ECHO_AMPLITUDE);
    tx.constellation = CONST_16QAM;
    tx.configure();
  endfunction

  virtual task load_estimator();
    super.load_estimator();
    env.write(REG_TAP_THRESH, {DROP_THRESH_FALL, DROP_THRESH_START});
    env.write(REG_LSE_THRESH, DROP_LSE_THRESH);
  endtask

  // Outputs whose stored predecessor, a dropped window or more back, has the
  // same epoch, from the pilot-store jobs of branch 0
  function int bridged_outputs();
    int epoch_of[int];
    int bridged = 0;
    foreach (vb_model_pkg::vb_probes::jobs[n]) begin
      vb_model_pkg::vb_unit_job job = vb_model_pkg::vb_probes::jobs[n];
      if (job.kind == vb_model_pkg::JOB_STORE && !job.aborted && model.branch(job.path) == 0)
        epoch_of[int'(job.desc.tag)] = int'(job.desc.epoch);
    end
    foreach (board.items[i]) begin
      int tag = tag_of(i);
      int previous = tag;
      if (!epoch_of.exists(tag) || !epoch_of.prev(previous)) continue;
      if (previous < tag - 1 && epoch_of[previous] == epoch_of[tag]) bridged++;
    end
    return bridged;
  endfunction

  virtual task body();
    string what = name();
    logic [31:0] ctrl;
    logic [31:0] value;
    int drops;
    int bridged;
    int locked_num = rate_num;
    int locked_den = rate_den;

    build_signal();
    check_comparison();
    env.reset($urandom_range(1, 12));
    @(posedge env.vif.clk);
    env.expect_reg(REG_ID, ID_VALUE, "ID after reset");
    load_tables();
    load_estimator();
    start_watch();
    if (!slow_out) env.monitor.ready_percent = 100;
    ctrl = ctrl_value();
    ctrl[11:10] = CONST_16QAM;
    enable(ctrl);
    start_signal();
    run_until_outputs(LOCKED_OUTPUTS, what);
    $display("%s: %0d symbols out before the drops", what, board.items.size());

    // Windows are dropped from here on
    drops_allowed = 1'b1;
    rate_num = drop_rate_num;
    rate_den = drop_rate_den;
    env.ddc.set_rate(rate_num, rate_den);
    if (slow_out) env.monitor.ready_period = 141;
    run_until_outputs(LOCKED_OUTPUTS + DROP_OUTPUTS, what);
    env.read(REG_CNT_DROP, value);
    $display("%s: %0d windows dropped", what, value);

    // Back to the first rate, and no drop once two more symbols have left.
    // The symbols kept after the last drop are still in the data delay then,
    // so we wait for six more, which puts every drop between two outputs.
    rate_num = locked_num;
    rate_den = locked_den;
    env.ddc.set_rate(rate_num, rate_den);
    env.monitor.ready_period = 0;
    run_until_outputs(board.items.size() + 2, what);
    drops_allowed = 1'b0;
    run_until_outputs(board.items.size() + 6, what);
    settle();

    check_counters(0, what, drops);
    bridged = bridged_outputs();
    $display("%s: %0d output symbols follow a dropped window in their epoch", what, bridged);
    if (bridged == 0) $fatal(1, "%s: no output symbol follows a drop inside its epoch", what);
    check_outputs(drops, what);
    env.finish();
  endtask
endclass

function automatic vb_test create_tap_drop_test(string name, vb_env env);
  tap_drop_test test;
  case (name)
    "tap_drop_slow_out_2k": test = new(env, name, 1'b1, 1'b0);
    "tap_drop_fast_in_2k", "tap_drop_fast_in_2k_2b": test = new(env, name, 1'b0, 1'b0);
    "tap_drop_fast_in_1d_2k": test = new(env, name, 1'b0, 1'b1);
    default: return null;
  endcase
  return test;
endfunction
