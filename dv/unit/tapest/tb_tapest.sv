// Unit testbench of vb_tapest against results of the reference model
module tb_tapest;
  import vb_pkg::*;
  import vb_seq_pkg::*;
  import vb_tapest_pkg::*;

  localparam int JOB_WATCHDOG = 2_000_000;
  localparam int GROUPS_MAX = FFT_N_MAX / 4;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  // Job inputs
  logic start;
  tap_op_e op;
  fft_mode_e mode;
  logic signed [TAU_W-1:0] tau_c;
  logic signed [TAU_W-1:0] tau_c_1d;
  est_mode_e est_mode;
  logic [FALLBACK_W-1:0] fallback_level;
  logic [FALLBACK_W-1:0] dd_fallback_level;
  logic [TAP_W-1:0] tap_cap;
  logic [ITER_W-1:0] iter_cap;
  logic [SEARCH_WIN_W-1:0] search_win;
  logic signed [EXP_W-1:0] exponent;
  logic [THRESH_W-1:0] thresh_start;
  logic [THRESH_W-1:0] thresh_fall;
  logic [LSE_THRESH_W-1:0] lse_thresh;
  logic [THRESH_W-1:0] dd_thresh_start;
  logic [THRESH_W-1:0] dd_thresh_fall;
  logic [LSE_THRESH_W-1:0] dd_lse_thresh;
  logic [KERNEL_WORDS-1:0][KERNEL_W-1:0] kernel;
  logic [GAIN_WORDS-1:0][GAIN_W-1:0] gain;
  logic tm_rd_set;
  logic tm_wr_set;
  logic snap_req;
  logic trial;
  logic [DELAY_W-2:0] alias_from;
  logic [TAP_INDEX_W-1:0] tap_index;
  sym_desc_t desc;
  logic clear;

  // Outputs
  logic busy;
  logic done;
  tm_req_t tm_req;
  tm_rsp_t tm_rsp;
  logic search_done;
  logic search_grid;
  logic [TAP_W-1:0] search_taps;
  logic [ITER_W-1:0] iterations;
  stop_e stop;
  logic [LSE_W-1:0] lse;
  logic search_fallback;
  logic iter_valid;
  logic iter_commit;
  logic [DELAY_W-1:0] iter_delay;
  cplx18_t iter_value;
  logic [LSE_W-1:0] iter_lse;
  logic [TAP_W-1:0] tap_count;
  logic signed [EXP_W-1:0] tap_exp;
  logic [DELAY_W-1:0] tap_delay;
  cplx18_t tap_value;
  logic snap_wr;
  logic [TAP_INDEX_W-1:0] snap_index;
  logic [DELAY_W-1:0] snap_delay;
  cplx18_t snap_value;
  logic snap_done;
  logic [TAP_W-1:0] snap_count;
  logic signed [EXP_W-1:0] snap_exp;

  vb_tapest dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_start          (start),
      .i_op             (op),
      .i_mode           (mode),
      .i_desc           (desc),
      .i_tau_c          (tau_c),
      .i_tau_c_1d       (tau_c_1d),
      .i_est_mode       (est_mode),
      .i_tap_cap        (tap_cap),
      .i_iter_cap       (iter_cap),
      .i_search_win     (search_win),
      .i_exp            (exponent),
      .i_thresh_start   (thresh_start),
      .i_thresh_fall    (thresh_fall),
      .i_lse_thresh     (lse_thresh),
      .i_dd_thresh_start(dd_thresh_start),
      .i_dd_thresh_fall (dd_thresh_fall),
      .i_dd_lse_thresh  (dd_lse_thresh),
      .i_fallback_level (fallback_level),
      .i_dd_fallback_level(dd_fallback_level),
      .i_kernel         (kernel),
      .i_gain           (gain),
      .i_trial          (trial),
      .i_alias_from     (alias_from),
      .i_tm_rd_set      (tm_rd_set),
      .i_tm_wr_set      (tm_wr_set),
      .o_busy           (busy),
      .o_done           (done),
      .o_tm_req         (tm_req),
      .i_tm_rsp         (tm_rsp),
      .o_search_done    (search_done),
      .o_search_grid    (search_grid),
      .o_search_taps    (search_taps),
      .o_iterations     (iterations),
      .o_stop           (stop),
      .o_lse            (lse),
      .o_search_fallback(search_fallback),
      .o_iter_valid     (iter_valid),
      .o_iter_commit    (iter_commit),
      .o_iter_delay     (iter_delay),
      .o_iter_value     (iter_value),
      .o_iter_lse       (iter_lse),
      .i_clear          (clear),
      .o_tap_count      (tap_count),
      .o_tap_exp        (tap_exp),
      .i_tap_index      (tap_index),
      .o_tap_delay      (tap_delay),
      .o_tap_value      (tap_value),
      .i_value_wr       (1'b0),
      .i_value_index    ('0),
      .i_value          ('0),
      .i_snap_req       (snap_req),
      .o_snap_wr        (snap_wr),
      .o_snap_index     (snap_index),
      .o_snap_delay     (snap_delay),
      .o_snap_value     (snap_value),
      .o_snap_done      (snap_done),
      .o_snap_count     (snap_count),
      .o_snap_exp       (snap_exp)
  );

  // Transform memory behind the client port
  cplx18_t memory[2][FFT_N_MAX];
  cplx18_t case_start[FFT_N_MAX];
  int group_writes[2][GROUPS_MAX];
  tm_rsp_t read_pipe[TM_RD_LAT];
  int errors = 0;

  function automatic int group_of(tm_req_t req);
    return (mode == MODE_8K) ? int'(req.group) : int'(req.group) % (GROUPS_MAX / 4);
  endfunction

  always @(posedge clk) begin
    tm_rsp_t fresh;
    fresh = '0;
    if (tm_req.valid && tm_req.write) begin
      for (int lane = 0; lane < 4; lane++) begin
        memory[tm_req.set][4*group_of(tm_req)+lane] <= tm_req.wdata[lane];
      end
      group_writes[tm_req.set][group_of(tm_req)]++;
    end else if (tm_req.valid) begin
      fresh.valid = 1'b1;
      for (int lane = 0; lane < 4; lane++) begin
        fresh.rdata[lane] = memory[tm_req.set][4*group_of(tm_req)+lane];
      end
    end
    read_pipe[0] <= fresh;
    for (int stage = 1; stage < TM_RD_LAT; stage++) begin
      read_pipe[stage] <= read_pipe[stage-1];
    end
  end

  assign tm_rsp = read_pipe[TM_RD_LAT-1];

  // Result file, snapshot lines held until the written vector is out
  int result;
  string snap_lines[$];

  always @(negedge clk) begin
    if (rst_n && !quiet && iter_valid) begin
      $fdisplay(result, "iter %0d %0d %0d %0d %0d %0d", iter_count, iter_delay, iter_commit,
                int'(iter_value.re), int'(iter_value.im), iter_lse);
      iter_count++;
    end
    if (rst_n && snap_wr) begin
      snap_lines.push_back(
          $sformatf(
          "snap %0d %0d %0d %0d", snap_index, snap_delay, int'(snap_value.re), int'(snap_value.im)
          ));
    end
    if (rst_n && snap_done) begin
      snap_lines.push_back($sformatf("snapdone %0d %0d", snap_count, snap_exp));
    end
    if (tm_req.valid && (!busy || reset_seen)) begin
      $display("ERROR: client request outside a job or in reset");
      errors++;
    end
  end

  int   iter_count;
  logic reset_seen;
  logic quiet;

  always @(posedge clk) reset_seen <= !rst_n;

  task automatic reset_dut();
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // One search-done pulse per search job, in the cycle of its done
  always @(negedge clk) begin
    if (rst_n && search_done) begin
      search_pulses++;
      if (!done || search_grid != (op == TAP_OP_SEARCH_GRID)) begin
        $display("ERROR: search done outside the done cycle or with the wrong operation");
        errors++;
      end
    end
  end

  int search_pulses;

  task automatic run_job(input tap_op_e job_op, input string label);
    int cycles;
    op = job_op;
    search_pulses = 0;
    start = 1'b1;
    @(negedge clk);
    start  = 1'b0;
    cycles = 1;
    while (!done) begin
      @(negedge clk);
      cycles++;
      if (cycles > JOB_WATCHDOG) begin
        $display("ERROR: %s job did not finish within %0d cycles", label, JOB_WATCHDOG);
        $fatal(1, "watchdog");
      end
    end
    $fdisplay(result, "cycles %s %0d", label, cycles);
    @(negedge clk);
    if (search_pulses != ((job_op == TAP_OP_SEARCH_GRID || job_op == TAP_OP_SEARCH_FULL) ? 1 : 0))
    begin
      $display("ERROR: %0d search-done pulses in the %s job", search_pulses, label);
      errors++;
    end
    if (busy) begin
      $display("ERROR: busy after done of the %s job", label);
      errors++;
    end
  endtask

  task automatic dump_list();
    $fdisplay(result, "list %0d %0d", tap_count, tap_exp);
    for (int index = 0; index < int'(tap_count); index++) begin
      tap_index = TAP_INDEX_W'(index);
      @(negedge clk);
      $fdisplay(result, "tap %0d %0d %0d %0d", index, tap_delay, int'(tap_value.re),
                int'(tap_value.im));
    end
  endtask

  // One write job over a scrambled set: every group written once, the read
  // set untouched, and the vector's nonzero words dumped for the checker
  task automatic write_vector(input bit is_trial, input int size);
    string label = is_trial ? "trial" : "write";
    for (int delay = 0; delay < size; delay++) begin
      memory[tm_wr_set][delay] = cplx18_t'($urandom);
    end
    foreach (group_writes[set, group]) group_writes[set][group] = 0;
    trial = is_trial;
    run_job(TAP_OP_WRITE, label);
    trial = 1'b0;
    for (int group = 0; group < size / 4; group++) begin
      if (group_writes[tm_wr_set][group] != 1 || group_writes[tm_rd_set][group] != 0) begin
        $display("ERROR: %s group %0d written %0d times, read set %0d times", label, group,
                 group_writes[tm_wr_set][group], group_writes[tm_rd_set][group]);
        errors++;
      end
    end
    for (int delay = 0; delay < size; delay++) begin
      if (memory[tm_wr_set][delay] != '0) begin
        $fdisplay(result, "%s %0d %0d %0d", is_trial ? "t" : "w", delay,
                  int'(memory[tm_wr_set][delay].re), int'(memory[tm_wr_set][delay].im));
      end
    end
  endtask

  task automatic dump_changes(input string tag, input int size);
    for (int delay = 0; delay < size; delay++) begin
      if (memory[tm_rd_set][delay] != case_start[delay]) begin
        $fdisplay(result, "%s %0d %0d %0d", tag, delay, int'(memory[tm_rd_set][delay].re),
                  int'(memory[tm_rd_set][delay].im));
      end
    end
  endtask

  // The held list is emptied by a clear while idle, and a clear during a
  // search empties it when the search ends, whatever the search committed.
  // Run after the last case, which leaves a list, on that case's CIR again.
  task automatic clear_checks(input int size);
    int cycles = 0;
    quiet = 1'b1;
    if (tap_count == '0) begin
      $display("ERROR: the last case leaves no list for the clear checks");
      errors++;
    end
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    if (tap_count != '0) begin
      $display("ERROR: %0d taps left after a clear while idle", tap_count);
      errors++;
    end

    for (int delay = 0; delay < size; delay++) memory[tm_rd_set][delay] = case_start[delay];
    op = TAP_OP_SEARCH_FULL;
    desc.tag = desc.tag + 1'b1;
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    repeat (100) @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    while (!done) begin
      @(negedge clk);
      cycles++;
      if (cycles > JOB_WATCHDOG) $fatal(1, "cleared search did not finish");
    end
    @(negedge clk);
    if (search_taps == '0 || tap_count != '0) begin
      $display("ERROR: search cleared part way committed %0d taps and left %0d", search_taps,
               tap_count);
      errors++;
    end
    $display("clear checks: list emptied while idle and after a search of %0d taps", search_taps);
    quiet = 1'b0;
  endtask

  initial begin
    string out_dir;
    string name;
    int cases;
    int file;
    int reset_before;
    int mode_code;
    int search_op;
    int run_values;
    int run_write;
    int load_cir;
    int alias_value;
    int win_shift;
    int value;
    int re;
    int im;
    int size;
    int ok;

    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    file = $fopen({out_dir, "/cases.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/cases.txt", out_dir);
    result = $fopen({out_dir, "/result.txt"}, "w");

    start = 1'b0;
    op = TAP_OP_SEARCH_GRID;
    mode = MODE_8K;
    tau_c = '0;
    tau_c_1d = '0;
    est_mode = EST_2D;
    fallback_level = '0;
    dd_fallback_level = '0;
    tap_index = '0;
    snap_req = 1'b0;
    clear = 1'b0;
    trial = 1'b0;
    alias_from = '0;
    quiet = 1'b0;
    tm_rd_set = 1'b0;
    tm_wr_set = 1'b1;
    foreach (memory[set, index]) memory[set][index] = cplx18_t'($urandom);

    // Cases hand their lists on to the next, so they all run as one symbol
    desc = sym_desc_t'({$urandom, $urandom});
    desc.mode = MODE_8K;
    reset_dut();

    ok = $fscanf(file, "%d", cases);
    for (int case_index = 0; case_index < cases; case_index++) begin
      ok = $fscanf(file, "%s", name);
      ok = $fscanf(file, "%d %d %d", reset_before, mode_code, search_op);
      ok = $fscanf(file, "%d", value);
      tau_c = TAU_W'(value);
      ok = $fscanf(file, "%d", value);
      tap_cap = TAP_W'(value);
      ok = $fscanf(file, "%d", value);
      iter_cap = ITER_W'(value);
      ok = $fscanf(file, "%d", value);
      search_win = SEARCH_WIN_W'(value);
      ok = $fscanf(file, "%d", value);
      thresh_start = THRESH_W'(value);
      ok = $fscanf(file, "%d", value);
      thresh_fall = THRESH_W'(value);
      ok = $fscanf(file, "%d", value);
      lse_thresh = LSE_THRESH_W'(value);
      ok = $fscanf(file, "%d", value);
      dd_thresh_start = THRESH_W'(value);
      ok = $fscanf(file, "%d", value);
      dd_thresh_fall = THRESH_W'(value);
      ok = $fscanf(file, "%d", value);
      dd_lse_thresh = LSE_THRESH_W'(value);
      ok = $fscanf(file, "%d", value);
      exponent = EXP_W'(value);
      ok = $fscanf(file, "%d %d %d %d", run_values, run_write, value, load_cir);
      if (ok != 4) $fatal(1, "cases.txt: bad header of case %0d", case_index);
      snap_req = value[0];
      ok = $fscanf(file, "%d", alias_value);
      if (ok != 1) $fatal(1, "cases.txt: no alias offset in case %0d", case_index);

      // Fallback levels, copied mode and unclamped centre
      ok = $fscanf(file, "%d", value);
      fallback_level = FALLBACK_W'(value);
      ok = $fscanf(file, "%d", value);
      dd_fallback_level = FALLBACK_W'(value);
      ok = $fscanf(file, "%d", value);
      est_mode = (value != 0) ? EST_1D : EST_2D;
      ok = $fscanf(file, "%d", value);
      if (ok != 1) $fatal(1, "cases.txt: no unclamped centre in case %0d", case_index);
      tau_c_1d = TAU_W'(value);
      ok = $fscanf(file, "%d", win_shift);
      if (ok != 1) $fatal(1, "cases.txt: no window shift in case %0d", case_index);
      mode = (mode_code != 0) ? MODE_8K : MODE_2K;
      size = (mode == MODE_8K) ? FFT_N_MAX : FFT_N_MAX / 4;
      tm_rd_set = case_index[0];
      tm_wr_set = !case_index[0];
      if (load_cir != 0) begin
        for (int delay = 0; delay < size; delay++) begin
          ok = $fscanf(file, "%d %d", re, im);
          if (ok != 2) $fatal(1, "cases.txt: short CIR in case %0d", case_index);
          memory[tm_rd_set][delay].re = MANT_W'(re);
          memory[tm_rd_set][delay].im = MANT_W'(im);
        end
      end
      for (int word = 0; word < KERNEL_WORDS; word++) begin
        ok = $fscanf(file, "%d", value);
        kernel[word] = KERNEL_W'(value);
      end
      for (int word = 0; word < GAIN_WORDS; word++) begin
        ok = $fscanf(file, "%d", value);
        gain[word] = GAIN_W'(value);
      end
      if (ok != 1) $fatal(1, "cases.txt: short tables in case %0d", case_index);
      for (int delay = 0; delay < size; delay++) case_start[delay] = memory[tm_rd_set][delay];

      // A search cut by reset part way, then the case from the first cycle after reset
      if (reset_before != 0 && search_op != 2) begin
        op = (search_op == 0) ? TAP_OP_SEARCH_GRID : TAP_OP_SEARCH_FULL;
        quiet = 1'b1;
        start = 1'b1;
        @(negedge clk);
        start = 1'b0;
        repeat ($urandom_range(400, 20)) @(negedge clk);
        if (!busy) begin
          $display("ERROR: search of case %s ended before the reset", name);
          errors++;
        end
        rst_n = 1'b0;
        @(negedge clk);
        for (int delay = 0; delay < size; delay++) memory[tm_rd_set][delay] = case_start[delay];
      end
      if (reset_before != 0) begin
        reset_dut();
        quiet = 1'b0;
        if (tap_count != '0 || busy) begin
          $display("ERROR: list or job left after reset");
          errors++;
        end
      end else begin
        @(negedge clk);
      end
      $fdisplay(result, "case %s", name);
      $display("case %s", name);
      iter_count = 0;

      // Search
      if (search_op != 2) begin
        run_job((search_op == 0) ? TAP_OP_SEARCH_GRID : TAP_OP_SEARCH_FULL, "search");
        $fdisplay(result, "search %0d %0d %0d %0d %0d", search_taps, iterations, stop, lse,
                  search_fallback);
        $display("  search: %0d taps, %0d iterations, stop %0d, fallback %0d", search_taps,
                 iterations, stop, search_fallback);
        dump_changes("rs", size);
        dump_list();
      end

      // Re-estimation
      if (run_values != 0) begin
        run_job(TAP_OP_VALUES, "values");
        dump_changes("rv", size);
        dump_list();
      end

      // Tap vector, then the trial vector with any snapshot request still standing
      // A later symbol reuses the list in its own window, W - W' = win_shift
      if (run_write != 0 && win_shift != 0) begin
        desc.win_offset = desc.win_offset - FFT_LOG2_MAX'(win_shift);
        @(negedge clk);
        write_vector(1'b0, size);
        dump_list();
        desc.win_offset = desc.win_offset + FFT_LOG2_MAX'(win_shift);
        @(negedge clk);
      end else if (run_write != 0) begin
        write_vector(1'b0, size);
      end
      if (alias_value >= 0) begin
        alias_from = (DELAY_W - 1)'(alias_value);
        write_vector(1'b1, size);
      end
      foreach (snap_lines[line]) $fdisplay(result, "%s", snap_lines[line]);
      snap_lines.delete();
      snap_req = 1'b0;
    end

    clear_checks(size);

    $fclose(result);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
