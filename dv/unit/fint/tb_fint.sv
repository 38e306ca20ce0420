// Unit testbench of vb_fint against vectors from the NumPy model
module tb_fint;
  import vb_pkg::*;
  import vb_tint_pkg::*;

  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int GROUPS_MAX = FFT_N_MAX / 4;

  // Transform memory as the client port sees it, with a write count per group
  class tm_image;
    cplx18_t contents[FFT_N_MAX];
    int writes[GROUPS_MAX];
    int wrong_set;

    function void clear();
      foreach (writes[g]) writes[g] = 0;
      wrong_set = 0;
    endfunction

    function void write(tm_req_t req, logic set);
      if (req.set != set) wrong_set++;
      writes[req.group]++;
      for (int lane = 0; lane < 4; lane++) begin
        contents[4*int'(req.group)+lane] = req.wdata[lane];
      end
    endfunction
  endclass

  // Random gaps on the grid stream, in percent of cycles
  class stall_policy;
    int unsigned percent;

    function new(int unsigned percent_in);
      percent = percent_in;
    endfunction

    function bit go();
      return $urandom_range(99) >= percent;
    endfunction
  endclass

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  logic start;
  fft_mode_e mode;
  est_mode_e est_mode;
  logic [1:0] pilot_phase;
  logic signed [FFT_LOG2_MAX-1:0] tau_c;
  logic tm_set;
  logic busy;
  logic done;
  logic grid_valid;
  logic grid_ready;
  grid_value_t grid;
  logic [COEF_ROW_W-1:0] coef_addr;
  logic [4*COEF_W-1:0] coef_row;
  tm_req_t tm_req;

  vb_fint dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_start      (start),
      .i_mode       (mode),
      .i_est_mode   (est_mode),
      .i_pilot_phase(pilot_phase),
      .i_tau_c      (tau_c),
      .i_tm_set     (tm_set),
      .o_busy       (busy),
      .o_done       (done),
      .i_grid_valid (grid_valid),
      .o_grid_ready (grid_ready),
      .i_grid       (grid),
      .o_coef_addr  (coef_addr),
      .i_coef_row   (coef_row),
      .o_tm_req     (tm_req)
  );

  // Coefficient table, read one cycle after the address
  logic [4*COEF_W-1:0] coef_rows[COEF_ROWS];

  always_ff @(posedge clk) begin
    coef_row <= coef_rows[coef_addr];
  end

  tm_image image;
  stall_policy source_stall;
  grid_value_t job_values[$];
  cplx18_t job_expect[FFT_N_MAX];
  int own_checked;
  int cycles;
  int job_cycles;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no progress after %0d cycles", cycles);
    end
    if (rst_n && tm_req.valid) begin
      if (!tm_req.write) $fatal(1, "read request from vb_fint");
      image.write(tm_req, tm_set);
    end
  end

  task automatic read_job(int fd, int mode_code);
    int grid_count;
    int g, own, valid, re, im;
    grid_count = (mode_code != 0) ? GRID_8K : GRID_2K;
    job_values.delete();
    for (int i = 0; i < grid_count; i++) begin
      void'($fscanf(fd, "%d %d %d %d %d", g, own, valid, re, im));
      job_values.push_back('{grid: GRID_W'(g), own_pilot: own[0], valid: valid[0],
                           value: '{im: MANT_W'(im), re: MANT_W'(re)}});
    end
  endtask

  // Runs the job in job_values; a reset after abort_after cycles cuts it short
  task automatic run_job(int mode_code, int one_dim, int phase, int tau, int set_bit,
                         int abort_after);
    int grid_count;
    int sent;
    int start_cycle;
    bit offered;
    grid_count = (mode_code != 0) ? GRID_8K : GRID_2K;
    image.clear();
    mode <= (mode_code != 0) ? MODE_8K : MODE_2K;
    est_mode <= (one_dim != 0) ? EST_1D : EST_2D;
    pilot_phase <= 2'(phase);
    tau_c <= FFT_LOG2_MAX'(tau);
    tm_set <= set_bit[0];
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    start_cycle = cycles;
    sent = 0;
    offered = 1'b0;
    while (!done) begin
      // An offered value stays until it is taken
      if (sent < grid_count) begin
        offered = offered || source_stall.go();
        grid_valid <= offered;
        grid <= job_values[sent];
      end else begin
        grid_valid <= 1'b0;
      end
      @(negedge clk);
      if (grid_valid && grid_ready) begin
        sent++;
        offered = 1'b0;
      end
      @(posedge clk);
      if (abort_after != 0 && cycles - start_cycle == abort_after) begin
        rst_n <= 1'b0;
        grid_valid <= 1'b0;
        repeat (3) @(posedge clk);
        if (busy || grid_ready || tm_req.valid) $fatal(1, "vb_fint active during reset");
        rst_n <= 1'b1;
        return;
      end
    end
    grid_valid <= 1'b0;
    job_cycles = cycles - start_cycle;
    if (sent != grid_count) $fatal(1, "job ended after %0d of %0d grid values", sent, grid_count);
  endtask

  task automatic compare(int fd_expect, int fd_actual, int mode_code, int job);
    int size;
    int re, im;
    size = (mode_code != 0) ? FFT_N_MAX : (1 << FFT_LOG2_2K);
    if (image.wrong_set != 0)
      $fatal(1, "job %0d: %0d writes to the wrong memory set", job, image.wrong_set);
    for (int group = 0; group < size / 4; group++) begin
      if (image.writes[group] != 1) begin
        $fatal(1, "job %0d: group %0d written %0d times", job, group, image.writes[group]);
      end
    end
    for (int group = size / 4; group < GROUPS_MAX; group++) begin
      if (image.writes[group] != 0)
        $fatal(1, "job %0d: group %0d outside the transform", job, group);
    end
    for (int bin = 0; bin < size; bin++) begin
      if (fd_expect != 0) begin
        void'($fscanf(fd_expect, "%d %d", re, im));
        job_expect[bin] = '{im: MANT_W'(im), re: MANT_W'(re)};
      end
      re = int'(job_expect[bin].re);
      im = int'(job_expect[bin].im);
      if (fd_actual != 0) begin
        $fdisplay(fd_actual, "%0d %0d", int'(image.contents[bin].re), int'(image.contents[bin].im));
      end
      if (int'(image.contents[bin].re) != re || int'(image.contents[bin].im) != im) begin
        $fatal(1, "job %0d bin %0d: got (%0d, %0d), expected (%0d, %0d)", job, bin,
               int'(image.contents[bin].re), int'(image.contents[bin].im), re, im);
      end
    end
    // Own pilots leave exactly as they came, independent of the model
    foreach (job_values[g]) begin
      if (job_values[g].own_pilot) begin
        int bin = (3 * g - ((mode_code != 0) ? CENTRE_8K : CENTRE_2K)) & (size - 1);
        if (image.contents[bin] != job_values[g].value) begin
          $fatal(1, "job %0d: own pilot at grid %0d changed", job, g);
        end
        own_checked++;
      end
    end
  endtask

  initial begin
    string outdir;
    string word;
    int seed;
    int fd_coef, fd_jobs, fd_expect, fd_actual;
    int mode_code, one_dim, phase, tau, set_bit;
    int jobs;
    int taps [4];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("out=%s", outdir)) outdir = ".";
    void'($urandom(seed));
    cycles = 0;
    jobs = 0;
    own_checked = 0;
    image = new();
    source_stall = new(15);
    fd_coef = $fopen({outdir, "/coefs.txt"}, "r");
    fd_jobs = $fopen({outdir, "/jobs.txt"}, "r");
    fd_expect = $fopen({outdir, "/expect.txt"}, "r");
    fd_actual = $fopen({outdir, "/actual.txt"}, "w");
    if (fd_coef == 0 || fd_jobs == 0 || fd_expect == 0 || fd_actual == 0) begin
      $fatal(1, "vector files missing in %s", outdir);
    end
    for (int row = 0; row < COEF_ROWS; row++) begin
      void'($fscanf(fd_coef, "%d %d %d %d", taps[0], taps[1], taps[2], taps[3]));
      coef_rows[row] = {COEF_W'(taps[3]), COEF_W'(taps[2]), COEF_W'(taps[1]), COEF_W'(taps[0])};
    end
    rst_n = 1'b0;
    start = 1'b0;
    grid_valid = 1'b0;
    grid = '0;
    mode = MODE_8K;
    est_mode = EST_2D;
    pilot_phase = '0;
    tau_c = '0;
    tm_set = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    forever begin
      void'($fscanf(fd_jobs, "%s", word));
      if (word == "end") break;
      if (word != "job") $fatal(1, "unknown command '%s'", word);
      void'($fscanf(fd_jobs, "%d %d %d %d %d", mode_code, one_dim, phase, tau, set_bit));
      read_job(fd_jobs, mode_code);
      run_job(mode_code, one_dim, phase, tau, set_bit, 0);
      compare(fd_expect, fd_actual, mode_code, jobs);
      $display("job %0d: %s %s phase %0d tau_c %0d, %0d cycles", jobs,
               (mode_code != 0) ? "8K" : "2K", (one_dim != 0) ? "1D" : "2D", phase,
               $signed(FFT_LOG2_MAX'(tau)), job_cycles);
      jobs++;
      repeat ($urandom_range(3)) @(posedge clk);
    end
    $fclose(fd_actual);
    if (jobs == 0) $fatal(1, "no job was run");

    // Reset in the middle of the last job, then the same job from the first cycle after reset
    run_job(mode_code, one_dim, phase, tau, set_bit, 700);
    run_job(mode_code, one_dim, phase, tau, set_bit, 0);
    compare(0, 0, mode_code, jobs);
    $display("job %0d: rerun after a reset in mid-job, %0d cycles", jobs, job_cycles);
    $display("%0d own pilots passed through unchanged", own_checked);
    $display("TEST PASSED");
    $finish;
  end

endmodule
