// Unit testbench of vb_tint against vectors from the NumPy model
module tb_tint;
  import vb_pkg::*;
  import vb_tint_pkg::*;

  localparam int WATCHDOG_CYCLES = 3_000_000;
  // Largest error against the true channel in the slip runs, as a share of its
  // magnitude, plus 4 LSB of rounding
  localparam real SLIP_TOLERANCE = 0.08;
  localparam real SLIP_LSB = 4.0;

  // Random stalls on a stream, in percent of cycles
  class stall_policy;
    int unsigned percent;

    function new(int unsigned percent_in);
      percent = percent_in;
    endfunction

    function bit go();
      return $urandom_range(99) >= percent;
    endfunction
  endclass

  // Expected values in order, one queue per stream
  class tint_scoreboard;
    int  grid_checked;
    int  data_checked;
    int  truth_checked;
    real truth_worst;

    // Output of a slip run against the true channel of the output symbol
    function void check_truth(cplx18_t got, int true_re, int true_im, string what, int index);
      real error;
      real limit;
      error = $sqrt((real'(int'(got.re)) - real'(true_re)) ** 2 +
                    (real'(int'(got.im)) - real'(true_im)) ** 2);
      limit = SLIP_TOLERANCE * $sqrt(real'(true_re) ** 2 + real'(true_im) ** 2) + SLIP_LSB;
      if (error > limit) begin
        $fatal(1, "%s %0d: got (%0d, %0d), true channel (%0d, %0d), error %.1f LSB above %.1f",
               what, index, int'(got.re), int'(got.im), true_re, true_im, error, limit);
      end
      if (error / limit > truth_worst) truth_worst = error / limit;
      truth_checked++;
    endfunction

    function void check_grid(grid_value_t got, int grid, int own, int valid, int re, int im);
      if (int'(got.grid) != grid || int'(got.own_pilot) != own || int'(got.valid) != valid
          || int'(got.value.re) != re || int'(got.value.im) != im) begin
        $fatal(
            1,
            "grid %0d: got own %0d valid %0d (%0d, %0d) grid %0d, expected own %0d valid %0d (%0d, %0d)",
            grid, got.own_pilot, got.valid, int'(got.value.re), int'(got.value.im), got.grid, own,
            valid, re, im);
      end
      grid_checked++;
    endfunction

    function void check_data(cplx18_t got, int re, int im, int index);
      if (int'(got.re) != re || int'(got.im) != im) begin
        $fatal(1, "data carrier %0d: got (%0d, %0d), expected (%0d, %0d)", index, int'(got.re),
               int'(got.im), re, im);
      end
      data_checked++;
    endfunction
  endclass

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  // DUT signals
  logic start_store;
  sym_desc_t store_desc;
  logic pilot_valid;
  logic pilot_ready;
  grid_pilot_t pilot;
  logic store_idle;
  logic init_busy;
  logic start_interp;
  sym_desc_t target_desc;
  est_mode_e est_mode;
  logic [CP_MAX-1:0][CARRIER_W-1:0] cp_table;
  logic [CP_COUNT_W-1:0] cp_count;
  logic interp_busy;
  logic interp_done;
  logic target_missing;
  logic grid_valid;
  logic grid_ready;
  grid_value_t grid_value;
  fft_mode_e data_mode;
  logic start_write;
  logic [1:0] wr_slot;
  logic data_valid;
  logic data_ready;
  cplx18_t data;
  logic write_busy;
  logic write_done;
  logic start_read;
  logic [1:0] rd_slot;
  logic rd_valid;
  logic rd_ready;
  cplx18_t rd_data;
  logic read_busy;
  logic read_done;

  vb_tint dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_start_store   (start_store),
      .i_store_desc    (store_desc),
      .i_pilot_valid   (pilot_valid),
      .o_pilot_ready   (pilot_ready),
      .i_pilot         (pilot),
      .o_store_idle    (store_idle),
      .o_init_busy     (init_busy),
      .i_start_interp  (start_interp),
      .i_target_desc   (target_desc),
      .i_est_mode      (est_mode),
      .i_cp_table      (cp_table),
      .i_cp_count      (cp_count),
      .o_interp_busy   (interp_busy),
      .o_interp_done   (interp_done),
      .o_target_missing(target_missing),
      .o_grid_valid    (grid_valid),
      .i_grid_ready    (grid_ready),
      .o_grid          (grid_value),
      .i_mode          (data_mode),
      .i_start_write   (start_write),
      .i_wr_slot       (wr_slot),
      .i_data_valid    (data_valid),
      .o_data_ready    (data_ready),
      .i_data          (data),
      .o_write_busy    (write_busy),
      .o_write_done    (write_done),
      .i_start_read    (start_read),
      .i_rd_slot       (rd_slot),
      .o_rd_valid      (rd_valid),
      .i_rd_ready      (rd_ready),
      .o_rd_data       (rd_data),
      .o_read_busy     (read_busy),
      .o_read_done     (read_done)
  );

  int cmd_fd;
  int exp_fd;
  tint_scoreboard scoreboard;
  stall_policy source_stall;
  stall_policy sink_stall;
  int cycles;
  int missing_checked = 0;

  // Watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no progress after %0d cycles", cycles);
    end
  end

  // Nothing is offered or accepted while in reset, from the first reset edge on
  logic rst_seen_n = 1'b1;
  bit   missing_allowed = 1'b0;

  always @(posedge clk) begin
    rst_seen_n <= rst_n;
    if (!rst_n && !rst_seen_n && (pilot_ready || data_ready || grid_valid || rd_valid)) begin
      $fatal(1, "a stream handshake signal is high during reset");
    end
    if (rst_n && target_missing && !missing_allowed) begin
      $fatal(1, "target symbol missing from the pilot store");
    end
  end

  function automatic sym_desc_t make_desc(int tag, int epoch, int phase, int win, int mode);
    sym_desc_t desc;
    desc = '0;
    desc.tag = TAG_W'(tag);
    desc.epoch = EPOCH_W'(epoch);
    desc.pilot_phase = 2'(phase);
    desc.win_offset = FFT_LOG2_MAX'(win);
    desc.mode = (mode != 0) ? MODE_8K : MODE_2K;
    return desc;
  endfunction

  task automatic idle_inputs();
    start_store <= 1'b0;
    pilot_valid <= 1'b0;
    start_interp <= 1'b0;
    start_write <= 1'b0;
    data_valid <= 1'b0;
    start_read <= 1'b0;
    grid_ready <= 1'b0;
    rd_ready <= 1'b0;
  endtask

  task automatic apply_reset(int length);
    rst_n <= 1'b0;
    idle_inputs();
    repeat (length) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    while (init_busy) @(posedge clk);
  endtask

  // Handshakes are sampled at the falling edge, ahead of the rising edge that takes them
  task automatic wait_handshake_pilot();
    bit taken;
    do begin
      @(negedge clk);
      taken = pilot_ready;
      @(posedge clk);
    end while (!taken);
  endtask

  task automatic do_store(int tag, int epoch, int phase, int win, int mode, int count,
                          int abort_after);
    int grid, scattered, continual, re, im;
    int sent;
    start_store <= 1'b1;
    store_desc  <= make_desc(tag, epoch, phase, win, mode);
    @(posedge clk);
    start_store <= 1'b0;
    sent = 0;
    while (sent < count) begin
      void'($fscanf(cmd_fd, "%d %d %d %d %d", grid, scattered, continual, re, im));
      if (abort_after != 0 && sent == abort_after) begin
        // Reset in the middle of the pilot stream; the rest of the symbol is dropped
        apply_reset(3);
        sent++;
        continue;
      end else if (abort_after != 0 && sent > abort_after) begin
        sent++;
        continue;
      end
      while (!source_stall.go()) begin
        pilot_valid <= 1'b0;
        @(posedge clk);
      end
      pilot_valid <= 1'b1;
      pilot.grid <= GRID_W'(grid);
      pilot.scattered <= scattered[0];
      pilot.continual <= continual[0];
      pilot.value.re <= MANT_W'(re);
      pilot.value.im <= MANT_W'(im);
      wait_handshake_pilot();
      sent++;
    end
    pilot_valid <= 1'b0;
    @(posedge clk);
    while (!store_idle) @(posedge clk);
  endtask

  // A missing target has no defined grid values, so its stream is only counted
  task automatic do_interp(int tag, int epoch, int phase, int win, int mode, int one_dim,
                           bit missing, bit truth = 1'b0);
    int grid, own, valid, re, im, true_re, true_im;
    int grid_count;
    int received;
    grid_count = (mode != 0) ? GRID_8K : GRID_2K;
    // The interpolator asserts that its target is stored, so assertions are
    // switched off for a job that asks for a missing target on purpose. Verilator
    // ignores the scope argument, so every assertion is off during that job.
    // The checks here are plain code and stay on.
    if (missing) begin
      missing_allowed = 1'b1;
      $assertoff(0, dut.u_interp.ap_target_stored);
    end
    start_interp <= 1'b1;
    target_desc <= make_desc(tag, epoch, phase, win, mode);
    est_mode <= (one_dim != 0) ? EST_1D : EST_2D;
    @(posedge clk);
    start_interp <= 1'b0;
    received = 0;
    while (received < grid_count) begin
      grid_ready <= sink_stall.go();
      @(negedge clk);
      if (grid_valid && grid_ready) begin
        if (!missing) begin
          void'($fscanf(exp_fd, "%d %d %d %d %d", grid, own, valid, re, im));
          scoreboard.check_grid(grid_value, grid, own, valid, re, im);
          if (truth) begin
            void'($fscanf(exp_fd, "%d %d", true_re, true_im));
            // Every position of these symbols has a partner pilot in the epoch
            if (!grid_value.valid)
              $fatal(1, "grid %0d of tag %0d invalid in a slip run", grid, tag);
            scoreboard.check_truth(grid_value.value, true_re, true_im, "grid", grid);
          end
        end
        received++;
      end
      @(posedge clk);
    end
    grid_ready <= 1'b0;
    while (!interp_done) @(posedge clk);
    @(posedge clk);
    if (grid_valid) $fatal(1, "grid values left after the job");
    if (target_missing !== missing) begin
      $fatal(1, "missing flag %0b after the job for tag %0d, expected %0b", target_missing, tag,
             missing);
    end
    if (missing) begin
      missing_checked++;
      $asserton(0, dut.u_interp.ap_target_stored);
    end
    missing_allowed = missing;
  endtask

  // Slot 3 stands for no write or no read
  task automatic do_data(int mode, int write_slot, int read_slot, bit truth = 1'b0);
    int count;
    int re, im, true_re, true_im;
    cplx18_t values[$];
    count = (mode != 0) ? CARRIERS_8K : CARRIERS_2K;
    if (write_slot != 3) begin
      for (int i = 0; i < count; i++) begin
        void'($fscanf(cmd_fd, "%d %d", re, im));
        values.push_back('{im: MANT_W'(im), re: MANT_W'(re)});
      end
    end
    data_mode <= (mode != 0) ? MODE_8K : MODE_2K;
    wr_slot <= 2'(write_slot);
    rd_slot <= 2'(read_slot);
    start_write <= (write_slot != 3);
    start_read <= (read_slot != 3);
    @(posedge clk);
    start_write <= 1'b0;
    start_read  <= 1'b0;
    fork
      begin
        int sent = 0;
        while (write_slot != 3 && sent < count) begin
          data_valid <= source_stall.go();
          data <= values[sent];
          @(negedge clk);
          if (data_valid && data_ready) sent++;
          @(posedge clk);
        end
        data_valid <= 1'b0;
        while (write_slot != 3 && !write_done) @(posedge clk);
      end
      begin
        if (read_slot != 3) begin
          int received = 0;
          while (received < count) begin
            rd_ready <= sink_stall.go();
            @(negedge clk);
            if (rd_valid && rd_ready) begin
              void'($fscanf(exp_fd, "%d %d", re, im));
              scoreboard.check_data(rd_data, re, im, received);
              if (truth) begin
                void'($fscanf(exp_fd, "%d %d", true_re, true_im));
                scoreboard.check_truth(rd_data, true_re, true_im, "data carrier", received);
              end
              received++;
            end
            @(posedge clk);
          end
          rd_ready <= 1'b0;
          while (!read_done) @(posedge clk);
        end
      end
    join
  endtask

  initial begin
    string outdir;
    string word;
    int seed;
    int tag, epoch, phase, win, mode, count, abort_after, one_dim, wslot, rslot, entry;
    int jobs;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("out=%s", outdir)) outdir = ".";
    void'($urandom(seed));
    cycles = 0;
    jobs = 0;
    scoreboard = new();
    source_stall = new(20);
    sink_stall = new(25);
    cmd_fd = $fopen({outdir, "/cmds.txt"}, "r");
    exp_fd = $fopen({outdir, "/expect.txt"}, "r");
    if (cmd_fd == 0 || exp_fd == 0) $fatal(1, "vector files missing in %s", outdir);
    cp_table = '0;
    cp_count = '0;
    store_desc = '0;
    target_desc = '0;
    pilot = '0;
    data = '0;
    est_mode = EST_2D;
    data_mode = MODE_8K;
    wr_slot = '0;
    rd_slot = '0;
    apply_reset(5);
    forever begin
      void'($fscanf(cmd_fd, "%s", word));
      if (word == "end") break;
      jobs++;
      if (word == "cptable") begin
        void'($fscanf(cmd_fd, "%d", count));
        cp_table = '0;
        for (int i = 0; i < count; i++) begin
          void'($fscanf(cmd_fd, "%d", entry));
          cp_table[i] = CARRIER_W'(entry);
        end
        cp_count = CP_COUNT_W'(count);
      end else if (word == "store" || word == "store_abort") begin
        void'($fscanf(
            cmd_fd, "%d %d %d %d %d %d %d", tag, epoch, phase, win, mode, count, abort_after
        ));
        do_store(tag, epoch, phase, win, mode, count, abort_after);
      end else if (word == "interp") begin
        void'($fscanf(cmd_fd, "%d %d %d %d %d %d", tag, epoch, phase, win, mode, one_dim));
        do_interp(tag, epoch, phase, win, mode, one_dim, 1'b0);
      end else if (word == "interp_truth") begin
        void'($fscanf(cmd_fd, "%d %d %d %d %d %d", tag, epoch, phase, win, mode, one_dim));
        do_interp(tag, epoch, phase, win, mode, one_dim, 1'b0, 1'b1);
      end else if (word == "interp_missing") begin
        void'($fscanf(cmd_fd, "%d %d %d %d %d %d", tag, epoch, phase, win, mode, one_dim));
        do_interp(tag, epoch, phase, win, mode, one_dim, 1'b1);
      end else if (word == "data") begin
        void'($fscanf(cmd_fd, "%d %d %d", mode, wslot, rslot));
        do_data(mode, wslot, rslot);
      end else if (word == "data_truth") begin
        void'($fscanf(cmd_fd, "%d %d %d", mode, wslot, rslot));
        do_data(mode, wslot, rslot, 1'b1);
      end else if (word == "data_after_reset") begin
        void'($fscanf(cmd_fd, "%d %d %d", mode, wslot, rslot));
        rst_n <= 1'b0;
        idle_inputs();
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
        do_data(mode, wslot, rslot);
        while (init_busy) @(posedge clk);
      end else begin
        $fatal(1, "unknown command '%s'", word);
      end
    end
    if (scoreboard.grid_checked == 0 || scoreboard.data_checked == 0 || missing_checked == 0
        || scoreboard.truth_checked == 0) begin
      $fatal(1, "nothing was checked");
    end
    $display("checked %0d grid values and %0d data carriers in %0d commands, %0d cycles",
             scoreboard.grid_checked, scoreboard.data_checked, jobs, cycles);
    $display(
        "slip runs: %0d values against the true channel of the output symbol, worst at %.2f of the bound",
        scoreboard.truth_checked, scoreboard.truth_worst);
    $display("TEST PASSED");
    $finish;
  end

endmodule
