// Joint tap estimator of one branch
//
// A search scans the span of the impulse response for the strongest new peak
// above a falling threshold, takes its single-tap LS value and commits it only
// if subtracting the kernel lowers the residual energy of the span. It repeats
// until the tap cap, the LSE threshold, the iteration cap or a scan without a
// candidate stops it. The values job re-estimates every tap with the others
// removed, strongest first, and the write job turns the list into the sparse
// vector for the forward transform, or into the trial vector of an alias trial.
// A full-density search that starts from the grid estimate keeps the grid taps
// outside its span, with zero values for the values job to fill in. After a
// grid search that left no estimate it does not scan a span narrower than the
// grid span. In one-dimensional mode a search with a tap beyond the reach of
// the own-pilot interpolation does not fall back.
module vb_tapest
  import vb_pkg::*;
  import vb_seq_pkg::*;
  import vb_tapest_pkg::*;
(
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    // Job
    input  logic                                         i_start,
    input  tap_op_e                                      i_op,
    input  fft_mode_e                                    i_mode,
    input  sym_desc_t                                    i_desc,
    // Only the centres modulo N matter, so their sign bits are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic signed [       TAU_W-1:0]               i_tau_c,
    input  logic signed [       TAU_W-1:0]               i_tau_c_1d,
    /* verilator lint_on UNUSEDSIGNAL */
    input  est_mode_e                                    i_est_mode,
    input  logic        [       TAP_W-1:0]               i_tap_cap,
    input  logic        [      ITER_W-1:0]               i_iter_cap,
    input  logic        [SEARCH_WIN_W-1:0]               i_search_win,
    input  logic signed [       EXP_W-1:0]               i_exp,
    input  logic        [    THRESH_W-1:0]               i_thresh_start,
    input  logic        [    THRESH_W-1:0]               i_thresh_fall,
    input  logic        [LSE_THRESH_W-1:0]               i_lse_thresh,
    input  logic        [    THRESH_W-1:0]               i_dd_thresh_start,
    input  logic        [    THRESH_W-1:0]               i_dd_thresh_fall,
    input  logic        [LSE_THRESH_W-1:0]               i_dd_lse_thresh,
    input  logic        [  FALLBACK_W-1:0]               i_fallback_level,
    input  logic        [  FALLBACK_W-1:0]               i_dd_fallback_level,
    input  logic        [KERNEL_WORDS-1:0][KERNEL_W-1:0] i_kernel,
    input  logic        [  GAIN_WORDS-1:0][  GAIN_W-1:0] i_gain,
    input  logic                                         i_trial,
    input  logic        [     DELAY_W-2:0]               i_alias_from,
    input  logic                                         i_tm_rd_set,
    input  logic                                         i_tm_wr_set,
    output logic                                         o_busy,
    output logic                                         o_done,
    // Transform memory
    output tm_req_t                                      o_tm_req,
    input  tm_rsp_t                                      i_tm_rsp,
    // Search results
    output logic                                         o_search_done,
    output logic                                         o_search_grid,
    output logic        [       TAP_W-1:0]               o_search_taps,
    output logic        [      ITER_W-1:0]               o_iterations,
    output stop_e                                        o_stop,
    output logic        [       LSE_W-1:0]               o_lse,
    output logic                                         o_search_fallback,
    output logic                                         o_iter_valid,
    output logic                                         o_iter_commit,
    output logic        [     DELAY_W-1:0]               o_iter_delay,
    output cplx18_t                                      o_iter_value,
    output logic        [       LSE_W-1:0]               o_iter_lse,
    // Held list
    input  logic                                         i_clear,
    output logic        [       TAP_W-1:0]               o_tap_count,
    output logic signed [       EXP_W-1:0]               o_tap_exp,
    input  logic        [ TAP_INDEX_W-1:0]               i_tap_index,
    output logic        [     DELAY_W-1:0]               o_tap_delay,
    output cplx18_t                                      o_tap_value,
    input  logic                                         i_value_wr,
    input  logic        [ TAP_INDEX_W-1:0]               i_value_index,
    input  cplx18_t                                      i_value,
    // Snapshot
    input  logic                                         i_snap_req,
    output logic                                         o_snap_wr,
    output logic        [ TAP_INDEX_W-1:0]               o_snap_index,
    output logic        [     DELAY_W-1:0]               o_snap_delay,
    output cplx18_t                                      o_snap_value,
    output logic                                         o_snap_done,
    output logic        [       TAP_W-1:0]               o_snap_count,
    output logic signed [       EXP_W-1:0]               o_snap_exp
);

  localparam int GAIN_STAGES = 7;
  localparam int GAIN_STEP_W = GAIN_SHIFT_8K;
  localparam int GAIN_SLOPE_W = GAIN_W + GAIN_STEP_W + 2;
  localparam int PICK_STAGES = 2;
  localparam int GAIN_PRODUCT_W = MANT_W + GAIN_W + 1;

  typedef enum logic [4:0] {
    STATE_IDLE,
    STATE_SETUP,
    STATE_KEEP,
    STATE_SCAN,
    STATE_SCAN_WAIT,
    STATE_UPDATE,
    STATE_UPDATE_WAIT,
    STATE_WRITTEN_WAIT,
    STATE_MOVE,
    STATE_NEXT,
    STATE_PICK,
    STATE_PICK_WAIT,
    STATE_GAIN,
    STATE_VECTOR,
    STATE_FINISH
  } state_e;

  state_e                                        state_r;
  tap_op_e                                       op_r;

  // Span and caps of the job
  logic        [       DELAY_W-1:0]              delay_mask;
  logic        [        SPAN_W-1:0]              span_nxt;
  logic        [        SPAN_W-1:0]              span_r;
  logic        [       DELAY_W-1:0]              tau_c_r;
  logic        [       DELAY_W-1:0]              span_start_nxt;
  logic        [       DELAY_W-1:0]              span_start_r;
  logic        [               1:0]              scan_first_lane;
  logic        [       DELAY_W-1:0]              scan_first;
  logic        [         GROUP_W:0]              beats_r;
  logic        [         TAP_W-1:0]              tap_cap_r;
  logic                                          trial_r;
  logic        [       DELAY_W-1:0]              alias_from_r;
  logic        [        ITER_W-1:0]              iter_cap_r;

  // Thresholds of the job, on the carrier scale
  logic signed [         EXP_W-1:0]              exp_r;
  logic        [      THRESH_W-1:0]              start_r;
  logic        [      THRESH_W-1:0]              fall_r;
  logic        [  LSE_THRESH_W-1:0]              lse_thresh_r;
  logic        [   LSE_LIMIT_W-1:0]              lse_limit_r;
  logic        [    FALLBACK_W-1:0]              fallback_level_r;
  logic        [   LSE_LIMIT_W-1:0]              fallback_limit_r;
  logic                                          fallback;
  logic                                          fallback_r;
  fft_mode_e                                     mode_r;

  // Reach of a fallback's own-pilot interpolation
  logic                                          one_d_r;
  logic        [       DELAY_W-1:0]              centre_1d_r;
  logic        [       DELAY_W-1:0]              reach_mask;
  logic        [       DELAY_W-1:0]              reach_low;
  logic        [       DELAY_W-1:0]              reach_high;
  logic        [       DELAY_W-1:0]              commit_offset;
  logic        [       DELAY_W-1:0]              keep_distance;
  logic                                          commit_beyond;
  logic                                          keep_beyond;
  logic                                          beyond_r;

  // Search state
  logic        [      THRESH_W-1:0]              thresh_r;
  logic        [         MAG_W-1:0]              thresh_mant_r;
  // The product's top bits are zero and its low half is the truncated fraction
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [    2*THRESH_W+1:0]              thresh_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                          first_scan_r;
  logic        [        ITER_W-1:0]              iter_r;
  logic        [         TAP_W-1:0]              search_taps_r;
  logic        [         LSE_W-1:0]              lse_r;
  stop_e                                         stop_r;
  logic        [      HIST_MAX-1:0][DELAY_W-1:0] hist_r;
  logic        [    HIST_INDEX_W:0]              hist_count_r;

  // Held list
  tap_t        [       TAP_MAX-1:0]              taps_r;
  logic        [         TAP_W-1:0]              tap_count_r;
  logic                                          list_grid_r;
  logic signed [         EXP_W-1:0]              list_exp_r;
  list_tag_t                                     list_tag_r;
  logic        [       DELAY_W-1:0]              list_shift_r;
  logic                                          clear_pend_r;
  logic                                          list_clear;
  logic                                          snap_empty_req_r;
  logic                                          snap_empty_r;
  logic                                          vector_snap_done;
  logic        [         TAP_W-1:0]              vector_snap_count;
  logic                                          search_done_r;
  logic                                          search_grid_r;

  // Grid taps kept by a full-density search
  logic                                          estimate_r;
  logic                                          seed_r;
  logic                                          rejected_r;
  logic        [        SPAN_W-1:0]              grid_span;
  logic                                          narrow_skip;
  logic        [         TAP_W-1:0]              keep_limit;
  logic        [         TAP_W-1:0]              keep_next_r;
  logic                                          keep_valid_r;
  logic        [   TAP_INDEX_W-1:0]              keep_index_r;
  logic        [       DELAY_W-1:0]              keep_offset_r;
  logic        [       DELAY_W-1:0]              keep_delay_r;
  logic                                          keep_outside;
  logic        [       TAP_MAX-1:0]              keep_r;
  logic        [         TAP_W-1:0]              kept_r;
  logic                                          keep_done;
  logic                                          list_full;
  logic                                          move_r;
  logic        [         TAP_W-1:0]              move_read_r;
  logic        [         TAP_W-1:0]              move_write_r;
  logic                                          move_done;
  tap_t                                          first_tap_r;
  logic        [         TAP_W-1:0]              guard_count;

  // Re-estimation order
  logic        [       TAP_MAX-1:0]              visited_r;
  logic        [         TAP_W-1:0]              visits_r;
  logic        [         TAP_W-1:0]              pick_next_r;
  logic        [     PICK_STAGES:1]              pick_valid_r;
  logic        [   TAP_INDEX_W-1:0]              pick_index_r      [PICK_STAGES+1];
  logic        [        MANT_W-1:0]              pick_abs_re_r;
  logic        [        MANT_W-1:0]              pick_abs_im_r;
  logic                                          pick_open_r       [PICK_STAGES+1];
  logic        [         MAG_W-1:0]              pick_mag_r;
  logic                                          chosen_valid_r;
  logic        [   TAP_INDEX_W-1:0]              chosen_r;
  logic        [         MAG_W-1:0]              chosen_mag_r;

  // Gain pass
  logic        [         TAP_W-1:0]              gain_next_r;
  logic        [     GAIN_STAGES:1]              gain_valid_r;
  logic        [   TAP_INDEX_W-1:0]              gain_index_r      [GAIN_STAGES+1];
  cplx18_t                                       gain_value_r      [GAIN_STAGES+1];
  logic        [  GAIN_INDEX_W-1:0]              gain_word_r;
  logic        [  GAIN_INDEX_W-1:0]              gain_after_r;
  logic        [   GAIN_STEP_W-1:0]              gain_step_r       [            2];
  logic        [        GAIN_W-1:0]              gain_base_r       [            2];
  logic signed [          GAIN_W:0]              gain_diff_r;
  logic signed [  GAIN_SLOPE_W-1:0]              gain_slope_r;
  logic        [        GAIN_W-1:0]              gain_r;
  logic signed [GAIN_PRODUCT_W-1:0]              gain_re;
  logic signed [GAIN_PRODUCT_W-1:0]              gain_im;

  // Sub-units
  logic                                          recip_ready;
  logic        [       RECIP_W-1:0]              recip;
  logic                                          scan_start_r;
  logic        [         MAG_W-1:0]              scan_magnitude;
  logic        [         MAG_W-1:0]              pick_magnitude_r;
  logic                                          guard_ready;
  logic        [       BOUND_W-1:0]              guard_bound;
  logic                                          scan_done;
  logic                                          scan_found;
  logic        [       DELAY_W-1:0]              scan_delay;
  logic        [         LSE_W-1:0]              scan_energy;
  tm_req_t                                       scan_req;
  logic                                          update_start_r;
  logic        [       DELAY_W-1:0]              update_delay_r;
  cplx18_t                                       update_add_r;
  logic                                          update_computed;
  cplx18_t                                       update_value;
  logic signed [       DELTA_W-1:0]              update_delta;
  logic                                          update_decide_r;
  logic                                          update_commit_r;
  logic                                          update_written;
  tm_req_t                                       update_req;
  logic                                          vector_start_r;
  logic                                          vector_done;
  tm_req_t                                       vector_req;

  logic                                          commit;
  logic        [         LSE_W-1:0]              lse_after;
  logic                                          iter_valid_r;
  logic                                          iter_commit_r;
  logic        [       DELAY_W-1:0]              iter_delay_r;
  cplx18_t                                       iter_value_r;
  logic        [         LSE_W-1:0]              iter_lse_r;
  logic                                          done_r;

  // Span of the operation
  assign delay_mask = (mode_r == MODE_8K) ? DELAY_W'(FFT_N_MAX - 1) : DELAY_W'((FFT_N_MAX / 4) - 1);

  always_comb begin
    if ((i_op == TAP_OP_SEARCH_GRID) || ((i_op == TAP_OP_WRITE) && i_trial)) begin
      span_nxt = (i_mode == MODE_8K) ? SPAN_W'(SPAN_GRID_8K) : SPAN_W'(SPAN_GRID_2K);
    end else if (i_mode == MODE_8K) begin
      span_nxt = (i_search_win > SEARCH_WIN_W'(FFT_N_MAX)) ? SPAN_W'(FFT_N_MAX) : SPAN_W'(i_search_win);
    end else begin
      span_nxt = (i_search_win > SEARCH_WIN_W'(FFT_N_MAX / 4)) ? SPAN_W'(FFT_N_MAX / 4) :
                                                                 SPAN_W'(i_search_win);
    end
  end

  assign span_start_nxt = (tau_c_r - DELAY_W'(span_r >> 1)) & delay_mask;
  assign scan_first_lane = span_start_nxt[1:0] - 1'b1;
  assign scan_first = (span_start_r - 1'b1) & delay_mask;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      op_r         <= i_op;
      trial_r      <= (i_op == TAP_OP_WRITE) && i_trial;
      alias_from_r <= DELAY_W'(i_alias_from);
      exp_r        <= i_exp;
      span_r       <= span_nxt;
      tap_cap_r    <= (i_tap_cap > TAP_W'(TAP_MAX)) ? TAP_W'(TAP_MAX) : i_tap_cap;
      iter_cap_r   <= (i_iter_cap > ITER_W'(ITER_MAX)) ? ITER_W'(ITER_MAX) : i_iter_cap;
      mode_r       <= i_mode;
      one_d_r      <= (i_est_mode == EST_1D);
      centre_1d_r  <= DELAY_W'(i_tau_c_1d);
    end
    if (state_r == STATE_SETUP) begin
      beats_r <= (GROUP_W + 1)'(((SPAN_W + 1)'(scan_first_lane) + (SPAN_W + 1)'(span_r) +
                                 (SPAN_W + 1)'(5)) >> 2);
    end
  end

  // The span start is formed from the copies in the setup cycle, because the
  // centre and window ports settle too late for it in the start cycle
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      tau_c_r <= DELAY_W'(i_tau_c);
    end
    if (state_r == STATE_SETUP) begin
      span_start_r <= span_start_nxt;
    end
  end

  // The decision-directed search has its own thresholds
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      if (i_op == TAP_OP_SEARCH_FULL) begin
        start_r          <= i_dd_thresh_start;
        fall_r           <= i_dd_thresh_fall;
        lse_thresh_r     <= i_dd_lse_thresh;
        fallback_level_r <= i_dd_fallback_level;
      end else begin
        start_r          <= i_thresh_start;
        fall_r           <= i_thresh_fall;
        lse_thresh_r     <= i_lse_thresh;
        fallback_level_r <= i_fallback_level;
      end
    end
  end

  // LSE limit of the job, first needed after the first scan
  always_ff @(posedge i_clk) begin
    lse_limit_r      <= lse_limit(lse_thresh_r, exp_r);
    fallback_limit_r <= fallback_limit(fallback_level_r, exp_r, mode_r);
  end

  // Taps of the list beyond the reach of the own-pilot interpolation
  assign reach_mask = (mode_r == MODE_8K) ? DELAY_W'(FFT_N_MAX - 1) : DELAY_W'((FFT_N_MAX / 4) - 1);
  assign reach_low = (mode_r == MODE_8K) ? DELAY_W'(REACH_8K) : DELAY_W'(REACH_2K);
  assign reach_high = (mode_r == MODE_8K) ? DELAY_W'(FFT_N_MAX - REACH_8K) :
                                            DELAY_W'((FFT_N_MAX / 4) - REACH_2K);
  assign commit_offset = (update_delay_r - centre_1d_r) & reach_mask;
  assign keep_distance = (keep_delay_r - centre_1d_r) & reach_mask;
  assign commit_beyond = (commit_offset >= reach_low) && (commit_offset <= reach_high);
  assign keep_beyond = (keep_distance >= reach_low) && (keep_distance <= reach_high);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beyond_r <= 1'b0;
    end else if (state_r == STATE_SETUP) begin
      beyond_r <= 1'b0;
    end else begin
      if (keep_valid_r && keep_outside && keep_beyond) beyond_r <= 1'b1;
      if (state_r == STATE_UPDATE_WAIT && update_computed && commit && op_r != TAP_OP_VALUES &&
          commit_beyond) begin
        beyond_r <= 1'b1;
      end
    end
  end

  // Fallback of a search whose taps leave too much energy in the span
  assign fallback = (search_taps_r != '0) && (stop_r != STOP_LSE) && (fallback_level_r != '0) &&
      (LSE_LIMIT_W'(lse_r) >= fallback_limit_r) && !(one_d_r && beyond_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fallback_r <= 1'b0;
    end else if (state_r == STATE_SETUP && (op_r == TAP_OP_SEARCH_GRID || op_r == TAP_OP_SEARCH_FULL)) begin
      fallback_r <= 1'b0;
    end else if (state_r == STATE_FINISH &&
                 (op_r == TAP_OP_SEARCH_GRID || op_r == TAP_OP_SEARCH_FULL)) begin
      fallback_r <= fallback;
    end
  end

  // Job control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= STATE_IDLE;
    end else begin
      unique case (state_r)
        STATE_IDLE: begin
          if (i_start) state_r <= STATE_SETUP;
        end
        STATE_SETUP: begin
          unique case (op_r)
            TAP_OP_SEARCH_GRID, TAP_OP_SEARCH_FULL: begin
              if (tap_cap_r == '0 || iter_cap_r == '0 || span_r == '0 || narrow_skip) begin
                state_r <= STATE_FINISH;
              end else if (op_r == TAP_OP_SEARCH_FULL) begin
                state_r <= STATE_KEEP;
              end else begin
                state_r <= STATE_SCAN;
              end
            end
            TAP_OP_VALUES: state_r <= (tap_count_r == '0) ? STATE_FINISH : STATE_PICK;
            default: state_r <= STATE_VECTOR;
          endcase
        end
        STATE_KEEP: begin
          if (keep_done) state_r <= (kept_r >= tap_cap_r) ? STATE_FINISH : STATE_SCAN;
        end
        STATE_SCAN: state_r <= STATE_SCAN_WAIT;
        STATE_SCAN_WAIT: begin
          if (scan_done) state_r <= scan_found ? STATE_UPDATE : STATE_FINISH;
        end
        STATE_UPDATE: begin
          if (recip_ready) state_r <= STATE_UPDATE_WAIT;
        end
        STATE_UPDATE_WAIT: begin
          if (update_computed) begin
            state_r <= (commit || op_r == TAP_OP_VALUES) ? STATE_WRITTEN_WAIT : STATE_NEXT;
          end
        end
        STATE_WRITTEN_WAIT: begin
          if (update_written) begin
            if (op_r != TAP_OP_VALUES) begin
              state_r <= move_r ? STATE_MOVE : STATE_NEXT;
            end else if (visits_r == tap_count_r) begin
              state_r <= list_grid_r ? STATE_GAIN : STATE_FINISH;
            end else begin
              state_r <= STATE_PICK;
            end
          end
        end
        STATE_MOVE: begin
          if (move_done) state_r <= STATE_NEXT;
        end
        STATE_NEXT: begin
          if (list_full || LSE_LIMIT_W'(lse_r) < lse_limit_r || iter_r == iter_cap_r) begin
            state_r <= STATE_FINISH;
          end else begin
            state_r <= STATE_SCAN;
          end
        end
        STATE_PICK: begin
          if (pick_next_r == tap_count_r) state_r <= STATE_PICK_WAIT;
        end
        STATE_PICK_WAIT: begin
          if (pick_valid_r == '0 && !pick_open_r[0]) state_r <= STATE_UPDATE;
        end
        STATE_GAIN: begin
          if (gain_next_r == tap_count_r && gain_valid_r == '0) state_r <= STATE_FINISH;
        end
        STATE_VECTOR: begin
          if (vector_done) state_r <= STATE_FINISH;
        end
        STATE_FINISH: state_r <= STATE_IDLE;
        default: state_r <= STATE_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
    end else begin
      done_r <= (state_r == STATE_FINISH);
    end
  end

  assign o_busy = (state_r != STATE_IDLE) || done_r;
  assign o_done = done_r;

  // Reciprocal of the kernel centre
  vb_tapest_recip u_recip (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (i_start),
      .i_centre(i_kernel[KERNEL_HALF]),
      .o_ready (recip_ready),
      .o_recip (recip)
  );

  // Scan
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_start_r <= 1'b0;
    end else begin
      scan_start_r <= (state_r == STATE_SCAN);
    end
  end

  vb_tapest_scan u_scan (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (scan_start_r),
      .i_mode          (i_mode),
      .i_tm_set        (i_tm_rd_set),
      .i_first_group   (scan_first[DELAY_W-1:2]),
      .i_first_lane    (scan_first[1:0]),
      .i_beats         (beats_r),
      .i_span          (span_r),
      .i_thresh        (thresh_mant_r),
      .i_hist          (hist_r),
      .i_hist_count    (hist_count_r),
      .o_tm_req        (scan_req),
      .i_tm_rsp        (i_tm_rsp),
      .o_done          (scan_done),
      .o_found         (scan_found),
      .o_best_delay    (scan_delay),
      .o_best_magnitude(scan_magnitude),
      .o_energy        (scan_energy)
  );

  // Kernel update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      update_start_r <= 1'b0;
    end else begin
      update_start_r <= (state_r == STATE_UPDATE) && recip_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == STATE_SCAN_WAIT && scan_done) begin
      update_delay_r <= scan_delay;
      update_add_r   <= '0;
    end else if (state_r == STATE_PICK_WAIT) begin
      update_delay_r <= taps_r[chosen_r].delay;
      update_add_r   <= taps_r[chosen_r].value;
    end
  end

  // Tail bound of the taps committed so far. Kept grid taps have zero values
  // until the values job, so they add nothing to it.
  assign guard_count = (search_taps_r == '0) ? '0 : tap_count_r;

  vb_tapest_guard u_guard (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(update_start_r),
      .i_mode (i_mode),
      .i_delay(update_delay_r),
      .i_taps (taps_r),
      .i_count(guard_count),
      .o_ready(guard_ready),
      .o_bound(guard_bound)
  );

  always_ff @(posedge i_clk) begin
    if (state_r == STATE_SCAN_WAIT && scan_done) begin
      pick_magnitude_r <= scan_magnitude;
    end
  end

  assign commit = (update_delta < 0) && (BOUND_W'(pick_magnitude_r) > guard_bound);
  assign lse_after = LSE_W'($signed({1'b0, lse_r}) + (LSE_W + 1)'(update_delta));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      update_decide_r <= 1'b0;
      update_commit_r <= 1'b0;
    end else begin
      update_decide_r <= (state_r == STATE_UPDATE_WAIT) && update_computed;
      update_commit_r <= commit || (op_r == TAP_OP_VALUES);
    end
  end

  vb_tapest_update u_update (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (update_start_r),
      .i_mode      (i_mode),
      .i_tm_set    (i_tm_rd_set),
      .i_delay     (update_delay_r),
      .i_value_add (update_add_r),
      .i_span_start(span_start_r),
      .i_span      (span_r),
      .i_kernel    (i_kernel),
      .i_recip     (recip),
      .o_computed  (update_computed),
      .o_value     (update_value),
      .o_delta     (update_delta),
      .i_decide    (update_decide_r),
      .i_commit    (update_commit_r),
      .o_written   (update_written),
      .o_tm_req    (update_req),
      .i_tm_rsp    (i_tm_rsp)
  );

  // Search bookkeeping
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      iter_r        <= '0;
      search_taps_r <= '0;
      hist_count_r  <= '0;
      first_scan_r  <= 1'b0;
      stop_r        <= STOP_NONE;
    end else if (state_r == STATE_SETUP && op_r != TAP_OP_VALUES && op_r != TAP_OP_WRITE) begin
      iter_r        <= '0;
      search_taps_r <= '0;
      hist_count_r  <= '0;
      first_scan_r  <= 1'b1;
      stop_r        <= (tap_cap_r == '0) ? STOP_TAPS : (iter_cap_r == '0) ? STOP_ITERS : STOP_NONE;
    end else if (state_r == STATE_KEEP && keep_done && kept_r >= tap_cap_r) begin
      stop_r <= STOP_TAPS;
    end else if (state_r == STATE_SCAN_WAIT && scan_done) begin
      first_scan_r <= 1'b0;
      if (!scan_found) stop_r <= STOP_NONE;
    end else if (state_r == STATE_UPDATE_WAIT && update_computed && op_r != TAP_OP_VALUES) begin
      iter_r       <= iter_r + 1'b1;
      hist_count_r <= hist_count_r + 1'b1;
      if (commit) search_taps_r <= search_taps_r + 1'b1;
    end else if (state_r == STATE_NEXT) begin
      if (list_full) begin
        stop_r <= STOP_TAPS;
      end else if (LSE_LIMIT_W'(lse_r) < lse_limit_r) begin
        stop_r <= STOP_LSE;
      end else if (iter_r == iter_cap_r) begin
        stop_r <= STOP_ITERS;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == STATE_UPDATE_WAIT && update_computed && op_r != TAP_OP_VALUES) begin
      hist_r[hist_count_r[HIST_INDEX_W-1:0]] <= update_delay_r;
    end
  end

  // Threshold and LSE. The threshold falls on the carrier scale, and its
  // mantissa form for the scan is taken from the job's exponent.
  always_ff @(posedge i_clk) begin
    if (state_r == STATE_SETUP && op_r != TAP_OP_VALUES && op_r != TAP_OP_WRITE) begin
      thresh_r      <= start_r;
      thresh_mant_r <= mantissa_threshold(start_r, exp_r);
      lse_r         <= '0;
    end else if (state_r == STATE_SCAN_WAIT && scan_done && first_scan_r) begin
      lse_r <= scan_energy;
    end else if (state_r == STATE_UPDATE_WAIT && update_computed && commit &&
                 op_r != TAP_OP_VALUES) begin
      lse_r <= lse_after;
    end else if (state_r == STATE_NEXT) begin
      thresh_r      <= thresh_product[2*THRESH_W-1:THRESH_W];
      thresh_mant_r <= mantissa_threshold(thresh_product[2*THRESH_W-1:THRESH_W], exp_r);
    end
  end

  // Threshold times FALL, ready long before the next NEXT state
  vb_tapest_mul #(
      .A_W(THRESH_W + 1),
      .B_W(THRESH_W + 1)
  ) u_fall (
      .i_clk    (i_clk),
      .i_a      ($signed({1'b0, thresh_r})),
      .i_b      ($signed({1'b0, fall_r})),
      .o_product(thresh_product)
  );

  // Iteration record
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      iter_valid_r <= 1'b0;
    end else begin
      iter_valid_r <= (state_r == STATE_UPDATE_WAIT) && update_computed && (op_r != TAP_OP_VALUES);
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == STATE_UPDATE_WAIT && update_computed) begin
      iter_commit_r <= commit;
      iter_delay_r  <= update_delay_r;
      iter_value_r  <= update_value;
      iter_lse_r    <= commit ? lse_after : lse_r;
    end
  end

  // A clear that arrives during a job waits for its end, so the list of a
  // search that was running at a restart is dropped before anyone reads it
  assign list_clear = (state_r == STATE_IDLE) && (i_clear || clear_pend_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_pend_r <= 1'b0;
    end else if (list_clear) begin
      clear_pend_r <= 1'b0;
    end else if (i_clear) begin
      clear_pend_r <= 1'b1;
    end
  end

  // Held list
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tap_count_r <= '0;
      list_grid_r <= 1'b0;
      list_exp_r  <= '0;
    end else if (list_clear) begin
      tap_count_r <= '0;
    end else if (state_r == STATE_UPDATE_WAIT && update_computed && commit &&
                 op_r != TAP_OP_VALUES) begin
      if (search_taps_r == '0) begin
        if (kept_r == '0) tap_count_r <= TAP_W'(1);
        list_grid_r <= (op_r == TAP_OP_SEARCH_GRID);
        list_exp_r  <= exp_r;
      end else begin
        tap_count_r <= tap_count_r + 1'b1;
      end
    end else if (state_r == STATE_MOVE && move_done) begin
      tap_count_r <= kept_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == STATE_UPDATE_WAIT && update_computed && commit && op_r != TAP_OP_VALUES &&
        search_taps_r == '0) begin
      list_tag_r <= tag_of(i_desc);
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == STATE_UPDATE_WAIT && update_computed) begin
      if (op_r == TAP_OP_VALUES) begin
        taps_r[chosen_r].value <= update_value;
      end else if (commit) begin
        if (search_taps_r == '0) begin
          if (kept_r == '0) taps_r[0] <= '{delay: update_delay_r, value: update_value};
        end else begin
          taps_r[tap_count_r[TAP_INDEX_W-1:0]] <= '{delay: update_delay_r, value: update_value};
        end
      end
    end else if (state_r == STATE_MOVE) begin
      if (move_done) begin
        taps_r[kept_r[TAP_INDEX_W-1:0]] <= first_tap_r;
      end else if (keep_r[move_read_r[TAP_INDEX_W-1:0]]) begin
        taps_r[move_write_r[TAP_INDEX_W-1:0]] <= '{
            delay: taps_r[move_read_r[TAP_INDEX_W-1:0]].delay,
            value: '0
        };
      end
    end else if (gain_valid_r[GAIN_STAGES]) begin
      taps_r[gain_index_r[GAIN_STAGES]].value <= gain_value_r[GAIN_STAGES];
    end else if (i_value_wr) begin
      taps_r[i_value_index].value <= i_value;
    end
  end

  // A full-density search starts from the held list only while it is the
  // grid estimate of the symbol, which a grid search that committed taps and
  // did not fall back leaves behind
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      estimate_r <= 1'b0;
      seed_r     <= 1'b0;
    end else begin
      if (i_start) seed_r <= (i_op == TAP_OP_SEARCH_FULL) && estimate_r;
      if (list_clear) begin
        estimate_r <= 1'b0;
      end else if (state_r == STATE_SETUP &&
                   (op_r == TAP_OP_SEARCH_GRID || op_r == TAP_OP_SEARCH_FULL)) begin
        estimate_r <= 1'b0;
      end else if (state_r == STATE_FINISH && op_r == TAP_OP_SEARCH_GRID) begin
        estimate_r <= (search_taps_r != '0) && !fallback;
      end
    end
  end

  // A full-density search right after a grid search that left no estimate does
  // not scan a span narrower than the grid span, because its first commit would
  // drop every path outside that span. It commits nothing, so the branch keeps
  // H_interp.
  assign grid_span   = (mode_r == MODE_8K) ? SPAN_W'(SPAN_GRID_8K) : SPAN_W'(SPAN_GRID_2K);
  assign narrow_skip = (op_r == TAP_OP_SEARCH_FULL) && rejected_r && (span_r < grid_span);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rejected_r <= 1'b0;
    end else if (state_r == STATE_FINISH && op_r == TAP_OP_SEARCH_GRID) begin
      rejected_r <= (search_taps_r == '0) || fallback;
    end else if (state_r == STATE_FINISH && op_r == TAP_OP_SEARCH_FULL) begin
      rejected_r <= 1'b0;
    end
  end

  // List taps outside the span, one per cycle
  assign keep_limit   = seed_r ? tap_count_r : '0;
  assign keep_outside = SPAN_W'(keep_offset_r) >= span_r;
  assign keep_done    = (keep_next_r == keep_limit) && !keep_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      keep_next_r  <= '0;
      keep_valid_r <= 1'b0;
      kept_r       <= '0;
    end else begin
      keep_valid_r <= (state_r == STATE_KEEP) && (keep_next_r != keep_limit);
      if (state_r == STATE_SETUP) begin
        keep_next_r <= '0;
        kept_r      <= '0;
      end else begin
        if (state_r == STATE_KEEP && keep_next_r != keep_limit) keep_next_r <= keep_next_r + 1'b1;
        if (keep_valid_r && keep_outside) kept_r <= kept_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    keep_index_r  <= keep_next_r[TAP_INDEX_W-1:0];
    keep_offset_r <= (taps_r[keep_next_r[TAP_INDEX_W-1:0]].delay - span_start_r) & delay_mask;
    keep_delay_r  <= taps_r[keep_next_r[TAP_INDEX_W-1:0]].delay;
    if (keep_valid_r) keep_r[keep_index_r] <= keep_outside;
  end

  assign list_full =
      ((TAP_W + 1)'(kept_r) + (TAP_W + 1)'(search_taps_r)) == (TAP_W + 1)'(tap_cap_r);

  // The first commit of a search that keeps taps moves them to the front of
  // the list in order, with zero values, and then appends its own tap
  assign move_done = (move_read_r == tap_count_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      move_r       <= 1'b0;
      move_read_r  <= '0;
      move_write_r <= '0;
    end else if (state_r == STATE_UPDATE_WAIT && update_computed && commit &&
                 op_r != TAP_OP_VALUES && search_taps_r == '0 && kept_r != '0) begin
      move_r       <= 1'b1;
      move_read_r  <= '0;
      move_write_r <= '0;
    end else if (state_r == STATE_MOVE) begin
      if (move_done) begin
        move_r <= 1'b0;
      end else begin
        move_read_r <= move_read_r + 1'b1;
        if (keep_r[move_read_r[TAP_INDEX_W-1:0]]) move_write_r <= move_write_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == STATE_UPDATE_WAIT && update_computed) begin
      first_tap_r <= '{delay: update_delay_r, value: update_value};
    end
  end

  // The list stays in the timing of the symbol it was searched on. The read
  // port and the vector show it in the window of the symbol in i_desc, which
  // is a later window when a symbol without a whole grid reuses the list.
  always_ff @(posedge i_clk) begin
    list_shift_r <= list_tag_r.win_offset - i_desc.win_offset;
  end

  always_ff @(posedge i_clk) begin
    o_tap_delay <= (taps_r[i_tap_index].delay + list_shift_r) &
        ((i_mode == MODE_8K) ? DELAY_W'(FFT_N_MAX - 1) : DELAY_W'((FFT_N_MAX / 4) - 1));
    o_tap_value <= taps_r[i_tap_index].value;
  end

  // Strongest remaining tap, the lower index on a tie
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_next_r  <= '0;
      pick_valid_r <= '0;
      visited_r    <= '0;
      visits_r     <= '0;
    end else begin
      pick_valid_r <= {
        pick_valid_r[PICK_STAGES-1:1], state_r == STATE_PICK && pick_next_r != tap_count_r
      };
      if (state_r == STATE_SETUP) begin
        visited_r <= '0;
        visits_r  <= '0;
      end else if (state_r == STATE_PICK_WAIT && pick_valid_r == '0 && !pick_open_r[0]) begin
        visited_r[chosen_r] <= 1'b1;
        visits_r <= visits_r + 1'b1;
      end
      if (state_r == STATE_PICK) begin
        if (pick_next_r != tap_count_r) pick_next_r <= pick_next_r + 1'b1;
      end else begin
        pick_next_r <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    pick_index_r[0] <= pick_next_r[TAP_INDEX_W-1:0];
    pick_open_r[0]  <= 1'b0;
    pick_abs_re_r   <= abs18(taps_r[pick_next_r[TAP_INDEX_W-1:0]].value.re);
    pick_abs_im_r   <= abs18(taps_r[pick_next_r[TAP_INDEX_W-1:0]].value.im);
    pick_open_r[1]  <= !visited_r[pick_next_r[TAP_INDEX_W-1:0]];
    pick_index_r[1] <= pick_next_r[TAP_INDEX_W-1:0];
    pick_mag_r      <= mag_measure(pick_abs_re_r, pick_abs_im_r);
    pick_open_r[2]  <= pick_open_r[1];
    pick_index_r[2] <= pick_index_r[1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chosen_valid_r <= 1'b0;
    end else if (state_r == STATE_PICK && pick_next_r == '0) begin
      chosen_valid_r <= 1'b0;
    end else if (pick_valid_r[PICK_STAGES] && pick_open_r[PICK_STAGES] &&
                 (!chosen_valid_r || pick_mag_r > chosen_mag_r)) begin
      chosen_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_valid_r[PICK_STAGES] && pick_open_r[PICK_STAGES] &&
        (!chosen_valid_r || pick_mag_r > chosen_mag_r)) begin
      chosen_r     <= pick_index_r[PICK_STAGES];
      chosen_mag_r <= pick_mag_r;
    end
  end

  // Inverse interpolator gain of each grid tap
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gain_next_r  <= '0;
      gain_valid_r <= '0;
    end else begin
      gain_valid_r <= {
        gain_valid_r[GAIN_STAGES-1:1], state_r == STATE_GAIN && gain_next_r != tap_count_r
      };
      if (state_r == STATE_GAIN) begin
        if (gain_next_r != tap_count_r) gain_next_r <= gain_next_r + 1'b1;
      end else begin
        gain_next_r <= '0;
      end
    end
  end

  // Bin and position in the bin of the tap's distance from the centre. The
  // last word holds for every distance past it.
  always_ff @(posedge i_clk) begin
    logic [DELAY_W-1:0] distance;
    logic [DELAY_W-1:0] magnitude;
    logic [DELAY_W-1:0] word;
    logic [GAIN_STEP_W-1:0] step;
    distance = (taps_r[gain_next_r[TAP_INDEX_W-1:0]].delay - tau_c_r) & delay_mask;
    if (mode_r == MODE_8K) begin
      magnitude = distance[DELAY_W-1] ? DELAY_W'(-distance) : distance;
      word = magnitude >> GAIN_SHIFT_8K;
      step = GAIN_STEP_W'(magnitude);
    end else begin
      magnitude = distance[DELAY_W-3] ? (DELAY_W'(-distance) & delay_mask) : distance;
      word = magnitude >> GAIN_SHIFT_2K;
      step = GAIN_STEP_W'(magnitude[GAIN_SHIFT_2K-1:0]);
    end
    if (word >= DELAY_W'(GAIN_WORDS - 1)) begin
      gain_word_r    <= GAIN_INDEX_W'(GAIN_WORDS - 1);
      gain_after_r   <= GAIN_INDEX_W'(GAIN_WORDS - 1);
      gain_step_r[0] <= '0;
    end else begin
      gain_word_r    <= GAIN_INDEX_W'(word);
      gain_after_r   <= GAIN_INDEX_W'(word) + 1'b1;
      gain_step_r[0] <= step;
    end
    gain_index_r[1] <= gain_next_r[TAP_INDEX_W-1:0];
    gain_value_r[1] <= taps_r[gain_next_r[TAP_INDEX_W-1:0]].value;
    for (int stage = 2; stage <= GAIN_STAGES; stage++) begin
      gain_index_r[stage] <= gain_index_r[stage-1];
    end
    // The value waits for its gain, then the product replaces it
    for (int stage = 2; stage <= GAIN_STAGES - 3; stage++) begin
      gain_value_r[stage] <= gain_value_r[stage-1];
    end
    gain_value_r[GAIN_STAGES].re <= sat18(round_shift(48'(gain_re), 14));
    gain_value_r[GAIN_STAGES].im <= sat18(round_shift(48'(gain_im), 14));
  end

  // Inverse gain between the two words around the distance, rounded half up
  always_ff @(posedge i_clk) begin
    logic signed [GAIN_SLOPE_W-1:0] rounded;
    gain_base_r[0] <= i_gain[gain_word_r];
    gain_diff_r    <= $signed({1'b0, i_gain[gain_after_r]}) - $signed({1'b0, i_gain[gain_word_r]});
    gain_step_r[1] <= gain_step_r[0];
    gain_base_r[1] <= gain_base_r[0];
    gain_slope_r   <= GAIN_SLOPE_W'(gain_diff_r * $signed({1'b0, gain_step_r[1]}));
    if (mode_r == MODE_8K) begin
      rounded = (gain_slope_r + GAIN_SLOPE_W'(1 << (GAIN_SHIFT_8K - 1))) >>> GAIN_SHIFT_8K;
    end else begin
      rounded = (gain_slope_r + GAIN_SLOPE_W'(1 << (GAIN_SHIFT_2K - 1))) >>> GAIN_SHIFT_2K;
    end
    gain_r <= GAIN_W'($signed({1'b0, gain_base_r[1]}) + rounded);
  end

  vb_tapest_mul #(
      .A_W(MANT_W),
      .B_W(GAIN_W + 1)
  ) u_gain_re (
      .i_clk    (i_clk),
      .i_a      (gain_value_r[GAIN_STAGES-3].re),
      .i_b      ($signed({1'b0, gain_r})),
      .o_product(gain_re)
  );

  vb_tapest_mul #(
      .A_W(MANT_W),
      .B_W(GAIN_W + 1)
  ) u_gain_im (
      .i_clk    (i_clk),
      .i_a      (gain_value_r[GAIN_STAGES-3].im),
      .i_b      ($signed({1'b0, gain_r})),
      .o_product(gain_im)
  );

  // Tap vector
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vector_start_r <= 1'b0;
    end else begin
      vector_start_r <= (state_r == STATE_SETUP) && (op_r == TAP_OP_WRITE);
    end
  end

  // The trial write works out its tap indices from the setup cycle on, one
  // cycle before the span start register is written
  vb_tapest_vector u_vector (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (vector_start_r),
      .i_mode      (i_mode),
      .i_tm_set    (i_tm_wr_set),
      .i_snap_req  (i_snap_req && !trial_r),
      .i_trial     (trial_r),
      .i_span_start(span_start_nxt),
      .i_alias_from(alias_from_r),
      .i_shift     (list_shift_r),
      .i_taps      (taps_r),
      .i_count     (tap_count_r),
      .o_done      (vector_done),
      .o_tm_req    (vector_req),
      .o_snap_wr   (o_snap_wr),
      .o_snap_index(o_snap_index),
      .o_snap_delay(o_snap_delay),
      .o_snap_value(o_snap_value),
      .o_snap_done (vector_snap_done),
      .o_snap_count(vector_snap_count)
  );

  // A grid search that commits nothing or falls back writes no vector, so it
  // reports an empty list to a snapshot request taken at its start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_empty_req_r <= 1'b0;
      snap_empty_r     <= 1'b0;
      search_done_r    <= 1'b0;
    end else begin
      if (i_start) begin
        snap_empty_req_r <= i_snap_req && (i_op == TAP_OP_SEARCH_GRID);
      end
      snap_empty_r <= (state_r == STATE_FINISH) && snap_empty_req_r &&
          ((search_taps_r == '0) || fallback);
      search_done_r <= (state_r == STATE_FINISH) &&
          (op_r == TAP_OP_SEARCH_GRID || op_r == TAP_OP_SEARCH_FULL);
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == STATE_FINISH) search_grid_r <= (op_r == TAP_OP_SEARCH_GRID);
  end

  assign o_snap_done  = vector_snap_done || snap_empty_r;
  assign o_snap_count = snap_empty_r ? '0 : vector_snap_count;
  assign o_snap_exp   = list_exp_r + 1'b1;

  // Client port, one requester at a time
  always_comb begin
    if (scan_req.valid) begin
      o_tm_req = scan_req;
    end else if (update_req.valid) begin
      o_tm_req = update_req;
    end else begin
      o_tm_req = vector_req;
    end
  end

  assign o_search_done     = search_done_r;
  assign o_search_grid     = search_grid_r;
  assign o_search_taps     = search_taps_r;
  assign o_iterations      = iter_r;
  assign o_stop            = stop_r;
  assign o_lse             = lse_r;
  assign o_search_fallback = fallback_r;
  assign o_iter_valid      = iter_valid_r;
  assign o_iter_commit     = iter_commit_r;
  assign o_iter_delay      = iter_delay_r;
  assign o_iter_value      = iter_value_r;
  assign o_iter_lse        = iter_lse_r;
  assign o_tap_count       = tap_count_r;
  assign o_tap_exp         = list_exp_r;

  // Invariants
`ifndef SYNTHESIS
  logic [LSE_W-1:0] lse_seen_r;

  always_ff @(posedge i_clk) begin
    if (state_r == STATE_SCAN_WAIT && scan_done && first_scan_r) begin
      lse_seen_r <= scan_energy;
    end else if (iter_valid_r) begin
      lse_seen_r <= iter_lse_r;
    end
  end

  function automatic logic in_history(input logic [DELAY_W-1:0] delay);
    for (int entry = 0; entry < HIST_MAX; entry++) begin
      if ((HIST_INDEX_W + 1)'(entry) < hist_count_r && hist_r[entry] == delay) return 1'b1;
    end
    return 1'b0;
  endfunction

  ap_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy)
  else $error("vb_tapest: job started while one runs");

  ap_lse_never_rises :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) iter_valid_r |-> (iter_lse_r <= lse_seen_r))
  else $error("vb_tapest: LSE rose from one iteration to the next");

  ap_iteration_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r != STATE_IDLE && state_r != STATE_SETUP && op_r != TAP_OP_VALUES &&
       op_r != TAP_OP_WRITE) |-> (iter_r <= iter_cap_r))
  else $error("vb_tapest: iteration count above the cap");

  ap_tap_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r != STATE_IDLE && state_r != STATE_SETUP && op_r != TAP_OP_VALUES &&
       op_r != TAP_OP_WRITE) |-> (search_taps_r <= tap_cap_r))
  else $error("vb_tapest: tap count above the cap");

  // Values from the pilot job arrive only while this unit is idle
  ap_value_write_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_value_wr |-> !o_busy)
  else $error("vb_tapest: list value written during a job");

  ap_list_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == STATE_NEXT) |->
      ((TAP_W + 1)'(kept_r) + (TAP_W + 1)'(search_taps_r) <= (TAP_W + 1)'(tap_cap_r)))
  else $error("vb_tapest: kept and committed taps above the cap");

  ap_move_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == STATE_MOVE) |-> (move_write_r <= move_read_r) && (move_write_r <= kept_r))
  else $error("vb_tapest: kept taps moved out of order");

  ap_list_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tap_count_r <= TAP_W'(TAP_MAX))
  else $error("vb_tapest: held list above the limit");

  ap_pick_new :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == STATE_SCAN_WAIT && scan_done && scan_found) |-> !in_history(
      scan_delay
  ))
  else $error("vb_tapest: a committed or rejected delay was picked again");

  ap_guard_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) update_computed |-> guard_ready)
  else $error("vb_tapest: tail bound not ready at the decision");

  ap_fall_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == STATE_NEXT) |-> ($past(
      thresh_r
  ) == thresh_r) && ($past(
      thresh_r, 2
  ) == thresh_r))
  else $error("vb_tapest: threshold product taken before it settled");

  ap_one_requester :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {scan_req.valid, update_req.valid, vector_req.valid}
  ))
  else $error("vb_tapest: two client requests in one cycle");

  ap_fallback_with_taps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (search_done_r && fallback_r) |-> ((search_taps_r != '0) && (stop_r != STOP_LSE)))
  else $error("vb_tapest: fallback of a search without taps or stopped by its LSE");

  ap_one_snapshot_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(vector_snap_done && snap_empty_r))
  else $error("vb_tapest: empty and written snapshot reports together");

  // The list is re-estimated on the impulse response and written as a trial
  // only for the symbol it was searched on. An ordinary write may serve a
  // later symbol of the same mode and guard, shifted into its window.
  ap_list_own_symbol :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_start && (i_op == TAP_OP_VALUES || (i_op == TAP_OP_WRITE && i_trial)) &&
       tap_count_r != '0 && !list_clear) |-> (list_tag_r == tag_of(
      i_desc
  )))
  else $error("vb_tapest: list of tag %0d used for tag %0d", list_tag_r.tag, i_desc.tag);

  ap_list_same_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_start && i_op == TAP_OP_WRITE && tap_count_r != '0 && !list_clear) |->
      (list_tag_r.mode == i_desc.mode) && (list_tag_r.guard == i_desc.guard))
  else $error("vb_tapest: list of tag %0d written for tag %0d of another mode or guard",
              list_tag_r.tag, i_desc.tag);

  ap_clear_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) list_clear |=> (tap_count_r == '0))
  else $error("vb_tapest: held list not emptied by a clear");

  ap_clear_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_clear && state_r != STATE_IDLE) |=> clear_pend_r)
  else $error("vb_tapest: clear during a job lost");

  ap_quiet_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tm_req.valid |-> o_busy)
  else $error("vb_tapest: client request outside a job");

  ap_narrow_skip_no_scan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == STATE_SETUP && narrow_skip) |=> (state_r == STATE_FINISH))
  else $error("vb_tapest: narrow full-density search scanned after a grid search with no estimate");
`endif

endmodule
