// Probes bound into the units of vb_top, reporting each job to the top-level model

module vb_eq_probe
  import vb_pkg::*;
  import vb_model_pkg::*;
#(
    parameter int NUM_BRANCHES = 1
) (
    input logic                                             i_clk,
    input logic                                             i_rst_n,
    input logic                                             i_start,
    input logic                                             i_final,
    input logic                                             i_trial,
    input sym_desc_t                                        i_desc,
    input constellation_e                                   i_constellation,
    input logic           [NUM_BRANCHES-1:0]                i_h_set,
    input logic           [NUM_BRANCHES-1:0][EST_EXP_W-1:0] i_est_exp,
    input logic           [             3:0]                i_avg_shift,
    input logic                                             i_noise_clear,
    input logic           [NUM_BRANCHES-1:0]                i_branch_ok,
    input logic                                             o_busy,
    input logic                                             o_done,
    input tm_req_t        [NUM_BRANCHES-1:0]                o_tm_req,
    input tm_rsp_t        [NUM_BRANCHES-1:0]                i_tm_rsp,
    input logic           [NUM_BRANCHES-1:0]                i_rd_valid,
    input logic           [NUM_BRANCHES-1:0]                o_rd_ready,
    input cplx18_t        [NUM_BRANCHES-1:0]                i_rd_data,
    input logic           [            15:0]                o_mer,
    input logic           [       TAG_W-1:0]                o_mer_tag,
    input logic                                             o_mer_valid,
    input logic           [            39:0]                o_dec_err
);
  vb_unit_job job;
  vb_unit_job last;
  vb_read_tracker reads[NUM_BRANCHES];
  bit in_reset;
  bit clear_pending;

  initial for (int b = 0; b < NUM_BRANCHES; b++) reads[b] = new($sformatf("%m"));

  always @(posedge i_clk) begin
    longint cycle;
    cycle = longint'($time / 2);
    if (!i_rst_n) begin
      if (!in_reset) void'(vb_probes::open(JOB_RESET, $sformatf("%m"), cycle));
      in_reset = 1'b1;
      clear_pending = 1'b0;
      job = null;
      last = null;
      for (int b = 0; b < NUM_BRANCHES; b++) reads[b].groups.delete();
    end else begin
      in_reset = 1'b0;
      if (i_noise_clear && !o_busy) clear_pending = 1'b1;
      if (i_start) begin
        vb_probes::abandon(job, cycle);
        job = vb_probes::open(JOB_EQ, $sformatf("%m"), cycle);
        job.desc = i_desc;
        job.final_pass = i_final;
        job.trial = i_trial;
        job.constellation = int'(i_constellation);
        job.avg_shift = int'(i_avg_shift);
        job.noise_clear = clear_pending;
        for (int b = 0; b < NUM_BRANCHES; b++) begin
          job.set[b] = i_h_set[b];
          job.est_exp[b] = int'($signed(i_est_exp[b]));
          job.branch_ok[b] = i_branch_ok[b];
        end
        clear_pending = 1'b0;
      end
      for (int b = 0; b < NUM_BRANCHES; b++) begin
        reads[b].request(o_tm_req[b]);
        reads[b].response(i_tm_rsp[b], job, b, cycle);
        if (i_rd_valid[b] && o_rd_ready[b] && job != null) job.carriers[b].push_back(i_rd_data[b]);
      end
      if (o_mer_valid) begin
        if (job == null) job = last;
        if (job != null) begin
          job.mer = int'(o_mer);
          job.mer_tag = int'(o_mer_tag);
          job.mer_seen = 1'b1;
        end
        if (job == last) job = null;
      end
      if (o_done && job != null) begin
        if (i_desc !== job.desc)
          $display(
              "probe %m: descriptor of tag %0d changed during the job, now tag %0d mode %0d",
              job.desc.tag,
              i_desc.tag,
              i_desc.mode
          );
        job.end_cycle = cycle;
        job.dec_err = longint'(o_dec_err);
        last = job;
        job = null;
      end

      // The model takes a final pass once its MER is in
      if (last != null && (last.mer_seen || !last.final_pass || cycle > last.end_cycle + 64))
        vb_probes::close(last, last.end_cycle);
    end
  end
endmodule

module vb_pilot_probe
  import vb_pkg::*;
  import vb_model_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_start_ext,
    input logic                    o_ext_done,
    input logic signed [EXP_W-1:0] i_exp,
    input logic signed [      5:0] i_ref_scale,
    input sym_desc_t               i_desc,
    input logic        [      1:0] i_ext_phase,
    input logic                    i_ext_data,
    input logic        [     15:0] i_cpe,
    input logic        [     27:0] i_ramp,
    input tm_req_t                 o_tm_req,
    input tm_rsp_t                 i_tm_rsp,
    input logic                    o_pilot_valid,
    input logic                    i_pilot_ready,
    input grid_pilot_t             o_pilot,
    input logic                    o_data_valid,
    input logic                    i_data_ready,
    input cplx18_t                 o_data
);
  vb_unit_job job;
  vb_read_tracker reads = new($sformatf("%m"));
  bit in_reset;

  always @(posedge i_clk) begin
    longint cycle;
    cycle = longint'($time / 2);
    if (!i_rst_n) begin
      if (!in_reset) void'(vb_probes::open(JOB_RESET, $sformatf("%m"), cycle));
      in_reset = 1'b1;
      job = null;
      reads.groups.delete();
    end else begin
      in_reset = 1'b0;
      if (i_start_ext) begin
        vb_probes::abandon(job, cycle);
        job = vb_probes::open(JOB_EXTRACT, $sformatf("%m"), cycle);
        job.desc = i_desc;
        job.ext_data = i_ext_data;
        job.ext_phase = int'(i_ext_phase);
        job.cpe = int'(i_cpe);
        job.ramp = int'(i_ramp);
        job.exponent = int'(i_exp);
        job.ref_scale = int'(i_ref_scale);
      end
      if (job != null && o_tm_req.valid && !o_tm_req.write && job.memory[0].size() == 0)
        job.set[0] = o_tm_req.set;
      reads.request(o_tm_req);
      reads.response(i_tm_rsp, job, 0, cycle);
      if (job != null && o_data_valid && i_data_ready) job.carriers[0].push_back(o_data);
      if (job != null && o_pilot_valid && i_pilot_ready) job.pilots.push_back(o_pilot);
      if (o_ext_done && job != null) begin
        vb_probes::close(job, cycle);
        job = null;
      end
    end
  end
endmodule

module vb_tint_probe
  import vb_pkg::*;
  import vb_model_pkg::*;
(
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_start_store,
    input sym_desc_t   i_store_desc,
    input logic        i_pilot_valid,
    input logic        o_pilot_ready,
    input grid_pilot_t i_pilot,
    input logic        o_store_idle,
    input logic        i_start_interp,
    input sym_desc_t   i_target_desc,
    input est_mode_e   i_est_mode,
    input logic        o_interp_done,
    input logic        o_target_missing,
    input logic        o_grid_valid,
    input logic        i_grid_ready,
    input grid_value_t o_grid
);
  vb_unit_job store;
  vb_unit_job interp;
  bit in_reset;

  always @(posedge i_clk) begin
    longint cycle;
    cycle = longint'($time / 2);
    if (!i_rst_n) begin
      if (!in_reset) void'(vb_probes::open(JOB_RESET, $sformatf("%m"), cycle));
      in_reset = 1'b1;
      store = null;
      interp = null;
    end else begin
      in_reset = 1'b0;

      // A store job ends at the next store or interpolation job. The model
      // runs it before that job, so a pilot stored later is reported.
      if (i_start_store || i_start_interp) vb_probes::close(store, cycle);
      if (i_start_store) begin
        store = vb_probes::open(JOB_STORE, $sformatf("%m"), cycle);
        store.desc = i_store_desc;
      end
      if (store != null && i_pilot_valid && o_pilot_ready) begin
        if (store.closed) begin
          vb_probes::late++;
          if (vb_probes::late <= 4)
            $display(
                "MODEL MISMATCH: %s: pilot stored at cycle %0d after the next job started",
                store.describe(),
                cycle
            );
        end
        store.pilots.push_back(i_pilot);
      end

      if (i_start_interp) begin
        vb_probes::abandon(interp, cycle);
        interp = vb_probes::open(JOB_INTERP, $sformatf("%m"), cycle);
        interp.desc = i_target_desc;
        interp.est_mode = i_est_mode;
      end
      if (interp != null && o_grid_valid && i_grid_ready) interp.grid.push_back(o_grid);
      if (interp != null && o_interp_done) begin
        interp.target_missing = o_target_missing;
        vb_probes::close(interp, cycle);
        interp = null;
      end
    end
  end
endmodule

module vb_fint_probe
  import vb_pkg::*;
  import vb_model_pkg::*;
(
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic                           i_start,
    input fft_mode_e                      i_mode,
    input est_mode_e                      i_est_mode,
    input logic        [             1:0] i_pilot_phase,
    input logic signed [FFT_LOG2_MAX-1:0] i_tau_c,
    input logic                           i_tm_set,
    input logic                           o_done,
    input logic                           i_grid_valid,
    input logic                           o_grid_ready,
    input grid_value_t                    i_grid,
    input tm_req_t                        o_tm_req
);
  vb_unit_job job;
  bit in_reset;

  always @(posedge i_clk) begin
    longint cycle;
    cycle = longint'($time / 2);
    if (!i_rst_n) begin
      if (!in_reset) void'(vb_probes::open(JOB_RESET, $sformatf("%m"), cycle));
      in_reset = 1'b1;
      job = null;
    end else begin
      in_reset = 1'b0;
      if (i_start) begin
        vb_probes::abandon(job, cycle);
        job = vb_probes::open(JOB_FINT, $sformatf("%m"), cycle);
        job.mode = i_mode;
        job.est_mode = i_est_mode;
        job.pilot_phase = int'(i_pilot_phase);
        job.tau_c = int'(i_tau_c);
        job.set[0] = i_tm_set;
      end
      if (job != null && i_grid_valid && o_grid_ready) job.grid.push_back(i_grid);
      if (job != null && o_tm_req.valid && o_tm_req.write) begin
        for (int lane = 0; lane < 4; lane++) begin
          job.memory[0][4*(job.mode == MODE_8K ? int'(o_tm_req.group) : int'(o_tm_req.group) % 512)+lane]
              = o_tm_req.wdata[lane];
        end
      end
      if (job != null && o_done) begin
        vb_probes::close(job, cycle);
        job = null;
      end
    end
  end
endmodule

module vb_fft_probe
  import vb_pkg::*;
  import vb_model_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_cap_valid,
    input cplx12_t                 i_cap_sample,
    input logic                    i_cap_start,
    input logic                    i_cap_half,
    input logic                    i_cap_abort,
    input logic                    o_cap_done,
    input logic                    i_start,
    input logic                    i_inverse,
    input fft_mode_e               i_mode,
    input logic                    i_src_sample,
    input logic                    i_src_half,
    input logic                    i_src_set,
    input logic                    o_done,
    input logic signed [EXP_W-1:0] o_exp,
    input logic                    o_result_set
);
  vb_unit_job capture;
  vb_unit_job job;
  bit in_reset;

  always @(posedge i_clk) begin
    longint cycle;
    cycle = longint'($time / 2);
    if (!i_rst_n) begin
      if (!in_reset) void'(vb_probes::open(JOB_RESET, $sformatf("%m"), cycle));
      in_reset = 1'b1;
      capture = null;
      job = null;
    end else begin
      in_reset = 1'b0;

      // The done flag is registered, so it comes in the cycle after the last
      // write. Close first, because the resampler can give a sample in that
      // cycle too, and it belongs to no window.
      if (o_cap_done && capture != null) begin
        vb_probes::close(capture, cycle);
        capture = null;
      end

      // An abort ends the capture and ignores a start or sample in its cycle
      if (i_cap_abort) begin
        vb_probes::abandon(capture, cycle);
        capture = null;
      end else begin
        if (i_cap_start) begin
          vb_probes::abandon(capture, cycle);
          capture = vb_probes::open(JOB_CAPTURE, $sformatf("%m"), cycle);
          capture.half = int'(i_cap_half);
          capture.mode = i_mode;
        end
        if (i_cap_valid && capture != null) begin
          capture.sample_re.push_back(int'(i_cap_sample.re));
          capture.sample_im.push_back(int'(i_cap_sample.im));
        end
      end

      if (i_start) begin
        vb_probes::abandon(job, cycle);
        job = vb_probes::open(JOB_FFT, $sformatf("%m"), cycle);
        job.inverse = i_inverse;
        job.mode = i_mode;
        job.src_sample = i_src_sample;
        job.half = int'(i_src_half);
        job.src_set = int'(i_src_set);
      end
      if (o_done && job != null) begin
        job.exponent   = int'(o_exp);
        job.result_set = int'(o_result_set);
        vb_probes::close(job, cycle);
        job = null;
      end
    end
  end
endmodule

module vb_ingress_probe
  import vb_pkg::*;
  import vb_model_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_valid,
    input cplx12_t                   i_sample,
    input logic signed [PHASE_W-1:0] i_cfo,
    input logic signed [       31:0] i_sfo,
    input logic                      o_valid,
    input cplx12_t                   o_sample
);
  vb_ingress_model model = new();
  longint pending_re[$];
  longint pending_im[$];
  string path = $sformatf("%m");

  // The resampler takes the rate offset with each input. The derotator adds
  // six cycles, and its phase takes the carrier offset as a resampled sample
  // enters it, so an output is turned with the carrier offset of six cycles
  // before it leaves.
  localparam int DEROTATOR_CYCLES = 6;
  int cfo_line[$];

  always @(posedge i_clk) begin
    cplx12_t expected;
    if (!i_rst_n) begin
      model.reset();
      pending_re.delete();
      pending_im.delete();
      cfo_line.delete();
    end else begin
      if (o_valid) begin
        vb_probes::corrected[path].push_back(o_sample);
        vb_probes::corrected_checked++;
        if (pending_re.size() == 0) begin
          vb_probes::corrected_mismatches++;
          if (vb_probes::corrected_mismatches <= 4)
            $display(
                "MODEL MISMATCH: %s: corrected sample at cycle %0d that the model did not give",
                path,
                $time / 2
            );
        end else begin
          expected = model.derotate(
            pending_re.pop_front(),
            pending_im.pop_front(),
            (cfo_line.size() > 0) ? cfo_line[0] : int'(i_cfo)
          );
          if (o_sample !== expected) begin
            vb_probes::corrected_mismatches++;
            if (vb_probes::corrected_mismatches <= 4)
              $display(
                  "MODEL MISMATCH: %s: corrected sample (%0d, %0d) at cycle %0d, model (%0d, %0d)",
                  path,
                  o_sample.re,
                  o_sample.im,
                  $time / 2,
                  expected.re,
                  expected.im
              );
          end
        end
      end
      if (i_valid) model.resample(i_sample, longint'(i_sfo), pending_re, pending_im);
      cfo_line.push_back(int'(i_cfo));
      if (cfo_line.size() > DEROTATOR_CYCLES) void'(cfo_line.pop_front());
    end
  end
endmodule

module vb_tapest_probe
  import vb_pkg::*;
  import vb_model_pkg::*;
(
    input logic                                               i_clk,
    input logic                                               i_rst_n,
    input logic                                               i_start,
    input logic        [                 1:0]                 i_op,
    input fft_mode_e                                          i_mode,
    input sym_desc_t                                          i_desc,
    input logic signed [           TAU_W-1:0]                 i_tau_c,
    input logic signed [           TAU_W-1:0]                 i_tau_c_1d,
    input est_mode_e                                          i_est_mode,
    input logic        [           TAP_W-1:0]                 i_tap_cap,
    input logic        [          ITER_W-1:0]                 i_iter_cap,
    input logic        [    SEARCH_WIN_W-1:0]                 i_search_win,
    input logic        [                15:0]                 i_thresh_start,
    input logic        [                15:0]                 i_thresh_fall,
    input logic        [                31:0]                 i_lse_thresh,
    input logic        [                15:0]                 i_dd_thresh_start,
    input logic        [                15:0]                 i_dd_thresh_fall,
    input logic        [                31:0]                 i_dd_lse_thresh,
    input logic        [                15:0]                 i_fallback_level,
    input logic        [                15:0]                 i_dd_fallback_level,
    input logic        [TBL_KERNEL_WORDS-1:0][    MANT_W-1:0] i_kernel,
    input logic        [  TBL_GAIN_WORDS-1:0][TBL_GAIN_W-1:0] i_gain,
    input logic                                               i_tm_rd_set,
    input logic                                               i_tm_wr_set,
    input logic                                               i_trial,
    input logic        [                11:0]                 i_alias_from,
    input logic                                               o_done,
    input tm_req_t                                            o_tm_req,
    input logic        [           TAP_W-1:0]                 o_search_taps,
    input logic                                               o_search_fallback
);
  vb_unit_job job;
  bit in_reset;

  always @(posedge i_clk) begin
    longint cycle;
    cycle = longint'($time / 2);
    if (!i_rst_n) begin
      if (!in_reset) void'(vb_probes::open(JOB_RESET, $sformatf("%m"), cycle));
      in_reset = 1'b1;
      job = null;
    end else begin
      in_reset = 1'b0;
      if (i_start) begin
        vb_probes::abandon(job, cycle);
        job = vb_probes::open(JOB_TAPEST, $sformatf("%m"), cycle);
        job.tap_op = int'(i_op);
        job.mode = i_mode;
        job.desc = i_desc;
        job.tau_c = int'(i_tau_c);
        job.tau_c_1d = int'(i_tau_c_1d);
        job.est_mode = i_est_mode;
        job.tap_cap = int'(i_tap_cap);
        job.iter_cap = int'(i_iter_cap);
        job.search_win = int'(i_search_win);
        // The full-density search takes the decision-directed threshold set
        if (i_op == 2'd1) begin
          job.thresh_start = int'(i_dd_thresh_start);
          job.thresh_fall  = int'(i_dd_thresh_fall);
          job.lse_thresh   = longint'(i_dd_lse_thresh);
          job.fallback_level = int'(i_dd_fallback_level);
        end else begin
          job.thresh_start = int'(i_thresh_start);
          job.thresh_fall  = int'(i_thresh_fall);
          job.lse_thresh   = longint'(i_lse_thresh);
          job.fallback_level = int'(i_fallback_level);
        end
        foreach (job.kernel[j]) job.kernel[j] = int'($signed(i_kernel[j]));
        foreach (job.gain[k]) job.gain[k] = int'(i_gain[k]);
        job.set[0] = i_tm_rd_set;
        job.wr_set = int'(i_tm_wr_set);
        job.trial = i_trial && i_op == 2'd3;
        job.alias_from = int'(i_alias_from);
      end
      if (job != null && o_tm_req.valid && o_tm_req.write) begin
        for (int lane = 0; lane < 4; lane++) begin
          job.memory[0][4*(job.mode == MODE_8K ? int'(o_tm_req.group) : int'(o_tm_req.group) % 512)+lane]
              = o_tm_req.wdata[lane];
        end
      end
      if (job != null && o_done) begin
        job.search_taps = int'(o_search_taps);
        job.search_fallback = o_search_fallback;
        vb_probes::close(job, cycle);
        job = null;
      end
    end
  end
endmodule

module vb_pilot_ls_probe
  import vb_pkg::*;
  import vb_model_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_start,
    input fft_mode_e                i_mode,
    input logic        [       3:0] i_sweeps,
    input logic signed [ EXP_W-1:0] i_cir_exp,
    input logic        [ TAP_W-1:0] i_tap_count,
    input logic                     o_done,
    input logic                     i_grid_valid,
    input logic                     o_grid_ready,
    input grid_value_t              i_grid,
    input logic                     o_value_wr,
    input logic        [       4:0] o_value_index,
    input cplx18_t                  o_value,
    input logic        [       9:0] o_pilot_count
);
  vb_unit_job job;
  bit in_reset;

  always @(posedge i_clk) begin
    longint cycle;
    cycle = longint'($time / 2);
    if (!i_rst_n) begin
      if (!in_reset) void'(vb_probes::open(JOB_RESET, $sformatf("%m"), cycle));
      in_reset = 1'b1;
      job = null;
    end else begin
      in_reset = 1'b0;
      if (i_start) begin
        vb_probes::abandon(job, cycle);
        job = vb_probes::open(JOB_PILOT_LS, $sformatf("%m"), cycle);
        job.mode = i_mode;
        job.sweeps = int'(i_sweeps);
        job.exponent = int'(i_cir_exp);
        job.tap_count = int'(i_tap_count);
      end
      if (job != null && i_grid_valid && o_grid_ready) job.grid.push_back(i_grid);
      if (job != null && o_value_wr) begin
        job.value_index.push_back(int'(o_value_index));
        job.value_written.push_back(o_value);
      end
      if (job != null && o_done) begin
        job.pilot_count = int'(o_pilot_count);
        vb_probes::close(job, cycle);
        job = null;
      end
    end
  end
endmodule

module vb_dd_probe
  import vb_pkg::*;
  import vb_model_pkg::*;
#(
    parameter int NUM_BRANCHES = 1
) (
    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic           [NUM_BRANCHES-1:0] i_start,
    input fft_mode_e                         i_mode,
    input constellation_e                    i_constellation,
    input logic           [       REL_W-1:0] i_rel_min,
    input logic           [NUM_BRANCHES-1:0] i_wr_set,
    input logic           [NUM_BRANCHES-1:0] o_done,
    input logic                              i_car_valid,
    input logic                              o_car_ready,
    input logic           [   CARRIER_W-1:0] i_car_carrier,
    input carrier_kind_e                     i_car_kind,
    input logic           [     2*OUT_W-1:0] i_car_decision,
    input logic           [       REL_W-1:0] i_car_rel,
    input cplx18_t        [NUM_BRANCHES-1:0] i_car_y,
    input cplx18_t        [NUM_BRANCHES-1:0] i_car_h,
    input tm_req_t        [NUM_BRANCHES-1:0] o_tm_req
);
  vb_unit_job job;
  bit in_reset;

  always @(posedge i_clk) begin
    longint cycle;
    out_carrier_t decision;
    cplx18_t values[MAX_BRANCHES];
    cycle = longint'($time / 2);
    if (!i_rst_n) begin
      if (!in_reset) void'(vb_probes::open(JOB_RESET, $sformatf("%m"), cycle));
      in_reset = 1'b1;
      job = null;
    end else begin
      in_reset = 1'b0;
      if (i_start[0]) begin
        vb_probes::abandon(job, cycle);
        job = vb_probes::open(JOB_DD, $sformatf("%m"), cycle);
        job.mode = i_mode;
        job.constellation = int'(i_constellation);
        job.rel_min = int'(i_rel_min);
        for (int b = 0; b < NUM_BRANCHES; b++) job.set[b] = i_wr_set[b];
      end
      if (job != null && i_car_valid && o_car_ready) begin
        decision.i = i_car_decision[OUT_W-1:0];
        decision.q = i_car_decision[2*OUT_W-1:OUT_W];
        decision.reliability = i_car_rel;
        job.stream_kinds.push_back(i_car_kind);
        job.stream_decisions.push_back(decision);
        for (int b = 0; b < NUM_BRANCHES; b++) begin
          job.carriers[b].push_back(i_car_y[b]);
          job.stream_h[b].push_back(i_car_h[b]);
        end
      end
      for (int b = 0; b < NUM_BRANCHES; b++) begin
        if (job != null && o_tm_req[b].valid && o_tm_req[b].write) begin
          for (int lane = 0; lane < 4; lane++) begin
            job.memory[b][4*(job.mode == MODE_8K ? int'(o_tm_req[b].group) : int'(o_tm_req[b].group) % 512)+lane]
                = o_tm_req[b].wdata[lane];
          end
        end
      end
      if (job != null && o_done[0]) begin
        vb_probes::close(job, cycle);
        job = null;
      end
    end
  end
endmodule

module vb_alias_result_probe
  import vb_model_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic o_alias_done,
    input logic o_alias_wins
);
  always @(posedge i_clk) begin
    vb_unit_job job;
    longint cycle;
    cycle = longint'($time / 2);
    if (i_rst_n && o_alias_done) begin
      job = vb_probes::open(JOB_ALIAS, $sformatf("%m"), cycle);
      job.alias_wins = o_alias_wins;
      vb_probes::close(job, cycle);
    end
  end
endmodule

// Lock ratio of every measured symbol, written to lock_metric.txt in the run folder. The
// metric column is quality * 2^13 / power in units of LOCK_CTRL.THRESH, rounded down.
module vb_lock_probe
  import vb_pkg::*;
  import vb_loops_pkg::*;
#(
    parameter int NUM_BRANCHES = 1
) (
    input logic                                  i_clk,
    input logic                                  i_rst_n,
    input logic                                  i_done,
    input acq_state_e                            i_acq_state,
    input logic       [       TAG_W-1:0]         i_tag,
    input logic       [NUM_BRANCHES-1:0][31:0]   i_quality,
    input logic       [NUM_BRANCHES-1:0][31:0]   i_power,
    input logic       [NUM_BRANCHES-1:0]         i_branch_ok
);
  int file = 0;

  initial begin
    string folder;
    if ($value$plusargs("out=%s", folder)) file = $fopen({folder, "/lock_metric.txt"}, "w");
    if (file != 0) $fwrite(file, "cycle acq_state raw_tag branch quality power metric ok\n");
  end

  always @(posedge i_clk) begin
    if (i_rst_n && i_done && file != 0) begin
      for (int b = 0; b < NUM_BRANCHES; b++) begin
        longint metric;
        metric = (i_power[b] == 0) ? -1 : (longint'(i_quality[b]) * 8192) / longint'(i_power[b]);
        $fwrite(file, "%0d %0d %0d %0d %0d %0d %0d %0d\n", $time / 2, int'(i_acq_state),
                int'(i_tag), b, i_quality[b], i_power[b], metric, i_branch_ok[b]);
      end
    end
  end

  final if (file != 0) $fclose(file);
endmodule

// Probes of every instance, both builds
module vb_probe_binds;
  bind vb_eq vb_eq_probe #(
      .NUM_BRANCHES(NUM_BRANCHES)
  ) u_probe (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(i_start),
      .i_final(i_final),
      .i_trial(i_trial),
      .i_desc(i_desc),
      .i_constellation(i_constellation),
      .i_h_set(i_h_set),
      .i_est_exp(i_est_exp),
      .i_avg_shift(i_avg_shift),
      .i_noise_clear(i_noise_clear),
      .i_branch_ok(i_branch_ok),
      .o_busy(o_busy),
      .o_done(o_done),
      .o_tm_req(o_tm_req),
      .i_tm_rsp(i_tm_rsp),
      .i_rd_valid(i_rd_valid),
      .o_rd_ready(o_rd_ready),
      .i_rd_data(i_rd_data),
      .o_mer(o_mer),
      .o_mer_tag(o_mer_tag),
      .o_mer_valid(o_mer_valid),
      .o_dec_err(o_dec_err)
  );

  bind vb_pilot vb_pilot_probe u_probe (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start_ext(i_start_ext),
      .o_ext_done(o_ext_done),
      .i_exp(i_exp),
      .i_ref_scale(i_ref_scale),
      .i_desc(i_desc),
      .i_ext_phase(i_ext_phase),
      .i_ext_data(i_ext_data),
      .i_cpe(i_cpe),
      .i_ramp(i_ramp),
      .o_tm_req(o_tm_req),
      .i_tm_rsp(i_tm_rsp),
      .o_pilot_valid(o_pilot_valid),
      .i_pilot_ready(i_pilot_ready),
      .o_pilot(o_pilot),
      .o_data_valid(o_data_valid),
      .i_data_ready(i_data_ready),
      .o_data(o_data)
  );

  bind vb_tint vb_tint_probe u_probe (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start_store(i_start_store),
      .i_store_desc(i_store_desc),
      .i_pilot_valid(i_pilot_valid),
      .o_pilot_ready(o_pilot_ready),
      .i_pilot(i_pilot),
      .o_store_idle(o_store_idle),
      .i_start_interp(i_start_interp),
      .i_target_desc(i_target_desc),
      .i_est_mode(i_est_mode),
      .o_interp_done(o_interp_done),
      .o_target_missing(o_target_missing),
      .o_grid_valid(o_grid_valid),
      .i_grid_ready(i_grid_ready),
      .o_grid(o_grid)
  );

  bind vb_ingress vb_ingress_probe u_probe (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_sample(i_sample),
      .i_cfo(i_cfo),
      .i_sfo(i_sfo),
      .o_valid(o_valid),
      .o_sample(o_sample)
  );

  bind vb_fft vb_fft_probe u_probe (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_cap_valid(i_cap_valid),
      .i_cap_sample(i_cap_sample),
      .i_cap_start(i_cap_start),
      .i_cap_half(i_cap_half),
      .i_cap_abort(i_cap_abort),
      .o_cap_done(o_cap_done),
      .i_start(i_start),
      .i_inverse(i_inverse),
      .i_mode(i_mode),
      .i_src_sample(i_src_sample),
      .i_src_half(i_src_half),
      .i_src_set(i_src_set),
      .o_done(o_done),
      .o_exp(o_exp),
      .o_result_set(o_result_set)
  );

  bind vb_tapest vb_tapest_probe u_probe (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(i_start),
      .i_op(i_op),
      .i_mode(i_mode),
      .i_desc(i_desc),
      .i_tau_c(i_tau_c),
      .i_tau_c_1d(i_tau_c_1d),
      .i_est_mode(i_est_mode),
      .i_tap_cap(i_tap_cap),
      .i_iter_cap(i_iter_cap),
      .i_search_win(i_search_win),
      .i_thresh_start(i_thresh_start),
      .i_thresh_fall(i_thresh_fall),
      .i_lse_thresh(i_lse_thresh),
      .i_dd_thresh_start(i_dd_thresh_start),
      .i_dd_thresh_fall(i_dd_thresh_fall),
      .i_dd_lse_thresh(i_dd_lse_thresh),
      .i_fallback_level(i_fallback_level),
      .i_dd_fallback_level(i_dd_fallback_level),
      .i_kernel(i_kernel),
      .i_gain(i_gain),
      .i_tm_rd_set(i_tm_rd_set),
      .i_tm_wr_set(i_tm_wr_set),
      .i_trial(i_trial),
      .i_alias_from(i_alias_from),
      .o_done(o_done),
      .o_tm_req(o_tm_req),
      .o_search_taps(o_search_taps),
      .o_search_fallback(o_search_fallback)
  );

  bind vb_seq vb_alias_result_probe u_alias_result_probe (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .o_alias_done(o_alias_done),
      .o_alias_wins(o_alias_wins)
  );

  bind vb_tapest_pilot_ls vb_pilot_ls_probe u_probe (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(i_start),
      .i_mode(i_mode),
      .i_sweeps(i_sweeps),
      .i_cir_exp(i_cir_exp),
      .i_tap_count(i_tap_count),
      .o_done(o_done),
      .i_grid_valid(i_grid_valid),
      .o_grid_ready(o_grid_ready),
      .i_grid(i_grid),
      .o_value_wr(o_value_wr),
      .o_value_index(o_value_index),
      .o_value(o_value),
      .o_pilot_count(o_pilot_count)
  );

  bind vb_dd vb_dd_probe #(
      .NUM_BRANCHES(NUM_BRANCHES)
  ) u_probe (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(i_start),
      .i_mode(i_mode),
      .i_constellation(i_constellation),
      .i_rel_min(i_rel_min),
      .i_wr_set(i_wr_set),
      .o_done(o_done),
      .i_car_valid(i_car_valid),
      .o_car_ready(o_car_ready),
      .i_car_carrier(i_car_carrier),
      .i_car_kind(i_car_kind),
      .i_car_decision(i_car_decision),
      .i_car_rel(i_car_rel),
      .i_car_y(i_car_y),
      .i_car_h(i_car_h),
      .o_tm_req(o_tm_req)
  );

  bind vb_fint vb_fint_probe u_probe (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(i_start),
      .i_mode(i_mode),
      .i_est_mode(i_est_mode),
      .i_pilot_phase(i_pilot_phase),
      .i_tau_c(i_tau_c),
      .i_tm_set(i_tm_set),
      .o_done(o_done),
      .i_grid_valid(i_grid_valid),
      .o_grid_ready(o_grid_ready),
      .i_grid(i_grid),
      .o_tm_req(o_tm_req)
  );

  bind vb_loops vb_lock_probe #(
      .NUM_BRANCHES(NUM_BRANCHES)
  ) u_lock_probe (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_done(meas_done),
      .i_acq_state(acq_r),
      .i_tag(raw_tag),
      .i_quality(i_pilot_quality),
      .i_power(i_pilot_power),
      .i_branch_ok(branch_ok)
  );
endmodule
