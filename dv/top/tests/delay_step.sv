// A step of the channel's delay on the tap path, which is no sampling offset

// 2K 16-QAM at 30 dB SNR, a main path of 1 at 0 and a weaker echo, no
// carrier or sampling offset, and the tap path of tap_drop_*: TAP_CAP 8,
// ITER_CAP 16, SEARCH_WIN 683, TAP_THRESH 2,728 | 55,705 << 16 and LSE_THRESH
// 546. Guard, echo delay and level, WIN_CTRL, input rate and the place of the
// step are those of each case. At step_offset samples into record
// STEP_RECORD (the middle of its useful part unless the case moves it) the
// whole channel comes step samples later and stays, which we make by sending
// the step samples before that point again, or by leaving out as many
// samples there for a negative step. A step near the end of a record mixes
// little of the new channel into it, so its slope can pass the slope tests
// with a wrong angle. The new paths still lie inside the guard of the unmoved
// window, so no symbol after the step carries interference from its
// neighbour.
//
// Time interpolation takes each grid value from the scattered pilots four
// symbols apart around it, so records STEP_RECORD - 3 to STEP_RECORD + 3
// mix pilots from both sides of the step, and STEP_RECORD itself holds both
// channels. These seven records are printed and not judged.
//
// The first grid without pilots from before the step is that of
// STEP_RECORD + 4. Its search runs once STEP_RECORD + 7 is stored, and its
// list moves the window about two records later. The lists of the mixed grids
// before it can first move the window to images of the paths at multiples of
// N/12, and every move is clipped to G/4, so we allow FOLLOW_MAX = 12 records
// for the window to come within FOLLOW_SLACK samples of the step. A window
// left a sample or two off by the timing ramp still counts, and its outputs
// then decide. From that record on every output must be back at the bound,
// because the pilot store turns pilots from before a move into the new timing
// by their window offset. The outputs from the first one up to
// STEP_RECORD - 4 are held to the same bound.
//
// The bound is the zero-forcing MER of this channel at the run's SNR, less
// 4 dB for the estimate and the fixed-point chain, as the one-path runs at
// 30 dB allow with their 26 dB bound. Where the case says so, every output
// after the window has followed must also read as the outputs before the
// step did: at least the lowest judged output before it, less
// REFERENCE_SIGMAS times the standard deviation of those outputs.
//
// SFO must stay within four standard deviations of the noise that the slope
// measurements leave in it, from lock to the end. The slope angle is that of
// U conj(L), the sums of the continual-pilot products
// z_k = p_k(s) conj(p_k(s-1)) above and below the centre carrier. Each z_k
// carries |H_k|^2 B of signal and a noise of variance |H_k|^2 B N0 across it,
// with B = 16/9 the pilot power and N0 the noise of a unit carrier, so the
// angle of one measurement varies by
//   var(a) = N0 / B * (1 / sum_U |H_k|^2 + 1 / sum_L |H_k|^2)   rad^2
// and moves the rate by a * SLOPE_GAIN / 256 in 2^-30, with a in 2π/2^16 and
// SLOPE_GAIN of the loops chapter for 2K and the run's guard. Update k after
// the acquisition load takes the measured residual with weight
// w = 2^-floor(log2 k), so the integrator's variance goes as
// v_k = (1 - w)^2 v_(k-1) + w^2 from v_1 = 1 in units of one measurement's
// (0.27 after 4 updates, 0.04 after 30). The proportional term
// adds 1/64 of a measurement, which we count twice, and the vectoring four
// LSB of angle. Every kept symbol after the first is one update, so at an
// output with tag t at least t - t_0 updates have been made, t_0 being the
// first output's tag, and we take the bound of that count.
class delay_step_test extends tap_echo_test;
  localparam logic [15:0] STEP_THRESH_START = 16'd2728;
  localparam logic [15:0] STEP_THRESH_FALL = 16'd55705;
  localparam logic [31:0] STEP_LSE_THRESH = 32'd546;
  localparam int STEP_RECORD = 36;
  localparam int INTERP_REACH = 3;
  localparam int FOLLOW_MAX = 12;
  localparam int FOLLOW_SLACK = 2;
  localparam int RUN_AFTER = 26;
  localparam int JUDGED_BEFORE_MIN = 16;
  localparam int JUDGED_AFTER_MIN = 12;
  localparam real ALLOWANCE_DB = 4.0;
  localparam real PILOT_POWER = 16.0 / 9.0;
  localparam int SLOPE_GAIN_2K[4] = '{5331, 5174, 4886, 4398};
  localparam int CORDIC_LSB = 4;
  localparam real SFO_SIGMAS = 4.0;
  localparam real REFERENCE_SIGMAS = 3.0;

  string test_name;
  int step;
  int win_margin = 9;
  int win_backoff = 163;
  int step_offset = -1;
  bit against_before = 1'b0;
  real sfo_sigma;

  // SFO from lock on, its value and bound when each output arrived, and the
  // read furthest over its bound
  int sfo_at_output[$];
  real sfo_bound_at_output[$];
  int sfo_worst = 0;
  real sfo_worst_bound = 0.0;
  int sfo_worst_record = -1;
  real sfo_excess = -1.0e9;
  bit judged[$];

  function new(vb_env env, string test_name, int step, guard_e guard = GUARD_1_4,
               int echo_samples = 4, real echo_level_db = -9.0);
    super.new(env);
    this.test_name = test_name;
    this.step = step;
    this.guard = guard;
    salt = 181;
    echo_delay = echo_samples;
    echo_db = echo_level_db;
    snr_centi = 3000;
    iter_cap = 16;
    search_win = 683;
    thresh_start = STEP_THRESH_START;
    constellation = CONST_16QAM;
    signal_symbols = STEP_RECORD + RUN_AFTER + 10;
    set_cycle_limit();
  endfunction

  // WIN_CTRL, input rate and step place of a case judged against its
  // outputs before the step
  function void judge_against_before(int backoff, int margin, int rate_den, int offset);
    win_backoff = backoff;
    win_margin = margin;
    this.rate_den = rate_den;
    step_offset = offset;
    against_before = 1'b1;
    set_cycle_limit();
  endfunction

  function void set_cycle_limit();
    cycle_limit = longint'(real'(signal_symbols + 8) * 2048.0 * (1.0 + 1.0 / real'(32 >> guard)) *
                           real'(rate_den) / real'(rate_num));
  endfunction

  virtual function string name();
    return $sformatf(
        "%s: 2K 1/%0d 16-QAM tap path, channel %0d samples %s from record %0d",
        test_name,
        32 >> guard,
        (step < 0) ? -step : step,
        (step < 0) ? "earlier" : "later",
        STEP_RECORD
    );
  endfunction

  // Main path of 1 on the sample grid, the echo echo_db under it
  virtual function void shape_signal();
    real zf_sum = 0.0;
    real zf_db;
    int  count = 0;
    set_path_magnitude(0, 1.0);
    set_path_magnitude(1, 10.0 ** (echo_db / 20.0));
    channel.cfo = 0.0;
    channel.ppm = 0.0;
    channel.start_time = 0.0;
    tx.constellation = CONST_16QAM;
    tx.configure();

    // Zero-forcing MER over the data carriers of a symbol
    for (int k = 0; k < tx.carrier_count; k++) begin
      real re;
      real im;
      if (k inside {tx.continual} || k inside {tx.tps}) continue;
      channel.symbol_response(0, tx.bin_of(k), re, im);
      zf_sum += 1.0 / (re * re + im * im);
      count++;
    end
    zf_db = real'(snr_centi) / 100.0 - 10.0 * $log10(zf_sum / real'(count));
    mer_min_db = zf_db - ALLOWANCE_DB;
    sfo_sigma = slope_sigma();
    $display(
        "signal: zero-forcing MER %.2f dB, bound %.2f dB; one slope measurement spreads SFO by %.0f LSB, SFO bound %.0f LSB after 1 update and %.0f after 30",
        zf_db, mer_min_db, sfo_sigma, sfo_bound(1), sfo_bound(30));
  endfunction

  // Standard deviation of one sampling-rate measurement, 2^-30 per sample
  function real slope_sigma();
    real upper = 0.0;
    real lower = 0.0;
    real re;
    real im;
    real variance;
    int  centre = (tx.carrier_count - 1) / 2;
    foreach (tx.continual[n]) begin
      int k = tx.continual[n];
      channel.symbol_response(0, tx.bin_of(k), re, im);
      if (k > centre) upper += re * re + im * im;
      if (k < centre) lower += re * re + im * im;
    end
    variance = 10.0 ** (-real'(snr_centi) / 1000.0) / PILOT_POWER * (1.0 / upper + 1.0 / lower);
    return $sqrt(variance) * 65536.0 / (2.0 * PI) * real'(SLOPE_GAIN_2K[guard]) / 256.0;
  endfunction

  // SFO bound after a number of sampling-loop updates
  function real sfo_bound(int updates);
    real variance = 1.0;
    real weight;
    for (int k = 2; k <= updates; k++) begin
      weight   = 1.0 / real'(1 << ($clog2(k + 1) - 1));
      variance = (1.0 - weight) ** 2 * variance + weight * weight;
    end
    return SFO_SIGMAS * sfo_sigma * ($sqrt(
        variance
    ) + 2.0 / 64.0) + real'(CORDIC_LSB) * real'(SLOPE_GAIN_2K[guard]) / 256.0;
  endfunction

  // The step samples before the middle of the step record's useful part
  // sent again on every branch, or for an earlier channel left out
  virtual function void shape_input();
    int offset = (step_offset >= 0) ? step_offset : tx.guard_length + tx.fft_size / 2;
    int cut;
    if ($value$plusargs("step_offset=%d", offset))
      $display("signal: step %0d samples into its record from the command line", offset);
    cut = source.truth[STEP_RECORD].start_sample + offset;
    for (int b = 0; b < env.branches; b++) begin
      for (int i = 0; i < step; i++) env.ddc.queued[b].insert(cut + i, env.ddc.queued[b][cut-step+i]);
      for (int i = 0; i < -step; i++) env.ddc.queued[b].delete(cut);
    end
    if (step > 0)
      $display("signal: input samples %0d to %0d sent again from sample %0d", cut - step, cut - 1,
               cut);
    else $display("signal: input samples %0d to %0d left out", cut, cut - step - 1);
  endfunction

  virtual task load_estimator();
    super.load_estimator();
    env.write(REG_TAP_THRESH, {STEP_THRESH_FALL, STEP_THRESH_START});
    env.write(REG_LSE_THRESH, STEP_LSE_THRESH);
    env.write(REG_WIN_CTRL, {4'b0, 12'(win_backoff), 4'b0, 12'(win_margin)});
  endtask

  virtual function bit enough();
    return analysed > 0 && out_record[analysed-1] >= STEP_RECORD + RUN_AFTER;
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

  // Window move from a to b, later positive, modulo N
  function int moved(int a, int b);
    int difference = (b - a) & (tx.fft_size - 1);
    return (difference >= tx.fft_size / 2) ? difference - tx.fft_size : difference;
  endfunction

  // SFO after every poll from lock on
  task watch_sfo();
    logic [31:0] value;
    int sfo;
    int updates;
    real bound;
    if (lock_cycle < 0) return;
    env.read(REG_SFO, value);
    sfo = int'($signed(value));
    updates = (board.items.size() > 1) ? tag_of(board.items.size() - 1) - tag_of(0) : 1;
    bound = sfo_bound(updates);
    if (real'(sfo < 0 ? -sfo : sfo) - bound > sfo_excess) begin
      sfo_excess = real'(sfo < 0 ? -sfo : sfo) - bound;
      sfo_worst = sfo;
      sfo_worst_bound = bound;
      sfo_worst_record = measured_record();
    end
    while (sfo_at_output.size() < board.items.size()) begin
      sfo_at_output.push_back(sfo);
      sfo_bound_at_output.push_back(bound);
    end
  endtask

  virtual task body();
    string what = name();
    string note;
    int drops;
    int window_before = -1;
    int follow_record = -1;
    int follow_move = 0;
    int judged_before = 0;
    int judged_after = 0;
    int low_before = 0;
    int low_after = 0;
    int last = -1;
    real lowest_before = 1000.0;
    real lowest_after = 1000.0;
    real reference_mean = 0.0;
    real reference_sigma = 0.0;
    real reference_lowest = 1000.0;
    real reference_bound = -1000.0;
    real after_sum = 0.0;
    int reference[$];
    int under_reference = 0;

    acquire_with_estimator();
    watch_lock();
    while (!enough()) begin
      poll_step(what);
      watch_sfo();
    end
    settle();
    watch_sfo();

    // Window of the last record judged before the step, then the first record that followed it
    foreach (board.items[i]) begin
      int window = window_of(tag_of(i));
      if (out_record[i] >= 0 && out_record[i] < STEP_RECORD - INTERP_REACH) window_before = window;
      if (follow_record < 0 && out_record[i] > STEP_RECORD && window_before >= 0 && window >= 0 &&
          moved(
              window_before, window
          ) >= step - FOLLOW_SLACK && moved(
              window_before, window
          ) <= step + FOLLOW_SLACK) begin
        follow_record = out_record[i];
        follow_move   = moved(window_before, window);
      end
    end

    // Mean, lowest and spread of the judged outputs before the step
    foreach (board.items[i])
    if (out_record[i] >= 0 && out_record[i] < STEP_RECORD - INTERP_REACH) reference.push_back(i);
    foreach (reference[n]) reference_mean += out_mer[reference[n]] / real'(reference.size());
    if (reference.size() > 1) begin
      foreach (reference[n])
      reference_sigma += (out_mer[reference[n]] - reference_mean) ** 2 / real'(reference.size() - 1);
      reference_sigma = $sqrt(reference_sigma);
    end
    foreach (reference[n])
    if (out_mer[reference[n]] < reference_lowest) reference_lowest = out_mer[reference[n]];
    if (against_before) reference_bound = reference_lowest - REFERENCE_SIGMAS * reference_sigma;

    // Every output printed before any check
    foreach (board.items[i]) begin
      int record = out_record[i];
      bit ahead = record >= 0 && record < STEP_RECORD - INTERP_REACH;
      bit after = record > STEP_RECORD + INTERP_REACH && follow_record >= 0 && record >= follow_record;
      judged.push_back(ahead || after);
      note = "";
      if (!ahead && !after) note = ", not judged";
      else if (out_mer[i] < mer_min_db) note = ", under the bound";
      else if (after && out_mer[i] < reference_bound) note = ", under the outputs before the step";
      if (i < sfo_at_output.size())
        note = {
          $sformatf(", SFO %0d (bound %.0f)", sfo_at_output[i], sfo_bound_at_output[i]), note
        };
      $display("%s: tag %0d, record %0d at %.2f dB, window offset %0d%s", what, tag_of(i), record,
               out_mer[i], window_of(tag_of(i)), note);
      if (ahead) begin
        judged_before++;
        if (out_mer[i] < mer_min_db) low_before++;
        if (out_mer[i] < lowest_before) lowest_before = out_mer[i];
      end
      if (after) begin
        judged_after++;
        after_sum += out_mer[i];
        if (out_mer[i] < mer_min_db) low_after++;
        if (out_mer[i] < reference_bound) under_reference++;
        if (out_mer[i] < lowest_after) lowest_after = out_mer[i];
      end
    end
    $display(
        "%s: window followed by %0d samples at record %0d; %0d judged before the step (%0d under, lowest %.2f dB), %0d after (%0d under, lowest %.2f dB), bound %.2f dB",
        what, follow_move, follow_record, judged_before, low_before, lowest_before, judged_after,
        low_after, lowest_after, mer_min_db);
    $display(
        "%s: %0d outputs before the step at %.2f dB mean, %.2f dB lowest, %.2f dB spread; outputs after the window followed at %.2f dB mean, %0d under %.2f dB%s",
        what, reference.size(), reference_mean, reference_lowest, reference_sigma,
        (judged_after > 0) ? after_sum / real'(judged_after) : 0.0, under_reference,
        reference_lowest - REFERENCE_SIGMAS * reference_sigma, against_before ? "" : " (not judged)");
    $display(
        "%s: SFO furthest over its bound %0d LSB near record %0d, bound %.0f LSB; %0d lock falls",
        what, sfo_worst, sfo_worst_record, sfo_worst_bound, lock_falls);

    check_model_taps(what);
    check_counters(0, what, drops);
    if (drops != 0) $fatal(1, "%s: %0d windows dropped", what, drops);
    if (lock_falls != 0) $fatal(1, "%s: lock fell %0d times after lock", what, lock_falls);
    if (follow_record < 0 || follow_record > STEP_RECORD + FOLLOW_MAX)
      $fatal(
          1,
          "%s: the window did not come within %0d samples of the step within %0d records",
          what,
          FOLLOW_SLACK,
          FOLLOW_MAX
      );
    if (judged_before < JUDGED_BEFORE_MIN || judged_after < JUDGED_AFTER_MIN)
      $fatal(
          1,
          "%s: %0d outputs judged before the step and %0d after",
          what,
          judged_before,
          judged_after
      );
    if (low_before != 0)
      $fatal(1, "%s: %0d outputs before the step under the bound", what, low_before);
    if (low_after != 0)
      $fatal(
          1, "%s: %0d outputs after the window followed the step under the bound", what, low_after
      );
    if (under_reference != 0)
      $fatal(
          1,
          "%s: %0d outputs after the window followed the step under %.2f dB, the outputs before it read %.2f dB and more with a spread of %.2f dB",
          what,
          under_reference,
          reference_bound,
          reference_lowest,
          reference_sigma
      );
    if (sfo_excess > 0.0)
      $fatal(
          1,
          "%s: SFO reached %0d LSB near record %0d, bound %.0f LSB",
          what,
          sfo_worst,
          sfo_worst_record,
          sfo_worst_bound
      );

    // Tags step with the sent symbols over every judged output
    foreach (board.items[i]) begin
      if (!judged[i]) continue;
      if (last >= 0 && tag_of(i) - tag_of(last) != out_record[i] - out_record[last])
        $fatal(
            1,
            "%s: tag %0d holds record %0d, tag %0d held record %0d",
            what,
            tag_of(
                i
            ),
            out_record[i],
            tag_of(
                last
            ),
            out_record[last]
        );
      last = i;
    end
    env.finish();
  endtask
endclass

function automatic vb_test create_delay_step_test(string name, vb_env env);
  delay_step_test test;
  case (name)
    "delay_step_62_2k": test = new(env, name, 62);
    "delay_step_119_2k": test = new(env, name, 119);
    "delay_step_43_2k_g4": begin
      test = new(env, name, 43, GUARD_1_4, 17);
      test.judge_against_before(236, 24, 13, 2160);
    end
    "delay_step_early_36_2k": begin
      test = new(env, name, -36, GUARD_1_8, 11, -6.0);
      test.judge_against_before(123, 21, 13, 2160);
    end
    default: return null;
  endcase
  return test;
endfunction
