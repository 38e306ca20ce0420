// One vb_eq build with its transform-memory model, data source and output sink
module eq_harness
  import vb_pkg::*;
  import eq_job_pkg::*;
#(
    parameter int NB = 1
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output bit   o_finished,
    output int   o_checked
);


  // DUT
  logic                                            start;
  logic                                            final_pass;
  logic                                            trial_pass;
  logic           [           39:0]                dec_err;
  sym_desc_t                                       desc;
  constellation_e                                  constellation;
  logic           [         NB-1:0]                h_set;
  logic           [         NB-1:0][EST_EXP_W-1:0] est_exp;
  logic           [            3:0]                avg_shift;
  logic                                            noise_clear;
  logic                                            busy;
  logic                                            done;
  logic           [     CP_MAX-1:0][CARRIER_W-1:0] cp_table;
  logic           [ CP_COUNT_W-1:0]                cp_count;
  logic           [    TPS_MAX-1:0][CARRIER_W-1:0] tps_table;
  logic           [TPS_COUNT_W-1:0]                tps_count;
  tm_req_t        [         NB-1:0]                tm_req;
  tm_rsp_t        [         NB-1:0]                tm_rsp;
  tm_rsp_t        [         NB-1:0]                tm_pipe       [TM_RD_LAT];
  logic           [         NB-1:0]                rd_valid;
  logic           [         NB-1:0]                rd_ready;
  cplx18_t        [         NB-1:0]                rd_data;
  logic                                            m_tvalid;
  logic                                            m_tready;
  logic           [           31:0]                m_tdata;
  logic           [           31:0]                m_tuser;
  logic                                            m_tlast;
  logic                                            dec_valid;
  logic                                            dec_ready;
  out_carrier_t                                    dec_data;
  logic           [  CARRIER_W-1:0]                dec_carrier;
  carrier_kind_e                                   dec_kind;
  logic                                            dec_last;
  cplx18_t        [         NB-1:0]                dec_y;
  cplx18_t        [         NB-1:0]                dec_h;
  logic           [           15:0]                mer;
  logic           [      TAG_W-1:0]                mer_tag;
  logic                                            mer_valid;

  vb_eq #(
      .NUM_BRANCHES(NB)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (dut_rst_n),
      .i_start        (start),
      .i_final        (final_pass),
      .i_trial        (trial_pass),
      .i_desc         (desc),
      .i_constellation(constellation),
      .i_h_set        (h_set),
      .i_est_exp      (est_exp),
      .i_avg_shift    (avg_shift),
      .i_noise_clear  (noise_clear),
      .i_branch_ok    ('1),
      .o_busy         (busy),
      .o_done         (done),
      .i_cp_table     (cp_table),
      .i_cp_count     (cp_count),
      .i_tps_table    (tps_table),
      .i_tps_count    (tps_count),
      .o_tm_req       (tm_req),
      .i_tm_rsp       (tm_rsp),
      .i_rd_valid     (rd_valid),
      .o_rd_ready     (rd_ready),
      .i_rd_data      (rd_data),
      .o_m_tvalid     (m_tvalid),
      .i_m_tready     (m_tready),
      .o_m_tdata      (m_tdata),
      .o_m_tuser      (m_tuser),
      .o_m_tlast      (m_tlast),
      .o_dec_valid    (dec_valid),
      .i_dec_ready    (dec_ready),
      .o_dec_data     (dec_data),
      .o_dec_carrier  (dec_carrier),
      .o_dec_kind     (dec_kind),
      .o_dec_last     (dec_last),
      .o_dec_y        (dec_y),
      .o_dec_h        (dec_h),
      .o_dec_err      (dec_err),
      .o_mer          (mer),
      .o_mer_tag      (mer_tag),
      .o_mer_valid    (mer_valid)
  );

  logic dut_rst_n;
  logic cut_reset;
  bit   cutting;

  assign dut_rst_n = i_rst_n && !cut_reset;

  eq_job #(NB) job;
  int y_index[NB];
  int out_index;
  int mer_seen;
  int mer_got;
  bit job_live;

  // Transform memory with fixed read latency
  always_ff @(posedge i_clk) begin
    for (int branch = 0; branch < NB; branch++) begin
      tm_pipe[0][branch].valid <= dut_rst_n && tm_req[branch].valid;
      for (int lane = 0; lane < 4; lane++) begin
        tm_pipe[0][branch].rdata[lane].re <= MANT_W'(job.h_re[branch][4*tm_req[branch].group+lane]);
        tm_pipe[0][branch].rdata[lane].im <= MANT_W'(job.h_im[branch][4*tm_req[branch].group+lane]);
      end
      if (dut_rst_n && tm_req[branch].valid) begin
        if (tm_req[branch].write) $fatal(1, "eq_harness: write request from vb_eq");
        if (tm_req[branch].set != h_set[branch]) $fatal(1, "eq_harness: wrong memory set");
      end
    end
    for (int stage = 1; stage < TM_RD_LAT; stage++) begin
      tm_pipe[stage] <= tm_pipe[stage-1];
    end
  end

  assign tm_rsp = tm_pipe[TM_RD_LAT-1];

  // Data delay source, every active carrier in order
  always_ff @(posedge i_clk) begin
    for (int branch = 0; branch < NB; branch++) begin
      if (!dut_rst_n) begin
        rd_valid[branch] <= 1'b0;
        y_index[branch] = 0;
      end else begin
        if (rd_valid[branch] && rd_ready[branch]) begin
          y_index[branch] = y_index[branch] + 1;
        end
        if (!rd_valid[branch] || rd_ready[branch]) begin
          rd_valid[branch] <= job_live && (y_index[branch] < job.carriers()) && ($urandom_range(
              99
          ) < job.valid_pct);
          rd_data[branch].re <= MANT_W'(job.y_re[branch][y_index[branch]]);
          rd_data[branch].im <= MANT_W'(job.y_im[branch][y_index[branch]]);
        end
      end
    end
  end

  // Output sink and scoreboard
  always_ff @(posedge i_clk) begin
    int expected_user;
    if (!dut_rst_n) begin
      m_tready  <= 1'b0;
      dec_ready <= 1'b0;
      if (m_tvalid || dec_valid) $fatal(1, "eq_harness: output valid during reset");
    end else if (cutting) begin
      m_tready  <= 1'b1;
      dec_ready <= 1'b1;
      if ((m_tvalid && m_tready) || (dec_valid && dec_ready)) out_index = out_index + 1;
    end else begin
      m_tready  <= job_live && ($urandom_range(99) < job.ready_pct);
      dec_ready <= job_live && ($urandom_range(99) < job.ready_pct);
      expected_user = job.frame_sync ?
          {job.frame_cnt[7:0], job.sym_in_frame[6:0], 1'b1, job.tag[15:0]} : {16'd0, job.tag[15:0]};
      if (m_tvalid && m_tready) begin
        if (job.final_pass != 1) $fatal(1, "eq_harness: output stream used in a first or trial pass");
        if (out_index >= job.exp_tdata.size()) $fatal(1, "eq_harness: extra output carrier");
        if (m_tdata != job.exp_tdata[out_index] || m_tlast != job.exp_last[out_index]
            || m_tuser != expected_user) begin
          $fatal(
              1,
              "eq_harness nb%0d: carrier %0d got %h last %0d user %h, expected %h last %0d user %h",
              NB, job.exp_carrier[out_index], m_tdata, m_tlast, m_tuser, job.exp_tdata[out_index],
              job.exp_last[out_index], expected_user);
        end
        out_index = out_index + 1;
        o_checked = o_checked + 1;
      end
      if (dec_valid && dec_ready) begin
        if (job.final_pass != 0) $fatal(1, "eq_harness: decision stream used in a final or trial pass");
        if (out_index >= job.exp_tdata.size()) $fatal(1, "eq_harness: extra decision");
        if (dec_data != job.exp_tdata[out_index] || dec_last != job.exp_last[out_index]
            || dec_carrier != job.exp_carrier[out_index]) begin
          $fatal(1, "eq_harness nb%0d: decision at %0d got %h/%0d, expected %h at %0d", NB,
                 job.exp_carrier[out_index], dec_data, dec_carrier, job.exp_tdata[out_index],
                 job.exp_carrier[out_index]);
        end
        if (int'(dec_kind) != job.exp_kind[out_index]) begin
          $fatal(1, "eq_harness nb%0d: carrier %0d has kind %0d, expected %0d", NB,
                 job.exp_carrier[out_index], dec_kind, job.exp_kind[out_index]);
        end
        for (int branch = 0; branch < NB; branch++) begin
          if (int'(dec_y[branch].re) != job.exp_y_re[branch][out_index] ||
              int'(dec_y[branch].im) != job.exp_y_im[branch][out_index] ||
              int'(dec_h[branch].re) != job.exp_h_re[branch][out_index] ||
              int'(dec_h[branch].im) != job.exp_h_im[branch][out_index]) begin
            $fatal(
                1,
                "eq_harness nb%0d: carrier %0d branch %0d y (%0d, %0d) H (%0d, %0d), expected y (%0d, %0d) H (%0d, %0d)",
                NB, job.exp_carrier[out_index], branch, dec_y[branch].re, dec_y[branch].im,
                dec_h[branch].re, dec_h[branch].im, job.exp_y_re[branch][out_index],
                job.exp_y_im[branch][out_index], job.exp_h_re[branch][out_index],
                job.exp_h_im[branch][out_index]);
          end
        end
        out_index = out_index + 1;
        o_checked = o_checked + 1;
      end
      if (mer_valid) begin
        mer_seen = mer_seen + 1;
        mer_got  = int'(mer);
        if (mer_tag != job.tag[15:0]) $fatal(1, "eq_harness: MER tag %h", mer_tag);
      end
    end
  end

  // Job sequence
  initial begin
    int jobs_fd;
    int expect_fd;
    int tables_fd;
    int jobs;
    int code;
    int cp_entries;
    int tps_entries;
    int value;
    int job_cycles;

    job = new();
    job_live = 0;
    start = 1'b0;
    noise_clear = 1'b0;
    final_pass = 1'b0;
    trial_pass = 1'b0;
    cut_reset = 1'b0;
    cutting = 0;
    desc = '0;
    constellation = CONST_QPSK;
    h_set = '0;
    est_exp = '0;
    avg_shift = '0;
    o_finished = 0;
    o_checked = 0;

    tables_fd = $fopen("tables.txt", "r");
    if (tables_fd == 0) $fatal(1, "eq_harness: tables.txt missing");
    code = $fscanf(tables_fd, "%d %d", cp_entries, tps_entries);
    cp_table = '0;
    tps_table = '0;
    for (int entry = 0; entry < cp_entries; entry++) begin
      code = $fscanf(tables_fd, "%d", value);
      cp_table[entry] = CARRIER_W'(value);
    end
    for (int entry = 0; entry < tps_entries; entry++) begin
      code = $fscanf(tables_fd, "%d", value);
      tps_table[entry] = CARRIER_W'(value);
    end
    cp_count  = CP_COUNT_W'(cp_entries);
    tps_count = TPS_COUNT_W'(tps_entries);
    $fclose(tables_fd);

    jobs_fd   = $fopen($sformatf("jobs_nb%0d.txt", NB), "r");
    expect_fd = $fopen($sformatf("expect_nb%0d.txt", NB), "r");
    if (jobs_fd == 0 || expect_fd == 0) $fatal(1, "eq_harness: vector files missing");
    code = $fscanf(jobs_fd, "%d", jobs);

    wait (i_rst_n);
    repeat (3) @(posedge i_clk);

    for (int index = 0; index < jobs; index++) begin
      job.read(jobs_fd, expect_fd);
      for (int branch = 0; branch < NB; branch++) y_index[branch] = 0;
      out_index = 0;
      mer_seen  = 0;

      final_pass <= (job.final_pass == 1);
      trial_pass <= (job.final_pass == 2);
      constellation <= constellation_e'(job.constellation[1:0]);
      h_set <= NB'(job.h_set);
      for (int branch = 0; branch < NB; branch++)
      est_exp[branch] <= EST_EXP_W'(job.est_exp[branch]);
      avg_shift <= 4'(job.avg_shift);
      desc <= '{
          tag: TAG_W'(job.tag),
          epoch: '0,
          pilot_phase: 2'(job.phase),
          win_offset: '0,
          mode: fft_mode_e'(job.mode[0]),
          guard: GUARD_1_32,
          frame_sync: job.frame_sync[0],
          sym_in_frame: SYM_IN_FRAME_W'(job.sym_in_frame),
          frame_cnt: FRAME_CNT_W'(job.frame_cnt)
      };
      // A job cut short by a reset, then started in the first cycle after it
      if (job.reset_after != 0) begin
        cutting  = 1;
        job_live = 1;
        start <= 1'b1;
        @(posedge i_clk);
        start <= 1'b0;
        while (out_index < job.reset_after) @(posedge i_clk);
        cut_reset <= 1'b1;
        repeat (3) @(posedge i_clk);
        cut_reset <= 1'b0;
        cutting   = 0;
        out_index = 0;
        if (busy) $fatal(1, "eq_harness: busy after reset");
      end
      if (job.noise_clear != 0) begin
        noise_clear <= 1'b1;
        @(posedge i_clk);
        noise_clear <= 1'b0;
      end
      if (job.reset_after == 0) @(posedge i_clk);
      job_live = 1;
      start <= 1'b1;
      @(posedge i_clk);
      start <= 1'b0;
      job_cycles = 0;
      do begin
        @(posedge i_clk);
        job_cycles++;
      end while (!done);
      job_live = 0;
      @(posedge i_clk);

      if (out_index != job.exp_tdata.size()) begin
        $fatal(1, "eq_harness nb%0d: job %0d delivered %0d of %0d carriers", NB, index, out_index,
               job.exp_tdata.size());
      end
      for (int branch = 0; branch < NB; branch++) begin
        if (y_index[branch] != job.carriers()) begin
          $fatal(1, "eq_harness nb%0d: job %0d consumed %0d of %0d carriers", NB, index,
                 y_index[branch], job.carriers());
        end
      end
      // Smoothed noise sums, which the outputs show only through the weights
      if (u_dut.u_stats.noise_valid_r != job.exp_noise_valid[0]) begin
        $fatal(1, "eq_harness nb%0d: job %0d noise valid %0d", NB, index,
               u_dut.u_stats.noise_valid_r);
      end
      for (int branch = 0; branch < NB; branch++) begin
        if (job.exp_noise_valid != 0 && longint'(u_dut.u_stats.noise_r[branch]) != job.exp_noise[branch]) begin
          $fatal(1, "eq_harness nb%0d: job %0d noise %0d is %0d, expected %0d", NB, index, branch,
                 u_dut.u_stats.noise_r[branch], job.exp_noise[branch]);
        end
      end
      if (longint'(dec_err) != job.exp_dec_err) begin
        $fatal(1, "eq_harness nb%0d: job %0d decision error %0d, expected %0d", NB, index, dec_err,
               job.exp_dec_err);
      end
      if (job.final_pass == 1) begin
        if (mer_seen != 1 || mer_got != job.exp_mer) begin
          $fatal(1, "eq_harness nb%0d: job %0d MER %0d (seen %0d), expected %0d", NB, index,
                 mer_got, mer_seen, job.exp_mer);
        end
      end else if (mer_seen != 0) begin
        $fatal(1, "eq_harness nb%0d: MER reported for a first or trial pass", NB);
      end
      $display("eq_harness nb%0d: job %0d passed, %0d carriers in %0d cycles, %s, decision error %0d",
               NB, index, out_index, job_cycles, (job.final_pass == 1) ? $sformatf(
               "MER %0d", mer_got) : (job.final_pass == 2) ? "trial pass" : "first pass",
               dec_err);
    end
    o_finished = 1;
  end

endmodule
