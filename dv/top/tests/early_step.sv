// A channel that comes earlier by more than BACKOFF while the guard correlator places the window

// Two paths, the echo at -3 dB and ECHO_DELAY samples, TAP_CAP 0 and BACKOFF
// at its reset value of 16. In the middle of the useful part of record
// STEP_RECORD the whole channel comes step samples earlier and stays, which we
// make by leaving step samples out of the input of every branch. The step lies
// between BACKOFF and G/8, so only a schedule that follows an early error
// beyond BACKOFF keeps the next symbol out of the window.
//
// Outputs are judged against the sent points at the bound of the datapath
// tests and, every one of them, against the model. Records up to three
// before the step take pilots of the stepped symbol through the data delay,
// so they are not judged, and neither are the records of the next SETTLE
// symbols. The guard correlator needs up to 13 symbols to move its schedule
// (the unit test's bound), the window follows one period later, and three
// more records still hold pilots from before the move.
class early_step_test extends path_test;
  localparam int ECHO_DELAY = 12;
  localparam int STEP_RECORD = 24;
  localparam int SETTLE = 17;
  localparam int JUDGED_BEFORE_MIN = 3;
  localparam int JUDGED_AFTER = 8;
  localparam int BACKOFF = 16;

  string test_name;
  int step;
  int guard_samples;

  function new(vb_env env, string test_name, guard_e guard, int step);
    super.new(env, MODE_2K, guard, 2);
    this.test_name = test_name;
    this.step = step;
    guard_samples = 2048 >> (5 - int'(guard));
    if (step <= BACKOFF || step >= guard_samples / 8)
      $fatal(1, "%s: a step of %0d is outside BACKOFF to G/8", test_name, step);
    salt = 131 + int'(guard);
    echo_delay = ECHO_DELAY;
    signal_symbols = STEP_RECORD + SETTLE + JUDGED_AFTER + 8;
    cycle_limit = longint'(real'(signal_symbols + 6) * 2048.0 * (1.0 + 1.0 / real'(32 >> guard)) *
                           real'(rate_den) / real'(rate_num));
  endfunction

  virtual function string name();
    return $sformatf(
        "%s: %s, channel %0d samples earlier at record %0d",
        test_name,
        super.name(),
        step,
        STEP_RECORD
    );
  endfunction

  // The middle of the useful part of the step record, at the ADC. The
  // sampling offset moves it by less than a sample per 10,000.
  virtual function void shape_input();
    int cut = source.truth[STEP_RECORD].start_sample + tx.guard_length + tx.fft_size / 2;
    for (int b = 0; b < env.branches; b++) repeat (step) env.ddc.queued[b].delete(cut);
    $display("signal: %0d samples left out from input sample %0d", step, cut);
  endfunction

  virtual function bit enough();
    return analysed > 0 && out_record[analysed-1] >= STEP_RECORD + SETTLE + JUDGED_AFTER - 1;
  endfunction

  // Window offset of the data extraction of a tag, -1 if none was seen
  function int window_of(int tag);
    int offset = -1;
    foreach (vb_model_pkg::vb_probes::jobs[n]) begin
      vb_model_pkg::vb_unit_job job = vb_model_pkg::vb_probes::jobs[n];
      if (job.kind == vb_model_pkg::JOB_EXTRACT && job.ext_data && int'(job.desc.tag) == tag)
        offset = int'(job.desc.win_offset);
    end
    return offset;
  endfunction

  function void check_step(string what);
    int judged_before = 0;
    int judged_after = 0;
    int window_before = -1;
    int window_after = -1;
    int moved;
    int last = -1;
    bit judged;
    string note;
    real low_after = 1000.0;

    foreach (board.items[i]) begin
      int record = out_record[i];
      int window = window_of(tag_of(i));
      judged = record >= 0 && (record < STEP_RECORD - 3 || record >= STEP_RECORD + SETTLE);
      note   = judged ? "" : ", not judged";
      $display("%s: tag %0d, record %0d at %.2f dB, window offset %0d%s", what, tag_of(i), record,
               out_mer[i], window, note);
      if (!judged) continue;
      if (out_mer[i] < mer_min_db)
        $fatal(
            1,
            "%s: tag %0d matches no sent symbol at %.1f dB or better (best %.2f dB, record %0d)",
            what,
            tag_of(
                i
            ),
            mer_min_db,
            out_mer[i],
            record
        );
      if (last >= 0 && tag_of(i) - tag_of(last) != record - out_record[last])
        $fatal(
            1,
            "%s: tag %0d holds record %0d, tag %0d held record %0d",
            what,
            tag_of(
                i
            ),
            record,
            tag_of(
                last
            ),
            out_record[last]
        );
      last = i;
      if (window < 0) $fatal(1, "%s: no data extraction seen for tag %0d", what, tag_of(i));
      if (record < STEP_RECORD) begin
        judged_before++;
        window_before = window;
      end else begin
        judged_after++;
        window_after = window;
        if (out_mer[i] < low_after) low_after = out_mer[i];
      end
    end

    if (judged_before < JUDGED_BEFORE_MIN || judged_after < JUDGED_AFTER)
      $fatal(
          1,
          "%s: %0d outputs judged before the step and %0d after, %0d and %0d needed",
          what,
          judged_before,
          judged_after,
          JUDGED_BEFORE_MIN,
          JUDGED_AFTER
      );

    // A later window reads positive, modulo N
    moved = (window_after - window_before) & (tx.fft_size - 1);
    if (moved >= tx.fft_size / 2) moved -= tx.fft_size;
    $display(
        "%s: window moved by %0d samples, %0d outputs judged before the step and %0d after, %.2f dB lowest after",
        what, moved, judged_before, judged_after, low_after);
    if (moved >= 0) $fatal(1, "%s: the window did not move earlier after the step", what);
  endfunction

  virtual task body();
    int drops;
    string what = name();
    acquire();
    run_until_enough(what);
    settle();
    check_counters(0, what, drops);
    if (drops != 0) $fatal(1, "%s: %0d windows dropped", what, drops);
    check_model(what);
    check_step(what);
    env.finish();
  endtask
endclass

function automatic vb_test create_early_step_test(string name, vb_env env);
  early_step_test step;
  case (name)
    "early_step_2k_g8": step = new(env, name, GUARD_1_8, 22);
    "early_step_2k_g4": step = new(env, name, GUARD_1_4, 56);
    default: return null;
  endcase
  return step;
endfunction
