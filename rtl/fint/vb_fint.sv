// Cubic frequency interpolation of one branch
//
// Grid values from the pilot store are turned by exp(+j 2 pi k tau_c / N) and
// kept in a short history, invalid ones replaced by the last valid value. Each
// active carrier, one per cycle in carrier order, is formed from four history
// values with the coefficient row of its set and phase, turned back by
// exp(-j 2 pi k tau_c / N), and written four carriers to a beat into the
// transform memory at its FFT bins. Own pilots bypass filter and rotations, and
// guard groups are written with zeros in the cycles between carrier beats.
module vb_fint
  import vb_pkg::*;
  import vb_tint_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // Job
    input  logic                           i_start,
    input  fft_mode_e                      i_mode,
    input  est_mode_e                      i_est_mode,
    input  logic        [             1:0] i_pilot_phase,
    input  logic signed [FFT_LOG2_MAX-1:0] i_tau_c,
    input  logic                           i_tm_set,
    output logic                           o_busy,
    output logic                           o_done,
    // Grid stream
    input  logic                           i_grid_valid,
    output logic                           o_grid_ready,
    input  grid_value_t                    i_grid,
    // Coefficient rows, data one cycle after the address
    output logic        [  COEF_ROW_W-1:0] o_coef_addr,
    input  logic        [    4*COEF_W-1:0] i_coef_row,
    // Transform memory
    output tm_req_t                        o_tm_req
);

  localparam int HIST = 32;
  localparam int HIST_W = $clog2(HIST);
  localparam int POS_W = GRID_W + 1;
  localparam int FILTER_LAT = 4;
  localparam int PIPE_LAT = 2 + FILTER_LAT + ROTATE_LATENCY;

  // Coefficient rows of each grid and set
  localparam int ROW_2D_FIRST = 0;
  localparam int ROW_2D_INNER = 3;
  localparam int ROW_2D_LAST = 6;
  localparam int ROW_1D_FIRST = 9;
  localparam int ROW_1D_INNER = 21;
  localparam int ROW_1D_LAST = 33;
  localparam logic signed [COEF_W-1:0] COEF_ONE = COEF_W'(1 << 14);

  typedef enum logic [2:0] {
    STATE_IDLE,
    STATE_PREPARE,
    STATE_SETUP,
    STATE_RUN,
    STATE_FINISH
  } state_e;

  state_e state_r;

  // Job parameters
  fft_mode_e mode_r;
  logic one_dim_r;
  logic [1:0] phase_r;
  logic [FFT_LOG2_MAX-1:0] tau_r;
  logic set_r;
  logic [GRID_W-1:0] grid_count;
  logic [CARRIER_W-1:0] carrier_count;
  logic [CARRIER_W-1:0] padded_count;
  logic [FFT_LOG2_MAX-1:0] centre;
  logic [GRID_W-1:0] guard_first;
  logic [GRID_W-1:0] guard_count;
  logic [GRID_W-1:0] point_count;
  logic [3:0] spacing_last;

  always_comb begin
    if (mode_r == MODE_8K) begin
      grid_count = GRID_W'(GRID_8K);
      carrier_count = CARRIER_W'(CARRIERS_8K);
      padded_count = CARRIER_W'((CARRIERS_8K + 3) / 4 * 4);
      centre = FFT_LOG2_MAX'(CENTRE_8K);
      guard_first = GRID_W'(((CARRIERS_8K + 3) / 4 * 4 - CENTRE_8K) / 4);
      guard_count = GRID_W'((1 << FFT_LOG2_MAX) / 4 - (CARRIERS_8K + 3) / 4);
      point_count = GRID_W'((CARRIERS_8K - 1) / SP_SPACING + ((phase_r == 2'd0) ? 1 : 0));
    end else begin
      grid_count = GRID_W'(GRID_2K);
      carrier_count = CARRIER_W'(CARRIERS_2K);
      padded_count = CARRIER_W'((CARRIERS_2K + 3) / 4 * 4);
      centre = FFT_LOG2_MAX'(CENTRE_2K);
      guard_first = GRID_W'(((CARRIERS_2K + 3) / 4 * 4 - CENTRE_2K) / 4);
      guard_count = GRID_W'((1 << FFT_LOG2_2K) / 4 - (CARRIERS_2K + 3) / 4);
      point_count = GRID_W'((CARRIERS_2K - 1) / SP_SPACING + ((phase_r == 2'd0) ? 1 : 0));
    end
    if (!one_dim_r) begin
      point_count = grid_count;
    end
    spacing_last = one_dim_r ? 4'(SP_SPACING - 1) : 4'(GRID_STEP - 1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r <= MODE_8K;
      one_dim_r <= 1'b0;
      phase_r <= '0;
      tau_r <= '0;
      set_r <= 1'b0;
    end else if (i_start) begin
      mode_r <= i_mode;
      one_dim_r <= (i_est_mode == EST_1D);
      phase_r <= i_pilot_phase;
      tau_r <= i_tau_c;
      set_r <= i_tm_set;
    end
  end

  // Grid position of filter point j
  function automatic logic [POS_W-1:0] point_grid(input logic one_dim, input logic [1:0] phase,
                                                  input logic [POS_W-1:0] point);
    if (one_dim) begin
      return {point[POS_W-3:0], phase};
    end else begin
      return point;
    end
  endfunction

  // Input side
  logic [GRID_W-1:0] grid_in_r;
  logic [POS_W-1:0] grid_low;
  logic [POS_W-1:0] grid_low_r;
  logic [POS_W-1:0] written_r;
  logic accept;
  logic [FFT_LOG2_MAX-1:0] pre_phase_r;
  logic [FFT_LOG2_MAX-1:0] centre_product_r;

  // The lowest grid position still needed only grows, so its registered copy
  // is a safe bound and keeps the tap logic off the ready path.
  assign o_grid_ready = i_rst_n && (state_r == STATE_RUN) && (grid_in_r < grid_count)
      && (POS_W'(grid_in_r) < grid_low_r + POS_W'(HIST));
  assign accept = o_grid_ready && i_grid_valid;

  // Pre-rotation of every grid value
  typedef struct packed {
    logic [GRID_W-1:0] grid;
    logic              own_pilot;
    logic              valid;
    cplx18_t           raw;
  } in_side_t;

  localparam int IN_SIDE_W = $bits(in_side_t);

  logic pre_valid;
  cplx18_t pre_value;
  logic [IN_SIDE_W-1:0] pre_side_bits;
  in_side_t pre_side;

  vb_rotate #(
      .SIDE_W(IN_SIDE_W)
  ) u_pre_rotate (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(accept),
      .i_phase(rotation_index(mode_r, pre_phase_r)),
      .i_value(i_grid.valid ? i_grid.value : '0),
      .i_side(IN_SIDE_W'(in_side_t
'{grid: i_grid.grid, own_pilot: i_grid.own_pilot, valid: i_grid.valid, raw: i_grid.value}
      )),
      .o_valid(pre_valid),
      .o_value(pre_value),
      .o_side(pre_side_bits)
  );

  assign pre_side = in_side_t'(pre_side_bits);

  // History, with the fill rule for invalid filter points
  cplx18_t [HIST-1:0] hist_value_r;
  cplx18_t [HIST-1:0] hist_raw_r;
  logic [HIST-1:0] hist_own_r;
  cplx18_t fill_value_r;
  logic is_point;
  cplx18_t hist_write_value;

  assign is_point = !one_dim_r || (pre_side.grid[1:0] == phase_r);
  assign hist_write_value = (is_point && !pre_side.valid) ? fill_value_r : pre_value;

  always_ff @(posedge i_clk) begin
    if (pre_valid) begin
      hist_value_r[pre_side.grid[HIST_W-1:0]] <= hist_write_value;
      hist_raw_r[pre_side.grid[HIST_W-1:0]]   <= pre_side.raw;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_own_r   <= '0;
      fill_value_r <= '0;
    end else if (state_r == STATE_SETUP) begin
      fill_value_r <= '0;
    end else if (pre_valid) begin
      hist_own_r[pre_side.grid[HIST_W-1:0]] <= pre_side.own_pilot;
      if (is_point && pre_side.valid) begin
        fill_value_r <= pre_value;
      end
    end
  end

  // Carrier issue: interval index, phase within the interval, taps
  logic [CARRIER_W-1:0] carrier_r;
  logic [GRID_W-1:0] third_r;
  logic [1:0] third_rem_r;
  logic signed [POS_W:0] interval_r;
  logic [3:0] offset_r;
  logic [FFT_LOG2_MAX-1:0] post_phase_r;
  logic issue;
  logic issue_pad;
  logic all_issued_r;
  logic signed [POS_W:0] point_count_signed;
  logic region_lead;
  logic region_first;
  logic region_last;
  logic region_tail;
  logic hold;
  logic [POS_W-1:0] first_point;
  logic [POS_W-1:0] need_grid;
  logic [POS_W-1:0] first_grid;
  logic [COEF_ROW_W-1:0] row;

  assign region_lead = interval_r < 0;
  assign region_first = interval_r == 0;
  assign point_count_signed = $signed((POS_W + 1)'(point_count));
  assign region_last = interval_r == point_count_signed - 2;
  assign region_tail = interval_r >= point_count_signed - 1;
  assign hold = region_lead || region_tail;

  always_comb begin
    if (region_lead || region_first) begin
      first_point = '0;
    end else if (region_tail) begin
      first_point = POS_W'(point_count) - 1'b1;
    end else if (region_last) begin
      first_point = POS_W'(point_count) - POS_W'(4);
    end else begin
      first_point = POS_W'(interval_r) - 1'b1;
    end
  end

  assign first_grid = point_grid(one_dim_r, phase_r, first_point);
  assign need_grid = hold ? first_grid : point_grid(one_dim_r, phase_r, first_point + POS_W'(3));
  assign grid_low = (first_grid < POS_W'(third_r)) ? first_grid : POS_W'(third_r);
  assign issue_pad = carrier_r >= carrier_count;
  assign issue = (state_r == STATE_RUN) && !all_issued_r
      && (issue_pad || ((written_r > need_grid) && (written_r > POS_W'(third_r))));

  always_comb begin
    if (one_dim_r) begin
      row = region_first ? COEF_ROW_W'(ROW_1D_FIRST) : region_last ? COEF_ROW_W'(ROW_1D_LAST) : COEF_ROW_W'(ROW_1D_INNER);
    end else begin
      row = region_first ? COEF_ROW_W'(ROW_2D_FIRST) : region_last ? COEF_ROW_W'(ROW_2D_LAST) : COEF_ROW_W'(ROW_2D_INNER);
    end
  end

  assign o_coef_addr = row + COEF_ROW_W'(offset_r);

  // Job control and counters
  logic [GRID_W-1:0] guard_index_r;
  logic guard_write;
  logic beat_write;
  logic pipe_empty;
  logic done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= STATE_IDLE;
      done_r <= 1'b0;
      grid_in_r <= '0;
      written_r <= '0;
      carrier_r <= '0;
      all_issued_r <= 1'b0;
      guard_index_r <= '0;
      grid_low_r <= '0;
    end else begin
      done_r <= 1'b0;
      grid_low_r <= (state_r == STATE_RUN) ? grid_low : '0;
      unique case (state_r)
        STATE_IDLE: begin
          if (i_start) begin
            state_r <= STATE_PREPARE;
          end
        end
        STATE_PREPARE: begin
          state_r <= STATE_SETUP;
        end
        STATE_SETUP: begin
          state_r <= STATE_RUN;
          grid_in_r <= '0;
          written_r <= '0;
          carrier_r <= '0;
          all_issued_r <= 1'b0;
          guard_index_r <= '0;
        end
        STATE_RUN: begin
          if (accept) begin
            grid_in_r <= grid_in_r + 1'b1;
          end
          if (pre_valid) begin
            written_r <= written_r + 1'b1;
          end
          if (issue) begin
            carrier_r <= carrier_r + 1'b1;
            if (carrier_r == padded_count - 1'b1) begin
              all_issued_r <= 1'b1;
            end
          end
          if (guard_write) begin
            guard_index_r <= guard_index_r + 1'b1;
          end
          if (all_issued_r && pipe_empty && guard_index_r == guard_count && grid_in_r == grid_count) begin
            state_r <= STATE_FINISH;
          end
        end
        STATE_FINISH: begin
          state_r <= STATE_IDLE;
          done_r  <= 1'b1;
        end
        default: state_r <= STATE_IDLE;
      endcase
    end
  end

  assign o_busy = (state_r != STATE_IDLE) || done_r;
  assign o_done = done_r;

  // Interval walk and rotation phases. The pre-rotation phase starts at
  // -centre * tau_c and steps 3 tau_c per grid value, the post-rotation phase
  // starts at +centre * tau_c and steps -tau_c per carrier.
  always_ff @(posedge i_clk) begin
    if (state_r == STATE_PREPARE) begin
      centre_product_r <= centre * tau_r;
    end
    if (state_r == STATE_SETUP) begin
      third_r <= '0;
      third_rem_r <= '0;
      pre_phase_r <= -centre_product_r;
      post_phase_r <= centre_product_r;
      if (one_dim_r && phase_r != 2'd0) begin
        interval_r <= -1;
        offset_r   <= 4'(SP_SPACING) - 4'({phase_r, 1'b0} + {1'b0, phase_r});
      end else begin
        interval_r <= '0;
        offset_r   <= '0;
      end
    end else begin
      if (accept) begin
        pre_phase_r <= pre_phase_r + FFT_LOG2_MAX'(GRID_STEP) * tau_r;
      end
      if (issue) begin
        post_phase_r <= post_phase_r - tau_r;
        if (third_rem_r == 2'd2) begin
          third_rem_r <= '0;
          third_r <= third_r + 1'b1;
        end else begin
          third_rem_r <= third_rem_r + 1'b1;
        end
        if (offset_r == spacing_last) begin
          offset_r   <= '0;
          interval_r <= interval_r + 1'b1;
        end else begin
          offset_r <= offset_r + 1'b1;
        end
      end
    end
  end

  // Stage 1: history read, coefficients arrive
  typedef struct packed {
    logic                    pad;
    logic                    bypass;
    cplx18_t                 raw;
    logic [CARRIER_W-1:0]    carrier;
    logic [FFT_LOG2_MAX-1:0] phase;
  } carrier_side_t;

  localparam int CARRIER_SIDE_W = $bits(carrier_side_t);

  logic s1_valid_r;
  logic s1_hold_r;
  logic [3:0][HIST_W-1:0] s1_tap_index_r;
  logic [HIST_W-1:0] s1_third_index_r;
  logic s1_on_grid_r;
  logic s1_pad_r;
  logic [CARRIER_W-1:0] s1_carrier_r;
  logic [FFT_LOG2_MAX-1:0] s1_phase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_hold_r <= hold;
    for (int t = 0; t < 4; t++) begin
      s1_tap_index_r[t] <=
          HIST_W'(hold ? first_grid : point_grid(one_dim_r, phase_r, first_point + POS_W'(t)));
    end
    s1_third_index_r <= third_r[HIST_W-1:0];
    s1_on_grid_r <= (third_rem_r == 2'd0);
    s1_pad_r <= issue_pad;
    s1_carrier_r <= carrier_r;
    s1_phase_r <= post_phase_r;
  end

  // Stage 2: taps and coefficients registered ahead of the multipliers
  logic s2_valid_r;
  cplx18_t [3:0] s2_taps_r;
  logic signed [3:0][COEF_W-1:0] s2_coefs_r;
  logic [CARRIER_SIDE_W-1:0] s2_side_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < 4; t++) begin
      s2_taps_r[t] <= hist_value_r[s1_tap_index_r[t]];
      if (s1_hold_r) begin
        s2_coefs_r[t] <= (t == 0) ? COEF_ONE : '0;
      end else begin
        s2_coefs_r[t] <= i_coef_row[t*COEF_W+:COEF_W];
      end
    end
    s2_side_r <= CARRIER_SIDE_W'(carrier_side_t
'{
        pad: s1_pad_r,
        bypass: s1_on_grid_r && hist_own_r[s1_third_index_r],
        raw: hist_raw_r[s1_third_index_r],
        carrier: s1_carrier_r,
        phase: s1_phase_r
    }
    );
  end

  // Stages 3 to 6: filter
  logic filter_valid;
  cplx18_t filter_value;
  logic [CARRIER_SIDE_W-1:0] filter_side_bits;

  vb_fint_filter #(
      .SIDE_W(CARRIER_SIDE_W)
  ) u_filter (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(s2_valid_r),
      .i_taps (s2_taps_r),
      .i_coefs(s2_coefs_r),
      .i_side (s2_side_r),
      .o_valid(filter_valid),
      .o_value(filter_value),
      .o_side (filter_side_bits)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the phase is taken here. The whole sideband rides on through the rotator
  carrier_side_t filter_side;
  /* verilator lint_on UNUSEDSIGNAL */

  assign filter_side = carrier_side_t'(filter_side_bits);

  // Stages 7 to 11: turn back from the centring delay
  logic post_valid;
  cplx18_t post_value;
  logic [CARRIER_SIDE_W-1:0] post_side_bits;
  /* verilator lint_off UNUSEDSIGNAL */
  // The phase has been used by the rotator
  carrier_side_t post_side;
  /* verilator lint_on UNUSEDSIGNAL */

  vb_rotate #(
      .SIDE_W(CARRIER_SIDE_W)
  ) u_post_rotate (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(filter_valid),
      .i_phase(rotation_index(mode_r, filter_side.phase)),
      .i_value(filter_value),
      .i_side (filter_side_bits),
      .o_valid(post_valid),
      .o_value(post_value),
      .o_side (post_side_bits)
  );

  assign post_side = carrier_side_t'(post_side_bits);

  // Stage 12: select, pack four carriers to a beat
  cplx18_t carrier_value;
  cplx18_t [3:0] beat_r;
  logic beat_ready_r;
  logic [GROUP_W-1:0] beat_group_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // The group address drops the lane bits
  logic [FFT_LOG2_MAX-1:0] beat_bin;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FFT_LOG2_MAX-1:0] bin_mask;

  always_comb begin
    if (post_side.pad) begin
      carrier_value = '0;
    end else if (post_side.bypass) begin
      carrier_value = post_side.raw;
    end else begin
      carrier_value = post_value;
    end
  end

  assign bin_mask = (mode_r == MODE_8K) ? '1 : FFT_LOG2_MAX'((1 << FFT_LOG2_2K) - 1);
  assign beat_bin = (FFT_LOG2_MAX'(post_side.carrier) - centre) & bin_mask;

  always_ff @(posedge i_clk) begin
    if (post_valid) begin
      beat_r[post_side.carrier[1:0]] <= carrier_value;
      beat_group_r <= beat_bin[FFT_LOG2_MAX-1:2];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_ready_r <= 1'b0;
    end else begin
      beat_ready_r <= post_valid && (post_side.carrier[1:0] == 2'd3);
    end
  end

  assign beat_write  = beat_ready_r;
  assign guard_write = (state_r == STATE_RUN) && !beat_write && (guard_index_r < guard_count);

  // Transform-memory port
  tm_req_t tm_req_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tm_req_r <= '0;
    end else begin
      tm_req_r.valid <= beat_write || guard_write;
      tm_req_r.write <= beat_write || guard_write;
      tm_req_r.set   <= set_r;
      if (beat_write) begin
        tm_req_r.group <= beat_group_r;
        tm_req_r.wdata <= beat_r;
      end else begin
        tm_req_r.group <= GROUP_W'(guard_first + guard_index_r);
        tm_req_r.wdata <= '0;
      end
    end
  end

  assign o_tm_req = tm_req_r;

  // Pipeline occupancy
  logic [PIPE_LAT:0] busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      busy_r <= {busy_r[PIPE_LAT-1:0], issue};
    end
  end

  assign pipe_empty = (busy_r == '0) && !tm_req_r.valid;

  // Checks
`ifndef SYNTHESIS
  ap_grid_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> (i_grid.grid == grid_in_r))
  else $error("vb_fint: grid value out of order");

  ap_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (state_r == STATE_IDLE))
  else $error("vb_fint: job started while one runs");

  ap_one_dim_pilots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (accept && one_dim_r && i_grid.grid[1:0] == phase_r) |-> i_grid.valid)
  else $error("vb_fint: scattered pilot of the symbol missing in one-dimensional mode");

  ap_history_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && !issue_pad |-> (need_grid < grid_low + POS_W'(HIST)))
  else $error("vb_fint: taps span more than the history");

  ap_grid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_grid_valid && !o_grid_ready) |=> (i_grid_valid && $stable(
      i_grid
  )))
  else $error("vb_fint: grid payload changed while stalled");
`endif

endmodule
