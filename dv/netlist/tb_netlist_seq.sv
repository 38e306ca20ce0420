// Netlist of vb_seq from unknown state: known control outputs and a short job list
`timescale 1ns / 10ps

module tb_netlist_seq;

  import vb_pkg::*;
  import vb_seq_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int WINDOWS = 6;
  localparam int WINDOW_GAP = 120;
  localparam int CAPTURE_CYCLES = 20;
  localparam int UNIT_CYCLES = 4;
  localparam int STORE_CYCLES = 6;
  localparam int WATCHDOG_CYCLES = 4000;
  localparam int MAX_JOBS = 64;

  typedef enum int {
    JOB_FFT_SAMPLE,
    JOB_MEAS,
    JOB_EXT_PILOT,
    JOB_INTERP,
    JOB_EQ_OUT,
    JOB_EXT_DATA,
    JOB_OTHER
  } job_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #1 clk = !clk;

  // Inputs
  logic enable;
  logic flush;
  est_mode_e est_mode_in;
  logic dd_enable_in;
  constellation_e constellation_in;
  logic [TAP_W-1:0] tap_cap_in;
  logic [ITER_W-1:0] iter_cap_in;
  logic [SEARCH_WIN_W-1:0] search_win_in;
  logic [31:0] tap_thresh_in;
  logic [31:0] lse_thresh_in;
  logic [31:0] dd_tap_thresh_in;
  logic [31:0] dd_lse_thresh_in;
  logic [DD_CTRL_W-1:0] dd_ctrl_in;
  logic win_start;
  sym_desc_t win_desc;
  logic cap_done;
  logic meas_ack;
  logic meas_keep;
  sym_desc_t meas_desc_in;
  logic signed [TAU_W-1:0] tau_c;
  logic fft_done;
  logic fft_result_set;
  logic [EXP_W-1:0] fft_exp;
  tm_req_t pilot_tm_req;
  tm_req_t fint_tm_req;
  tm_req_t tapest_tm_req;
  tm_req_t dd_tm_req;
  tm_req_t eq_tm_req;
  tm_rsp_t fft_tm_rsp;
  logic pilot_meas_done;
  logic pilot_ext_done;
  logic tint_store_idle;
  logic tint_interp_done;
  logic tint_write_done;
  logic tint_read_done;
  logic fint_done;
  logic tapest_done;
  logic [TAP_W-1:0] tapest_taps;
  logic [TAP_W-1:0] tapest_count;
  logic [3:0] values_sweeps;
  logic dd_done;
  logic eq_done;
  logic occ_clear;

  // Outputs
  logic stopped;
  est_mode_e est_mode_out;
  logic dd_active;
  constellation_e constellation_out;
  logic [TAP_W-1:0] tap_cap_out;
  logic [ITER_W-1:0] iter_cap_out;
  logic [SEARCH_WIN_W-1:0] search_win_out;
  logic [31:0] tap_thresh_out;
  logic [31:0] lse_thresh_out;
  logic [31:0] dd_tap_thresh_out;
  logic [31:0] dd_lse_thresh_out;
  logic [DD_CTRL_W-1:0] dd_ctrl_out;
  logic cap_start;
  logic cap_half;
  logic cap_abort;
  logic drop;
  logic meas_valid;
  sym_desc_t meas_desc_out;
  logic signed [TAU_W-1:0] fint_tau_c;
  logic fft_start;
  logic fft_inverse;
  fft_mode_e fft_mode;
  logic fft_src_sample;
  logic fft_src_half;
  logic fft_src_set;
  tm_req_t fft_tm_req;
  tm_rsp_t pilot_tm_rsp;
  tm_rsp_t tapest_tm_rsp;
  tm_rsp_t dd_tm_rsp;
  tm_rsp_t eq_tm_rsp;
  logic tm_rd_set;
  logic tm_wr_set;
  logic [EST_EXP_W-1:0] est_exp;
  logic pilot_meas_start;
  logic pilot_ext_start;
  logic pilot_ext_data;
  logic tint_store_start;
  logic tint_interp_start;
  logic tint_write_start;
  logic tint_read_start;
  logic [SLOT_W-1:0] tint_wr_slot;
  logic [SLOT_W-1:0] tint_rd_slot;
  logic fint_start;
  logic tapest_start;
  tap_op_e tapest_op;
  logic tapest_values_1d;
  est_mode_e grid_est_mode;
  logic dd_start;
  logic eq_start;
  logic eq_final;
  sym_desc_t cur_desc;
  sym_desc_t out_desc;
  logic out_symbol;
  logic occ_valid;
  logic [OCC_W-1:0] occ_last;
  logic [OCC_W-1:0] occ_peak;

  vb_seq u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_enable           (enable),
      .o_stopped          (stopped),
      .i_flush            (flush),
      .i_est_mode         (est_mode_in),
      .i_dd_enable        (dd_enable_in),
      .i_constellation    (constellation_in),
      .i_tap_cap          (tap_cap_in),
      .i_iter_cap         (iter_cap_in),
      .i_search_win       (search_win_in),
      .i_tap_thresh       (tap_thresh_in),
      .i_lse_thresh       (lse_thresh_in),
      .i_dd_tap_thresh    (dd_tap_thresh_in),
      .i_dd_lse_thresh    (dd_lse_thresh_in),
      .i_dd_ctrl          (dd_ctrl_in),
      .o_est_mode         (est_mode_out),
      .o_dd_active        (dd_active),
      .o_constellation    (constellation_out),
      .o_tap_cap          (tap_cap_out),
      .o_iter_cap         (iter_cap_out),
      .o_search_win       (search_win_out),
      .o_tap_thresh       (tap_thresh_out),
      .o_lse_thresh       (lse_thresh_out),
      .o_dd_tap_thresh    (dd_tap_thresh_out),
      .o_dd_lse_thresh    (dd_lse_thresh_out),
      .o_dd_ctrl          (dd_ctrl_out),
      .i_win_start        (win_start),
      .i_win_desc         (win_desc),
      .o_cap_start        (cap_start),
      .o_cap_half         (cap_half),
      .o_cap_abort        (cap_abort),
      .i_cap_done         (cap_done),
      .o_drop             (drop),
      .o_meas_valid       (meas_valid),
      .o_meas_desc        (meas_desc_out),
      .i_meas_ack         (meas_ack),
      .i_meas_keep        (meas_keep),
      .i_meas_desc        (meas_desc_in),
      .i_tau_c            (tau_c),
      .o_fint_tau_c       (fint_tau_c),
      .o_fft_start        (fft_start),
      .o_fft_inverse      (fft_inverse),
      .o_fft_mode         (fft_mode),
      .o_fft_src_sample   (fft_src_sample),
      .o_fft_src_half     (fft_src_half),
      .o_fft_src_set      (fft_src_set),
      .i_fft_done         (fft_done),
      .i_fft_result_set   (fft_result_set),
      .i_fft_exp          (fft_exp),
      .i_pilot_tm_req     (pilot_tm_req),
      .i_fint_tm_req      (fint_tm_req),
      .i_tapest_tm_req    (tapest_tm_req),
      .i_dd_tm_req        (dd_tm_req),
      .i_eq_tm_req        (eq_tm_req),
      .o_fft_tm_req       (fft_tm_req),
      .i_fft_tm_rsp       (fft_tm_rsp),
      .o_pilot_tm_rsp     (pilot_tm_rsp),
      .o_tapest_tm_rsp    (tapest_tm_rsp),
      .o_dd_tm_rsp        (dd_tm_rsp),
      .o_eq_tm_rsp        (eq_tm_rsp),
      .o_tm_rd_set        (tm_rd_set),
      .o_tm_wr_set        (tm_wr_set),
      .o_est_exp          (est_exp),
      .o_pilot_meas_start (pilot_meas_start),
      .i_pilot_meas_done  (pilot_meas_done),
      .o_pilot_ext_start  (pilot_ext_start),
      .o_pilot_ext_data   (pilot_ext_data),
      .i_pilot_ext_done   (pilot_ext_done),
      .o_tint_store_start (tint_store_start),
      .i_tint_store_idle  (tint_store_idle),
      .o_tint_interp_start(tint_interp_start),
      .i_tint_interp_done (tint_interp_done),
      .o_tint_write_start (tint_write_start),
      .i_tint_write_done  (tint_write_done),
      .o_tint_read_start  (tint_read_start),
      .i_tint_read_done   (tint_read_done),
      .o_tint_wr_slot     (tint_wr_slot),
      .o_tint_rd_slot     (tint_rd_slot),
      .o_fint_start       (fint_start),
      .i_fint_done        (fint_done),
      .o_tapest_start     (tapest_start),
      .o_tapest_op        (tapest_op),
      .i_tapest_done      (tapest_done),
      .i_tapest_taps      (tapest_taps),
      .i_tapest_count     (tapest_count),
      .i_tapest_fallback  ('0),
      .o_tapest_values_1d (tapest_values_1d),
      .o_values_sweeps    (values_sweeps),
      .o_tapest_trial     (),
      .o_grid_est_mode    (grid_est_mode),
      .o_dd_start         (dd_start),
      .i_dd_done          (dd_done),
      .o_eq_start         (eq_start),
      .o_eq_final         (eq_final),
      .i_eq_done          (eq_done),
      .o_eq_trial         (),
      .i_eq_dec_err       ('0),
      .i_alias_pending    (1'b0),
      .i_alias_armed      (1'b0),
      .o_alias_done       (),
      .o_alias_wins       (),
      .o_cur_desc         (cur_desc),
      .o_out_desc         (out_desc),
      .o_out_symbol       (out_symbol),
      .i_occ_clear        (occ_clear),
      .o_occ_valid        (occ_valid),
      .o_occ_last         (occ_last),
      .o_occ_peak         (occ_peak)
  );

  // Control outputs
  // Descriptors, exponents, occupancy figures and the data fields of the
  // transform-memory ports are data and are left out.
  `define VB_CHECK_KNOWN(signal) \
    if ($isunknown(signal)) begin \
      $display("unknown %s at cycle %0d", `"signal`", cycle); \
      unknown = 1'b1; \
    end

  function automatic logic control_unknown();
    logic unknown = 1'b0;
    `VB_CHECK_KNOWN(stopped)
    `VB_CHECK_KNOWN(est_mode_out)
    `VB_CHECK_KNOWN(dd_active)
    `VB_CHECK_KNOWN(constellation_out)
    `VB_CHECK_KNOWN(tap_cap_out)
    `VB_CHECK_KNOWN(iter_cap_out)
    `VB_CHECK_KNOWN(search_win_out)
    `VB_CHECK_KNOWN(tap_thresh_out)
    `VB_CHECK_KNOWN(lse_thresh_out)
    `VB_CHECK_KNOWN(dd_tap_thresh_out)
    `VB_CHECK_KNOWN(dd_lse_thresh_out)
    `VB_CHECK_KNOWN(dd_ctrl_out)
    `VB_CHECK_KNOWN(cap_start)
    `VB_CHECK_KNOWN(cap_half)
    `VB_CHECK_KNOWN(cap_abort)
    `VB_CHECK_KNOWN(drop)
    `VB_CHECK_KNOWN(meas_valid)
    `VB_CHECK_KNOWN(fft_start)
    `VB_CHECK_KNOWN(fft_inverse)
    `VB_CHECK_KNOWN(fft_mode)
    `VB_CHECK_KNOWN(fft_src_sample)
    `VB_CHECK_KNOWN(fft_src_half)
    `VB_CHECK_KNOWN(fft_src_set)
    `VB_CHECK_KNOWN(fft_tm_req.valid)
    `VB_CHECK_KNOWN(fft_tm_req.write)
    `VB_CHECK_KNOWN(fft_tm_req.set)
    `VB_CHECK_KNOWN(pilot_tm_rsp.valid)
    `VB_CHECK_KNOWN(tapest_tm_rsp.valid)
    `VB_CHECK_KNOWN(dd_tm_rsp.valid)
    `VB_CHECK_KNOWN(eq_tm_rsp.valid)
    `VB_CHECK_KNOWN(tm_rd_set)
    `VB_CHECK_KNOWN(tm_wr_set)
    `VB_CHECK_KNOWN(pilot_meas_start)
    `VB_CHECK_KNOWN(pilot_ext_start)
    `VB_CHECK_KNOWN(pilot_ext_data)
    `VB_CHECK_KNOWN(tint_store_start)
    `VB_CHECK_KNOWN(tint_interp_start)
    `VB_CHECK_KNOWN(tint_write_start)
    `VB_CHECK_KNOWN(tint_read_start)
    `VB_CHECK_KNOWN(tint_wr_slot)
    `VB_CHECK_KNOWN(tint_rd_slot)
    `VB_CHECK_KNOWN(fint_start)
    `VB_CHECK_KNOWN(tapest_start)
    `VB_CHECK_KNOWN(tapest_op)
    `VB_CHECK_KNOWN(tapest_values_1d)
    `VB_CHECK_KNOWN(values_sweeps)
    `VB_CHECK_KNOWN(grid_est_mode)
    `VB_CHECK_KNOWN(dd_start)
    `VB_CHECK_KNOWN(eq_start)
    `VB_CHECK_KNOWN(eq_final)
    `VB_CHECK_KNOWN(out_symbol)
    `VB_CHECK_KNOWN(occ_valid)
    return unknown;
  endfunction

  // Behavioural units
  // Inputs change at the falling edge and outputs are sampled half a cycle
  // later, so a sample shows exactly what the next rising edge takes in,
  // combinational paths from input to output included. Each unit reports done
  // a fixed number of cycles after its start, and the pilot store stays busy
  // for a while after each store.
  localparam realtime SAMPLE_DELAY = 0.5;

  logic [UNIT_CYCLES-1:0] fft_pipe;
  logic [UNIT_CYCLES-1:0] meas_pipe;
  logic [UNIT_CYCLES-1:0] ext_pipe;
  logic [UNIT_CYCLES-1:0] interp_pipe;
  logic [UNIT_CYCLES-1:0] fint_pipe;
  logic [UNIT_CYCLES-1:0] write_pipe;
  logic [UNIT_CYCLES-1:0] read_pipe;
  logic [UNIT_CYCLES-1:0] tapest_pipe;
  logic [UNIT_CYCLES-1:0] dd_pipe;
  logic [UNIT_CYCLES-1:0] eq_pipe;
  int store_left;
  int capture_left;
  logic meas_ack_next;
  sym_desc_t meas_desc_next;
  logic result_set_next;

  always @(negedge clk) begin
    #(SAMPLE_DELAY);
    if (!rst_n) begin
      fft_pipe <= '0;
      meas_pipe <= '0;
      ext_pipe <= '0;
      interp_pipe <= '0;
      fint_pipe <= '0;
      write_pipe <= '0;
      read_pipe <= '0;
      tapest_pipe <= '0;
      dd_pipe <= '0;
      eq_pipe <= '0;
      store_left <= 0;
      capture_left <= 0;
      meas_ack_next <= 1'b0;
      meas_desc_next <= '0;
      result_set_next <= 1'b0;
    end else begin
      fft_pipe <= {fft_pipe[UNIT_CYCLES-2:0], fft_start};
      meas_pipe <= {meas_pipe[UNIT_CYCLES-2:0], pilot_meas_start};
      ext_pipe <= {ext_pipe[UNIT_CYCLES-2:0], pilot_ext_start};
      interp_pipe <= {interp_pipe[UNIT_CYCLES-2:0], tint_interp_start};
      fint_pipe <= {fint_pipe[UNIT_CYCLES-2:0], fint_start};
      write_pipe <= {write_pipe[UNIT_CYCLES-2:0], tint_write_start};
      read_pipe <= {read_pipe[UNIT_CYCLES-2:0], tint_read_start};
      tapest_pipe <= {tapest_pipe[UNIT_CYCLES-2:0], tapest_start};
      dd_pipe <= {dd_pipe[UNIT_CYCLES-2:0], dd_start};
      eq_pipe <= {eq_pipe[UNIT_CYCLES-2:0], eq_start};
      if (tint_store_start) store_left <= STORE_CYCLES;
      else if (store_left > 0) store_left <= store_left - 1;
      if (cap_start) capture_left <= CAPTURE_CYCLES;
      else if (capture_left > 0) capture_left <= capture_left - 1;
      if (fft_start) result_set_next <= !fft_src_set;

      // Measurement handshake, keeping every symbol with its own descriptor
      meas_ack_next  <= meas_valid && !meas_ack;
      meas_desc_next <= meas_desc_out;
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      fft_done <= fft_pipe[UNIT_CYCLES-1];
      fft_result_set <= result_set_next;
      pilot_meas_done <= meas_pipe[UNIT_CYCLES-1];
      pilot_ext_done <= ext_pipe[UNIT_CYCLES-1];
      tint_interp_done <= interp_pipe[UNIT_CYCLES-1];
      fint_done <= fint_pipe[UNIT_CYCLES-1];
      tint_write_done <= write_pipe[UNIT_CYCLES-1];
      tint_read_done <= read_pipe[UNIT_CYCLES-1];
      tapest_done <= tapest_pipe[UNIT_CYCLES-1];
      dd_done <= dd_pipe[UNIT_CYCLES-1];
      eq_done <= eq_pipe[UNIT_CYCLES-1];
      tint_store_idle <= (store_left == 0);
      cap_done <= (capture_left == 1);
      meas_ack <= meas_ack_next;
      meas_keep <= 1'b1;
      meas_desc_in <= meas_desc_next;
    end
  end

  // Job list expected for tap cap zero: the output steps join once the data
  // delay holds all its slots
  job_e expected[MAX_JOBS];
  int expected_count;

  function automatic void add_job(job_e job);
    expected[expected_count] = job;
    expected_count = expected_count + 1;
  endfunction

  initial begin
    expected_count = 0;
    for (int window = 1; window <= WINDOWS; window++) begin
      add_job(JOB_FFT_SAMPLE);
      add_job(JOB_MEAS);
      add_job(JOB_EXT_PILOT);
      if (window > DELAY_SLOTS) begin
        add_job(JOB_INTERP);
        add_job(JOB_EQ_OUT);
      end
      add_job(JOB_FFT_SAMPLE);
      add_job(JOB_EXT_DATA);
    end
  end

  function automatic job_e job_of();
    int   starts;
    job_e job;
    starts = fft_start + pilot_meas_start + pilot_ext_start + tint_interp_start +
        eq_start + tapest_start + dd_start + tint_write_start + tint_read_start;
    job = JOB_OTHER;
    if (fft_start && fft_src_sample && !fft_inverse) job = JOB_FFT_SAMPLE;
    if (pilot_meas_start) job = JOB_MEAS;
    if (pilot_ext_start && !pilot_ext_data && tint_store_start) job = JOB_EXT_PILOT;
    if (tint_interp_start && fint_start) job = JOB_INTERP;
    if (pilot_ext_start && pilot_ext_data && tint_write_start) job = JOB_EXT_DATA;
    if (eq_start && eq_final && tint_read_start) job = JOB_EQ_OUT;

    // One unit per step, or extraction and equalizer with their data-delay job
    if (starts > ((job == JOB_EXT_DATA || job == JOB_EQ_OUT) ? 2 : 1)) job = JOB_OTHER;
    return job;
  endfunction

  // Checks
  int   seen = 0;
  int   captures = 0;
  int   drops = 0;
  logic checking = 1'b0;

  always @(negedge clk) begin
    #(SAMPLE_DELAY);
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d of %0d jobs seen", seen, expected_count);

    if (checking) begin
      if (control_unknown()) $fatal(1, "control output X after reset");

      if (drop || cap_abort) drops <= drops + 1;
      if (cap_start) captures <= captures + 1;

      if (fft_start || pilot_meas_start || pilot_ext_start || tint_interp_start || eq_start ||
          tapest_start || dd_start || fint_start || tint_write_start || tint_read_start) begin
        job_e job;
        job = job_of();
        if (seen >= expected_count) $fatal(1, "job %0d beyond the list at cycle %0d", job, cycle);
        if (job != expected[seen]) begin
          $fatal(1, "job %0d at cycle %0d is %0d, expected %0d", seen, cycle, job, expected[seen]);
        end
        seen <= seen + 1;
      end
    end
  end

  task automatic idle_inputs();
    enable = 1'b0;
    flush = 1'b0;
    est_mode_in = EST_2D;
    dd_enable_in = 1'b0;
    constellation_in = CONST_64QAM;
    tap_cap_in = '0;
    iter_cap_in = ITER_W'(8);
    search_win_in = SEARCH_WIN_W'(256);
    tap_thresh_in = 32'h0000_1000;
    lse_thresh_in = 32'h0000_0100;
    dd_tap_thresh_in = 32'h0000_1000;
    dd_lse_thresh_in = 32'h0000_0100;
    dd_ctrl_in = '0;
    win_start = 1'b0;
    win_desc = '0;
    cap_done = 1'b0;
    tau_c = '0;
    fft_done = 1'b0;
    fft_result_set = 1'b0;
    fft_exp = '0;
    pilot_tm_req = '0;
    fint_tm_req = '0;
    tapest_tm_req = '0;
    dd_tm_req = '0;
    eq_tm_req = '0;
    fft_tm_rsp = '0;
    pilot_meas_done = 1'b0;
    pilot_ext_done = 1'b0;
    tint_store_idle = 1'b1;
    tint_interp_done = 1'b0;
    tint_write_done = 1'b0;
    tint_read_done = 1'b0;
    fint_done = 1'b0;
    tapest_done = 1'b0;
    tapest_taps = '0;
    tapest_count = '0;
    dd_done = 1'b0;
    eq_done = 1'b0;
    occ_clear = 1'b0;
    meas_ack = 1'b0;
    meas_keep = 1'b1;
    meas_desc_in = '0;
  endtask

  initial begin
    // Reset with every input unknown
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);

    // Inputs settle one cycle before reset ends
    idle_inputs();
    @(negedge clk);
    rst_n = 1'b1;
    checking = 1'b1;
    repeat (8) @(negedge clk);
    $display("control outputs known from the first cycle after reset");

    // Windows in 2K mode, one every WINDOW_GAP cycles
    enable = 1'b1;
    for (int window = 0; window < WINDOWS; window++) begin
      repeat (WINDOW_GAP) @(negedge clk);
      win_desc = '0;
      win_desc.tag = TAG_W'(window + 1);
      win_desc.mode = MODE_2K;
      win_desc.guard = GUARD_1_4;
      win_start = 1'b1;
      @(negedge clk);
      win_start = 1'b0;
    end
    repeat (WINDOW_GAP) @(negedge clk);

    if (captures != WINDOWS) $fatal(1, "%0d captures for %0d windows", captures, WINDOWS);
    if (drops != 0) $fatal(1, "%0d windows dropped or aborted", drops);
    if (seen != expected_count) $fatal(1, "%0d of %0d jobs seen", seen, expected_count);
    $display("PASS netlist vb_seq: %0d windows, %0d jobs in order, control outputs known", WINDOWS,
             seen);
    $finish;
  end

endmodule

`undef VB_CHECK_KNOWN
