// Decision-directed pass at the top level, and the occupancy target

// The pass on at 2K with one echo. The model takes in the first-pass stream,
// the pseudo-pilot image, the full-density search and the estimate exponent,
// so the bit-for-bit comparison covers the whole pass, and the output must
// reach the datapath bound against the transmitted points.
class dd_echo_test extends tap_echo_test;
  localparam int REL_MIN = 20;

  function new(vb_env env);
    super.new(env);
    salt = 73;
    dd_enable = 1'b1;
    rel_min = REL_MIN;
  endfunction

  virtual function string name();
    return {super.name(), ", decision-directed pass"};
  endfunction

  // First and final equalizer pass of every output symbol, by tag
  function void passes(ref vb_model_pkg::vb_unit_job first[int],
                       ref vb_model_pkg::vb_unit_job final_pass[int]);
    vb_model_pkg::vb_unit_job job;
    foreach (vb_model_pkg::vb_probes::jobs[n]) begin
      job = vb_model_pkg::vb_probes::jobs[n];
      if (job.kind != vb_model_pkg::JOB_EQ || job.aborted || !job.closed) continue;
      if (job.final_pass) final_pass[int'(job.desc.tag)] = job;
      else first[int'(job.desc.tag)] = job;
    end
  endfunction

  virtual function void check_passes(string what);
    vb_model_pkg::vb_unit_job first[int];
    vb_model_pkg::vb_unit_job final_pass[int];
    passes(first, final_pass);
    foreach (board.items[i]) begin
      if (!first.exists(tag_of(i)))
        $fatal(1, "%s: output tag %0d had no first equalizer pass", what, tag_of(i));
    end
    if (model.dd_jobs < board.items.size())
      $fatal(
          1,
          "%s: the model predicted %0d decision-directed jobs for %0d output symbols",
          what,
          model.dd_jobs,
          board.items.size()
      );
    $display("%s: every one of %0d output symbols had a first pass", what, board.items.size());
  endfunction
endclass

// With an empty decision-directed span the second search commits nothing, so
// the output pass must read H1 again, rebuilt from the grid list. The two
// passes of every symbol must read the same estimate words with the same
// exponent. The grid search runs with the largest caps, because H1 is the
// output estimate here. The output is compared with the model but not held to
// the MER bound, because H1 alone is what tap_echo_2k judges (13.2 to 13.5 dB
// against the transmitted points at seed 1, printed per symbol).
class dd_no_tap_test extends dd_echo_test;
  function new(vb_env env);
    super.new(env);
    salt = 79;
    search_win = 0;
    tap_cap = 32;
    iter_cap = 48;
    mer_bound = 1'b0;
  endfunction

  virtual function string name();
    return {super.name(), " with an empty second search"};
  endfunction

  virtual function void check_passes(string what);
    vb_model_pkg::vb_unit_job first[int];
    vb_model_pkg::vb_unit_job final_pass[int];
    vb_model_pkg::vb_unit_job one;
    vb_model_pkg::vb_unit_job two;
    int compared = 0;
    super.check_passes(what);
    passes(first, final_pass);
    foreach (board.items[i]) begin
      one = first[tag_of(i)];
      if (!final_pass.exists(tag_of(i)))
        $fatal(1, "%s: output tag %0d had no final equalizer pass", what, tag_of(i));
      two = final_pass[tag_of(i)];
      for (int b = 0; b < env.branches; b++) begin
        if (one.est_exp[b] != two.est_exp[b])
          $fatal(
              1,
              "%s: tag %0d read exponent %0d in the first pass and %0d in the output pass",
              what,
              tag_of(
                  i
              ),
              one.est_exp[b],
              two.est_exp[b]
          );
        if (one.memory[b].size() != two.memory[b].size())
          $fatal(
              1,
              "%s: tag %0d read %0d and %0d estimate words",
              what,
              tag_of(
                  i
              ),
              one.memory[b].size(),
              two.memory[b].size()
          );
        foreach (one.memory[b][n]) begin
          if (!two.memory[b].exists(n) || two.memory[b][n] !== one.memory[b][n])
            $fatal(
                1,
                "%s: tag %0d estimate word %0d changed from the first pass to the output",
                what,
                tag_of(
                    i
                ),
                n
            );
        end
      end
      compared++;
    end
    if (compared == 0) $fatal(1, "%s: no symbol to compare", what);
    $display("%s: %0d symbols read the same estimate in both passes", what, compared);
  endfunction
endclass

// Occupancy at 8K, 1/32 guard and 10 Msps with 32 paths, TAP_CAP 32, the
// largest iteration cap and the decision-directed pass. With the LSE stop off
// and a low threshold every search runs to its cap, which is the worst case
// of the job list, and the one-dimensional run takes the largest number of
// sweeps. No window may be dropped and OCC_PEAK must stay under 85%
// of the symbol period. The random 32-path channel is not held to the MER
// bound of two paths, so the output is compared with the model only.
class occupancy_test extends tap_echo_test;
  localparam int OCC_TAP_CAP = 32;
  localparam int OCC_ITER_CAP = 48;
  localparam int REPORT_EVERY = 8;

  int reported = 0;

  function new(vb_env env, bit est_1d);
    super.new(env);
    this.est_1d = est_1d;
    salt = est_1d ? 83 : 89;
    mode = MODE_8K;
    guard = GUARD_1_32;
    paths = 32;
    echo_fixed = 1'b0;
    echo_db_max = 100.0;
    echo_delay_max = 8192 / 32 / 2;
    tap_cap = OCC_TAP_CAP;
    iter_cap = OCC_ITER_CAP;
    thresh_start = 16'd16;
    dd_enable = 1'b1;
    rel_min = dd_echo_test::REL_MIN;
    sweeps = est_1d ? 12 : 1;
    rate_num = 10;
    rate_den = 533;
    poll_cycles = 20_000;
    outputs_wanted = 4;
    signal_symbols = 30;
    cycle_limit = longint'(real'(signal_symbols + 6) * 8448.0 * real'(rate_den) / real'(rate_num));
  endfunction

  virtual function string name();
    return {super.name(), ", occupancy"};
  endfunction

  virtual task body();
    string what = name();
    acquire_with_estimator();
    while (!enough()) begin
      poll_step(what);
      report_progress(what);
    end
    judge_run(what);
  endtask

  // Counters and OCC_PEAK every few outputs, so that a long run cut short
  // still shows how far it got
  task report_progress(string what);
    if (board.items.size() < reported + REPORT_EVERY) return;
    reported = board.items.size();
    $display("%s: %0d symbols out, last tag %0d", what, reported, tag_of(reported - 1));
    report_state(what);
  endtask

  // Drops, model, passes and OCC_PEAK after the run
  task judge_run(string what);
    int drops;
    logic [31:0] peak;
    real budget;
    settle();
    check_counters(0, what, drops);
    if (drops != 0) $fatal(1, "%s: %0d windows dropped", what, drops);
    check_model_taps(what);
    check_passes(what);
    env.read(REG_OCC_PEAK, peak);
    budget = BUDGET_SHARE * real'(period_samples) * CYCLES_PER_SAMPLE_10MSPS;
    $display(
        "%s: peak occupancy %0d cycles, %.1f%% of the 10 Msps symbol period, limit %.0f (85%%)",
        what, peak, 100.0 * real'(peak) / (real'(period_samples) * CYCLES_PER_SAMPLE_10MSPS),
        budget);
    if (real'(peak) >= budget) $fatal(1, "%s: OCC_PEAK above 85%% of the symbol period", what);
    env.finish();
  endtask

  virtual function void check_passes(string what);
    int first = 0;
    foreach (vb_model_pkg::vb_probes::jobs[n]) begin
      if (vb_model_pkg::vb_probes::jobs[n].kind == vb_model_pkg::JOB_DD) first++;
    end
    if (first < board.items.size())
      $fatal(
          1,
          "%s: %0d decision-directed jobs for %0d output symbols",
          what,
          first,
          board.items.size()
      );
  endfunction
endclass

// A decision-directed span that holds only part of the channel. The pass
// starts from the grid estimate and keeps the grid taps outside its span, so
// every output must still match its sent symbol at the MER bound and the
// model bit for bit. dd_span_2k runs three path groups at 2K 1/8 in 16-QAM
// (0, 30 to 60 samples at -3 dB and 100 to 120 samples at -6 dB) and writes
// SEARCH_WIN 64 after lock and 683 again later. dd_span_g4_2k runs a -3 dB
// echo 145 to 198 samples late at 2K 1/4 with SEARCH_WIN 300, a span around
// the grid centre that holds the echo and not the main path.
class dd_span_test extends dd_echo_test;
  localparam int WIDE_WIN = 683;
  localparam int NARROW_WIN = 64;
  localparam int QUARTER_WIN = 300;
  localparam logic [31:0] DD_TAP_THRESH = {16'd55705, 16'd1364};
  localparam logic [31:0] DD_LSE_THRESH = 32'd300;
  localparam int SWEEPS = 4;
  localparam int LOCKED_OUTPUTS = 3;
  localparam int NARROW_OUTPUTS = 6;
  localparam int WIDE_OUTPUTS = 4;
  localparam int SEARCHES_MIN = 4;

  bit three_groups;

  function new(vb_env env, bit three_groups);
    super.new(env);
    this.three_groups = three_groups;
    salt = three_groups ? 149 : 151;
    tap_cap = 8;
    iter_cap = 16;
    sweeps = SWEEPS;
    snr_centi = 3000;
    first_symbol = 4;
    signal_symbols = 40;
    if (three_groups) begin
      guard = GUARD_1_8;
      paths = 3;
      constellation = CONST_16QAM;
      search_win = WIDE_WIN;
      echo_delay_max = 2048 / 8 / 2;
    end else begin
      search_win = QUARTER_WIN;
      echo_delay = $urandom_range(145, 198);
    end
    cycle_limit = longint'(real'(signal_symbols + 6) * 2048.0 * (1.0 + 1.0 / real'(32 >> guard)) *
                           real'(rate_den) / real'(rate_num));
  endfunction

  virtual function string name();
    return {
      super.name(), three_groups ? " with a narrowed span" : " with the main path outside the span"
    };
  endfunction

  // Paths on whole samples, so that TAP_CAP 8 holds every path of the grid
  // estimate. In dd_span_2k three path groups at 0 dB, -3 dB and -6 dB with
  // their drawn phases, and 16-QAM on the air.
  virtual function void shape_signal();
    real amplitude[3];
    real phase;
    real total = 0.0;
    foreach (source.channels[b]) begin
      source.channels[b].ppm = 0.0;
      source.channels[b].start_time = 0.0;
    end
    if (!three_groups) return;
    tx.constellation = CONST_16QAM;
    tx.configure();
    channel.delays[0] = 0;
    channel.delays[1] = $urandom_range(30, 60);
    channel.delays[2] = $urandom_range(100, 120);
    foreach (amplitude[t]) begin
      amplitude[t] = 10.0 ** (-3.0 * real'(t) / 20.0);
      total += amplitude[t] ** 2;
    end
    foreach (amplitude[t]) begin
      phase = $atan2(channel.gain_im[t], channel.gain_re[t]);
      channel.gain_re[t] = amplitude[t] / $sqrt(total) * $cos(phase);
      channel.gain_im[t] = amplitude[t] / $sqrt(total) * $sin(phase);
    end
    $display("signal: paths at %0d, %0d and %0d samples, 0, -3 and -6 dB", channel.delays[0],
             channel.delays[1], channel.delays[2]);
  endfunction

  virtual task load_estimator();
    super.load_estimator();
    env.write(REG_DD_TAP_THRESH, DD_TAP_THRESH);
    env.write(REG_DD_LSE_THRESH, DD_LSE_THRESH);
  endtask

  task write_window(int window);
    env.write(REG_EST_CTRL, {2'b0, 14'(window), 2'b0, 6'(iter_cap), 2'b0, 6'(tap_cap)});
  endtask

  // Decision-directed searches that ran with the given span, and those of
  // them whose span leaves out a tap of the grid vector written for the same
  // symbol and branch
  function void searches_with(int window, output int count, output int partial);
    int grid_tag[string];
    int grid_delays[string][$];
    count = 0;
    partial = 0;
    foreach (vb_model_pkg::vb_probes::jobs[n]) begin
      vb_model_pkg::vb_unit_job job = vb_model_pkg::vb_probes::jobs[n];
      int size = (job.mode == MODE_8K) ? 8192 : 2048;
      if (job.kind != vb_model_pkg::JOB_TAPEST || job.aborted || !job.closed) continue;
      if (job.tap_op == int'(vb_seq_pkg::TAP_OP_WRITE) && !job.trial) begin
        grid_tag[job.path] = int'(job.desc.tag);
        grid_delays[job.path].delete();
        foreach (job.memory[0][d]) if (job.memory[0][d] != '0) grid_delays[job.path].push_back(d);
      end
      if (job.tap_op == int'(vb_seq_pkg::TAP_OP_SEARCH_FULL) && job.search_win == window) begin
        int length = (window > size) ? size : window;
        int first = ((job.tau_c - (length >> 1)) % size + size) % size;
        bit outside = 1'b0;
        count++;
        if (!grid_tag.exists(job.path) || grid_tag[job.path] != int'(job.desc.tag)) continue;
        foreach (grid_delays[job.path][t])
        if ((grid_delays[job.path][t] - first + size) % size >= length) outside = 1'b1;
        if (outside) partial++;
      end
    end
  endfunction

  virtual task body();
    string what = name();
    int drops;
    int narrow;
    int partial;
    int wide;
    int unused;

    acquire_with_estimator();
    run_until_outputs(LOCKED_OUTPUTS, what);
    if (three_groups) begin
      write_window(NARROW_WIN);
      run_until_outputs(LOCKED_OUTPUTS + NARROW_OUTPUTS, what);
      write_window(WIDE_WIN);
      run_until_outputs(LOCKED_OUTPUTS + NARROW_OUTPUTS + WIDE_OUTPUTS, what);
    end else begin
      run_until_outputs(LOCKED_OUTPUTS + NARROW_OUTPUTS, what);
    end
    settle();
    check_counters(0, what, drops);
    if (drops != 0) $fatal(1, "%s: %0d windows dropped", what, drops);

    searches_with(three_groups ? NARROW_WIN : QUARTER_WIN, narrow, partial);
    searches_with(WIDE_WIN, wide, unused);
    $display(
        "%s: %0d decision-directed searches with the narrow span, %0d of them leaving out a grid tap, %0d with %0d",
        what, narrow, partial, wide, WIDE_WIN);
    if (partial < SEARCHES_MIN || (three_groups && wide < SEARCHES_MIN))
      $fatal(1, "%s: too few searches of each kind to judge", what);

    check_model_taps(what);
    check_passes(what);
    check_outputs(0, what);
    env.finish();
  endtask
endclass

// The span of dd_span_g4_2k on symbols whose grid search falls back
// (FALLBACK.LEVEL 1 with LSE_THRESH 0), so no decision-directed search starts
// from the grid estimate. Such a search must not scan a span narrower than
// the grid span, or its commits would leave the echo alone in H2. Every
// branch then keeps H_interp, and every output must meet the MER bound and
// match the model.
class dd_span_fallback_test extends dd_span_test;
  localparam int ECHO_DELAY = 160;

  function new(vb_env env);
    super.new(env, 1'b0);
    salt = 157;
    echo_delay = ECHO_DELAY;
  endfunction

  virtual function string name();
    return {super.name(), " after a grid fallback"};
  endfunction

  virtual task load_estimator();
    super.load_estimator();
    env.write(REG_FALLBACK, {16'd0, 16'd1});
  endtask

  virtual task body();
    string what = name();
    int drops;
    int fell = 0;
    int narrow = 0;

    acquire_with_estimator();
    run_until_outputs(LOCKED_OUTPUTS + NARROW_OUTPUTS, what);
    settle();
    check_counters(0, what, drops);
    if (drops != 0) $fatal(1, "%s: %0d windows dropped", what, drops);

    foreach (vb_model_pkg::vb_probes::jobs[n]) begin
      vb_model_pkg::vb_unit_job job = vb_model_pkg::vb_probes::jobs[n];
      if (job.kind != vb_model_pkg::JOB_TAPEST || job.aborted || !job.closed) continue;
      if (job.tap_op == int'(vb_seq_pkg::TAP_OP_SEARCH_GRID) && job.search_fallback) fell++;
      if (job.tap_op == int'(vb_seq_pkg::TAP_OP_SEARCH_FULL) && job.search_win == QUARTER_WIN)
        narrow++;
    end
    $display("%s: %0d grid searches fell back, %0d decision-directed searches with SEARCH_WIN %0d",
             what, fell, narrow, QUARTER_WIN);
    if (fell < SEARCHES_MIN || narrow < SEARCHES_MIN)
      $fatal(1, "%s: too few searches of each kind to judge", what);

    check_model_taps(what);
    check_passes(what);
    check_outputs(0, what);
    env.finish();
  endtask
endclass

function automatic vb_test create_dd_span_test(string name, vb_env env);
  dd_span_test test;
  case (name)
    "dd_span_2k": test = new(env, 1'b1);
    "dd_span_g4_2k": test = new(env, 1'b0);
    "dd_span_fallback_2k": begin
      dd_span_fallback_test fallback_test = new(env);
      return fallback_test;
    end
    default: return null;
  endcase
  return test;
endfunction
