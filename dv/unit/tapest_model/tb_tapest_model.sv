// Tap-estimator class of the reference model, run on the tb_tapest cases
package tb_tapest_model_pkg;
  import vb_pkg::*;

  `include "vb_model_tapest.svh"

endpackage

module tb_tapest_model;
  import vb_pkg::*;
  import tb_tapest_model_pkg::*;

  localparam int KERNEL_WORDS = vb_tapest_model::KERNEL_WORDS;
  localparam int GAIN_WORDS = vb_tapest_model::GAIN_WORDS;

  vb_tapest_model model;
  int in_fd;
  int out_fd;
  string out_dir;

  function automatic int read_int(string what);
    int value;
    if ($fscanf(in_fd, "%d", value) != 1) $fatal(1, "cases.txt: cannot read %s", what);
    return value;
  endfunction

  function automatic void dump_tap(string tag, int index, int delay, cplx18_t value);
    int re;
    int im;
    re = value.re;
    im = value.im;
    $fdisplay(out_fd, "%s %0d %0d %0d %0d", tag, index, delay, re, im);
  endfunction

  function automatic void dump_list();
    $fdisplay(out_fd, "list %0d %0d", model.tap_delay.size(), model.list_exp);
    foreach (model.tap_delay[i]) dump_tap("tap", i, model.tap_delay[i], model.tap_value[i]);
  endfunction

  // Fields are read from a local copy, because Verilator prints the whole struct for a field
  // of a class member array
  function automatic void dump_sample(string tag, int n, cplx18_t sample);
    int re;
    int im;
    re = sample.re;
    im = sample.im;
    $fdisplay(out_fd, "%s %0d %0d %0d", tag, n, re, im);
  endfunction

  function automatic void dump_changes(string tag, cplx18_t at_start[], int rd_set, int size);
    for (int n = 0; n < size; n++) begin
      if (model.memory[rd_set][n] != at_start[n]) dump_sample(tag, n, model.memory[rd_set][n]);
    end
  endfunction

  initial begin
    int cases;
    string name;
    int reset_before, alias_from, mode_code, op, tau_c, tap_cap, iter_cap, search_win;
    int thresh_start, thresh_fall, run_values, run_write, snap_req, load_cir;
    int dd_thresh_start, dd_thresh_fall, exponent;
    int fallback_level, dd_fallback_level, est_mode, tau_c_1d, win_shift;
    bit fell;
    longint lse_thresh;
    longint dd_lse_thresh;
    string snaps[$];
    int kernel_words[KERNEL_WORDS];
    int gain_words[GAIN_WORDS];
    int size;
    int rd_set;
    int wr_set;
    fft_mode_e mode;
    cplx18_t at_start[];
    cplx18_t value;
    int re;
    int im;

    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    in_fd = $fopen({out_dir, "/cases.txt"}, "r");
    if (in_fd == 0) $fatal(1, "missing %s/cases.txt", out_dir);
    out_fd = $fopen({out_dir, "/result.txt"}, "w");
    if (out_fd == 0) $fatal(1, "cannot write %s/result.txt", out_dir);
    model = new();

    cases = read_int("case count");
    for (int c = 0; c < cases; c++) begin
      if ($fscanf(in_fd, "%s", name) != 1) $fatal(1, "cases.txt: case %0d name", c);
      reset_before = read_int("reset_before");
      mode_code = read_int("mode");
      op = read_int("search_op");
      tau_c = read_int("tau_c");
      tap_cap = read_int("tap_cap");
      iter_cap = read_int("iter_cap");
      search_win = read_int("search_win");
      thresh_start = read_int("thresh_start");
      thresh_fall = read_int("thresh_fall");
      if ($fscanf(in_fd, "%d", lse_thresh) != 1) $fatal(1, "cases.txt: lse_thresh");
      dd_thresh_start = read_int("dd_thresh_start");
      dd_thresh_fall  = read_int("dd_thresh_fall");
      if ($fscanf(in_fd, "%d", dd_lse_thresh) != 1) $fatal(1, "cases.txt: dd_lse_thresh");
      exponent = read_int("exp");
      run_values = read_int("run_values");
      run_write = read_int("run_write");
      snap_req = read_int("snap_req");
      load_cir = read_int("load_cir");
      alias_from = read_int("alias_from");
      fallback_level = read_int("fallback_level");
      dd_fallback_level = read_int("dd_fallback_level");
      est_mode = read_int("est_mode");
      tau_c_1d = read_int("tau_c_1d");
      win_shift = read_int("win_shift");
      mode = (mode_code == 1) ? MODE_8K : MODE_2K;
      size = vb_tapest_model::size_of(mode);
      rd_set = c % 2;
      wr_set = 1 - rd_set;
      if (load_cir != 0) begin
        for (int n = 0; n < size; n++) begin
          model.memory[rd_set][n].re = read_int("cir");
          model.memory[rd_set][n].im = read_int("cir");
        end
      end
      foreach (kernel_words[j]) kernel_words[j] = read_int("kernel");
      foreach (gain_words[k]) gain_words[k] = read_int("gain");
      model.load_tables(kernel_words, gain_words);

      $fdisplay(out_fd, "case %s", name);
      if (reset_before != 0) model.reset();
      at_start = new[size];
      for (int n = 0; n < size; n++) at_start[n] = model.memory[rd_set][n];

      // Search
      snaps.delete();
      if (op == 0) begin
        model.search(op, mode, tau_c, tap_cap, iter_cap, search_win, thresh_start, thresh_fall,
                     lse_thresh, rd_set, exponent);
      end else if (op == 1) begin
        model.search(op, mode, tau_c, tap_cap, iter_cap, search_win, dd_thresh_start,
                     dd_thresh_fall, dd_lse_thresh, rd_set, exponent);
      end
      if (op == 0 || op == 1) begin
        foreach (model.iter_delay[i]) begin
          value = model.iter_value[i];
          re = value.re;
          im = value.im;
          $fdisplay(out_fd, "iter %0d %0d %0d %0d %0d %0d", i, model.iter_delay[i],
                    model.iter_commit[i], re, im, model.iter_lse[i]);
        end
        // The caller applies the fallback, as the top-level model does
        fell = model.falls_back((op == 0) ? fallback_level : dd_fallback_level, exponent, mode) &&
            !(est_mode != 0 && model.beyond_reach(mode, tau_c_1d));
        if (fell) model.estimate = 1'b0;
        if (fell && op == 0) model.rejected = 1'b1;
        $fdisplay(out_fd, "search %0d %0d %0d %0d %0d", model.search_taps, model.iterations,
                  model.stop, model.lse, fell);
        dump_changes("rs", at_start, rd_set, size);
        dump_list();
        if (op == 0 && snap_req != 0 && (model.search_taps == 0 || fell)) begin
          snaps.push_back($sformatf("snapdone 0 %0d", model.value_exp()));
        end
      end

      // Values
      if (run_values != 0) begin
        model.values(mode, tau_c, rd_set);
        dump_changes("rv", at_start, rd_set, size);
        dump_list();
      end

      // Tap vector, then the trial vector, then the snapshot, which the unit sends after both
      if (run_write != 0) begin
        model.write(mode, wr_set, win_shift);
        for (int n = 0; n < size; n++) begin
          if (model.memory[wr_set][n] != '0) dump_sample("w", n, model.memory[wr_set][n]);
        end
        // A later window sees the list shifted, as the read port shows it
        if (win_shift != 0) begin
          $fdisplay(out_fd, "list %0d %0d", model.tap_delay.size(), model.list_exp);
          foreach (model.tap_delay[i])
          dump_tap("tap", i, ((model.tap_delay[i] + win_shift) % size + size) % size,
                   model.tap_value[i]);
        end
      end

      if (alias_from >= 0) begin
        model.write_trial(mode, wr_set, tau_c, alias_from);
        for (int n = 0; n < size; n++) begin
          if (model.memory[wr_set][n] != '0) dump_sample("t", n, model.memory[wr_set][n]);
        end
      end

      if (run_write != 0 && snap_req != 0) begin
        foreach (snaps[i]) $fdisplay(out_fd, "%s", snaps[i]);
        snaps.delete();
        foreach (model.tap_delay[i])
        dump_tap("snap", i, ((model.tap_delay[i] + win_shift) % size + size) % size,
                 model.tap_value[i]);
        $fdisplay(out_fd, "snapdone %0d %0d", model.tap_delay.size(), model.value_exp());
      end
      foreach (snaps[i]) $fdisplay(out_fd, "%s", snaps[i]);
    end
    $fclose(out_fd);
    $display("%0d cases run through vb_tapest_model", cases);
    $display("TEST PASSED");
    $finish;
  end

endmodule
