// Tap list for window placement, and the interpolation centre
//
// Every commit of a grid search is turned into a delay after the window start
// of the searched symbol, and each branch keeps its earliest and latest one.
// When the search ends on every branch, the branches whose pilot quality
// passes are merged into one list, tagged with the searched symbol's
// descriptor, and its centre is clamped so that the grid span always covers a
// guard interval from the earliest tap. A second, unclamped centre serves
// every interpolation that becomes the estimate. Both, and the back-off
// centre that stands in for them without a list, are handed on in the timing
// of the oldest symbol in the data delay, which is interpolated next. A list
// whose latest taps could be the alias of a pre-echo is armed for a trial, and
// when the trial wins those taps are moved one grid span earlier. The window
// target takes the earliest tap plus the drift that the searched symbol's
// timing ramp hides, while the list and centres keep the tap as found.
module vb_loops_place
  import vb_pkg::*;
  import vb_loops_pkg::*;
#(
    parameter int NUM_BRANCHES = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_taps_on,
    input logic i_taps_next,
    input logic [11:0] i_backoff,
    input logic i_start_valid,
    input logic [FFT_LOG2_MAX-1:0] i_start_offset,
    input fft_mode_e i_mode,
    input guard_e i_guard,

    // Grid search of every branch
    input logic        [NUM_BRANCHES-1:0]                   i_search_start,
    input logic                                             i_search_grid,
    input logic        [NUM_BRANCHES-1:0]                   i_search_done,
    input sym_desc_t                                        i_search_desc,
    input logic signed [       TAU_W-1:0]                   i_search_tau_c,
    input logic        [NUM_BRANCHES-1:0]                   i_commit,
    input logic        [NUM_BRANCHES-1:0][FFT_LOG2_MAX-1:0] i_commit_delay,
    input logic        [NUM_BRANCHES-1:0]                   i_branch_ok,

    // Alias trial
    output logic                    o_alias_pending,
    output logic                    o_alias_armed,
    output logic [ALIAS_FROM_W-1:0] o_alias_from,
    input  logic                    i_alias_done,
    input  logic                    i_alias_wins,

    // Kept symbols in ack order
    input logic                    i_keep,
    input logic [FFT_LOG2_MAX-1:0] i_keep_offset,
    input logic [       TAG_W-1:0] i_keep_tag,
    input logic [      RAMP_W-1:0] i_keep_ramp,

    // Merged list
    output logic                           o_list_new,
    output logic                           o_list_valid,
    output logic        [       TAG_W-1:0] o_list_tag,
    output logic        [     EPOCH_W-1:0] o_list_epoch,
    output fft_mode_e                      o_list_mode,
    output logic        [FFT_LOG2_MAX-1:0] o_list_offset,
    output logic signed [       TAU_W-1:0] o_list_earliest,
    output logic signed [       TAU_W-1:0] o_list_latest,
    output logic        [       TAP_W-1:0] o_list_count,
    output logic signed [       TAU_W-1:0] o_list_target,
    output logic signed [       TAU_W-1:0] o_tau_c,
    output logic signed [       TAU_W-1:0] o_tau_c_1d
);

  localparam int COUNT_SUM_W = TAP_W + 1;
  localparam int HISTORY = 4;
  localparam logic signed [TAU_W-1:0] POS_MAX = TAU_W'((1 << (TAU_W - 1)) - 1);
  localparam logic signed [TAU_W-1:0] POS_MIN = -POS_MAX - 1'b1;
  localparam int NEAR = ALIAS_NEAR;

  // Timing ramps of the last kept symbols, and the drift of the searched one
  logic [HISTORY-1:0] ramp_valid_r;
  logic [TAG_W-1:0] ramp_tag_r[HISTORY];
  logic [RAMP_W-1:0] ramp_history_r[HISTORY];
  logic [RAMP_W-1:0] search_ramp_r;
  logic search_ramp_8k_r;
  logic signed [TAU_W-1:0] search_drift_r;
  logic signed [TAU_W-1:0] list_drift_r;
  logic signed [TAU_W-1:0] list_target_r;

  // Search in progress
  logic [NUM_BRANCHES-1:0] pend_r;
  logic [NUM_BRANCHES-1:0] done_d1_r;
  logic [NUM_BRANCHES-1:0] done_d2_r;
  logic [NUM_BRANCHES-1:0] done_d3_r;
  logic finish;
  logic [FFT_LOG2_MAX-1:0] mask_r;
  logic signed [TAU_W-1:0] span_first_r;
  // Only the identity and timing fields of the searched symbol are kept
  /* verilator lint_off UNUSEDSIGNAL */
  sym_desc_t search_desc_r;
  /* verilator lint_on UNUSEDSIGNAL */

  // Commit pipeline and branch lists
  logic [NUM_BRANCHES-1:0] rel_valid_r;
  logic [NUM_BRANCHES-1:0][FFT_LOG2_MAX-1:0] rel_r;
  logic [NUM_BRANCHES-1:0] pos_valid_r;
  logic signed [TAU_W-1:0] pos_r[NUM_BRANCHES];
  logic signed [TAU_W-1:0] first_r[NUM_BRANCHES];
  logic signed [TAU_W-1:0] last_r[NUM_BRANCHES];
  logic [TAP_W-1:0] count_r[NUM_BRANCHES];

  // Latest taps of each branch: bit i of the cluster is a tap at last - i,
  // and the rest is the latest tap before that
  logic [NUM_BRANCHES-1:0] step_valid_r;
  logic [NUM_BRANCHES-1:0] step_first_r;
  logic signed [TAU_W-1:0] step_pos_r[NUM_BRANCHES];
  logic signed [TAU_W-1:0] step_last_r[NUM_BRANCHES];
  logic signed [TAU_W:0] step_gap_r[NUM_BRANCHES];
  logic [NEAR:0] cluster_r[NUM_BRANCHES];
  logic [NUM_BRANCHES-1:0] rest_valid_r;
  logic signed [TAU_W-1:0] rest_r[NUM_BRANCHES];

  // Alias check of a new list, three stages after it
  logic [NUM_BRANCHES-1:0] included_r;
  logic fresh_r;
  logic [2:0] check_step_r;
  logic [TAU_W:0] behind_r[NUM_BRANCHES];
  logic [NUM_BRANCHES-1:0] branch_group_r;
  logic [NUM_BRANCHES-1:0] branch_rest_r;
  logic signed [TAU_W-1:0] branch_g_r[NUM_BRANCHES];
  logic signed [TAU_W-1:0] branch_r_r[NUM_BRANCHES];
  logic signed [TAU_W-1:0] group_first_r;
  logic signed [TAU_W-1:0] rest_last_r;
  logic rest_found_r;
  logic armed_r;
  logic [ALIAS_FROM_W-1:0] alias_from_r;
  logic alias_apply;

  // Merge over the passing branches
  logic [NUM_BRANCHES-1:0] included;
  logic signed [TAU_W-1:0] merged_first;
  logic signed [TAU_W-1:0] merged_last;
  logic [COUNT_SUM_W-1:0] merged_count;

  // Held list
  logic list_valid_r;
  logic list_new_r;
  logic [TAG_W-1:0] list_tag_r;
  logic [EPOCH_W-1:0] list_epoch_r;
  fft_mode_e list_mode_r;
  guard_e list_guard_r;
  logic [FFT_LOG2_MAX-1:0] list_offset_r;
  logic signed [TAU_W-1:0] list_first_r;
  logic signed [TAU_W-1:0] list_last_r;
  logic [TAP_W-1:0] list_count_r;

  // Centre
  logic [2:0] centre_step_r;
  logic signed [TAU_W:0] mid_r;
  logic signed [TAU_W:0] low_r;
  logic signed [TAU_W:0] high_r;
  // Only the centre modulo N is handed on
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [TAU_W:0] centre_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic centre_valid_r;
  logic [FFT_LOG2_MAX-1:0] centre_abs_r;
  logic [FFT_LOG2_MAX-1:0] mid_abs_r;
  logic [FFT_LOG2_MAX-1:0] history_r[HISTORY];
  logic signed [TAU_W-1:0] backoff_centre_r;
  logic signed [TAU_W-1:0] tau_c_r;
  logic signed [TAU_W-1:0] tau_c_1d_r;

  // Guard length and half the grid span of a mode
  function automatic logic signed [TAU_W:0] guard_length(fft_mode_e mode, guard_e guard);
    int useful;
    useful = (mode == MODE_8K) ? FFT_N_MAX : (1 << FFT_LOG2_2K);
    return (TAU_W + 1)'(useful >> (5 - int'(guard)));
  endfunction

  function automatic logic signed [TAU_W:0] half_span(fft_mode_e mode);
    return (mode == MODE_8K) ? (TAU_W + 1)'(GRID_SPAN_8K / 2) : (TAU_W + 1)'(GRID_SPAN_2K / 2);
  endfunction

  function automatic logic signed [TAU_W:0] grid_span(fft_mode_e mode);
    return (mode == MODE_8K) ? (TAU_W + 1)'(GRID_SPAN_8K) : (TAU_W + 1)'(GRID_SPAN_2K);
  endfunction

  function automatic logic signed [TAU_W-1:0] saturate(logic signed [TAU_W:0] value);
    if (value > (TAU_W + 1)'(POS_MAX)) return POS_MAX;
    if (value < (TAU_W + 1)'(POS_MIN)) return POS_MIN;
    return value[TAU_W-1:0];
  endfunction

  // A search starts on every branch in the same cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= '0;
      done_d1_r <= '0;
      done_d2_r <= '0;
      done_d3_r <= '0;
    end else begin
      done_d1_r <= i_search_done & pend_r;
      done_d2_r <= done_d1_r;
      done_d3_r <= done_d2_r;
      if (i_clear || !i_taps_on) begin
        pend_r <= '0;
      end else if ((i_search_start != '0) && i_search_grid) begin
        pend_r <= i_search_start;
      end else begin
        pend_r <= pend_r & ~done_d3_r;
      end
    end
  end

  assign finish = (pend_r != '0) && ((pend_r & ~done_d3_r) == '0) && !i_clear && i_taps_on;

  always_ff @(posedge i_clk) begin
    if ((i_search_start != '0) && i_search_grid) begin
      search_desc_r <= i_search_desc;
      mask_r <= (i_search_desc.mode == MODE_8K) ? '1 : FFT_LOG2_MAX'((1 << FFT_LOG2_2K) - 1);
      span_first_r <= saturate((TAU_W + 1)'(i_search_tau_c) - half_span(i_search_desc.mode));
    end
  end

  // Ramp of the searched symbol, from the kept symbol with its tag. The drift
  // that the ramp hides is -ramp * N / 2^28 samples, rounded.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ramp_valid_r <= '0;
    end else if (i_clear) begin
      ramp_valid_r <= '0;
    end else if (i_keep) begin
      ramp_valid_r <= {ramp_valid_r[HISTORY-2:0], 1'b1};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_keep) begin
      ramp_tag_r[0] <= i_keep_tag;
      ramp_history_r[0] <= i_keep_ramp;
      for (int i = 1; i < HISTORY; i++) begin
        ramp_tag_r[i] <= ramp_tag_r[i-1];
        ramp_history_r[i] <= ramp_history_r[i-1];
      end
    end
  end

  function automatic logic signed [TAU_W-1:0] ramp_drift(logic [RAMP_W-1:0] ramp, logic is_8k);
    logic signed [RAMP_W:0] wide;
    wide = (RAMP_W + 1)'(signed'(ramp));
    if (is_8k) begin
      wide = (wide + (RAMP_W + 1)'(1 << (RAMP_W - FFT_LOG2_MAX - 1))) >>> (RAMP_W - FFT_LOG2_MAX);
    end else begin
      wide = (wide + (RAMP_W + 1)'(1 << (RAMP_W - FFT_LOG2_2K - 1))) >>> (RAMP_W - FFT_LOG2_2K);
    end
    return -TAU_W'(wide);
  endfunction

  always_ff @(posedge i_clk) begin
    logic [RAMP_W-1:0] ramp;
    if ((i_search_start != '0) && i_search_grid) begin
      ramp = '0;
      for (int i = HISTORY - 1; i >= 0; i--) begin
        if (ramp_valid_r[i] && (ramp_tag_r[i] == i_search_desc.tag)) ramp = ramp_history_r[i];
      end
      search_ramp_r <= ramp;
      search_ramp_8k_r <= (i_search_desc.mode == MODE_8K);
    end
    search_drift_r <= ramp_drift(search_ramp_r, search_ramp_8k_r);
  end

  // Delay within the span, then the delay after the window start
  for (genvar b = 0; b < NUM_BRANCHES; b++) begin : g_branch
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rel_valid_r[b] <= 1'b0;
        pos_valid_r[b] <= 1'b0;
        count_r[b] <= '0;
      end else begin
        rel_valid_r[b] <= i_commit[b] && pend_r[b];
        pos_valid_r[b] <= rel_valid_r[b];
        if (i_clear || ((i_search_start[b]) && i_search_grid)) begin
          count_r[b] <= '0;
        end else if (pos_valid_r[b] && (count_r[b] != TAP_W'(TAP_MAX))) begin
          count_r[b] <= count_r[b] + 1'b1;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      rel_r[b] <= (i_commit_delay[b] - FFT_LOG2_MAX'(span_first_r)) & mask_r;
      pos_r[b] <= span_first_r + TAU_W'(rel_r[b]);
      if (pos_valid_r[b]) begin
        if ((count_r[b] == '0) || (pos_r[b] < first_r[b])) first_r[b] <= pos_r[b];
        if ((count_r[b] == '0) || (pos_r[b] > last_r[b])) last_r[b] <= pos_r[b];
      end
    end

    // Cluster of the latest taps, one stage behind the latest tap
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        step_valid_r[b] <= 1'b0;
      end else begin
        step_valid_r[b] <= pos_valid_r[b] && (count_r[b] != TAP_W'(TAP_MAX));
      end
    end

    always_ff @(posedge i_clk) begin
      step_first_r[b] <= (count_r[b] == '0);
      step_pos_r[b]   <= pos_r[b];
      step_last_r[b]  <= last_r[b];
      step_gap_r[b]   <= (TAU_W + 1)'(pos_r[b]) - (TAU_W + 1)'(last_r[b]);
    end

    always_ff @(posedge i_clk) begin
      logic signed [TAU_W-1:0] dropped;
      logic [$clog2(NEAR+1)-1:0] dropped_bit;
      logic dropped_any;
      if (step_valid_r[b]) begin
        if (step_first_r[b]) begin
          cluster_r[b] <= (NEAR + 1)'(1);
          rest_valid_r[b] <= 1'b0;
        end else if (step_gap_r[b] > 0) begin
          // A later tap: the cluster bits that fall more than NEAR behind it
          // leave for the rest, the nearest of them first
          dropped_bit = '0;
          dropped_any = 1'b0;
          for (int i = NEAR; i >= 0; i--) begin
            if (cluster_r[b][i] && ((TAU_W + 1)'(i) + step_gap_r[b] > (TAU_W + 1)'(NEAR))) begin
              dropped_bit = ($clog2(NEAR + 1))'(i);
              dropped_any = 1'b1;
            end
          end
          dropped = step_last_r[b] - TAU_W'(dropped_bit);
          cluster_r[b] <= (step_gap_r[b] > (TAU_W + 1)'(NEAR)) ? (NEAR + 1)'(1) :
              ((cluster_r[b] << step_gap_r[b]) | (NEAR + 1)'(1));
          if (dropped_any && (!rest_valid_r[b] || (dropped > rest_r[b]))) begin
            rest_r[b] <= dropped;
            rest_valid_r[b] <= 1'b1;
          end
        end else if (step_gap_r[b] >= -(TAU_W + 1)'(NEAR)) begin
          for (int i = 1; i <= NEAR; i++) begin
            if (step_gap_r[b] == -(TAU_W + 1)'(i)) cluster_r[b][i] <= 1'b1;
          end
        end else if (!rest_valid_r[b] || (step_pos_r[b] > rest_r[b])) begin
          rest_r[b] <= step_pos_r[b];
          rest_valid_r[b] <= 1'b1;
        end
      end
    end
  end

  // Branches below the lock threshold are left out unless every branch is
  always_comb begin
    included = '0;
    merged_first = POS_MAX;
    merged_last = POS_MIN;
    merged_count = '0;
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      included[b] = ((i_branch_ok == '0) || i_branch_ok[b]) && (count_r[b] != '0);
      if (included[b]) begin
        if (first_r[b] < merged_first) merged_first = first_r[b];
        if (last_r[b] > merged_last) merged_last = last_r[b];
        merged_count = merged_count + COUNT_SUM_W'(count_r[b]);
      end
    end
  end

  // The list is emptied by every grid search, flush, restart and a tap cap of 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_valid_r <= 1'b0;
      list_new_r   <= 1'b0;
    end else begin
      list_new_r <= (finish && (included != '0)) || (alias_apply && i_alias_wins && !i_clear);
      if (i_clear || !i_taps_on || ((i_search_start != '0) && i_search_grid)) begin
        list_valid_r <= 1'b0;
      end else if (finish) begin
        list_valid_r <= (included != '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (finish) begin
      included_r <= included;
    end
  end

  always_ff @(posedge i_clk) begin
    if (finish) begin
      list_tag_r <= search_desc_r.tag;
      list_epoch_r <= search_desc_r.epoch;
      list_mode_r <= search_desc_r.mode;
      list_guard_r <= search_desc_r.guard;
      list_offset_r <= search_desc_r.win_offset;
      list_first_r <= merged_first;
      list_last_r <= merged_last;
      list_count_r <= (merged_count > COUNT_SUM_W'(TAP_MAX)) ? TAP_W'(TAP_MAX) : TAP_W'(merged_count);
      list_drift_r <= search_drift_r;
      list_target_r <= saturate((TAU_W + 1)'(merged_first) + (TAU_W + 1)'(search_drift_r));
    end else if (alias_apply && i_alias_wins && !i_clear) begin
      list_first_r <= group_first_r - TAU_W'(grid_span(list_mode_r));
      list_last_r <= rest_last_r;
      list_target_r <= saturate(
          (TAU_W + 1)'(group_first_r) - grid_span(list_mode_r) + (TAU_W + 1)'(list_drift_r)
      );
    end
  end

  // Alias check. The group is every tap within NEAR of the latest one, and
  // the list is armed when the group moved one span earlier still lies within
  // a guard interval of the latest tap outside it.
  assign alias_apply = i_alias_done && armed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r <= 1'b0;
      check_step_r <= '0;
      armed_r <= 1'b0;
    end else begin
      fresh_r <= finish && (included != '0);
      check_step_r <= {check_step_r[1:0], fresh_r && !i_clear && i_taps_on};
      if (i_clear || !i_taps_on || ((i_search_start != '0) && i_search_grid) || alias_apply) begin
        armed_r <= 1'b0;
      end else if (check_step_r[2]) begin
        armed_r <= rest_found_r && ((TAU_W + 1)'(group_first_r) - (TAU_W + 1)'(rest_last_r) >=
                                    grid_span(list_mode_r) -
            guard_length(list_mode_r, list_guard_r));
      end
    end
  end

  for (genvar b = 0; b < NUM_BRANCHES; b++) begin : g_alias
    always_ff @(posedge i_clk) begin
      logic found_group;
      logic found_rest;
      logic signed [TAU_W-1:0] g;
      logic signed [TAU_W-1:0] r;
      // Distance of this branch's latest tap behind the list's latest
      if (fresh_r) begin
        behind_r[b] <= (TAU_W + 1)'(list_last_r) - (TAU_W + 1)'(last_r[b]);
      end

      // Earliest group tap and latest tap outside the group of this branch.
      // Bit picks replace a running maximum, whose compare chain over the
      // cluster did not fit one cycle.
      if (check_step_r[0]) begin
        logic [NEAR:0] in_group;
        logic found_near;
        logic [$clog2(NEAR+1)-1:0] group_bit;
        logic [$clog2(NEAR+1)-1:0] near_bit;
        logic signed [TAU_W-1:0] near_pos;
        for (int i = 0; i <= NEAR; i++) begin
          in_group[i] = (behind_r[b] + (TAU_W + 1)'(i) <= (TAU_W + 1)'(NEAR));
        end
        found_group = 1'b0;
        group_bit   = '0;
        for (int i = 0; i <= NEAR; i++) begin
          if (cluster_r[b][i] && in_group[i]) begin
            found_group = 1'b1;
            group_bit   = ($clog2(NEAR + 1))'(i);
          end
        end
        found_near = 1'b0;
        near_bit   = '0;
        for (int i = NEAR; i >= 0; i--) begin
          if (cluster_r[b][i] && !in_group[i]) begin
            found_near = 1'b1;
            near_bit   = ($clog2(NEAR + 1))'(i);
          end
        end
        near_pos = last_r[b] - TAU_W'(near_bit);
        g = last_r[b] - TAU_W'(group_bit);
        found_rest = rest_valid_r[b] || found_near;
        r = (found_near && (!rest_valid_r[b] || (near_pos > rest_r[b]))) ? near_pos : rest_r[b];
        branch_group_r[b] <= included_r[b] && found_group;
        branch_rest_r[b] <= included_r[b] && found_rest;
        branch_g_r[b] <= g;
        branch_r_r[b] <= r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    logic found_rest;
    logic signed [TAU_W-1:0] g;
    logic signed [TAU_W-1:0] r;
    if (check_step_r[1]) begin
      found_rest = 1'b0;
      g = list_last_r;
      r = POS_MIN;
      for (int b = 0; b < NUM_BRANCHES; b++) begin
        if (branch_group_r[b] && (branch_g_r[b] < g)) g = branch_g_r[b];
        if (branch_rest_r[b] && (!found_rest || (branch_r_r[b] > r))) begin
          r = branch_r_r[b];
          found_rest = 1'b1;
        end
      end
      group_first_r <= g;
      rest_last_r   <= r;
      rest_found_r  <= found_rest;
      alias_from_r  <= ALIAS_FROM_W'(g - span_first_r);
    end
  end

  // Centre of the list, kept where the grid span still holds a guard
  // interval from the earliest tap, so that an echo inside the guard is never
  // seen as its alias before the earliest tap
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      centre_step_r  <= '0;
      centre_valid_r <= 1'b0;
    end else begin
      centre_step_r <= {centre_step_r[1:0], list_new_r};
      if (i_clear || !i_taps_on) begin
        centre_step_r  <= '0;
        centre_valid_r <= 1'b0;
      end else if (centre_step_r[2]) begin
        centre_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    mid_r <= ((TAU_W + 1)'(list_first_r) + (TAU_W + 1)'(list_last_r)) >>> 1;
    low_r <= (TAU_W + 1)'(list_first_r) + guard_length(
        list_mode_r, list_guard_r
    ) - half_span(
        list_mode_r
    ) + 1'b1;
    high_r <= (TAU_W + 1)'(list_first_r) + half_span(list_mode_r) - 1'b1;
    if (mid_r < low_r) begin
      centre_r <= low_r;
    end else if (mid_r > high_r) begin
      centre_r <= high_r;
    end else begin
      centre_r <= mid_r;
    end
    if (centre_step_r[2]) begin
      centre_abs_r <= (list_offset_r + FFT_LOG2_MAX'(centre_r)) &
          ((list_mode_r == MODE_8K) ? '1 : FFT_LOG2_MAX'((1 << FFT_LOG2_2K) - 1));
      mid_abs_r <= (list_offset_r + FFT_LOG2_MAX'(mid_r)) &
          ((list_mode_r == MODE_8K) ? '1 : FFT_LOG2_MAX'((1 << FFT_LOG2_2K) - 1));
    end
  end

  // Window offsets of the last four kept symbols. When the next symbol is
  // interpolated, the newest is the symbol whose pilots were just extracted
  // and the oldest is the one being interpolated.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < HISTORY; i++) history_r[i] <= '0;
    end else if (i_clear) begin
      for (int i = 0; i < HISTORY; i++) history_r[i] <= '0;
    end else if (i_keep) begin
      history_r[0] <= i_keep_offset;
      for (int i = 1; i < HISTORY; i++) history_r[i] <= history_r[i-1];
    end
  end

  // Back-off centre, held like a list centre. A new BACKOFF moves the window
  // over several periods while the path stays put, so the symbols captured
  // before the move still hold the path at the old back-off.
  always_ff @(posedge i_clk) begin
    logic [FFT_LOG2_MAX-1:0] relative;
    relative = i_start_offset - history_r[HISTORY-1];
    if (!i_start_valid) begin
      backoff_centre_r <= signed'(TAU_W'(i_backoff));
    end else if (i_mode == MODE_8K) begin
      backoff_centre_r <= TAU_W'(signed'(relative));
    end else begin
      backoff_centre_r <= TAU_W'(signed'(relative[FFT_LOG2_2K-1:0]));
    end
  end

  // With taps on and no list yet, the same clamp as for a list whose only
  // tap sits at the back-off
  always_ff @(posedge i_clk) begin
    logic signed [TAU_W:0] backoff;
    logic signed [TAU_W:0] raise;
    logic [FFT_LOG2_MAX-1:0] relative;
    backoff = (TAU_W + 1)'(backoff_centre_r);
    raise = guard_length(i_mode, i_guard) - half_span(i_mode) + 1'b1;
    relative = centre_abs_r - history_r[HISTORY-1];
    if (!centre_valid_r) begin
      tau_c_r <= TAU_W'((raise > 0) ? backoff + raise : backoff);
    end else if (list_mode_r == MODE_8K) begin
      tau_c_r <= TAU_W'(signed'(relative));
    end else begin
      tau_c_r <= TAU_W'(signed'(relative[FFT_LOG2_2K-1:0]));
    end
  end

  // Unclamped centre, the middle of the list, for every interpolation that
  // becomes the estimate. Own pilots 12 carriers apart pass only N/12 samples,
  // so the clamp above would put a single path outside that span.
  always_ff @(posedge i_clk) begin
    logic [FFT_LOG2_MAX-1:0] relative;
    relative = mid_abs_r - history_r[HISTORY-1];
    if (!centre_valid_r) begin
      tau_c_1d_r <= backoff_centre_r;
    end else if (list_mode_r == MODE_8K) begin
      tau_c_1d_r <= TAU_W'(signed'(relative));
    end else begin
      tau_c_1d_r <= TAU_W'(signed'(relative[FFT_LOG2_2K-1:0]));
    end
  end

  // Without taps the back-off is the centre, as the guard correlator holds
  // the main path there. The centre is copied for every output symbol, but a
  // new tap cap under frame sync only at the frame start, so the programmed
  // cap counts too. Otherwise the first search after the tap search is turned
  // on runs around the back-off and may commit an alias, which later lists
  // would keep.
  assign o_tau_c = (i_taps_on || i_taps_next) ? tau_c_r : backoff_centre_r;
  assign o_tau_c_1d = tau_c_1d_r;

  assign o_list_new = list_new_r;
  assign o_alias_pending = (pend_r != '0) || fresh_r || (check_step_r != '0);
  assign o_alias_armed = armed_r;
  assign o_alias_from = alias_from_r;
  assign o_list_valid = list_valid_r;
  assign o_list_tag = list_tag_r;
  assign o_list_epoch = list_epoch_r;
  assign o_list_mode = list_mode_r;
  assign o_list_offset = list_offset_r;
  assign o_list_earliest = list_first_r;
  assign o_list_latest = list_last_r;
  assign o_list_count = list_count_r;
  assign o_list_target = list_target_r;

  // Checks
`ifndef SYNTHESIS
  ap_list_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) list_valid_r |-> list_first_r <= list_last_r)
  else $error("vb_loops_place: earliest tap after the latest");

  ap_list_in_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   list_new_r |-> (list_last_r - list_first_r) < 2 * half_span(
      list_mode_r
  ) + 1)
  else $error("vb_loops_place: list wider than the grid span");

  ap_alias_group_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   armed_r |-> (group_first_r > rest_last_r) && (group_first_r <= list_last_r))
  else $error("vb_loops_place: alias group not after the rest of the list");

  ap_clear_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_clear |=> !list_valid_r && !centre_valid_r && !armed_r && (pend_r == '0) &&
                   (ramp_valid_r == '0))
  else $error("vb_loops_place: list, centre, alias or ramp state left by a clear");

  ap_alias_result_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alias_done |=> !i_alias_done)
  else $error("vb_loops_place: alias result held for more than a cycle");

  for (genvar b = 0; b < NUM_BRANCHES; b++) begin : g_branch_checks
    ap_position_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pos_valid_r[b] |-> $past(pend_r[b], 2))
    else $error("vb_loops_place: branch %0d tap position without a pending search", b);
  end
`endif

endmodule
