// Interpolation centres of the kept estimate and of a back-off move

// One flat path at 2K 1/4 and 30 dB SNR. An estimate interpolated around the
// path carries about the noise of the boosted pilots and reads near 28 dB, so
// every output symbol must reach 25 dB against the transmitted points here.
class centre_test extends place_test;
  localparam real KEPT_MER_DB = 25.0;
  localparam int SEARCH_WIN = 683;
  localparam logic [15:0] TAP_THRESH_START = 16'd2728;
  localparam logic [15:0] TAP_THRESH_FALL = 16'd55705;

  string test_name;
  logic [15:0] fallback_level = '0;
  int outputs_wanted = 10;

  function new(vb_env env, string test_name);
    super.new(env, "single_path", MODE_2K, GUARD_1_4);
    this.test_name = test_name;
    salt = 151;
    margin = BACKOFF;
    mer_min_db = KEPT_MER_DB;
    signal_symbols = 40;
    cycle_limit = longint'(real'(signal_symbols + 8) * 2560.0 * real'(rate_den) / real'(rate_num));
  endfunction

  virtual function string name();
    return {test_name, ": ", super.name()};
  endfunction

  virtual function bit enough();
    return board.items.size() >= outputs_wanted;
  endfunction

  // Cold start with the firmware gain table, the search settings of the case
  // and the fallback level
  task start_case();
    build_signal();
    check_comparison();
    env.reset($urandom_range(1, 12));
    @(posedge env.vif.clk);
    env.expect_reg(REG_ID, ID_VALUE, "ID after reset");
    load_tables();
    load_estimator_tables(SEARCH_WIN, iter_cap, tap_cap, TAP_THRESH_START, TAP_THRESH_FALL);
    env.write(REG_FALLBACK, {16'h0, fallback_level});
    env.write(REG_WIN_CTRL, {4'b0, 12'(BACKOFF), 4'b0, 12'(margin)});
    start_watch();
    enable(ctrl_value());
    start_signal();
  endtask

  virtual task body();
    string what = name();
    logic [31:0] value;
    int searches;
    int with_taps;
    int drops;

    start_case();
    run_until_enough(what);
    settle();
    check_counters(0, what, drops);
    if (drops != 0) $fatal(1, "%s: %0d windows dropped", what, drops);

    check_outputs(0, what);
    count_searches(searches, with_taps);
    env.read(REG_CNT_FALLBACK, value);
    $display("%s: %0d grid searches, %0d with taps, CNT_FALLBACK %0d, model %0d of %0d symbols",
             what, searches, with_taps, value, model.fallback_symbols, board.items.size());
    if (searches < outputs_wanted)
      $fatal(1, "%s: %0d grid searches for %0d output symbols", what, searches, board.items.size());
    if (value != 32'(model.fallback_symbols))
      $fatal(1, "%s: CNT_FALLBACK %0d, model %0d", what, value, model.fallback_symbols);
    if (fallback_level != '0 && (with_taps != searches || model.fallback_symbols != board.items.size()))
      $fatal(
          1,
          "%s: %0d of %0d searches committed taps, %0d symbols fell back",
          what,
          with_taps,
          searches,
          model.fallback_symbols
      );
    if (fallback_level == '0 && (with_taps != 0 || value != 0))
      $fatal(
          1,
          "%s: %0d of %0d searches committed taps, CNT_FALLBACK %0d",
          what,
          with_taps,
          searches,
          value
      );
    env.finish();
  endtask
endclass

// The path is held at BACKOFF 16 with the tap cap at 0, and BACKOFF is then
// written to 205 while the receiver tracks. The window moves 189 samples
// earlier in steps of G/4, while the path stays where it is in the input. In
// the input's timing (window offset plus centre) every interpolation must
// therefore be centred on the same sample, and the last on the path at 205.
class backoff_move_test extends centre_test;
  localparam int BACKOFF_NEW = 205;
  localparam int BEFORE_WRITE = 6;
  localparam int AFTER_WRITE = 12;

  function new(vb_env env, string test_name);
    super.new(env, test_name);
    salt = 157;
    tap_cap = 0;
    iter_cap = 0;
    outputs_wanted = BEFORE_WRITE;
  endfunction

  // Output tag of every interpolation, from the grid job that started with it
  function bit target_of(vb_model_pkg::vb_unit_job fint, output sym_desc_t desc);
    foreach (vb_model_pkg::vb_probes::jobs[n]) begin
      vb_model_pkg::vb_unit_job job = vb_model_pkg::vb_probes::jobs[n];
      if (job.kind == vb_model_pkg::JOB_INTERP && job.start_cycle == fint.start_cycle) begin
        desc = job.desc;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function void check_centres(string what, output int last_centre);
    sym_desc_t desc;
    int anchor = -1;
    int position;
    int count = 0;
    int moved = 0;
    int wrong = 0;
    last_centre = 0;
    foreach (vb_model_pkg::vb_probes::jobs[n]) begin
      vb_model_pkg::vb_unit_job job = vb_model_pkg::vb_probes::jobs[n];
      if (job.kind != vb_model_pkg::JOB_FINT || job.aborted || !job.closed) continue;
      if (!target_of(job, desc)) $fatal(1, "%s: interpolation without a grid job", what);
      position = wrap_modulo(int'(desc.win_offset) + job.tau_c, tx.fft_size);
      if (anchor < 0) anchor = position;
      if (position != anchor) begin
        wrong++;
        $display("%s: tag %0d, window offset %0d, centre %0d, at input offset %0d against %0d",
                 what, desc.tag, desc.win_offset, job.tau_c, position, anchor);
      end
      if (job.tau_c != BACKOFF) moved++;
      last_centre = job.tau_c;
      count++;
    end
    $display("%s: %0d interpolations, %0d away from the first back-off, %0d off the path", what,
             count, moved, wrong);
    if (wrong != 0)
      $fatal(1, "%s: %0d of %0d interpolations not centred on the path", what, wrong, count);
    if (moved == 0) $fatal(1, "%s: no interpolation after the window moved", what);
  endfunction

  virtual task body();
    string what = name();
    logic [31:0] value;
    int written_at;
    int last_centre;
    int drops;

    start_case();
    run_until_enough(what);

    env.write(REG_WIN_CTRL, {4'b0, 12'(BACKOFF_NEW), 4'b0, 12'(margin)});
    written_at = board.items.size();
    env.read(REG_TAU_C, value);
    $display("%s: BACKOFF %0d written at cycle %0d after output tag %0d, TAU_C %0d", what,
             BACKOFF_NEW, env.vif.cycle, tag_of(written_at - 1), int'($signed(value[13:0])));
    run_until_outputs(written_at + AFTER_WRITE, what);
    settle();
    check_counters(0, what, drops);
    if (drops != 0) $fatal(1, "%s: %0d windows dropped", what, drops);

    check_centres(what, last_centre);
    env.read(REG_TAU_C, value);
    $display("%s: TAU_C %0d at the end, last centre %0d", what, int'($signed(value[13:0])),
             last_centre);
    if (last_centre != BACKOFF_NEW || int'($signed(value[13:0])) != BACKOFF_NEW)
      $fatal(
          1,
          "%s: last centre %0d and TAU_C %0d, the path sits at %0d",
          what,
          last_centre,
          int'($signed(
              value[13:0]
          )),
          BACKOFF_NEW
      );
    check_outputs(0, what);
    env.finish();
  endtask
endclass

function automatic vb_test create_centre_test(string name, vb_env env);
  centre_test test;
  backoff_move_test move;
  case (name)
    // Every search with taps falls back
    "fallback_centre_2k": begin
      test = new(env, name);
      test.fallback_level = 16'd1;
      return test;
    end
    // No search commits a tap
    "search_empty_centre_2k": begin
      test = new(env, name);
      test.iter_cap = 0;
      return test;
    end
    "backoff_move_2k": begin
      move = new(env, name);
      return move;
    end
    default: return null;
  endcase
endfunction
