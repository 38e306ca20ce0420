// One equalizer job as written by gen.py, with its expected outputs
package eq_job_pkg;

  localparam int BINS = 8192;

  class eq_job #(
      int NB = 1
  );
    int mode;
    int phase;
    int constellation;
    int final_pass;
    int avg_shift;
    int noise_clear;
    int tag;
    int frame_sync;
    int sym_in_frame;
    int frame_cnt;
    int h_set;
    int ready_pct;
    int valid_pct;
    int reset_after;
    int est_exp[NB];
    int h_re[NB][BINS];
    int h_im[NB][BINS];
    int y_re[NB][$];
    int y_im[NB][$];
    int exp_tdata[$];
    int exp_carrier[$];
    int exp_last[$];
    int exp_kind[$];
    int exp_y_re[NB][$];
    int exp_y_im[NB][$];
    int exp_h_re[NB][$];
    int exp_h_im[NB][$];
    int exp_mer;
    int exp_noise_valid;
    longint exp_dec_err;
    longint exp_noise[NB];

    function int carriers();
      return (mode == 1) ? 6817 : 1705;
    endfunction

    // Job line, one line per active carrier, then the expected outputs
    function void read(int jobs_fd, int expect_fd);
      int code;
      int count;
      int bin;
      int value [4];
      code = $fscanf(
          jobs_fd,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          mode,
          phase,
          constellation,
          final_pass,
          avg_shift,
          noise_clear,
          tag,
          frame_sync,
          sym_in_frame,
          frame_cnt,
          h_set,
          ready_pct,
          valid_pct,
          reset_after
      );
      if (code != 14) $fatal(1, "eq_job: bad job line (%0d fields)", code);
      for (int branch = 0; branch < NB; branch++) begin
        code = $fscanf(jobs_fd, "%d", est_exp[branch]);
        if (code != 1) $fatal(1, "eq_job: no estimate exponent for branch %0d", branch);
      end
      for (int branch = 0; branch < NB; branch++) begin
        for (int index = 0; index < BINS; index++) begin
          h_re[branch][index] = 0;
          h_im[branch][index] = 0;
        end
        y_re[branch].delete();
        y_im[branch].delete();
      end
      for (int k = 0; k < carriers(); k++) begin
        for (int branch = 0; branch < NB; branch++) begin
          code = $fscanf(jobs_fd, "%d %d %d %d %d", bin, value[0], value[1], value[2], value[3]);
          if (code != 5) $fatal(1, "eq_job: bad carrier line %0d", k);
          h_re[branch][bin] = value[0];
          h_im[branch][bin] = value[1];
          y_re[branch].push_back(value[2]);
          y_im[branch].push_back(value[3]);
        end
      end
      code = $fscanf(expect_fd, "%d %d %d %d", count, exp_mer, exp_noise_valid, exp_dec_err);
      if (code != 4) $fatal(1, "eq_job: bad expectation header");
      for (int branch = 0; branch < NB; branch++) begin
        code = $fscanf(expect_fd, "%d", exp_noise[branch]);
        if (code != 1) $fatal(1, "eq_job: bad noise expectation");
      end
      exp_tdata.delete();
      exp_carrier.delete();
      exp_last.delete();
      exp_kind.delete();
      for (int branch = 0; branch < NB; branch++) begin
        exp_y_re[branch].delete();
        exp_y_im[branch].delete();
        exp_h_re[branch].delete();
        exp_h_im[branch].delete();
      end
      for (int index = 0; index < count; index++) begin
        code = $fscanf(expect_fd, "%d %d %d", value[0], value[1], value[2]);
        if (code != 3) $fatal(1, "eq_job: bad expectation %0d", index);
        exp_tdata.push_back(value[0]);
        exp_carrier.push_back(value[1]);
        exp_last.push_back(value[2]);

        // A first pass also gives the kind, y and the scaled estimate of every branch
        if (final_pass == 0) begin
          code = $fscanf(expect_fd, "%d", value[0]);
          if (code != 1) $fatal(1, "eq_job: no kind in expectation %0d", index);
          exp_kind.push_back(value[0]);
          for (int branch = 0; branch < NB; branch++) begin
            code = $fscanf(expect_fd, "%d %d %d %d", value[0], value[1], value[2], value[3]);
            if (code != 4) $fatal(1, "eq_job: bad first-pass values in expectation %0d", index);
            exp_y_re[branch].push_back(value[0]);
            exp_y_im[branch].push_back(value[1]);
            exp_h_re[branch].push_back(value[2]);
            exp_h_im[branch].push_back(value[3]);
          end
        end
      end
    endfunction
  endclass

endpackage
