// vb_gisync testbench on OFDM-like signals with noise, an echo and a carrier offset
module tb_gisync #(
    parameter int NUM_BRANCHES = 1
);
  import vb_pkg::*;

  localparam int WATCHDOG_CYCLES = 20_000_000;
  localparam int CFO_TOL = 3277;
  localparam int DRAIN_CYCLES = 200;
  localparam int LINE_W = 8;
  localparam int LOST_AT_RESET_MAX = 4;
  // A static channel moves the schedule at most once after detection, on the first group of
  // four tracked peaks. A channel step adds two, because the group that straddles it moves by
  // part of the step.
  localparam int MOVES_MAX = 1;
  localparam int STEP_MOVES = 2;
  // After a step the schedule must have followed within this many symbols. The stepped peak
  // breaks the run and leaves the next level untrusted, so averaged rises come back on the third
  // peak, and two groups of four tracked peaks then decide the move.
  localparam int STEP_SETTLE_SYMBOLS = 13;
  localparam int STEP_STARTS_MIN = 3;

  logic i_clk = 1'b0;
  logic i_rst_n;
  logic i_valid;
  cplx12_t i_sample[NUM_BRANCHES];
  logic i_force_mode;
  fft_mode_e i_mode;
  logic i_force_guard;
  guard_e i_guard;
  logic [11:0] i_backoff;
  logic i_restart;
  logic o_det_valid;
  fft_mode_e o_mode;
  guard_e o_guard;
  logic o_sym_start;
  logic signed [15:0] o_frac_cfo;
  logic [7:0] o_quality;

  always #1 i_clk = ~i_clk;

  vb_gisync #(
      .NUM_BRANCHES(NUM_BRANCHES)
  ) dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (i_valid),
      .i_sample     (i_sample),
      .i_force_mode (i_force_mode),
      .i_mode       (i_mode),
      .i_force_guard(i_force_guard),
      .i_guard      (i_guard),
      .i_backoff    (i_backoff),
      .i_restart    (i_restart),
      .o_det_valid  (o_det_valid),
      .o_mode       (o_mode),
      .o_guard      (o_guard),
      .o_sym_start  (o_sym_start),
      .o_frac_cfo   (o_frac_cfo),
      .o_quality    (o_quality)
  );

  // Truth of one scenario and the checks against it
  class sync_scenario;
    int index;
    int samples;
    bit present;
    fft_mode_e mode;
    guard_e guard;
    bit force_mode;
    bit force_guard;
    fft_mode_e forced_mode;
    guard_e forced_guard;
    int first_useful;
    int period;
    int echo;
    int cfo;
    int step_at;
    int step;
    int backoff;
    int step_starts;
    int worst_after_step;
    int guard_len;
    int detect_at;
    int starts;
    int worst_early;
    int worst_late;
    int worst_cfo;
    int last_quality;
    int last_start;
    int moves;

    function new(int index);
      this.index = index;
      detect_at = -1;
      starts = 0;
      last_start = -1;
      worst_early = 0;
      worst_late = 0;
      worst_cfo = 0;
      moves = 0;
      step_starts = 0;
      worst_after_step = -1_000_000;
    endfunction

    function void reset_seen();
      detect_at = -1;
      starts = 0;
      last_start = -1;
      moves = 0;
    endfunction

    function void detected(int sample, fft_mode_e got_mode, guard_e got_guard);
      detect_at = sample;
      if (!present) begin
        $fatal(1, "scenario %0d: detection on noise alone at sample %0d", index, sample);
      end
      if (got_mode != mode || got_guard != guard) begin
        $fatal(1, "scenario %0d: detected mode %0d guard %0d, sent mode %0d guard %0d", index,
               got_mode, got_guard, mode, guard);
      end
    endfunction

    // Offset from the nearest first useful sample, within half a period
    function int offset(int sample);
      int distance;
      int useful;
      useful   = (step_at >= 0 && sample >= step_at) ? first_useful - step : first_useful;
      distance = (sample - useful) % period;
      if (distance < 0) distance += period;
      if (distance >= period / 2) distance -= period;
      return distance;
    endfunction

    function void symbol_start(int sample);
      int distance;
      int early_limit;
      int late_limit;
      distance = offset(sample);
      early_limit = guard_len / 8;
      late_limit = guard_len / 8 + echo;
      if (distance < -early_limit || distance > late_limit) begin
        $fatal(1, "scenario %0d: symbol start at sample %0d is %0d off (limits -%0d, +%0d)", index,
               sample, distance, early_limit, late_limit);
      end
      // No start may be skipped or doubled
      if (last_start >= 0 && (sample - last_start > period + period / 2
          || sample - last_start < period / 2)) begin
        $fatal(1, "scenario %0d: symbol starts at samples %0d and %0d, period %0d", index,
               last_start, sample, period);
      end
      if (last_start >= 0 && sample - last_start != period) begin
        moves++;
        if (moves > MOVES_MAX + (step_at >= 0 ? STEP_MOVES : 0)) begin
          $fatal(1, "scenario %0d: schedule moved %0d times, last at sample %0d", index, moves,
                 sample);
        end
      end
      last_start = sample;

      // Once settled after a step, the window that opens the back-off before each start must
      // hold no sample of the next symbol. The group mean that moved the schedule carries the
      // noise of four rises, so it is judged with the first group's band of G/32.
      if (step_at >= 0 && sample >= step_at + STEP_SETTLE_SYMBOLS * period) begin
        if (distance > backoff + guard_len / 32) begin
          $fatal(
              1,
              "scenario %0d: start at sample %0d is %0d after the first useful sample, %0d samples after a step of %0d (back-off %0d, tolerance %0d)",
              index, sample, distance, sample - step_at, step, backoff, guard_len / 32);
        end
        step_starts++;
        if (distance > worst_after_step) worst_after_step = distance;
      end
      if (-distance > worst_early) worst_early = -distance;
      if (distance > worst_late) worst_late = distance;
      starts++;
    endfunction

    function void offset_value(int value, int quality);
      int error;
      error = value - cfo;
      error = ((error + 32768) % 65536 + 65536) % 65536 - 32768;
      if (error < 0) error = -error;
      if (error > CFO_TOL) begin
        $fatal(1, "scenario %0d: fractional offset %0d, sent %0d (tolerance %0d)", index, value,
               cfo, CFO_TOL);
      end
      if (error > worst_cfo) worst_cfo = error;
      last_quality = quality;
    endfunction

    function void finish();
      if (present) begin
        if (detect_at < 0) begin
          $fatal(1, "scenario %0d: no detection in %0d samples", index, samples);
        end
        if (starts < 2) begin
          $fatal(1, "scenario %0d: only %0d symbol starts after detection", index, starts);
        end
        if (step_at >= 0) begin
          if (step_starts < STEP_STARTS_MIN) begin
            $fatal(1, "scenario %0d: only %0d starts judged after the step", index, step_starts);
          end
          $display(
              "scenario %0d: channel %0d samples earlier at sample %0d, %0d starts from %0d symbols later, latest %0d after the first useful sample (back-off %0d)",
              index, step, step_at, step_starts, STEP_SETTLE_SYMBOLS, worst_after_step, backoff);
        end
        $display(
            "scenario %0d: mode %0d guard %0d forced %0d/%0d detected after %0d symbols, %0d starts, %0d moves, worst early %0d late %0d (echo %0d), worst offset error %0d, quality %0d",
            index, mode, guard, force_mode, force_guard, (detect_at + period - 1) / period, starts,
            moves, worst_early, worst_late, echo, worst_cfo, last_quality);
      end else begin
        $display(
            "scenario %0d: %0d samples that must not be detected (forced %0d/%0d), no detection",
            index, samples, force_mode, force_guard);
      end
    endfunction
  endclass

  // Expected delay-line samples and correlator inputs of the current scenario
  typedef struct {
    int line_re[NUM_BRANCHES];
    int line_im[NUM_BRANCHES];
    int corr_re[2];
    int corr_im[2];
    int energy[2];
  } front_t;

  front_t front[];
  int front_reset_at;
  int front_index;
  int front_lost;
  int resets_done;
  int resets_planned;
  longint line_checked;
  longint corr_checked;

  function automatic void read_front(int fd, int index, int samples);
    int count;
    if ($fscanf(fd, "%d %d", front_reset_at, count) != 2 || count != samples) begin
      $fatal(1, "front model does not match scenario %0d", index);
    end
    front = new[count];
    for (int n = 0; n < count; n++) begin
      for (int branch = 0; branch < NUM_BRANCHES; branch++) begin
        if ($fscanf(fd, "%d %d", front[n].line_re[branch], front[n].line_im[branch]) != 2) begin
          $fatal(1, "short front model in scenario %0d", index);
        end
      end
      for (int lag = 0; lag < 2; lag++) begin
        if ($fscanf(
                fd, "%d %d %d", front[n].corr_re[lag], front[n].corr_im[lag], front[n].energy[lag]
            ) != 3) begin
          $fatal(1, "short front model in scenario %0d", index);
        end
      end
    end
  endfunction

  sync_scenario current;
  int sample_index;
  int valid_index;
  longint cycle;
  logic det_seen;
  logic check_cfo_next;

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog expired");
    end
  end

  // Monitor
  always @(posedge i_clk) begin
    if (i_rst_n && current != null) begin
      if (check_cfo_next) begin
        current.offset_value(int'(o_frac_cfo), int'(o_quality));
      end
      check_cfo_next <= 1'b0;
      if (o_det_valid && !det_seen && !i_restart) begin
        current.detected(valid_index, o_mode, o_guard);
        // The offset must be valid as detection rises
        current.offset_value(int'(o_frac_cfo), int'(o_quality));
      end
      det_seen <= o_det_valid && !i_restart;
      if (o_sym_start) begin
        current.symbol_start(valid_index);
        check_cfo_next <= current.starts >= 2;
      end
    end
  end

  // Delay-line samples as they enter the FIFO
  always @(posedge i_clk) begin
    if (i_rst_n && i_valid && current != null) begin
      for (int branch = 0; branch < NUM_BRANCHES; branch++) begin
        logic signed [LINE_W-1:0] line_re;
        logic signed [LINE_W-1:0] line_im;
        line_re = dut.push_word[branch*2*LINE_W+:LINE_W];
        line_im = dut.push_word[branch*2*LINE_W+LINE_W+:LINE_W];
        if (int'(line_re) != front[valid_index].line_re[branch] ||
            int'(line_im) != front[valid_index].line_im[branch]) begin
          $fatal(1,
                 "scenario %0d: line sample %0d of branch %0d is (%0d, %0d), expected (%0d, %0d)",
                 current.index, valid_index, branch, line_re, line_im,
                 front[valid_index].line_re[branch], front[valid_index].line_im[branch]);
        end
      end
      line_checked++;
    end
  end

  // Products summed over the branches, in input order at both correlators
  always @(posedge i_clk) begin
    if (i_rst_n && current != null && dut.g_corr[0].u_corr.i_valid) begin
      if (front_index >= front.size()) begin
        $fatal(1, "scenario %0d: more correlator inputs than samples", current.index);
      end
      if (!dut.g_corr[1].u_corr.i_valid) $fatal(1, "correlator inputs out of step");
      if (int'(dut.g_corr[0].u_corr.i_corr_re) != front[front_index].corr_re[0] ||
          int'(dut.g_corr[0].u_corr.i_corr_im) != front[front_index].corr_im[0] ||
          int'(dut.g_corr[0].u_corr.i_energy) != front[front_index].energy[0] ||
          int'(dut.g_corr[1].u_corr.i_corr_re) != front[front_index].corr_re[1] ||
          int'(dut.g_corr[1].u_corr.i_corr_im) != front[front_index].corr_im[1] ||
          int'(dut.g_corr[1].u_corr.i_energy) != front[front_index].energy[1]) begin
        $fatal(
            1,
            "scenario %0d: products of sample %0d are lag 2048 (%0d, %0d) %0d, lag 8192 (%0d, %0d) %0d, expected (%0d, %0d) %0d and (%0d, %0d) %0d",
            current.index, front_index, dut.g_corr[0].u_corr.i_corr_re,
            dut.g_corr[0].u_corr.i_corr_im, dut.g_corr[0].u_corr.i_energy,
            dut.g_corr[1].u_corr.i_corr_re, dut.g_corr[1].u_corr.i_corr_im,
            dut.g_corr[1].u_corr.i_energy, front[front_index].corr_re[0],
            front[front_index].corr_im[0], front[front_index].energy[0],
            front[front_index].corr_re[1], front[front_index].corr_im[1],
            front[front_index].energy[1]);
      end
      front_index++;
      corr_checked++;
    end
  end

  task automatic read_sample(int stim, int index);
    int re;
    int im;
    for (int branch = 0; branch < NUM_BRANCHES; branch++) begin
      if ($fscanf(stim, "%d %d", re, im) != 2) $fatal(1, "short stimulus in scenario %0d", index);
      i_sample[branch].re <= SAMPLE_W'(re);
      i_sample[branch].im <= SAMPLE_W'(im);
    end
  endtask

  initial begin
    string outdir;
    int stim;
    int front_fd;
    int scenarios;
    int header[15];
    int seed;
    int branches;

    cycle = 0;
    i_rst_n = 1'b0;
    i_valid = 1'b0;
    i_restart = 1'b0;
    i_force_mode = 1'b0;
    i_force_guard = 1'b0;
    i_mode = MODE_2K;
    i_guard = GUARD_1_32;
    i_backoff = '0;
    det_seen = 1'b0;
    check_cfo_next = 1'b0;
    sample_index = 0;
    for (int branch = 0; branch < NUM_BRANCHES; branch++) i_sample[branch] = '0;
    if (!$value$plusargs("out=%s", outdir)) outdir = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    stim = $fopen({outdir, "/gisync_stim.txt"}, "r");
    if (stim == 0) $fatal(1, "cannot open %s/gisync_stim.txt", outdir);
    if ($fscanf(stim, "%d %d", scenarios, branches) != 2 || branches != NUM_BRANCHES) begin
      $fatal(1, "stimulus is not for %0d branches", NUM_BRANCHES);
    end
    front_fd = $fopen({outdir, "/gisync_front.txt"}, "r");
    if (front_fd == 0) $fatal(1, "cannot open %s/gisync_front.txt", outdir);
    line_checked = 0;
    corr_checked = 0;
    front_lost = 0;
    resets_done = 0;
    resets_planned = 0;

    repeat (4) @(posedge i_clk);
    i_rst_n <= 1'b1;
    @(posedge i_clk);

    for (int index = 0; index < scenarios; index++) begin
      sync_scenario scenario;
      for (int field = 0; field < 15; field++) begin
        if ($fscanf(stim, "%d", header[field]) != 1) $fatal(1, "bad header of scenario %0d", index);
      end
      scenario = new(index);
      scenario.samples = header[0];
      scenario.present = header[1] != 0;
      scenario.mode = fft_mode_e'(header[2]);
      scenario.guard = guard_e'(header[3]);
      scenario.force_mode = header[4] != 0;
      scenario.force_guard = header[5] != 0;
      scenario.forced_mode = fft_mode_e'(header[6]);
      scenario.forced_guard = guard_e'(header[7]);
      scenario.first_useful = header[8];
      scenario.period = header[9];
      scenario.echo = header[10];
      scenario.cfo = header[11];
      scenario.step_at = header[12];
      scenario.step = header[13];
      scenario.backoff = header[14];
      scenario.guard_len = (scenario.mode == MODE_8K ? 8192 : 2048) >> (5 - int'(scenario.guard));
      read_front(front_fd, index, scenario.samples);
      front_index = 0;
      if (front_reset_at >= 0) resets_planned++;

      // Restart, with the unforced selections set wrong on purpose
      i_force_mode <= scenario.force_mode;
      i_force_guard <= scenario.force_guard;
      i_mode <= scenario.force_mode ? scenario.forced_mode : fft_mode_e'(!scenario.mode);
      i_guard <= scenario.force_guard ? scenario.forced_guard : guard_e'(3 - int'(scenario.guard));
      i_backoff <= 12'(scenario.backoff);
      i_restart <= 1'b1;
      @(posedge i_clk);
      i_restart <= 1'b0;
      current = scenario;
      sample_index = 0;

      // Samples every fourth cycle, now and then two in a row
      while (sample_index < scenario.samples) begin
        int gap;

        // A reset in mid-traffic, with a sample in the first cycle after it
        // Samples still in the FIFO or the slot pipeline are lost in the reset
        if (sample_index == front_reset_at) begin
          i_rst_n <= 1'b0;
          repeat (3) @(posedge i_clk);
          scenario.reset_seen();
          if (sample_index - front_index > LOST_AT_RESET_MAX) begin
            $fatal(1, "scenario %0d: %0d samples lost in the reset", index,
                   sample_index - front_index);
          end
          front_lost += sample_index - front_index;
          resets_done++;
          front_index = sample_index;
          i_rst_n <= 1'b1;
          $display("scenario %0d: reset at sample %0d", index, sample_index);
        end
        read_sample(stim, index);
        i_valid <= 1'b1;
        valid_index <= sample_index;
        @(posedge i_clk);
        sample_index++;
        // A pair never straddles the reset, which would skip it
        if ($urandom_range(
                0, 49
            ) == 0 && sample_index < scenario.samples && sample_index != front_reset_at) begin
          read_sample(stim, index);
          valid_index <= sample_index;
          @(posedge i_clk);
          sample_index++;
          gap = 7;
        end else begin
          gap = 3;
        end
        i_valid <= 1'b0;
        repeat (gap) @(posedge i_clk);
      end
      repeat (DRAIN_CYCLES) @(posedge i_clk);
      if (front_index != scenario.samples) begin
        $fatal(1, "scenario %0d: %0d of %0d samples reached the correlators", index, front_index,
               scenario.samples);
      end
      scenario.finish();
    end

    $display(
        "front: %0d line samples and %0d correlator inputs equal to the model, %0d lost in the reset",
        line_checked, corr_checked, front_lost);
    if (resets_done != resets_planned || resets_planned == 0) begin
      $fatal(1, "%0d of %0d resets in mid-traffic applied", resets_done, resets_planned);
    end
    $display("TEST PASSED: %0d scenarios", scenarios);
    $finish;
  end

endmodule
