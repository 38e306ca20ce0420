// Unit testbench of vb_fft
module tb_fft;

  import vb_pkg::*;

  localparam int N_MAX = FFT_N_MAX;
  localparam int GROUPS = N_MAX / 4;
  localparam longint WATCHDOG_CYCLES = 4_000_000;
  localparam int CAPTURE_GAP_MAX = 3;

  // Job description from jobs.txt
  class fft_job;
    int id;
    int mode;
    int inverse;
    int source;
    int half;
    int tm_set;
    int reset_first;
    int race;
    int selftest;
    int points;
    int re[];
    int im[];

    function void load(string path);
      int fd;
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "cannot open %s", path);
      re = new[points];
      im = new[points];
      for (int n = 0; n < points; n++) begin
        if ($fscanf(fd, "%d %d", re[n], im[n]) != 2) $fatal(1, "short input %s", path);
      end
      $fclose(fd);
    endfunction
  endclass

  // Random client data for the memory self-test
  class client_beat;
    rand bit [17:0] re[4];
    rand bit [17:0] im[4];

    function cplx18_t [3:0] pack();
      cplx18_t [3:0] data;
      for (int lane = 0; lane < 4; lane++) begin
        data[lane].re = re[lane];
        data[lane].im = im[lane];
      end
      return data;
    endfunction
  endclass

  // DUT
  logic clk;
  logic rst_n;
  logic cap_valid;
  cplx12_t cap_sample;
  logic cap_start;
  logic cap_half;
  logic cap_abort;
  logic cap_done;
  logic start;
  logic inverse;
  fft_mode_e mode;
  logic src_sample;
  logic src_half;
  logic src_set;
  logic done;
  logic busy;
  logic signed [EXP_W-1:0] exponent;
  logic result_set;
  tm_req_t tm_req;
  tm_rsp_t tm_rsp;

  vb_fft #(
      .N_MAX(N_MAX)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_cap_valid (cap_valid),
      .i_cap_sample(cap_sample),
      .i_cap_start (cap_start),
      .i_cap_half  (cap_half),
      .i_cap_abort (cap_abort),
      .o_cap_done  (cap_done),
      .i_start     (start),
      .i_inverse   (inverse),
      .i_mode      (mode),
      .i_src_sample(src_sample),
      .i_src_half  (src_half),
      .i_src_set   (src_set),
      .o_done      (done),
      .o_busy      (busy),
      .o_exp       (exponent),
      .o_result_set(result_set),
      .i_tm_req    (tm_req),
      .o_tm_rsp    (tm_rsp)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Cycle count and watchdog
  longint cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no progress after %0d cycles", cycle);
  end

  // Client response monitor: every read answers exactly TM_RD_LAT cycles later
  typedef struct {
    longint due;
    int group;
  } pending_read_t;

  pending_read_t pending[$];
  cplx18_t [3:0] read_data[GROUPS];

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      pending.delete();
    end else begin
      check_client_response();
    end
  end

  function automatic void check_client_response();
    if (tm_req.valid && !tm_req.write) begin
      pending.push_back('{due: cycle + longint'(TM_RD_LAT), group: int'(tm_req.group)});
    end
    if (tm_rsp.valid) begin
      if (pending.size() == 0) $fatal(1, "client response without a request at cycle %0d", cycle);
      if (pending[0].due != cycle) begin
        $fatal(1, "client response at cycle %0d, expected %0d", cycle, pending[0].due);
      end
      read_data[pending[0].group] = tm_rsp.rdata;
      void'(pending.pop_front());
    end else if (pending.size() != 0 && pending[0].due <= cycle) begin
      $fatal(1, "client response missing at cycle %0d", cycle);
    end
  endfunction

  // Per-pass shifts, recorded for the error bound in check.py
  int shifts[$];
  logic peak_clear_d;

  always @(posedge clk) begin
    peak_clear_d <= u_dut.u_ctrl.o_peak_clear;
    if (peak_clear_d) shifts.push_back(int'(u_dut.u_ctrl.shift_r));
  end

  // Job protocol
  int cap_done_count;

  always @(posedge clk) begin
    if (rst_n && cap_done) cap_done_count <= cap_done_count + 1;
  end

  ap_busy_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> busy)
  else $fatal(1, "busy not raised after start");

  ap_busy_until_done :
  assert property (@(posedge clk) disable iff (!rst_n) (busy && !done) |=> busy)
  else $fatal(1, "busy dropped done_before done");

  ap_done_single :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done && !busy)
  else $fatal(1, "done longer than one cycle");

  // Drivers
  task automatic idle_inputs();
    cap_valid <= 1'b0;
    cap_start <= 1'b0;
    cap_abort <= 1'b0;
    start <= 1'b0;
    tm_req <= '0;
  endtask

  task automatic capture(fft_job job);
    int done_before;
    done_before = cap_done_count;
    for (int n = 0; n < job.points; n++) begin
      repeat ($urandom_range(
          CAPTURE_GAP_MAX
      )) begin
        @(posedge clk);
        cap_valid <= 1'b0;
        cap_start <= 1'b0;
      end
      @(posedge clk);
      cap_valid <= 1'b1;
      cap_start <= (n == 0);
      cap_half <= job.half[0];
      cap_sample.re <= 12'(job.re[n]);
      cap_sample.im <= 12'(job.im[n]);
    end
    @(posedge clk);
    cap_valid <= 1'b0;
    cap_start <= 1'b0;
    repeat (3) @(posedge clk);
    if (cap_done_count != done_before + 1) begin
      $fatal(1, "job %0d: capture done pulses %0d, expected 1", job.id,
             cap_done_count - done_before);
    end
  endtask

  task automatic client_write(int tm_set, int group, cplx18_t [3:0] data);
    @(posedge clk);
    tm_req.valid <= 1'b1;
    tm_req.write <= 1'b1;
    tm_req.set   <= tm_set[0];
    tm_req.group <= GROUP_W'(group);
    tm_req.wdata <= data;
  endtask

  task automatic client_read(int tm_set, int group);
    @(posedge clk);
    tm_req.valid <= 1'b1;
    tm_req.write <= 1'b0;
    tm_req.set   <= tm_set[0];
    tm_req.group <= GROUP_W'(group);
  endtask

  task automatic client_idle(int cycles);
    repeat (cycles) begin
      @(posedge clk);
      tm_req.valid <= 1'b0;
    end
  endtask

  // The monitor queues a read in the same time step as the last request, so
  // wait one more cycle before looking at the queue
  task automatic client_drain();
    client_idle(2);
    while (pending.size() != 0) @(posedge clk);
    @(posedge clk);
  endtask

  task automatic load_client(fft_job job);
    for (int group = 0; group < job.points / 4; group++) begin
      cplx18_t [3:0] data;
      for (int lane = 0; lane < 4; lane++) begin
        data[lane].re = 18'(job.re[4*group+lane]);
        data[lane].im = 18'(job.im[4*group+lane]);
      end
      client_write(job.tm_set, group, data);
      if ($urandom_range(7) == 0) client_idle(1);
    end
    client_idle(1);
  endtask

  // Writes every group of both sets in shuffled order, then reads them back
  task automatic client_selftest(int points);
    cplx18_t [3:0] expected[2][];
    int order[];
    client_beat beat;
    beat  = new();
    order = new[points / 4];
    foreach (order[i]) order[i] = i;
    for (int tm_set = 0; tm_set < 2; tm_set++) begin
      expected[tm_set] = new[points / 4];
      order.shuffle();
      foreach (order[i]) begin
        if (!beat.randomize()) $fatal(1, "randomize failed");
        expected[tm_set][order[i]] = beat.pack();
        client_write(tm_set, order[i], expected[tm_set][order[i]]);
      end
    end
    for (int tm_set = 0; tm_set < 2; tm_set++) begin
      for (int group = 0; group < points / 4; group++) begin
        client_read(tm_set, group);
        if ($urandom_range(5) == 0) client_idle($urandom_range(1, 3));
      end
      client_drain();
      for (int group = 0; group < points / 4; group++) begin
        if (read_data[group] != expected[tm_set][group]) begin
          $fatal(1, "self-test set %0d group %0d read %h, wrote %h", tm_set, group,
                 read_data[group], expected[tm_set][group]);
        end
      end
    end
    $display("client self-test passed: %0d points, both sets", points);
  endtask

  task automatic start_job(fft_job job, int source_set);
    @(posedge clk);
    start <= 1'b1;
    inverse <= job.inverse[0];
    mode <= job.mode ? MODE_8K : MODE_2K;
    src_sample <= (job.source == 0);
    src_half <= job.half[0];
    src_set <= source_set[0];
    shifts.delete();
    @(posedge clk);
    start <= 1'b0;
  endtask

  task automatic wait_done(fft_job job, output longint cycles);
    longint begun;
    begun = cycle;
    while (!done) @(posedge clk);
    cycles = cycle - begun + 1;
  endtask

  task automatic dump(fft_job job, longint cycles, bit with_data);
    int fd;
    fd = $fopen($sformatf("out_%0d.txt", job.id), "w");
    $fwrite(fd, "exp %0d\ncycles %0d\nshifts", exponent, cycles);
    foreach (shifts[i]) $fwrite(fd, " %0d", shifts[i]);
    $fwrite(fd, "\ndata %0d\n", with_data);
    if (with_data) begin
      for (int k = 0; k < job.points; k++) begin
        cplx18_t [3:0] beat;
        cplx18_t point;
        beat  = read_data[k/4];
        point = beat[k%4];
        $fwrite(fd, "%0d %0d\n", int'(point.re), int'(point.im));
      end
    end
    $fclose(fd);
  endtask

  // Reset in the middle of a transform, then a client access in the first
  // cycle after reset
  task automatic reset_during(fft_job job);
    cplx18_t [3:0] probe;
    client_beat beat;
    start_job(job, job.tm_set);
    repeat ($urandom_range(50, job.points)) @(posedge clk);
    if (!busy) $fatal(1, "job %0d: transform ended done_before the reset", job.id);
    rst_n <= 1'b0;
    idle_inputs();
    repeat (3) @(posedge clk);
    beat = new();
    if (!beat.randomize()) $fatal(1, "randomize failed");
    probe = beat.pack();
    rst_n <= 1'b1;
    client_write(1, 5, probe);
    if (busy) $fatal(1, "busy after reset");
    client_read(1, 5);
    client_drain();
    if (read_data[5] != probe) $fatal(1, "client access after reset read %h", read_data[5]);
    $display("job %0d: reset in mid-transform, client access after reset passed", job.id);
  endtask

  task automatic abort_capture();
    int done_before;
    done_before = cap_done_count;
    for (int n = 0; n < 100; n++) begin
      @(posedge clk);
      cap_valid  <= 1'b1;
      cap_start  <= (n == 0);
      cap_half   <= 1'b1;
      cap_sample <= '0;
    end
    @(posedge clk);
    cap_valid <= 1'b0;
    cap_abort <= 1'b1;
    @(posedge clk);
    cap_abort <= 1'b0;
    repeat (50) begin
      @(posedge clk);
      cap_valid <= 1'b1;
    end
    @(posedge clk);
    cap_valid <= 1'b0;
    repeat (3) @(posedge clk);
    if (cap_done_count != done_before) $fatal(1, "aborted capture reported done");
    $display("capture abort passed");
  endtask

  // Sequence
  fft_job jobs[$];

  initial begin
    string out_dir;
    int seed;
    int fd;
    int result_of_previous;
    longint cycles;

    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    cap_done_count = 0;

    fd = $fopen("jobs.txt", "r");
    if (fd == 0) $fatal(1, "cannot open jobs.txt in %s", out_dir);
    while (!$feof(
        fd
    )) begin
      fft_job job;
      job = new();
      if ($fscanf(
              fd,
              "%d %d %d %d %d %d %d %d %d",
              job.id,
              job.mode,
              job.inverse,
              job.source,
              job.half,
              job.tm_set,
              job.reset_first,
              job.race,
              job.selftest
          ) == 9) begin
        job.points = job.mode ? N_MAX : N_MAX / 4;
        if (job.source != 2) job.load($sformatf("in_%0d.txt", job.id));
        jobs.push_back(job);
      end
    end
    $fclose(fd);
    if (jobs.size() == 0) $fatal(1, "no jobs");

    rst_n = 1'b0;
    mode = MODE_8K;
    inverse = 1'b0;
    src_sample = 1'b0;
    src_half = 1'b0;
    src_set = 1'b0;
    cap_half = 1'b0;
    cap_sample = '0;
    idle_inputs();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    client_selftest(N_MAX);
    abort_capture();

    result_of_previous = 0;
    foreach (jobs[i]) begin
      fft_job job;
      int source_set;
      job = jobs[i];
      mode <= job.mode ? MODE_8K : MODE_2K;
      @(posedge clk);
      source_set = (job.source == 2) ? result_of_previous : job.tm_set;

      if (job.reset_first) begin
        if (job.source == 0) capture(job);
        if (job.source == 1) load_client(job);
        reset_during(job);
      end
      if (job.source == 0 && !job.race) capture(job);
      if (job.source == 1) load_client(job);

      start_job(job, source_set);
      if (i + 1 < jobs.size() && jobs[i+1].race) begin
        fork
          wait_done(job, cycles);
          capture(jobs[i+1]);
        join
      end else begin
        wait_done(job, cycles);
      end
      result_of_previous = result_set;
      $display("job %0d: %s %s %0d-point transform, %0d cycles, exponent %0d", job.id,
               job.source == 0 ? "sample" : (job.source == 1 ? "client" : "chained"),
               job.inverse ? "inverse" : "forward", job.points, cycles, exponent);

      if (i + 1 < jobs.size() && jobs[i+1].source == 2) begin
        dump(job, cycles, 1'b0);
      end else begin
        for (int group = 0; group < job.points / 4; group++) begin
          client_read(result_set, group);
          if ($urandom_range(9) == 0) client_idle(1);
        end
        client_drain();
        dump(job, cycles, 1'b1);
      end
      if (job.selftest) client_selftest(job.points);
    end

    $display("TEST PASSED: %0d transforms written for check.py", jobs.size());
    $finish;
  end

endmodule
