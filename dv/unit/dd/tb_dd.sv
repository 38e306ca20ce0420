// Unit testbench of vb_dd with two branches and a behavioural transform memory
module tb_dd;
  import vb_pkg::*;
  import vb_dd_pkg::*;

  localparam int NB = 2;
  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int RESET_CYCLES = 3;
  localparam int BURST_PERIOD = 400;
  localparam int BURST_CYCLES = 8;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;

  always #1 i_clk = !i_clk;

  // Unit
  logic           [       NB-1:0] start;
  fft_mode_e                      mode;
  constellation_e                 constellation;
  logic           [    REL_W-1:0] rel_min;
  logic           [       NB-1:0] wr_set;
  logic                           busy;
  logic           [       NB-1:0] done;
  logic                           car_valid;
  logic                           car_ready;
  logic           [CARRIER_W-1:0] car_carrier;
  carrier_kind_e                  car_kind;
  logic                           car_last;
  decision_t                      car_decision;
  logic           [    REL_W-1:0] car_rel;
  cplx18_t        [       NB-1:0] car_y;
  cplx18_t        [       NB-1:0] car_h;
  logic           [CARRIER_W-6:0] sign_addr;
  logic           [         31:0] sign_word;
  logic           [       NB-1:0] port_busy;
  tm_req_t        [       NB-1:0] tm_req;

  vb_dd #(
      .NUM_BRANCHES(NB)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (start),
      .i_mode         (mode),
      .i_constellation(constellation),
      .i_rel_min      (rel_min),
      .i_wr_set       (wr_set),
      .o_busy         (busy),
      .o_done         (done),
      .i_car_valid    (car_valid),
      .o_car_ready    (car_ready),
      .i_car_carrier  (car_carrier),
      .i_car_kind     (car_kind),
      .i_car_last     (car_last),
      .i_car_decision (car_decision),
      .i_car_rel      (car_rel),
      .i_car_y        (car_y),
      .i_car_h        (car_h),
      .o_sign_addr    (sign_addr),
      .i_sign_word    (sign_word),
      .i_port_busy    (port_busy),
      .o_tm_req       (tm_req)
  );

  // One-branch build on branch 0 of the same stimulus. Its ready only depends on
  // its own registers, so it must match the two-branch build cycle by cycle.
  logic    single_busy;
  logic    single_done;
  logic    single_ready;
  logic    [CARRIER_W-6:0] single_sign_addr;
  tm_req_t single_tm_req;

  vb_dd #(
      .NUM_BRANCHES(1)
  ) u_single (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (start[0]),
      .i_mode         (mode),
      .i_constellation(constellation),
      .i_rel_min      (rel_min),
      .i_wr_set       (wr_set[0]),
      .o_busy         (single_busy),
      .o_done         (single_done),
      .i_car_valid    (car_valid),
      .o_car_ready    (single_ready),
      .i_car_carrier  (car_carrier),
      .i_car_kind     (car_kind),
      .i_car_last     (car_last),
      .i_car_decision (car_decision),
      .i_car_rel      (car_rel),
      .i_car_y        (car_y[0]),
      .i_car_h        (car_h[0]),
      .o_sign_addr    (single_sign_addr),
      .i_sign_word    (sign_word),
      .i_port_busy    (port_busy[0]),
      .o_tm_req       (single_tm_req)
  );

  bit reset_seen = 0;

  always @(posedge i_clk) begin
    if (reset_seen && i_rst_n) begin
      if ({single_busy, single_done, single_ready, single_sign_addr, single_tm_req.valid} !==
          {busy, done[0], car_ready, sign_addr, tm_req[0].valid} ||
          (tm_req[0].valid && (single_tm_req !== tm_req[0]))) begin
        $error("tb_dd: one-branch build differs from branch 0 of the two-branch build");
        errors++;
      end
    end
    if (!i_rst_n) begin
      reset_seen <= 1;
    end
  end

  // Reference-sign table, one cycle of read latency as in vb_regs
  logic [31:0] signs[SIGN_WORDS];

  always_ff @(posedge i_clk) begin
    sign_word <= signs[sign_addr];
  end

  // Port load from vb_eq: random cycles and a burst now and then
  int busy_percent;
  int cycle;

  always_ff @(posedge i_clk) begin
    cycle <= cycle + 1;
  end

  always_ff @(posedge i_clk) begin
    logic value;
    value = ($urandom_range(99) < busy_percent) || ((cycle % BURST_PERIOD) < BURST_CYCLES);
    port_busy <= {NB{value}};
  end

  // Behavioural transform memory, recording the writes of the running job
  int out_fd;
  bit written[NB][FFT_N_MAX/4];
  int writes;
  int errors;
  bit job_open;
  string lines[$];
  logic [NB-1:0] job_set;

  // A write in the first reset cycle is not gated and goes nowhere, because
  // the transform memory takes its reset at the same edge
  bit was_in_reset = 0;
  int reset_writes = 0;

  always @(posedge i_clk) begin
    string   line;
    cplx18_t lane_value;
    if (tm_req[0].valid) begin
      if (!i_rst_n && was_in_reset) begin
        $error("tb_dd: request after the first reset cycle");
        errors++;
      end else if (!i_rst_n) begin
        reset_writes++;
      end else if (!job_open) begin
        $error("tb_dd: request outside a job");
        errors++;
      end else begin
        for (int branch = 0; branch < NB; branch++) begin
          if (!tm_req[branch].valid || !tm_req[branch].write) begin
            $error("tb_dd: branch %0d not writing with branch 0", branch);
            errors++;
          end
          if (tm_req[branch].set != job_set[branch]) begin
            $error("tb_dd: branch %0d wrote set %0d", branch, tm_req[branch].set);
            errors++;
          end
          if (written[branch][tm_req[branch].group]) begin
            $error("tb_dd: branch %0d group %0d written twice", branch, tm_req[branch].group);
            errors++;
          end
          written[branch][tm_req[branch].group] = 1'b1;
          line = $sformatf("%0d %0d %0d", branch, tm_req[branch].set, tm_req[branch].group);
          for (int lane = 0; lane < 4; lane++) begin
            lane_value = tm_req[branch].wdata[lane];
            line = {line, $sformatf(" %0d %0d", int'(lane_value.re), int'(lane_value.im))};
          end
          lines.push_back(line);
        end
        writes++;
      end
      if (port_busy != '0) begin
        $error("tb_dd: write while the port is busy");
        errors++;
      end
    end
    was_in_reset = !i_rst_n;
  end

  // Jobs
  typedef struct {
    int kind;
    int dec_i;
    int dec_q;
    int rel;
    int y_re[NB];
    int y_im[NB];
    int h_re[NB];
    int h_im[NB];
  } carrier_t;

  carrier_t carriers[CARRIERS_8K];
  int taken;

  always_ff @(posedge i_clk) begin
    if (start[0]) begin
      taken <= 0;
    end else if (car_valid && car_ready) begin
      taken <= taken + 1;
    end
  end

  task automatic present(input int index, input int count);
    car_valid      <= 1'b1;
    car_carrier    <= CARRIER_W'(index);
    car_kind       <= carrier_kind_e'(carriers[index].kind);
    car_last       <= (index == count - 1);
    car_decision.i <= OUT_W'(carriers[index].dec_i);
    car_decision.q <= OUT_W'(carriers[index].dec_q);
    car_rel        <= REL_W'(carriers[index].rel);
    for (int branch = 0; branch < NB; branch++) begin
      car_y[branch].re <= MANT_W'(carriers[index].y_re[branch]);
      car_y[branch].im <= MANT_W'(carriers[index].y_im[branch]);
      car_h[branch].re <= MANT_W'(carriers[index].h_re[branch]);
      car_h[branch].im <= MANT_W'(carriers[index].h_im[branch]);
    end
  endtask

  initial begin
    int fd;
    int code;
    int job;
    int job_mode;
    int job_const;
    int job_rel_min;
    int set0;
    int set1;
    int gap;
    int reset_after;
    int count;
    int groups;
    int start_cycle;
    int presented;
    int waited;
    bit cut;

    start = '0;
    car_valid = 1'b0;
    busy_percent = 0;
    errors = 0;
    job_open = 0;
    mode = MODE_2K;
    constellation = CONST_QPSK;
    rel_min = '0;
    wr_set = '0;

    fd = $fopen("dd_signs.txt", "r");
    if (fd == 0) $fatal(1, "tb_dd: dd_signs.txt missing");
    for (int word = 0; word < SIGN_WORDS; word++) begin
      code = $fscanf(fd, "%d", signs[word]);
      if (code != 1) $fatal(1, "tb_dd: short dd_signs.txt");
    end
    $fclose(fd);

    out_fd = $fopen("dd_out.txt", "w");
    fd = $fopen("dd_jobs.txt", "r");
    if (fd == 0) $fatal(1, "tb_dd: dd_jobs.txt missing");

    repeat (4) @(negedge i_clk);
    i_rst_n <= 1'b1;

    job = 0;
    while (1) begin
      code = $fscanf(
          fd,
          " job %d %d %d %d %d %d %d %d",
          job_mode,
          job_const,
          job_rel_min,
          set0,
          set1,
          gap,
          busy_percent,
          reset_after
      );
      if (code != 8) begin
        if (!$feof(fd)) $fatal(1, "tb_dd: bad job line after job %0d", job);
        break;
      end
      count  = (job_mode != 0) ? CARRIERS_8K : CARRIERS_2K;
      groups = (job_mode != 0) ? FFT_N_MAX / 4 : (1 << FFT_LOG2_2K) / 4;
      for (int carrier = 0; carrier < count; carrier++) begin
        code = $fscanf(
            fd,
            "%d %d %d %d",
            carriers[carrier].kind,
            carriers[carrier].dec_i,
            carriers[carrier].dec_q,
            carriers[carrier].rel
        );
        if (code != 4) $fatal(1, "tb_dd: short carrier line in job %0d", job);
        for (int branch = 0; branch < NB; branch++) begin
          code = $fscanf(
              fd,
              "%d %d %d %d",
              carriers[carrier].y_re[branch],
              carriers[carrier].y_im[branch],
              carriers[carrier].h_re[branch],
              carriers[carrier].h_im[branch]
          );
          if (code != 4) $fatal(1, "tb_dd: short carrier line in job %0d", job);
        end
      end

      // Start, with the job fields valid in the start cycle only
      for (int branch = 0; branch < NB; branch++) begin
        for (int group = 0; group < FFT_N_MAX / 4; group++) begin
          written[branch][group] = 1'b0;
        end
      end
      writes = 0;
      lines.delete();
      job_set = {1'(set1), 1'(set0)};
      start <= '1;
      mode <= fft_mode_e'(job_mode != 0);
      constellation <= constellation_e'(job_const);
      rel_min <= REL_W'(job_rel_min);
      wr_set <= job_set;
      start_cycle = cycle;
      job_open = 1;
      @(negedge i_clk);
      start <= '0;
      mode <= fft_mode_e'($urandom_range(1));
      constellation <= constellation_e'($urandom_range(3));
      rel_min <= REL_W'($urandom_range(255));
      wr_set <= NB'($urandom);

      // Carrier stream with random gaps, each carrier held until taken
      presented = -1;
      cut = 0;
      waited = 0;
      while (!done[0]) begin
        if (reset_after != 0 && taken >= reset_after) begin
          i_rst_n   <= 1'b0;
          car_valid <= 1'b0;
          repeat (RESET_CYCLES) @(negedge i_clk);
          i_rst_n <= 1'b1;
          cut = 1;
          break;
        end
        if (taken >= count) begin
          car_valid <= 1'b0;
        end else if (!car_valid || presented < taken) begin
          if ($urandom_range(99) >= gap) begin
            present(taken, count);
            presented = taken;
          end else begin
            car_valid <= 1'b0;
          end
        end
        @(negedge i_clk);
        waited++;
        if (waited > WATCHDOG_CYCLES) $fatal(1, "tb_dd: job %0d watchdog", job);
      end
      car_valid <= 1'b0;
      job_open = 0;

      if (cut) begin
        $display("tb_dd: job %0d cut by reset after %0d carriers", job, reset_after);
        if (busy || done != '0) begin
          $error("tb_dd: busy or done in the first cycle after reset");
          errors++;
        end
      end else begin
        for (int branch = 0; branch < NB; branch++) begin
          for (int group = 0; group < groups; group++) begin
            if (!written[branch][group]) begin
              $error("tb_dd: job %0d branch %0d group %0d not written", job, branch, group);
              errors++;
            end
          end
        end
        if (done != '1) begin
          $error("tb_dd: branch done bits differ");
          errors++;
        end
        $fdisplay(out_fd, "job %0d %0d", job, cycle - start_cycle + 1);
        foreach (lines[line]) $fdisplay(out_fd, "%s", lines[line]);
        $display("tb_dd: job %0d mode %0d const %0d gap %0d busy %0d: %0d writes, %0d cycles", job,
                 job_mode, job_const, gap, busy_percent, writes, cycle - start_cycle + 1);
        @(negedge i_clk);
        if (busy) begin
          $error("tb_dd: busy after done");
          errors++;
        end
      end
      job++;
    end
    $fclose(fd);
    $fclose(out_fd);
    if (job == 0) $fatal(1, "tb_dd: no jobs");
    if (errors != 0) $fatal(1, "tb_dd: %0d errors", errors);
    $display("tb_dd: %0d writes in a first reset cycle", reset_writes);
    $display("TEST PASSED (%0d jobs)", job);
    $finish;
  end

endmodule
