// Fallback to the interpolated estimate at the top level

// All three tests run the signal of dd_echo_2k (2K 1/4, a -3 dB echo,
// TAP_CAP 8, ITER_CAP 8 and LSE_THRESH 0, so every search that commits a tap
// ends on a cap) with the decision-directed pass on. The model decides the
// fallback of every search from its own LSE and checks the flag of the RTL,
// that no tap job follows a fallback before the next search, and counts the
// output symbols with a fallback. We check CNT_FALLBACK against that count
// and every output against the model bit for bit.
//
// fallback_2k sets both levels to 1, so every search with taps falls back and
// every symbol leaves with the interpolated estimate. A snapshot taken then
// must be empty, and every grid search that fell back must be followed by
// the interpolation that rebuilds the estimate. fallback_grid_2k sets only the
// grid level, so the decision-directed search starts from the interpolated
// estimate and its own taps make the output estimate. These two runs are not
// held to the 15 dB MER bound. At seed 1 fallback_2k reads 15.5 to 19.0 dB
// and fallback_grid_2k 18.1 to 19.0 dB on this channel. fallback_none_2k sets
// both levels to 509, the firmware rule of the tap estimator chapter at the
// run's 25 dB SNR, at which this channel must never fall back, and its
// outputs must meet the bound.
class fallback_test extends dd_echo_test;
  logic [15:0] level = 16'd1;
  logic [15:0] dd_level = 16'd1;
  bit expect_fallback = 1'b1;
  string test_name = "fallback_2k";

  function new(vb_env env);
    super.new(env);
    salt = 137;
    mer_bound = 1'b0;
  endfunction

  virtual function string name();
    return {test_name, ": ", super.name()};
  endfunction

  virtual task load_estimator();
    super.load_estimator();
    env.write(REG_FALLBACK, {dd_level, level});
  endtask

  // Every grid search that fell back is followed by the interpolation
  function int check_rebuilt(string what);
    int fell = 0;
    vb_model_pkg::vb_unit_job jobs[$] = vb_model_pkg::vb_probes::jobs;
    foreach (jobs[n]) begin
      vb_model_pkg::vb_unit_job job = jobs[n];
      bit rebuilt = 1'b0;
      if (job.kind != vb_model_pkg::JOB_TAPEST || job.aborted || !job.closed) continue;
      if (job.tap_op != int'(vb_seq_pkg::TAP_OP_SEARCH_GRID) || !job.search_fallback) continue;
      fell++;
      for (int m = n + 1; m < jobs.size(); m++) begin
        if (jobs[m].aborted) continue;
        if (jobs[m].kind == vb_model_pkg::JOB_FINT) begin
          rebuilt = 1'b1;
          break;
        end
        if (jobs[m].kind == vb_model_pkg::JOB_TAPEST) break;
      end
      if (!rebuilt)
        $fatal(1, "%s: no interpolation after the fallback of tag %0d", what, job.desc.tag);
    end
    return fell;
  endfunction

  task wait_snapshot(string what);
    logic [31:0] value;
    longint waited = 0;
    longint limit = longint'(4.0 * period_cycles());
    env.write(REG_SNAP_CTRL, 32'h1);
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
  endtask

  // Rest of the run, with no window dropped and every tap job as the model has it
  task run_to_end(string what);
    int drops;
    run_until_enough(what);
    settle();
    check_counters(0, what, drops);
    if (drops != 0) $fatal(1, "%s: %0d windows dropped", what, drops);
    check_model_taps(what);
  endtask

  // Under a fallback of every grid search the snapshot holds no tap
  task check_empty_snapshot(string what);
    logic [31:0] value;
    wait_snapshot(what);
    env.read(REG_SNAP_INFO0, value);
    $display("%s: snapshot of tag %0d holds %0d taps", what, value[31:16], value[5:0]);
    if (value[5:0] != 0)
      $fatal(1, "%s: snapshot holds %0d taps with every grid search falling back", what,
             value[5:0]);
  endtask

  virtual task body();
    string what = name();
    logic [31:0] value;
    int fell;

    acquire_with_estimator();
    env.read(REG_FALLBACK, value);
    $display("%s: FALLBACK 0x%08h", what, value);
    run_until_outputs(2, what);

    if (expect_fallback && level == 16'd1) begin
      check_empty_snapshot(what);
    end

    run_to_end(what);
    check_passes(what);
    fell = check_rebuilt(what);

    env.read(REG_CNT_FALLBACK, value);
    $display(
        "%s: %0d of %0d searches fell back (%0d of them grid searches), CNT_FALLBACK %0d, model %0d of %0d output symbols",
        what, model.fallback_searches, model.fallback_checked, fell, value, model.fallback_symbols,
        board.items.size());
    if (value != 32'(model.fallback_symbols))
      $fatal(1, "%s: CNT_FALLBACK %0d, model %0d", what, value, model.fallback_symbols);
    if (expect_fallback && (model.fallback_symbols == 0 || fell == 0))
      $fatal(1, "%s: no symbol fell back", what);
    if (!expect_fallback && model.fallback_searches != 0)
      $fatal(1, "%s: %0d searches fell back at levels %0d and %0d", what, model.fallback_searches,
             level, dd_level);
    if (mer_bound) check_outputs(0, what);
    env.finish();
  endtask
endclass

// One-dimensional mode, where a fallback rebuilds the estimate from the
// symbol's own pilots around the one-dimensional centre. Those pilots pass
// only N/24 either side of it, so a grid search whose taps reach that far
// keeps its taps. fallback_1d_echo_2k sends a path at 0 and a -4 dB echo 180
// to 300 samples later, drawn per seed, and fallback_1d_near_2k an echo 20
// samples late, so the whole channel lies within N/24 of the centre and the
// fallback stays. Both run 2K 1/4 in 16-QAM at 30 dB with the output always
// ready, LSE_THRESH 0 and FALLBACK.LEVEL 1, so every grid search with taps
// meets the other conditions of the fallback. Every output must meet the MER
// bound and match the model, and CNT_FALLBACK must equal the model's count.
// The echo run must keep at least four searches by the reach, and in the near
// run every grid search with taps must fall back and be rebuilt around the
// centre it was judged against. fallback_1d_echo_whole_2k sends the echo run
// with both paths on whole samples (no sampling offset, resampler phase 0),
// because a path between samples spreads over several taps that TAP_CAP 8,
// ITER_CAP 8 and one sweep do not model to the bound, with or without the
// fallback.
class fallback_1d_test extends fallback_test;
  localparam int ECHO_MIN = 180;
  localparam int ECHO_MAX = 300;
  localparam int NEAR_DELAY = 20;
  localparam int SEARCHES_MIN = 4;

  bit near;
  bit whole_samples;

  function new(vb_env env, bit near, bit whole_samples = 1'b0);
    super.new(env);
    this.near = near;
    this.whole_samples = whole_samples;
    test_name = near ? "fallback_1d_near_2k" :
        (whole_samples ? "fallback_1d_echo_whole_2k" : "fallback_1d_echo_2k");
    salt = near ? 163 : 167;
    est_1d = 1'b1;
    dd_enable = 1'b0;
    constellation = CONST_16QAM;
    snr_centi = 3000;
    echo_db = -4.0;
    echo_delay = near ? NEAR_DELAY : $urandom_range(ECHO_MIN, ECHO_MAX);
    level = 16'd1;
    dd_level = 16'd0;
    expect_fallback = near;
    mer_bound = 1'b1;
    env.monitor.ready_percent = 100;
  endfunction

  virtual function string name();
    return $sformatf(
        "%s: 2 paths 2K 1/4 one-dimensional tap search, echo %0d samples late",
        test_name,
        echo_delay
    );
  endfunction

  virtual function void shape_signal();
    tx.constellation = constellation;
    tx.configure();
    if (!whole_samples) return;
    foreach (source.channels[b]) begin
      source.channels[b].ppm = 0.0;
      source.channels[b].start_time = 0.0;
    end
  endfunction

  virtual function void check_passes(string what);
  endfunction

  // The interpolation that rebuilds the estimate after a grid fallback must
  // take the centre that the search judged the reach against
  function void check_rebuild_centre(string what);
    vb_model_pkg::vb_unit_job jobs[$] = vb_model_pkg::vb_probes::jobs;
    foreach (jobs[n]) begin
      vb_model_pkg::vb_unit_job job = jobs[n];
      if (job.kind != vb_model_pkg::JOB_TAPEST || job.aborted || !job.closed) continue;
      if (job.tap_op != int'(vb_seq_pkg::TAP_OP_SEARCH_GRID) || !job.search_fallback) continue;
      for (int m = n + 1; m < jobs.size(); m++) begin
        if (jobs[m].aborted || jobs[m].kind != vb_model_pkg::JOB_FINT) continue;
        if (jobs[m].tau_c != job.tau_c_1d)
          $fatal(
              1,
              "%s: tag %0d searched against centre %0d and was rebuilt around %0d",
              what,
              job.desc.tag,
              job.tau_c_1d,
              jobs[m].tau_c
          );
        break;
      end
    end
  endfunction

  virtual task body();
    string what = name();
    logic [31:0] value;
    int fell;
    int searches;
    int with_taps;

    acquire_with_estimator();
    run_until_outputs(2, what);
    if (near) begin
      check_empty_snapshot(what);
    end

    run_to_end(what);
    check_outputs(0, what);
    fell = check_rebuilt(what);
    check_rebuild_centre(what);

    count_searches(searches, with_taps);
    env.read(REG_CNT_FALLBACK, value);
    $display(
        "%s: echo at %0d samples, %0d grid searches, %0d with taps, %0d fell back, %0d kept beyond the reach, CNT_FALLBACK %0d, model %0d of %0d output symbols",
        what, echo_delay, searches, with_taps, fell, model.fallback_kept, value,
        model.fallback_symbols, board.items.size());
    if (value != 32'(model.fallback_symbols))
      $fatal(1, "%s: CNT_FALLBACK %0d, model %0d", what, value, model.fallback_symbols);
    if (with_taps < SEARCHES_MIN)
      $fatal(1, "%s: %0d grid searches with taps, too few to judge", what, with_taps);
    if (!near && model.fallback_kept < SEARCHES_MIN)
      $fatal(
          1, "%s: %0d searches kept beyond the reach, too few to judge", what, model.fallback_kept
      );
    if (near && (fell != with_taps || model.fallback_symbols == 0 || model.fallback_kept != 0))
      $fatal(
          1,
          "%s: %0d of %0d grid searches with taps fell back, %0d kept beyond the reach, %0d symbols",
          what,
          fell,
          with_taps,
          model.fallback_kept,
          model.fallback_symbols
      );
    env.finish();
  endtask
endclass

// The reach of the own-pilot interpolation in one-dimensional mode. 2K 1/4,
// QPSK at 30 dB SNR, paths of 0.83 and 0.56 with phases drawn from the seed,
// the echo 162 or 40 samples late, no carrier or sampling offset, one input
// sample every 18 cycles and the output always ready. The tap path runs with
// the decision-directed pass at the firmware settings below, and the run
// first locks and leaves PRE_OUTPUTS symbols with the fallback off. A
// snapshot must then hold both paths. We then write LSE_THRESH 0,
// DD_LSE_THRESH 0 and FALLBACK 1 | 1 << 16, so that every search with taps
// meets the other conditions of the fallback.
//
// The loops put the unclamped centre between the paths. At 162 samples both
// lie 81 samples from it, further than the own-pilot interpolation on the
// 12-carrier grid follows a path (N/64 in the frequency-interpolator chapter),
// so no search may fall back and CNT_FALLBACK must stay 0. At 40 samples they
// lie 20 from it, so every grid search with taps must fall back, be rebuilt
// around its centre and count in CNT_FALLBACK.
//
// Every output after the write is judged against the sent symbol that its
// tag gives, not the best match, and must reach the lowest MER of the
// outputs before the write less ALLOWANCE_DB. An own-pilot estimate carries
// the noise of one symbol's pilots, about 1.6 dB in the output, and at pilot
// phases 1 to 3 it holds the last point over up to 9 carriers at a band edge.
// With a notch of these paths near an edge that costs up to 8.9 dB against
// the exact channel at 30 dB (a NumPy probe of frequency_interpolate in
// dv/py/float_model.py over 300 echo phases, not kept), so we allow 10 dB.
class fallback_1d_reach_test extends fallback_1d_test;
  localparam real MAIN_AMPLITUDE = 0.83;
  localparam real ECHO_AMPLITUDE = 0.56;
  localparam int PRE_OUTPUTS = 4;
  localparam int ARMED_OUTPUTS = 6;
  localparam real ALLOWANCE_DB = 10.0;
  localparam logic [15:0] REACH_THRESH_START = 16'd2728;
  localparam logic [15:0] REACH_DD_THRESH_START = 16'd1364;
  localparam logic [15:0] REACH_THRESH_FALL = 16'd55705;
  localparam logic [31:0] REACH_LSE_THRESH = 32'd546;
  localparam logic [31:0] REACH_DD_LSE_THRESH = 32'd300;
  localparam int REACH_MARGIN = 39;
  localparam int REACH_BACKOFF = 16;

  int write_outputs = -1;
  bit expect_fell;

  function new(vb_env env, string test_name, int delay, bit expect_fell);
    super.new(env, 1'b0, 1'b1);
    this.test_name = test_name;
    this.expect_fell = expect_fell;
    salt = 191 + delay;
    echo_delay = delay;
    echo_db = 20.0 * $log10(ECHO_AMPLITUDE / MAIN_AMPLITUDE);
    constellation = CONST_QPSK;
    dd_enable = 1'b1;
    tap_cap = 12;
    iter_cap = 14;
    search_win = 0;
    thresh_start = REACH_THRESH_START;
    rel_min = 20;
    sweeps = 4;
    level = 16'd0;
    dd_level = 16'd0;
    rate_den = 18;
    signal_symbols = 40;
    cycle_limit = longint'(real'(signal_symbols + 8) * 2560.0 * real'(rate_den));
  endfunction

  virtual function string name();
    return $sformatf(
        "%s: 2K 1/4 QPSK one-dimensional tap path, echo %0d samples late", test_name, echo_delay
    );
  endfunction

  // Paths of the case with the drawn phases, on whole samples
  virtual function void shape_signal();
    set_path_magnitude(0, MAIN_AMPLITUDE);
    set_path_magnitude(1, ECHO_AMPLITUDE);
    foreach (source.channels[b]) source.channels[b].cfo = 0.0;
    super.shape_signal();
  endfunction

  virtual task load_estimator();
    super.load_estimator();
    env.write(REG_TAP_THRESH, {REACH_THRESH_FALL, REACH_THRESH_START});
    env.write(REG_LSE_THRESH, REACH_LSE_THRESH);
    env.write(REG_DD_TAP_THRESH, {REACH_THRESH_FALL, REACH_DD_THRESH_START});
    env.write(REG_DD_LSE_THRESH, REACH_DD_LSE_THRESH);
    env.write(REG_WIN_CTRL, {4'b0, 12'(REACH_BACKOFF), 4'b0, 12'(REACH_MARGIN)});
  endtask

  // Grid search of every output tag that ran with the fallback armed
  function void armed_searches(ref bit armed[int], ref int centre[int]);
    foreach (vb_model_pkg::vb_probes::jobs[n]) begin
      vb_model_pkg::vb_unit_job job = vb_model_pkg::vb_probes::jobs[n];
      if (job.kind != vb_model_pkg::JOB_TAPEST || job.aborted || !job.closed) continue;
      if (job.tap_op != int'(vb_seq_pkg::TAP_OP_SEARCH_GRID) || model.branch(job.path) != 0)
        continue;
      armed[int'(job.desc.tag)] = job.lse_thresh == 0 && job.fallback_level == 1;
      centre[int'(job.desc.tag)] = job.tau_c_1d;
    end
  endfunction

  // Armed grid searches that committed taps, and those of them that fell back
  function void count_armed(output int with_taps, output int fell);
    with_taps = 0;
    fell = 0;
    foreach (vb_model_pkg::vb_probes::jobs[n]) begin
      vb_model_pkg::vb_unit_job job = vb_model_pkg::vb_probes::jobs[n];
      if (job.kind != vb_model_pkg::JOB_TAPEST || job.aborted || !job.closed) continue;
      if (job.tap_op != int'(vb_seq_pkg::TAP_OP_SEARCH_GRID) || job.search_taps == 0) continue;
      if (job.lse_thresh != 0 || job.fallback_level != 1) continue;
      with_taps++;
      if (job.search_fallback) fell++;
    end
  endfunction

  function int armed_outputs();
    bit armed[int];
    int centre[int];
    int count = 0;
    if (write_outputs < 0) return 0;
    armed_searches(armed, centre);
    for (int i = write_outputs; i < board.items.size(); i++)
      if (armed.exists(tag_of(i)) && armed[tag_of(i)]) count++;
    return count;
  endfunction

  virtual function bit enough();
    return armed_outputs() >= ARMED_OUTPUTS;
  endfunction

  // Both paths in the list of a snapshot taken with the fallback off
  task check_paths(string what);
    logic [31:0] info;
    logic [31:0] value;
    int delay[$];
    bit echo_found = 1'b0;
    wait_snapshot(what);
    env.read(REG_SNAP_INFO0, info);
    for (int i = 0; i < int'(info[5:0]); i++) begin
      env.read(TBL_SNAP_BASE + 16'(8 * i), value);
      delay.push_back(int'(value[12:0]));
    end
    $display("%s: snapshot of tag %0d holds %0d taps, the first at %0d", what, info[31:16],
             delay.size(), delay.size() != 0 ? delay[0] : -1);
    if (delay.size() == 0) $fatal(1, "%s: empty snapshot before the write", what);
    foreach (delay[i]) begin
      if (wrap_signed(delay[i] - delay[0]) == echo_delay) echo_found = 1'b1;
      $display("%s: snapshot tap at %0d", what, delay[i]);
    end
    if (!echo_found)
      $fatal(1, "%s: no tap %0d samples after the first tap at %0d", what, echo_delay, delay[0]);
  endtask

  // MER of every output after the write against the sent symbol of its tag,
  // and how many fall below the bound
  function int judge_after_write(string what);
    bit armed[int];
    int centre[int];
    real bound = 1000.0;
    real lowest = 1000.0;
    real mer;
    int base = write_outputs - 1;
    int record;
    int below = 0;
    int counted = 0;
    armed_searches(armed, centre);
    for (int i = 0; i < write_outputs; i++) if (out_mer[i] < bound) bound = out_mer[i];
    bound -= ALLOWANCE_DB;
    for (int i = write_outputs; i < board.items.size(); i++) begin
      record = out_record[base] + int'(16'(board.items[i].tag() - board.items[base].tag()));
      mer = (record < source.truth.size()) ? data_mer(board.items[i], record) : -100.0;
      if (armed.exists(tag_of(i)) && armed[tag_of(i)]) counted++;
      $display("%s: tag %0d after the write, sent symbol %0d, %.2f dB, fallback %0s, centre %0d",
               what, tag_of(i), record, mer,
               (armed.exists(tag_of(i)) && armed[tag_of(i)]) ? "armed" : "not yet armed",
               centre.exists(tag_of(i)) ? centre[tag_of(i)] : -1);
      if (mer < lowest) lowest = mer;
      if (mer < bound) below++;
    end
    $display("%s: %0d outputs after the write, %0d with the fallback armed, lowest %.2f dB, bound %.2f dB, %0d below it",
             what, board.items.size() - write_outputs, counted, lowest, bound, below);
    return below;
  endfunction

  virtual task body();
    string what = name();
    logic [31:0] value;
    int fell;
    int armed_taps;
    int armed_fell;
    int below;

    acquire_with_estimator();
    run_until_outputs(PRE_OUTPUTS, what);
    check_paths(what);

    // Every search from here on may fall back
    env.write(REG_LSE_THRESH, 32'h0);
    env.write(REG_DD_LSE_THRESH, 32'h0);
    env.write(REG_FALLBACK, {16'd1, 16'd1});
    write_outputs = board.items.size();
    $display("%s: thresholds written at cycle %0d after %0d outputs", what, env.vif.cycle,
             write_outputs);

    run_to_end(what);
    below = judge_after_write(what);
    fell = check_rebuilt(what);
    check_rebuild_centre(what);
    count_armed(armed_taps, armed_fell);
    env.read(REG_CNT_FALLBACK, value);
    $display(
        "%s: %0d armed grid searches with taps, %0d of them fell back, %0d searches kept beyond the reach, CNT_FALLBACK %0d, model %0d of %0d output symbols",
        what, armed_taps, armed_fell, model.fallback_kept, value, model.fallback_symbols,
        board.items.size());
    if (value != 32'(model.fallback_symbols))
      $fatal(1, "%s: CNT_FALLBACK %0d, model %0d", what, value, model.fallback_symbols);
    if (below != 0) $fatal(1, "%s: %0d outputs after the write below the bound", what, below);
    if (armed_taps < ARMED_OUTPUTS)
      $fatal(1, "%s: %0d armed grid searches with taps, too few to judge", what, armed_taps);
    if (!expect_fell && value != 0)
      $fatal(1, "%s: CNT_FALLBACK %0d with both paths out of the own-pilot reach", what, value);
    if (expect_fell && (value == 0 || armed_fell != armed_taps || fell != armed_fell))
      $fatal(
          1,
          "%s: %0d of %0d armed grid searches with taps fell back (%0d rebuilt), CNT_FALLBACK %0d",
          what,
          armed_fell,
          armed_taps,
          fell,
          value
      );
    check_outputs(0, what);
    env.finish();
  endtask
endclass

function automatic vb_test create_fallback_test(string name, vb_env env);
  fallback_test test;
  case (name)
    "fallback_2k": begin
      test = new(env);
    end
    "fallback_grid_2k": begin
      test = new(env);
      test.dd_level = 16'd0;
      test.test_name = name;
    end
    "fallback_none_2k": begin
      test = new(env);
      test.level = 16'd509;
      test.dd_level = 16'd509;
      test.expect_fallback = 1'b0;
      test.mer_bound = 1'b1;
      test.test_name = name;
    end
    "fallback_1d_reach_162_2k", "fallback_1d_reach_40_2k": begin
      fallback_1d_reach_test reach = new(
          env, name, (name == "fallback_1d_reach_40_2k") ? 40 : 162, name == "fallback_1d_reach_40_2k"
      );
      return reach;
    end
    "fallback_1d_echo_2k", "fallback_1d_near_2k", "fallback_1d_echo_whole_2k": begin
      fallback_1d_test one_dim = new(
          env, name == "fallback_1d_near_2k", name == "fallback_1d_echo_whole_2k"
      );
      return one_dim;
    end
    default: return null;
  endcase
  return test;
endfunction
