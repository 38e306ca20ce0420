// Symbol sequencer
//
// Every window that starts while a sample-buffer half is free gets that half,
// and one that finds both halves owned is dropped whole. Captured symbols run
// the job list in capture order, one step at a time on every branch in
// lockstep, and a step ends when the slowest branch reports done. The output
// symbol is always the oldest one in the three-slot data delay. A stop or
// flush discards at once unless a symbol is on the output, and jobs already
// started drain before anything new starts. A list that the loops arm for an
// alias trial is equalized once more with the trial vector, and the two
// decision errors are compared at its first equalization.
module vb_seq
  import vb_pkg::*;
  import vb_seq_pkg::*;
#(
    parameter int NUM_BRANCHES = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Enable, stop and lock-loss flush
    input  logic i_enable,
    output logic o_stopped,
    input  logic i_flush,

    // Shadowed estimation fields
    input  est_mode_e                         i_est_mode,
    input  logic                              i_dd_enable,
    input  constellation_e                    i_constellation,
    input  logic           [       TAP_W-1:0] i_tap_cap,
    input  logic           [      ITER_W-1:0] i_iter_cap,
    input  logic           [SEARCH_WIN_W-1:0] i_search_win,
    input  logic           [            31:0] i_tap_thresh,
    input  logic           [            31:0] i_lse_thresh,
    input  logic           [            31:0] i_dd_tap_thresh,
    input  logic           [            31:0] i_dd_lse_thresh,
    input  logic           [   DD_CTRL_W-1:0] i_dd_ctrl,
    output est_mode_e                         o_est_mode,
    output logic                              o_dd_active,
    output constellation_e                    o_constellation,
    output logic           [       TAP_W-1:0] o_tap_cap,
    output logic           [      ITER_W-1:0] o_iter_cap,
    output logic           [SEARCH_WIN_W-1:0] o_search_win,
    output logic           [            31:0] o_tap_thresh,
    output logic           [            31:0] o_lse_thresh,
    output logic           [            31:0] o_dd_tap_thresh,
    output logic           [            31:0] o_dd_lse_thresh,
    output logic           [   DD_CTRL_W-1:0] o_dd_ctrl,

    // Windows and capture
    input  logic                         i_win_start,
    input  sym_desc_t                    i_win_desc,
    output logic                         o_cap_start,
    output logic                         o_cap_half,
    output logic                         o_cap_abort,
    input  logic      [NUM_BRANCHES-1:0] i_cap_done,
    output logic                         o_drop,

    // Measurement hand-off to the loops
    output logic                    o_meas_valid,
    output sym_desc_t               o_meas_desc,
    input  logic                    i_meas_ack,
    input  logic                    i_meas_keep,
    input  sym_desc_t               i_meas_desc,
    input  logic signed [TAU_W-1:0] i_tau_c,
    input  logic signed [TAU_W-1:0] i_tau_c_1d,
    output logic signed [TAU_W-1:0] o_fint_tau_c,
    output logic signed [TAU_W-1:0] o_tau_c_1d,

    // Transform jobs
    output logic      [NUM_BRANCHES-1:0]            o_fft_start,
    output logic                                    o_fft_inverse,
    output fft_mode_e                               o_fft_mode,
    output logic                                    o_fft_src_sample,
    output logic                                    o_fft_src_half,
    output logic      [NUM_BRANCHES-1:0]            o_fft_src_set,
    input  logic      [NUM_BRANCHES-1:0]            i_fft_done,
    input  logic      [NUM_BRANCHES-1:0]            i_fft_result_set,
    input  logic      [NUM_BRANCHES-1:0][EXP_W-1:0] i_fft_exp,

    // Transform-memory ownership
    input  tm_req_t [NUM_BRANCHES-1:0] i_pilot_tm_req,
    input  tm_req_t [NUM_BRANCHES-1:0] i_fint_tm_req,
    input  tm_req_t [NUM_BRANCHES-1:0] i_tapest_tm_req,
    input  tm_req_t [NUM_BRANCHES-1:0] i_dd_tm_req,
    input  tm_req_t [NUM_BRANCHES-1:0] i_eq_tm_req,
    output tm_req_t [NUM_BRANCHES-1:0] o_fft_tm_req,
    input  tm_rsp_t [NUM_BRANCHES-1:0] i_fft_tm_rsp,
    output tm_rsp_t [NUM_BRANCHES-1:0] o_pilot_tm_rsp,
    output tm_rsp_t [NUM_BRANCHES-1:0] o_tapest_tm_rsp,
    output tm_rsp_t [NUM_BRANCHES-1:0] o_dd_tm_rsp,
    output tm_rsp_t [NUM_BRANCHES-1:0] o_eq_tm_rsp,
    output logic    [NUM_BRANCHES-1:0] o_tm_rd_set,
    output logic    [NUM_BRANCHES-1:0] o_tm_wr_set,
    output logic    [NUM_BRANCHES-1:0][EST_EXP_W-1:0] o_est_exp,

    // Pilot unit
    output logic [NUM_BRANCHES-1:0] o_pilot_meas_start,
    input  logic [NUM_BRANCHES-1:0] i_pilot_meas_done,
    output logic [NUM_BRANCHES-1:0] o_pilot_ext_start,
    output logic                    o_pilot_ext_data,
    input  logic [NUM_BRANCHES-1:0] i_pilot_ext_done,

    // Time and frequency interpolation
    output logic [NUM_BRANCHES-1:0] o_tint_store_start,
    input  logic [NUM_BRANCHES-1:0] i_tint_store_idle,
    output logic [NUM_BRANCHES-1:0] o_tint_interp_start,
    input  logic [NUM_BRANCHES-1:0] i_tint_interp_done,
    output logic [NUM_BRANCHES-1:0] o_tint_write_start,
    input  logic [NUM_BRANCHES-1:0] i_tint_write_done,
    output logic [NUM_BRANCHES-1:0] o_tint_read_start,
    input  logic [NUM_BRANCHES-1:0] i_tint_read_done,
    output logic [      SLOT_W-1:0] o_tint_wr_slot,
    output logic [      SLOT_W-1:0] o_tint_rd_slot,
    output logic [NUM_BRANCHES-1:0] o_fint_start,
    input  logic [NUM_BRANCHES-1:0] i_fint_done,

    // Tap estimator
    output logic      [NUM_BRANCHES-1:0]            o_tapest_start,
    output tap_op_e                                 o_tapest_op,
    input  logic      [NUM_BRANCHES-1:0]            i_tapest_done,
    input  logic      [NUM_BRANCHES-1:0][TAP_W-1:0] i_tapest_taps,
    input  logic      [NUM_BRANCHES-1:0]            i_tapest_fallback,
    input  logic      [NUM_BRANCHES-1:0][TAP_W-1:0] i_tapest_count,
    output logic                                    o_tapest_values_1d,
    output logic      [                        3:0] o_values_sweeps,
    output logic                                    o_tapest_trial,
    output est_mode_e                               o_grid_est_mode,

    // Decision-directed pass and equalizer
    output logic [NUM_BRANCHES-1:0] o_dd_start,
    input  logic [NUM_BRANCHES-1:0] i_dd_done,
    output logic                    o_eq_start,
    output logic                    o_eq_final,
    output logic                    o_eq_trial,
    input  logic                    i_eq_done,
    input  logic [   DEC_ERR_W-1:0] i_eq_dec_err,

    // Alias trial
    input  logic i_alias_pending,
    input  logic i_alias_armed,
    output logic o_alias_done,
    output logic o_alias_wins,

    // Descriptors and status
    output sym_desc_t             o_cur_desc,
    output sym_desc_t             o_out_desc,
    output logic                  o_out_symbol,
    input  logic                  i_occ_clear,
    output logic                  o_occ_valid,
    output logic      [OCC_W-1:0] o_occ_last,
    output logic      [OCC_W-1:0] o_occ_peak
);

  localparam logic [NUM_BRANCHES-1:0] ALL_BRANCHES = '1;
  localparam logic [TAG_W-1:0] TAG_ONE = TAG_W'(1);
  localparam logic [TAG_W-1:0] TAG_STEP_MAX = TAG_W'(1 << (TAG_W - 1));
  localparam int EPOCH_LINKS = 3;
  localparam logic [TAG_W-1:0] TAG_NEAR_MAX = TAG_W'(3);
  localparam logic [3:0] SWEEPS_MAX = 4'd12;

  // Step engine
  seq_step_e step_r, step_nxt;
  logic issue_r, issue_nxt;
  logic step_complete;
  seq_step_e step_after;

  // Jobs of the step, one bit per unit and branch, and the equalizer
  localparam int JOB_W = 9 * NUM_BRANCHES + 1;
  logic [JOB_W-1:0] job_start;
  logic [JOB_W-1:0] job_done;
  logic jobs_left;
  logic jobs_drained_next;
  logic pend_ack_r, pend_ack_nxt;

  logic [NUM_BRANCHES-1:0] fft_start_r, fft_start_nxt;
  logic [NUM_BRANCHES-1:0] meas_start_r, meas_start_nxt;
  logic [NUM_BRANCHES-1:0] ext_start_r, ext_start_nxt;
  logic [NUM_BRANCHES-1:0] tint_start_r, tint_start_nxt;
  logic [NUM_BRANCHES-1:0] store_start_r, store_start_nxt;
  logic [NUM_BRANCHES-1:0] write_start_r, write_start_nxt;
  logic [NUM_BRANCHES-1:0] read_start_r, read_start_nxt;
  logic [NUM_BRANCHES-1:0] fint_start_r, fint_start_nxt;
  logic [NUM_BRANCHES-1:0] tap_start_r, tap_start_nxt;
  logic [NUM_BRANCHES-1:0] dd_start_r, dd_start_nxt;
  logic eq_start_r, eq_start_nxt;
  logic meas_valid_r, meas_valid_nxt;

  logic fft_inverse_r, fft_inverse_nxt;
  logic fft_src_sample_r, fft_src_sample_nxt;
  logic ext_data_r, ext_data_nxt;
  logic eq_final_r, eq_final_nxt;
  logic eq_trial_r, eq_trial_nxt;
  tap_op_e tap_op_r, tap_op_nxt;
  logic [NUM_CLIENTS-1:0] owner_r, owner_nxt, owner_next;

  // Per-branch results of the step list
  logic [NUM_BRANCHES-1:0] taps_grid_r, taps_grid_nxt;
  logic [NUM_BRANCHES-1:0] taps_dd_r, taps_dd_nxt;
  logic [NUM_BRANCHES-1:0] data_set_r, data_set_nxt;
  logic [NUM_BRANCHES-1:0] writer_mask;

  // Alias trial
  logic take_trial;
  logic trial_pend_r, trial_pend_nxt;
  logic [DEC_ERR_W-1:0] trial_err_r;
  logic alias_done_r, alias_done_nxt;
  logic alias_wins_r, alias_wins_nxt;

  // Sample-buffer halves and capture
  logic [1:0] half_owned;
  logic head_ready;
  logic head_half;
  sym_desc_t head_desc;
  logic window_accept;
  logic release_half;
  logic start_symbol;

  // Current symbol and data delay
  logic cur_half_r, cur_half_nxt;
  sym_desc_t cur_desc_r, cur_desc_nxt;
  fft_mode_e fft_mode_r, fft_mode_nxt;
  logic list_empty;
  logic delay_full;
  logic delay_push;
  logic delay_pop;
  logic out_select;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the frame fields of the head decide the shadow copy
  sym_desc_t delay_head_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  sym_desc_t out_desc;
  logic out_symbol;

  // Epoch links of the last stored symbols, newest in bit 0. A bit is set
  // when its symbol has the epoch of the one stored before it.
  logic [EPOCH_LINKS-1:0] epoch_link_r, epoch_link_nxt;
  logic [EPOCH_W-1:0] stored_epoch_r;
  logic stored_any_r;

  // Pilot phases of the epoch so far, and per stored symbol (newest at 0) its
  // tag, its phase and the epoch's phases up to and including it
  logic [3:0] epoch_mask_r, epoch_mask_nxt;
  logic [EPOCH_LINKS:0][TAG_W-1:0] stored_tag_r;
  logic [EPOCH_LINKS:0][1:0] stored_phase_r;
  logic [EPOCH_LINKS:0][3:0] stored_mask_r;
  logic [3:0] near_mask;
  logic grid_whole;
  logic grid_search;
  logic [NUM_BRANCHES-1:0] list_held;
  logic [NUM_BRANCHES-1:0] list_rejected_r, list_rejected_nxt;
  logic held_values;

  // Shadow copies that decide the list
  logic [TAP_W-1:0] tap_cap;
  logic dd_enable;
  logic signed [TAU_W-1:0] tau_c_grid;
  logic signed [TAU_W-1:0] tau_c_1d;
  logic centre_kept;
  logic signed [TAU_W-1:0] fint_tau_c_r;

  // Enable, stop and flush
  logic run_r, run_nxt;
  logic stop_pend_r, stop_pend_nxt;
  logic flush_pend_r, flush_pend_nxt;
  logic discard_req;
  logic discard_now;
  logic drained;

  // Occupancy
  logic occ_start;
  logic occ_abandon;

  // Estimate exponent
  logic [NUM_BRANCHES-1:0] interp_end;

  // Step completion
  assign job_start = {
    fft_start_nxt,
    meas_start_nxt,
    ext_start_nxt,
    tint_start_nxt,
    write_start_nxt,
    read_start_nxt,
    fint_start_nxt,
    tap_start_nxt,
    dd_start_nxt,
    eq_start_nxt
  };
  assign job_done = {
    i_fft_done,
    i_pilot_meas_done,
    i_pilot_ext_done,
    i_tint_interp_done,
    i_tint_write_done,
    i_tint_read_done,
    i_fint_done,
    i_tapest_done,
    i_dd_done,
    i_eq_done
  };

  vb_seq_jobs #(
      .WIDTH(JOB_W)
  ) u_jobs (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_load        (issue_r && !discard_now),
      .i_start       (job_start),
      .i_done        (job_done),
      .o_left        (jobs_left),
      .o_drained     (drained),
      .o_drained_next(jobs_drained_next)
  );

  assign step_complete = (step_r != STEP_IDLE) && !issue_r && !jobs_left &&
      !(pend_ack_r && !i_meas_ack) &&
      ((step_r != STEP_EXT_PILOT) || (i_tint_store_idle == ALL_BRANCHES)) &&
      (((step_r != STEP_VALUES_GRID) && (step_r != STEP_VALUES_1D)) || !i_alias_pending);

  // The output symbol (stored entry 3) has a whole grid when its epoch has
  // carried every pilot phase by it, or carries the rest in a stored symbol at
  // most three tags later. A writer further away passes on only the epoch's
  // earlier pilot. Otherwise vb_fint fills the missing phases by holding and a
  // search would commit images at multiples of N/12, so such a symbol runs no
  // search and sends no list to the placement.
  always_comb begin
    logic linked;
    near_mask = '0;
    linked = 1'b1;
    for (int k = EPOCH_LINKS - 1; k >= 0; k--) begin
      linked = linked && epoch_link_r[k];
      if (linked && ((stored_tag_r[k] - stored_tag_r[EPOCH_LINKS]) <= TAG_NEAR_MAX)) begin
        near_mask = near_mask | (4'h1 << stored_phase_r[k]);
      end
    end
  end

  assign grid_whole = &(stored_mask_r[EPOCH_LINKS] | near_mask);
  assign grid_search = (tap_cap != '0) && grid_whole;

  // Without a whole grid, a branch that still holds a tap list takes its
  // values from the symbol's own pilots and writes the vector. The list is
  // re-timed to the output symbol's window by vb_tapest. A list whose search
  // fell back stays rejected until a search commits again.
  for (genvar b = 0; b < NUM_BRANCHES; b++) begin : g_held
    assign list_held[b] = (i_tapest_count[b] != '0) && !list_rejected_r[b];
  end
  assign held_values = (tap_cap != '0) && !grid_whole && (list_held != '0);

  // The trial needs every branch's list, so that every branch holds a trial
  // estimate, and a search of this symbol for the loops to move
  assign take_trial = i_alias_armed && (taps_grid_r == ALL_BRANCHES) && grid_search;

  // Next step of the list
  always_comb begin
    step_after = STEP_IDLE;
    case (step_r)
      STEP_FFT_FIRST: step_after = STEP_MEAS;
      STEP_MEAS: step_after = STEP_MEAS_ACK;
      STEP_MEAS_ACK: step_after = i_meas_keep ? STEP_EXT_PILOT : STEP_IDLE;
      STEP_EXT_PILOT: step_after = delay_full ? STEP_INTERP : STEP_FFT_SECOND;
      STEP_INTERP:
      step_after = grid_search ? STEP_IFFT_GRID : (held_values ? STEP_VALUES_1D : STEP_EQ_OUT);
      STEP_IFFT_GRID: step_after = STEP_SEARCH_GRID;
      STEP_SEARCH_GRID: step_after = (o_est_mode == EST_1D) ? STEP_VALUES_1D : STEP_VALUES_GRID;
      STEP_VALUES_GRID, STEP_VALUES_1D:
      step_after = take_trial ? STEP_TRIAL_WRITE : STEP_WRITE_GRID;
      STEP_TRIAL_WRITE: step_after = STEP_TRIAL_FFT;
      STEP_TRIAL_FFT: step_after = STEP_TRIAL_EQ;
      STEP_TRIAL_EQ: step_after = STEP_WRITE_GRID;
      STEP_WRITE_GRID: step_after = STEP_FFT_H1;
      STEP_FFT_H1: step_after = grid_search ? STEP_REINTERP : STEP_EQ_OUT;
      STEP_REINTERP: step_after = dd_enable ? STEP_EQ_FIRST : STEP_EQ_OUT;
      STEP_EQ_FIRST: step_after = STEP_IFFT_DD;
      STEP_IFFT_DD: step_after = STEP_SEARCH_DD;
      STEP_SEARCH_DD: step_after = STEP_VALUES_DD;
      STEP_VALUES_DD: step_after = STEP_WRITE_DD;
      STEP_WRITE_DD: step_after = STEP_FFT_H2;
      STEP_FFT_H2: step_after = STEP_REINTERP_DD;
      STEP_REINTERP_DD: step_after = STEP_EQ_OUT;
      STEP_EQ_OUT: step_after = STEP_FFT_SECOND;
      STEP_FFT_SECOND: step_after = STEP_EXT_DATA;
      STEP_IDLE, STEP_EXT_DATA: step_after = STEP_IDLE;
      default: step_after = STEP_IDLE;
    endcase
  end

  // Windows are granted while running and not stopping
  assign window_accept = run_r && !stop_pend_r && !flush_pend_r &&
      !((step_r == STEP_IDLE) && !drained);
  assign start_symbol = (step_r == STEP_IDLE) && run_r && !discard_req && head_ready;
  assign release_half = step_complete && (((step_r == STEP_MEAS_ACK) && !i_meas_keep) ||
                                          (step_r == STEP_FFT_SECOND));
  assign discard_req = stop_pend_r || flush_pend_r;
  assign discard_now = discard_req && !((step_r == STEP_EQ_OUT) && !issue_r);

  // The capture takes its length from the transform mode in the grant cycle.
  // With no symbol held or running, the mode is that of the windows, so the
  // first window after a reset or a mode change is not captured at the
  // length of the old symbols, which would drop the windows during it.
  assign list_empty = (step_r == STEP_IDLE) && drained && (half_owned == '0);

  // Data delay and occupancy events at the end of a step
  assign delay_push = step_complete && (step_r == STEP_EXT_DATA);
  assign delay_pop = step_complete && (step_r == STEP_EQ_OUT);
  assign out_select = step_complete && (step_r == STEP_EXT_PILOT) && delay_full;
  assign occ_start = issue_r && (step_r == STEP_FFT_FIRST);
  assign occ_abandon = discard_now || (step_complete && (step_r == STEP_MEAS_ACK) && !i_meas_keep);

  // Branches that write a new estimate in a writer step
  always_comb begin
    writer_mask = '0;
    if ((step_r == STEP_INTERP) || (step_r == STEP_EQ_FIRST)) begin
      writer_mask = ALL_BRANCHES;
    end
    if ((step_r == STEP_WRITE_GRID) || (step_r == STEP_TRIAL_WRITE)) begin
      writer_mask = taps_grid_r;
    end
    if (step_r == STEP_REINTERP) begin
      writer_mask = ~taps_grid_r;
    end
    if (step_r == STEP_WRITE_DD) begin
      writer_mask = taps_grid_r | taps_dd_r;
    end
    if (step_r == STEP_REINTERP_DD) begin
      writer_mask = ~(taps_grid_r | taps_dd_r);
    end
  end

  always_comb begin
    step_nxt = step_r;
    issue_nxt = 1'b0;
    pend_ack_nxt = pend_ack_r && !i_meas_ack;
    fft_start_nxt = '0;
    meas_start_nxt = '0;
    ext_start_nxt = '0;
    tint_start_nxt = '0;
    store_start_nxt = '0;
    write_start_nxt = '0;
    read_start_nxt = '0;
    fint_start_nxt = '0;
    tap_start_nxt = '0;
    dd_start_nxt = '0;
    eq_start_nxt = 1'b0;
    meas_valid_nxt = 1'b0;
    fft_inverse_nxt = fft_inverse_r;
    fft_src_sample_nxt = fft_src_sample_r;
    ext_data_nxt = ext_data_r;
    eq_final_nxt = eq_final_r;
    eq_trial_nxt = eq_trial_r;
    trial_pend_nxt = trial_pend_r;
    alias_done_nxt = 1'b0;
    alias_wins_nxt = alias_wins_r;
    tap_op_nxt = tap_op_r;
    owner_nxt = owner_r;
    taps_grid_nxt = taps_grid_r;
    taps_dd_nxt = taps_dd_r;
    list_rejected_nxt = list_rejected_r;
    data_set_nxt = data_set_r;

    cur_half_nxt = cur_half_r;
    cur_desc_nxt = cur_desc_r;
    fft_mode_nxt = fft_mode_r;

    run_nxt = run_r;
    stop_pend_nxt = stop_pend_r || (run_r && !i_enable);
    flush_pend_nxt = flush_pend_r || (run_r && i_flush);

    // Transform results follow every finished transform
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      if (i_fft_done[b]) begin
        data_set_nxt[b] = i_fft_result_set[b];
      end
      if (i_tapest_done[b] && (step_r == STEP_SEARCH_GRID)) begin
        taps_grid_nxt[b] = (i_tapest_taps[b] != '0) && !i_tapest_fallback[b];
      end
      if (i_tapest_done[b] && ((step_r == STEP_SEARCH_GRID) || (step_r == STEP_SEARCH_DD)) &&
          (i_tapest_taps[b] != '0)) begin
        list_rejected_nxt[b] = i_tapest_fallback[b];
      end
      // A decision-directed fallback has replaced the grid list as well
      if (i_tapest_done[b] && (step_r == STEP_SEARCH_DD)) begin
        taps_dd_nxt[b] = (i_tapest_taps[b] != '0) && !i_tapest_fallback[b];
        if (i_tapest_fallback[b]) taps_grid_nxt[b] = 1'b0;
      end
    end

    // Start pulses, job parameters and owner at issue
    if (issue_r) begin
      case (step_r)
        STEP_FFT_FIRST: begin
          fft_start_nxt = ALL_BRANCHES;
          fft_inverse_nxt = 1'b0;
          fft_src_sample_nxt = 1'b1;
          owner_nxt = '0;
        end
        STEP_MEAS: begin
          meas_start_nxt = ALL_BRANCHES;
          owner_nxt = NUM_CLIENTS'(1) << CLIENT_PILOT;
        end
        STEP_MEAS_ACK: begin
          meas_valid_nxt = 1'b1;
          pend_ack_nxt = 1'b1;
          owner_nxt = '0;
        end
        STEP_EXT_PILOT, STEP_EXT_DATA: begin
          ext_start_nxt = ALL_BRANCHES;
          ext_data_nxt = (step_r == STEP_EXT_DATA);
          store_start_nxt = (step_r == STEP_EXT_PILOT) ? ALL_BRANCHES : '0;
          write_start_nxt = (step_r == STEP_EXT_DATA) ? ALL_BRANCHES : '0;
          owner_nxt = NUM_CLIENTS'(1) << CLIENT_PILOT;
        end
        STEP_INTERP, STEP_REINTERP, STEP_REINTERP_DD: begin
          tint_start_nxt = writer_mask;
          fint_start_nxt = writer_mask;
          owner_nxt = NUM_CLIENTS'(1) << CLIENT_FINT;
        end
        STEP_IFFT_GRID, STEP_IFFT_DD: begin
          fft_start_nxt = ALL_BRANCHES;
          fft_inverse_nxt = 1'b1;
          fft_src_sample_nxt = 1'b0;
          owner_nxt = '0;
        end
        STEP_TRIAL_FFT: begin
          fft_start_nxt = ALL_BRANCHES;
          fft_inverse_nxt = 1'b0;
          fft_src_sample_nxt = 1'b0;
          owner_nxt = '0;
        end
        STEP_FFT_H1: begin
          fft_start_nxt = taps_grid_r;
          fft_inverse_nxt = 1'b0;
          fft_src_sample_nxt = 1'b0;
          owner_nxt = '0;
        end
        STEP_FFT_H2: begin
          fft_start_nxt = taps_grid_r | taps_dd_r;
          fft_inverse_nxt = 1'b0;
          fft_src_sample_nxt = 1'b0;
          owner_nxt = '0;
        end
        STEP_SEARCH_GRID, STEP_SEARCH_DD: begin
          tap_start_nxt = ALL_BRANCHES;
          tap_op_nxt = (step_r == STEP_SEARCH_GRID) ? TAP_OP_SEARCH_GRID : TAP_OP_SEARCH_FULL;
          owner_nxt = NUM_CLIENTS'(1) << CLIENT_TAPEST;
        end
        STEP_VALUES_GRID: begin
          tap_start_nxt = taps_grid_r;
          tap_op_nxt = TAP_OP_VALUES;
          owner_nxt = NUM_CLIENTS'(1) << CLIENT_TAPEST;
        end
        // Tap values on the pilots that the store streams in one-dimensional mode.
        // The op is set although vb_tapest is not started, because the loops
        // take any tap start with TAP_OP_SEARCH_GRID as a new grid search and
        // would drop the list just found.
        STEP_VALUES_1D: begin
          tint_start_nxt = taps_grid_r;
          tap_start_nxt = taps_grid_r;
          tap_op_nxt = TAP_OP_VALUES;
          owner_nxt = NUM_CLIENTS'(1) << CLIENT_TAPEST;
        end
        STEP_VALUES_DD: begin
          tap_start_nxt = taps_dd_r;
          tap_op_nxt = TAP_OP_VALUES;
          owner_nxt = NUM_CLIENTS'(1) << CLIENT_TAPEST;
        end
        STEP_WRITE_GRID, STEP_WRITE_DD, STEP_TRIAL_WRITE: begin
          tap_start_nxt = writer_mask;
          tap_op_nxt = TAP_OP_WRITE;
          owner_nxt = NUM_CLIENTS'(1) << CLIENT_TAPEST;
        end
        STEP_EQ_FIRST: begin
          eq_start_nxt = 1'b1;
          eq_final_nxt = 1'b0;
          eq_trial_nxt = 1'b0;
          read_start_nxt = ALL_BRANCHES;
          dd_start_nxt = ALL_BRANCHES;
          owner_nxt = (NUM_CLIENTS'(1) << CLIENT_EQ) | (NUM_CLIENTS'(1) << CLIENT_DD);
        end
        STEP_EQ_OUT: begin
          eq_start_nxt = 1'b1;
          eq_final_nxt = 1'b1;
          eq_trial_nxt = 1'b0;
          read_start_nxt = ALL_BRANCHES;
          owner_nxt = NUM_CLIENTS'(1) << CLIENT_EQ;
        end
        STEP_TRIAL_EQ: begin
          eq_start_nxt = 1'b1;
          eq_final_nxt = 1'b0;
          eq_trial_nxt = 1'b1;
          read_start_nxt = ALL_BRANCHES;
          owner_nxt = NUM_CLIENTS'(1) << CLIENT_EQ;
        end
        STEP_FFT_SECOND: begin
          fft_start_nxt = ALL_BRANCHES;
          fft_inverse_nxt = 1'b0;
          fft_src_sample_nxt = 1'b1;
          owner_nxt = '0;
        end
        STEP_IDLE: owner_nxt = '0;
        default:   owner_nxt = '0;
      endcase
    end

    // Step completion and the decisions taken there
    if (step_complete) begin
      owner_nxt = '0;
      data_set_nxt = data_set_nxt ^ writer_mask;
      step_nxt = step_after;
      issue_nxt = (step_after != STEP_IDLE);
      if ((step_r == STEP_MEAS_ACK) && i_meas_keep) begin
        cur_desc_nxt = i_meas_desc;
      end
      if (step_r == STEP_TRIAL_EQ) begin
        trial_pend_nxt = 1'b1;
      end
      if ((step_r == STEP_INTERP) && !grid_search) begin
        taps_grid_nxt = held_values ? list_held : '0;
      end

      // The first equalization of the list as found settles the trial. A
      // symbol that is about to be discarded reports nothing.
      if (((step_r == STEP_EQ_FIRST) || (step_r == STEP_EQ_OUT)) && trial_pend_r) begin
        trial_pend_nxt = 1'b0;
        alias_done_nxt = !discard_req;
        alias_wins_nxt = (trial_err_r < i_eq_dec_err);
      end
    end

    if (list_empty) begin
      fft_mode_nxt = i_win_desc.mode;
    end

    // A new symbol enters the list
    if (start_symbol) begin
      step_nxt = STEP_FFT_FIRST;
      issue_nxt = 1'b1;
      cur_half_nxt = head_half;
      cur_desc_nxt = head_desc;
      fft_mode_nxt = head_desc.mode;
    end

    // Discard at once unless a symbol is on the output. Units already started
    // cannot be aborted, so their dones are still awaited before the next
    // start or grant, and their results are dropped.
    if (discard_now) begin
      step_nxt = STEP_IDLE;
      issue_nxt = 1'b0;
      fft_start_nxt = '0;
      meas_start_nxt = '0;
      ext_start_nxt = '0;
      tint_start_nxt = '0;
      store_start_nxt = '0;
      write_start_nxt = '0;
      read_start_nxt = '0;
      fint_start_nxt = '0;
      tap_start_nxt = '0;
      dd_start_nxt = '0;
      eq_start_nxt = 1'b0;
      meas_valid_nxt = 1'b0;
      pend_ack_nxt = 1'b0;
      trial_pend_nxt = 1'b0;
      alias_done_nxt = 1'b0;
      owner_nxt = owner_r;
      flush_pend_nxt = 1'b0;
      if (stop_pend_r) begin
        stop_pend_nxt = 1'b0;
        run_nxt = 1'b0;
      end
    end else if (!run_r && i_enable) begin
      run_nxt = 1'b1;
    end
  end

  // The owner of a discarded step keeps the port until its unit is done
  assign owner_next = ((step_nxt == STEP_IDLE) && jobs_drained_next) ? '0 : owner_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= STEP_IDLE;
      issue_r <= 1'b0;
      pend_ack_r <= 1'b0;
      fft_start_r <= '0;
      meas_start_r <= '0;
      ext_start_r <= '0;
      tint_start_r <= '0;
      store_start_r <= '0;
      write_start_r <= '0;
      read_start_r <= '0;
      fint_start_r <= '0;
      tap_start_r <= '0;
      dd_start_r <= '0;
      eq_start_r <= 1'b0;
      meas_valid_r <= 1'b0;
      fft_inverse_r <= 1'b0;
      fft_src_sample_r <= 1'b0;
      ext_data_r <= 1'b0;
      eq_final_r <= 1'b0;
      eq_trial_r <= 1'b0;
      trial_pend_r <= 1'b0;
      alias_done_r <= 1'b0;
      alias_wins_r <= 1'b0;
      tap_op_r <= TAP_OP_SEARCH_GRID;
      owner_r <= '0;
      taps_grid_r <= '0;
      taps_dd_r <= '0;
      list_rejected_r <= '0;
      data_set_r <= '0;
      cur_half_r <= 1'b0;
      fft_mode_r <= MODE_2K;
      run_r <= 1'b0;
      stop_pend_r <= 1'b0;
      flush_pend_r <= 1'b0;
    end else begin
      step_r <= step_nxt;
      issue_r <= issue_nxt;
      pend_ack_r <= pend_ack_nxt;
      fft_start_r <= fft_start_nxt;
      meas_start_r <= meas_start_nxt;
      ext_start_r <= ext_start_nxt;
      tint_start_r <= tint_start_nxt;
      store_start_r <= store_start_nxt;
      write_start_r <= write_start_nxt;
      read_start_r <= read_start_nxt;
      fint_start_r <= fint_start_nxt;
      tap_start_r <= tap_start_nxt;
      dd_start_r <= dd_start_nxt;
      eq_start_r <= eq_start_nxt;
      meas_valid_r <= meas_valid_nxt;
      fft_inverse_r <= fft_inverse_nxt;
      fft_src_sample_r <= fft_src_sample_nxt;
      ext_data_r <= ext_data_nxt;
      eq_final_r <= eq_final_nxt;
      eq_trial_r <= eq_trial_nxt;
      trial_pend_r <= trial_pend_nxt;
      alias_done_r <= alias_done_nxt;
      alias_wins_r <= alias_wins_nxt;
      tap_op_r <= tap_op_nxt;
      owner_r <= owner_next;
      taps_grid_r <= taps_grid_nxt;
      taps_dd_r <= taps_dd_nxt;
      list_rejected_r <= list_rejected_nxt;
      data_set_r <= data_set_nxt;
      cur_half_r <= cur_half_nxt;
      fft_mode_r <= fft_mode_nxt;
      run_r <= run_nxt;
      stop_pend_r <= stop_pend_nxt;
      flush_pend_r <= flush_pend_nxt;
    end
  end

  // Descriptors are payload and are qualified by the control state above
  always_ff @(posedge i_clk) begin
    cur_desc_r <= cur_desc_nxt;
  end

  // Epoch links and phases, shifted when a symbol's pilots are stored
  always_comb begin
    logic same_epoch;
    same_epoch = stored_any_r && (cur_desc_r.epoch == stored_epoch_r);
    epoch_link_nxt = epoch_link_r;
    epoch_mask_nxt = epoch_mask_r;
    if (step_complete && (step_r == STEP_EXT_PILOT)) begin
      epoch_link_nxt = {epoch_link_r[EPOCH_LINKS-2:0], same_epoch};
      epoch_mask_nxt = (same_epoch ? epoch_mask_r : 4'h0) | (4'h1 << cur_desc_r.pilot_phase);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || discard_now) begin
      epoch_link_r   <= '0;
      epoch_mask_r   <= '0;
      stored_mask_r  <= '0;
      stored_any_r   <= 1'b0;
      stored_epoch_r <= '0;
    end else begin
      epoch_link_r <= epoch_link_nxt;
      epoch_mask_r <= epoch_mask_nxt;
      if (step_complete && (step_r == STEP_EXT_PILOT)) begin
        stored_any_r   <= 1'b1;
        stored_epoch_r <= cur_desc_r.epoch;
        stored_mask_r  <= {stored_mask_r[EPOCH_LINKS-1:0], epoch_mask_nxt};
      end
    end
  end

  // Tags and phases are qualified by the links and the masks
  always_ff @(posedge i_clk) begin
    if (step_complete && (step_r == STEP_EXT_PILOT)) begin
      stored_tag_r   <= {stored_tag_r[EPOCH_LINKS-1:0], cur_desc_r.tag};
      stored_phase_r <= {stored_phase_r[EPOCH_LINKS-1:0], cur_desc_r.pilot_phase};
    end
  end

  // Trial error, read only while the trial is pending
  always_ff @(posedge i_clk) begin
    if (step_complete && (step_r == STEP_TRIAL_EQ)) begin
      trial_err_r <= i_eq_dec_err;
    end
  end

  vb_seq_delay u_delay (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (discard_now),
      .i_push      (delay_push),
      .i_push_desc (cur_desc_r),
      .i_pop       (delay_pop),
      .i_select    (out_select),
      .o_full      (delay_full),
      .o_wr_slot   (o_tint_wr_slot),
      .o_rd_slot   (o_tint_rd_slot),
      .o_head_desc (delay_head_desc),
      .o_out_desc  (out_desc),
      .o_out_symbol(out_symbol)
  );

  vb_seq_shadow u_shadow (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_copy         (out_select),
      .i_frame_sync   (delay_head_desc.frame_sync),
      .i_sym_in_frame (delay_head_desc.sym_in_frame),
      .i_est_mode     (i_est_mode),
      .i_dd_enable    (i_dd_enable),
      .i_constellation(i_constellation),
      .i_tap_cap      (i_tap_cap),
      .i_iter_cap     (i_iter_cap),
      .i_search_win   (i_search_win),
      .i_tap_thresh   (i_tap_thresh),
      .i_lse_thresh   (i_lse_thresh),
      .i_dd_tap_thresh(i_dd_tap_thresh),
      .i_dd_lse_thresh(i_dd_lse_thresh),
      .i_dd_ctrl      (i_dd_ctrl),
      .i_tau_c        (i_tau_c),
      .i_tau_c_1d     (i_tau_c_1d),
      .o_est_mode     (o_est_mode),
      .o_dd_enable    (dd_enable),
      .o_constellation(o_constellation),
      .o_tap_cap      (tap_cap),
      .o_iter_cap     (o_iter_cap),
      .o_search_win   (o_search_win),
      .o_tap_thresh   (o_tap_thresh),
      .o_lse_thresh   (o_lse_thresh),
      .o_dd_tap_thresh(o_dd_tap_thresh),
      .o_dd_lse_thresh(o_dd_lse_thresh),
      .o_dd_ctrl      (o_dd_ctrl),
      .o_tau_c        (tau_c_grid),
      .o_tau_c_1d     (tau_c_1d)
  );

  // Centre of every job, set when its step issues. An interpolation that
  // becomes the estimate takes the unclamped centre, in both modes, and so
  // does the own-pilot INTERP of a symbol whose grid is not whole. The clamp
  // only keeps a guard interval inside the grid search's span, and at a 1/4
  // guard it leaves a single path 172 samples (684 in 8K) off the centre.
  assign centre_kept = ((step_r == STEP_INTERP) && !grid_search) ||
      (step_r == STEP_REINTERP) || (step_r == STEP_REINTERP_DD);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fint_tau_c_r <= '0;
    end else if (issue_r) begin
      fint_tau_c_r <= centre_kept ? tau_c_1d : tau_c_grid;
    end
  end

  assign o_fint_tau_c = fint_tau_c_r;
  assign o_tau_c_1d = tau_c_1d;

  // Frequency interpolation leaves its estimate on the carrier scale
  assign interp_end = (step_complete && ((step_r == STEP_INTERP) || (step_r == STEP_REINTERP) ||
                                         (step_r == STEP_REINTERP_DD))) ? writer_mask : '0;

  vb_seq_exp #(
      .NUM_BRANCHES(NUM_BRANCHES)
  ) u_exp (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_step       (step_r),
      .i_mode       (fft_mode_r),
      .i_fft_done   (i_fft_done),
      .i_fft_exp    (i_fft_exp),
      .i_tapest_done(i_tapest_done),
      .i_tapest_taps(i_tapest_taps),
      .i_interp_end (interp_end),
      .o_est_exp    (o_est_exp)
  );

  vb_seq_occ u_occ (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_start  (occ_start),
      .i_abandon(occ_abandon),
      .i_end    (delay_push),
      .i_clear  (i_occ_clear),
      .o_valid  (o_occ_valid),
      .o_last   (o_occ_last),
      .o_peak   (o_occ_peak)
  );

  vb_seq_halves #(
      .NUM_BRANCHES(NUM_BRANCHES)
  ) u_halves (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_win_start   (i_win_start),
      .i_win_desc    (i_win_desc),
      .i_accept      (window_accept),
      .i_cap_done    (i_cap_done),
      .i_abort       (discard_req),
      .i_clear       (discard_now),
      .i_take        (start_symbol),
      .i_release     (release_half),
      .i_release_half(cur_half_r),
      .o_cap_start   (o_cap_start),
      .o_cap_half    (o_cap_half),
      .o_cap_abort   (o_cap_abort),
      .o_drop        (o_drop),
      .o_head_ready  (head_ready),
      .o_head_half   (head_half),
      .o_head_desc   (head_desc),
      .o_owned       (half_owned)
  );

  // Transform-memory mux per branch
  for (genvar b = 0; b < NUM_BRANCHES; b++) begin : g_branch
    tm_req_t [NUM_CLIENTS-1:0] client_req;
    /* verilator lint_off UNUSEDSIGNAL */
    // Frequency interpolation only writes, so its response is never used
    tm_rsp_t [NUM_CLIENTS-1:0] client_rsp;
    /* verilator lint_on UNUSEDSIGNAL */

    always_comb begin
      client_req[CLIENT_PILOT] = i_pilot_tm_req[b];
      client_req[CLIENT_FINT] = i_fint_tm_req[b];
      client_req[CLIENT_TAPEST] = i_tapest_tm_req[b];
      client_req[CLIENT_DD] = i_dd_tm_req[b];
      client_req[CLIENT_EQ] = i_eq_tm_req[b];
    end

    vb_seq_tm_mux #(
        .NUM_CLIENTS(NUM_CLIENTS)
    ) u_tm_mux (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_owner     (owner_r),
        .i_client_req(client_req),
        .o_tm_req    (o_fft_tm_req[b]),
        .i_tm_rsp    (i_fft_tm_rsp[b]),
        .o_client_rsp(client_rsp)
    );

    assign o_pilot_tm_rsp[b]  = client_rsp[CLIENT_PILOT];
    assign o_tapest_tm_rsp[b] = client_rsp[CLIENT_TAPEST];
    assign o_dd_tm_rsp[b]     = client_rsp[CLIENT_DD];
    assign o_eq_tm_rsp[b]     = client_rsp[CLIENT_EQ];
  end

  // Outputs
  // Stopped during reset too, so that no table RAM is enabled for the units
  // while their address registers still hold their power-up values
  assign o_stopped = !run_r || !i_rst_n;
  assign o_meas_valid = meas_valid_r;
  assign o_meas_desc = cur_desc_r;
  assign o_fft_start = fft_start_r;
  assign o_fft_inverse = fft_inverse_r;
  assign o_fft_mode = list_empty ? i_win_desc.mode : fft_mode_r;
  assign o_fft_src_sample = fft_src_sample_r;
  assign o_fft_src_half = cur_half_r;
  assign o_fft_src_set = data_set_r;
  assign o_tm_rd_set = data_set_r;
  assign o_tm_wr_set = ~data_set_r;
  assign o_pilot_meas_start = meas_start_r;
  assign o_pilot_ext_start = ext_start_r;
  assign o_pilot_ext_data = ext_data_r;
  assign o_tint_interp_start = tint_start_r;
  assign o_tint_store_start = store_start_r;
  assign o_tint_write_start = write_start_r;
  assign o_tint_read_start = read_start_r;
  assign o_fint_start = fint_start_r;
  assign o_tapest_start = tap_start_r;
  assign o_tapest_op = tap_op_r;
  assign o_tapest_values_1d = (step_r == STEP_VALUES_1D);

  // Values on a held list take every sweep the job allows. No search runs on
  // such a symbol, so the time is there, and only the continual pilots tell
  // apart two taps close to N/12 apart, which one sweep leaves far off.
  assign o_values_sweeps = grid_search ? o_dd_ctrl[11:8] : SWEEPS_MAX;
  assign o_tapest_trial = (step_r == STEP_TRIAL_WRITE);
  assign o_eq_trial = eq_trial_r;
  assign o_alias_done = alias_done_r;
  assign o_alias_wins = alias_wins_r;

  // The grid search of the one-dimensional mode runs on the two-dimensional
  // grid, so that an echo beyond Tu/12 is found at its own delay. A symbol on
  // the tap path whose grid is not whole is interpolated from its own pilots
  // instead of from a grid filled by holding. The tap values on own pilots
  // need the one-dimensional stream whatever the copied mode.
  always_comb begin
    o_grid_est_mode = o_est_mode;
    if ((step_r == STEP_INTERP) && (tap_cap != '0)) begin
      o_grid_est_mode = grid_whole ? EST_2D : EST_1D;
    end
    if (step_r == STEP_VALUES_1D) begin
      o_grid_est_mode = EST_1D;
    end
  end
  assign o_dd_start = dd_start_r;
  assign o_eq_start = eq_start_r;
  assign o_eq_final = eq_final_r;
  assign o_cur_desc = cur_desc_r;
  assign o_out_desc = out_desc;
  assign o_out_symbol = out_symbol;
  assign o_dd_active = dd_enable && (tap_cap != '0);
  assign o_tap_cap = tap_cap;

  // Checks
`ifndef SYNTHESIS
  logic [TAG_W-1:0] last_out_tag_r;
  logic last_out_valid_r;
  logic [TAG_W-1:0] out_tag_step;

  assign out_tag_step = out_desc.tag - last_out_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_out_valid_r <= 1'b0;
      last_out_tag_r   <= '0;
    end else if (delay_pop) begin
      last_out_valid_r <= 1'b1;
      last_out_tag_r   <= out_desc.tag;
    end
  end

  // Final passes against the symbols of the data delay, numbered in push
  // order, and the equalizer's busy span from a start through its done. These
  // mirror the properties proved on formal/out_once.
  logic [2:0] chk_pushed_r;
  logic [2:0] chk_head_r;
  logic [2:0] chk_selected_r;
  logic chk_selected_valid_r;
  logic chk_eq_busy_r;
  logic chk_eq_final_r;
  logic chk_final_open_r;
  sym_desc_t chk_eq_desc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_pushed_r         <= '0;
      chk_head_r           <= '0;
      chk_selected_r       <= '0;
      chk_selected_valid_r <= 1'b0;
      chk_eq_busy_r        <= 1'b0;
      chk_eq_final_r       <= 1'b0;
      chk_final_open_r     <= 1'b0;
      chk_eq_desc_r        <= '0;
    end else begin
      chk_pushed_r <= chk_pushed_r + 3'(delay_push);
      if (discard_now) begin
        chk_head_r <= chk_pushed_r + 3'(delay_push);
        chk_selected_valid_r <= 1'b0;
      end else begin
        if (delay_pop) begin
          chk_head_r <= chk_head_r + 1'b1;
        end
        if (out_select) begin
          chk_selected_r       <= chk_head_r;
          chk_selected_valid_r <= 1'b1;
        end
      end
      if (o_eq_start) begin
        chk_eq_busy_r  <= 1'b1;
        chk_eq_final_r <= o_eq_final;
        chk_eq_desc_r  <= out_desc;
      end else if (i_eq_done) begin
        chk_eq_busy_r <= 1'b0;
      end
      if (o_eq_start && o_eq_final) begin
        chk_final_open_r <= 1'b1;
      end else if (out_symbol) begin
        chk_final_open_r <= 1'b0;
      end
    end
  end

  ap_eq_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_eq_start |-> !chk_eq_busy_r)
  else $error("vb_seq: equalizer started while busy");

  ap_final_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_eq_start && o_eq_final |-> !chk_final_open_r)
  else $error("vb_seq: second final pass before the output symbol left the delay");

  ap_out_after_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_symbol |-> chk_final_open_r)
  else $error("vb_seq: output symbol left the delay without a final pass");

  ap_final_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_eq_start && o_eq_final |-> chk_selected_valid_r &&
                   (chk_selected_r == chk_head_r) && (chk_head_r != chk_pushed_r))
  else $error("vb_seq: final pass not on the oldest unsent symbol");

  ap_out_desc_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   chk_eq_busy_r && chk_eq_final_r |-> (out_desc == chk_eq_desc_r))
  else $error("vb_seq: output descriptor changed during the final pass");

  ap_cur_half_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (step_r != STEP_IDLE) |-> half_owned[cur_half_r] ||
                   (step_r == STEP_EXT_DATA))
  else $error("vb_seq: symbol in the job list without its half");

  ap_capture_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cap_start |-> i_win_desc.mode == o_fft_mode)
  else $error("vb_seq: window of another mode granted while symbols of the old mode are held");

  ap_output_tag_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   delay_pop && last_out_valid_r |->
                   out_tag_step inside {[TAG_ONE : TAG_STEP_MAX]})
  else $error("vb_seq: output tag %0d does not follow %0d", out_desc.tag, last_out_tag_r);

  // No half can be captured while a discarded job drains, so none can start
  ap_start_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_symbol |-> drained)
  else $error("vb_seq: symbol started while a discarded job drains");

  ap_trial_every_branch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   issue_r && (step_r == STEP_TRIAL_WRITE) |-> (taps_grid_r == ALL_BRANCHES))
  else $error("vb_seq: alias trial taken without a grid list on every branch");

  ap_trial_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (step_r == STEP_TRIAL_WRITE) |-> !i_alias_pending)
  else $error("vb_seq: alias trial taken while the loops still check the list");

  ap_whole_grid_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   issue_r && (step_r == STEP_INTERP) |-> (stored_tag_r[EPOCH_LINKS] == out_desc.tag))
  else $error("vb_seq: output tag %0d is not the stored symbol the grid rule reads", out_desc.tag);

  ap_search_whole_grid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   issue_r && (step_r == STEP_SEARCH_GRID) |-> grid_search)
  else $error("vb_seq: grid search on an output symbol without a whole grid");

  ap_held_values_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   issue_r && (step_r == STEP_VALUES_1D) && !grid_search |->
                   (taps_grid_r != '0) && ((taps_grid_r & ~list_held) == '0))
  else $error("vb_seq: own-pilot tap values for a branch without a held list");

  ap_values_1d_not_search :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_tapest_start != '0) && o_tapest_values_1d |-> o_tapest_op != TAP_OP_SEARCH_GRID)
  else $error("vb_seq: one-dimensional tap values started with the grid-search op");

  ap_one_step_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_r |-> drained && !pend_ack_r)
  else $error("vb_seq: step issued while the previous one still runs");
`endif

endmodule
