// One-dimensional tap values from the output symbol's own pilots
//
// The job takes the delays of the held tap list and the own pilots of the
// output symbol from the pilot store's grid stream, then runs sweeps of
// single-tap LS over the list in list order. Each visit removes the previous
// tap's correction from the pilot residual and correlates the residual with
// the visited tap's phasor in the same pass, four pilots per cycle. The
// values are finally put on the scale of the grid CIR and written back into
// the list.
module vb_tapest_pilot_ls
  import vb_pkg::*;
  import vb_tapest_pkg::*;
  import vb_tint_pkg::rotation_index;
  import vb_tint_pkg::CENTRE_2K;
  import vb_tint_pkg::CENTRE_8K;
#(
    parameter int SWEEP_LIMIT = 12,
    localparam int PILOT_MAX = (GRID_8K + SP_PHASES - 1) / SP_PHASES + CP_MAX,
    localparam int PILOT_COUNT_W = $clog2(PILOT_MAX + 1)
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_start,
    input  fft_mode_e                       i_mode,
    input  logic        [              3:0] i_sweeps,
    input  logic signed [        EXP_W-1:0] i_cir_exp,
    input  logic        [        TAP_W-1:0] i_tap_count,
    output logic                            o_busy,
    output logic                            o_done,
    output logic        [  TAP_INDEX_W-1:0] o_tap_index,
    input  logic        [      DELAY_W-1:0] i_tap_delay,
    input  logic                            i_grid_valid,
    output logic                            o_grid_ready,
    input  grid_value_t                     i_grid,
    output logic                            o_value_wr,
    output logic        [  TAP_INDEX_W-1:0] o_value_index,
    output cplx18_t                         o_value,
    output logic        [PILOT_COUNT_W-1:0] o_pilot_count
);

  localparam int LANES = 4;
  localparam int ROWS = (PILOT_MAX + LANES - 1) / LANES;
  localparam int ROW_W = $clog2(ROWS + 1);
  localparam int LANE_W = $clog2(LANES);
  localparam int BIN_W = FFT_LOG2_MAX;
  localparam int ENTRY_W = BIN_W + 2 * MANT_W;
  localparam int WORD_W = LANES * ENTRY_W;
  localparam int LANE_SUM_W = MANT_W + LANE_W;
  localparam int ACC_W = 28;
  localparam int RECIP_FRAC = 20;
  localparam int LS_RECIP_W = RECIP_FRAC + 1;
  localparam int RECIP_LO_W = 11;
  localparam int RECIP_HI_W = LS_RECIP_W - RECIP_LO_W;
  localparam int PROD_LO_W = ACC_W + RECIP_LO_W + 1;
  localparam int PROD_HI_W = ACC_W + RECIP_HI_W + 1;
  localparam int QUOT_SUM_W = ACC_W + LS_RECIP_W + 2;
  localparam int SWEEP_W = 4;
  localparam int STEP_W = $clog2(LS_RECIP_W + 1);
  // Cycles from a read to its lane sum in the accumulator
  localparam int ROTATE_STAGES = vb_tint_pkg::ROTATE_LATENCY;
  localparam int ACC_LATENCY = 4 + 2 * ROTATE_STAGES;
  localparam int QUOT_STAGES = 3;

  typedef struct packed {
    logic [BIN_W-1:0] bin;
    cplx18_t          value;
  } pilot_entry_t;

  typedef enum logic [2:0] {
    STATE_IDLE,
    STATE_LOAD,
    STATE_RECIP,
    STATE_PASS,
    STATE_QUOT,
    STATE_WRITE,
    STATE_DONE
  } state_e;

  state_e state_r, state_nxt;

  // Job parameters
  fft_mode_e mode_r;
  logic [SWEEP_W-1:0] sweeps_r;
  logic signed [EXP_W-1:0] exp_r;
  logic [TAP_W-1:0] tap_count_r;
  logic [FFT_LOG2_MAX-1:0] centre;
  logic [FFT_LOG2_MAX-1:0] bin_mask;
  logic [GRID_W-1:0] grid_last;
  logic [SWEEP_W-1:0] sweeps_clamped;

  assign centre = (i_mode == MODE_8K) ? FFT_LOG2_MAX'(CENTRE_8K) : FFT_LOG2_MAX'(CENTRE_2K);
  assign bin_mask = (mode_r == MODE_8K) ? '1 : FFT_LOG2_MAX'((1 << FFT_LOG2_2K) - 1);
  assign grid_last = (mode_r == MODE_8K) ? GRID_W'(GRID_8K - 1) : GRID_W'(GRID_2K - 1);

  always_comb begin
    sweeps_clamped = i_sweeps;
    if (i_sweeps == '0) begin
      sweeps_clamped = SWEEP_W'(1);
    end else if (i_sweeps > SWEEP_W'(SWEEP_LIMIT)) begin
      sweeps_clamped = SWEEP_W'(SWEEP_LIMIT);
    end
  end

  logic [FFT_LOG2_MAX-1:0] centre_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r <= MODE_8K;
      sweeps_r <= SWEEP_W'(1);
      exp_r <= '0;
      tap_count_r <= '0;
      centre_r <= '0;
    end else if (i_start) begin
      mode_r <= i_mode;
      sweeps_r <= sweeps_clamped;
      exp_r <= i_cir_exp;
      tap_count_r <= (i_tap_count > TAP_W'(TAP_MAX)) ? TAP_W'(TAP_MAX) : i_tap_count;
      centre_r <= centre;
    end
  end

  // List delays, read through the list port one per cycle
  logic [TAP_MAX-1:0][DELAY_W-1:0] delays_r;
  logic [TAP_W-1:0] delay_index_r;
  logic delay_read_r;
  logic [TAP_INDEX_W-1:0] delay_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delay_index_r <= '0;
      delay_read_r  <= 1'b0;
    end else begin
      delay_read_r <= (state_r == STATE_LOAD) && (delay_index_r < tap_count_r);
      if (i_start) begin
        delay_index_r <= '0;
      end else if ((state_r == STATE_LOAD) && (delay_index_r < tap_count_r)) begin
        delay_index_r <= delay_index_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    delay_slot_r <= TAP_INDEX_W'(delay_index_r);
    if (delay_read_r) begin
      delays_r[delay_slot_r] <= i_tap_delay;
    end
  end

  // Pilot load from the grid stream
  logic grid_take;
  logic grid_end;
  logic [PILOT_COUNT_W-1:0] pilot_count_r;
  logic [LANES-1:0][ENTRY_W-1:0] row_buffer_r;
  logic row_flush_r;
  logic [ROW_W-1:0] row_flush_addr_r;
  logic load_end_r;
  logic [FFT_LOG2_MAX-1:0] grid_bin;
  logic [LANE_W-1:0] fill_lane;
  logic pilot_room;

  assign o_grid_ready = i_rst_n && (state_r == STATE_LOAD);
  assign grid_take = o_grid_ready && i_grid_valid;
  assign grid_end = grid_take && (i_grid.grid == grid_last);
  assign grid_bin = (FFT_LOG2_MAX'(i_grid.grid) * FFT_LOG2_MAX'(GRID_STEP) - centre_r) & bin_mask;
  assign fill_lane = LANE_W'(pilot_count_r);
  assign pilot_room = (pilot_count_r < PILOT_COUNT_W'(PILOT_MAX));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pilot_count_r <= '0;
      row_flush_r   <= 1'b0;
      load_end_r    <= 1'b0;
    end else begin
      row_flush_r <= 1'b0;
      load_end_r  <= 1'b0;
      if (i_start) begin
        pilot_count_r <= '0;
      end else if (grid_take) begin
        if (i_grid.own_pilot && i_grid.valid && pilot_room) begin
          pilot_count_r <= pilot_count_r + 1'b1;
          row_flush_r   <= (fill_lane == LANE_W'(LANES - 1)) || grid_end;
        end else begin
          row_flush_r <= grid_end && (fill_lane != '0);
        end
        load_end_r <= grid_end;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start || row_flush_r) begin
      row_buffer_r <= '0;
    end
    if (grid_take && i_grid.own_pilot && i_grid.valid && pilot_room) begin
      row_buffer_r[fill_lane] <= ENTRY_W'(pilot_entry_t'{bin: grid_bin, value: i_grid.value});
    end
    if (grid_take) begin
      row_flush_addr_r <= ROW_W'(pilot_count_r >> LANE_W);
    end
  end

  // Pilot count and rows of the residual
  logic [ROW_W-1:0] rows;

  assign rows = ROW_W'((pilot_count_r + PILOT_COUNT_W'(LANES - 1)) >> LANE_W);

  // Reciprocal of the pilot count by restoring division, floor(2^20 / M)
  logic [STEP_W-1:0] recip_steps_r;
  logic [PILOT_COUNT_W:0] remainder_r;
  logic [LS_RECIP_W-1:0] recip_r;
  logic [PILOT_COUNT_W+1:0] remainder_shifted;

  assign remainder_shifted = {remainder_r, 1'b0};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recip_steps_r <= '0;
    end else if (load_end_r) begin
      recip_steps_r <= STEP_W'(LS_RECIP_W);
    end else if (recip_steps_r != '0) begin
      recip_steps_r <= recip_steps_r - 1'b1;
    end
  end

  // The numerator 2^20 enters as a one in the first step
  always_ff @(posedge i_clk) begin
    if (load_end_r) begin
      remainder_r <= '0;
      recip_r <= '0;
    end else if (recip_steps_r != '0) begin
      if ((remainder_shifted | (PILOT_COUNT_W + 2)'(recip_steps_r == STEP_W'(LS_RECIP_W)))
          >= (PILOT_COUNT_W + 2)'(pilot_count_r)) begin
        remainder_r <= (PILOT_COUNT_W + 1)'((remainder_shifted |
            (PILOT_COUNT_W + 2)'(recip_steps_r == STEP_W'(LS_RECIP_W))) -
            (PILOT_COUNT_W + 2)'(pilot_count_r));
        recip_r <= {recip_r[LS_RECIP_W-2:0], 1'b1};
      end else begin
        remainder_r <= (PILOT_COUNT_W + 1)'(remainder_shifted |
            (PILOT_COUNT_W + 2)'(recip_steps_r == STEP_W'(LS_RECIP_W)));
        recip_r <= {recip_r[LS_RECIP_W-2:0], 1'b0};
      end
    end
  end

  // Visit sequence: tap in the list and sweep
  logic [TAP_INDEX_W-1:0] tap_r;
  logic [SWEEP_W-1:0] sweep_r;
  logic last_visit;
  logic [ROW_W-1:0] issue_row_r;
  logic issue;
  logic pass_last_issue;
  logic [ACC_LATENCY:0] last_pipe_r;
  logic quot_start;
  logic [QUOT_STAGES-1:0] quot_pipe_r;
  logic quot_done;
  logic [TAP_W-1:0] write_index_r;

  assign issue = (state_r == STATE_PASS) && (issue_row_r < rows);
  assign pass_last_issue = issue && (issue_row_r == rows - 1'b1);
  assign last_visit = (TAP_W'(tap_r) == tap_count_r - 1'b1) && (sweep_r == sweeps_r - 1'b1);
  assign quot_start = last_pipe_r[ACC_LATENCY];
  assign quot_done = quot_pipe_r[QUOT_STAGES-1];

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      STATE_IDLE: if (i_start) state_nxt = STATE_LOAD;
      STATE_LOAD: if (grid_end) state_nxt = STATE_RECIP;
      STATE_RECIP: begin
        if (!load_end_r && !row_flush_r && recip_steps_r == '0) begin
          state_nxt = ((pilot_count_r == '0) || (tap_count_r == '0)) ? STATE_DONE : STATE_PASS;
        end
      end
      STATE_PASS: if (pass_last_issue) state_nxt = STATE_QUOT;
      STATE_QUOT: if (quot_done) state_nxt = last_visit ? STATE_WRITE : STATE_PASS;
      STATE_WRITE: if (write_index_r == tap_count_r - 1'b1) state_nxt = STATE_DONE;
      STATE_DONE: state_nxt = STATE_IDLE;
      default: state_nxt = STATE_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= STATE_IDLE;
      issue_row_r <= '0;
      tap_r <= '0;
      sweep_r <= '0;
      write_index_r <= '0;
    end else begin
      state_r <= state_nxt;
      if (state_r == STATE_RECIP) begin
        issue_row_r <= '0;
        tap_r <= '0;
        sweep_r <= '0;
        write_index_r <= '0;
      end else if (issue) begin
        issue_row_r <= issue_row_r + 1'b1;
      end else if ((state_r == STATE_QUOT) && quot_done) begin
        issue_row_r <= '0;
        if (TAP_W'(tap_r) == tap_count_r - 1'b1) begin
          tap_r   <= '0;
          sweep_r <= sweep_r + 1'b1;
        end else begin
          tap_r <= tap_r + 1'b1;
        end
      end else if (state_r == STATE_WRITE) begin
        write_index_r <= write_index_r + 1'b1;
      end
    end
  end

  // Correction of the previous visit, removed during this visit's pass
  cplx18_t correction_r;
  logic [DELAY_W-1:0] correction_delay_r;
  logic [DELAY_W-1:0] visit_delay_r;

  // The visited delay is registered when the visit changes, off the product path
  always_ff @(posedge i_clk) begin
    if (state_r == STATE_RECIP) begin
      visit_delay_r <= delays_r[0];
    end else if ((state_r == STATE_QUOT) && quot_done) begin
      visit_delay_r <= delays_r[(TAP_W'(tap_r)==tap_count_r-1'b1)?'0 : tap_r+1'b1];
    end
  end

  // Residual RAM, one row of four pilots per word
  logic ram_wr;
  logic [ROW_W-1:0] ram_wr_addr;
  logic [WORD_W-1:0] ram_wr_data;
  logic [WORD_W-1:0] ram_rd_data;
  logic s8_valid_r;
  logic [ROW_W-1:0] s8_row_r;
  pilot_entry_t [LANES-1:0] s8_entry_r;

  assign ram_wr = row_flush_r || s8_valid_r;
  assign ram_wr_addr = row_flush_r ? row_flush_addr_r : s8_row_r;
  assign ram_wr_data = row_flush_r ? WORD_W'(row_buffer_r) : WORD_W'(s8_entry_r);

  vb_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(WORD_W)
  ) u_residual (
      .i_clk    (i_clk),
      .i_wr_en  (i_rst_n && ram_wr),
      .i_wr_addr(ram_wr_addr),
      .i_wr_data(ram_wr_data),
      .i_wr_mask('1),
      .i_rd_en  (i_rst_n && issue),
      .i_rd_addr(issue_row_r),
      .o_rd_data(ram_rd_data)
  );

  // Stage 1: RAM data and lane validity
  logic s1_valid_r;
  logic [ROW_W-1:0] s1_row_r;
  logic [LANES-1:0] s1_lanes_r;
  logic [LANES-1:0] issue_lanes;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      issue_lanes[lane] = ((PILOT_COUNT_W + 1)'(issue_row_r) * (PILOT_COUNT_W + 1)'(LANES) +
                           (PILOT_COUNT_W + 1)'(lane)) < (PILOT_COUNT_W + 1)'(pilot_count_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_row_r   <= issue_row_r;
    s1_lanes_r <= issue_lanes;
  end

  // Stage 2: bin times delay for the removed and the visited tap
  pilot_entry_t [LANES-1:0] s1_entry;
  logic s2_valid_r;
  logic [ROW_W-1:0] s2_row_r;
  logic [LANES-1:0] s2_lanes_r;
  pilot_entry_t [LANES-1:0] s2_entry_r;
  logic [LANES-1:0][FFT_LOG2_MAX-1:0] s2_remove_product_r;
  logic [LANES-1:0][FFT_LOG2_MAX-1:0] s2_visit_product_r;

  assign s1_entry = ram_rd_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_row_r   <= s1_row_r;
    s2_lanes_r <= s1_lanes_r;
    s2_entry_r <= s1_entry;
    for (int lane = 0; lane < LANES; lane++) begin
      s2_remove_product_r[lane] <= s1_entry[lane].bin * correction_delay_r;
      s2_visit_product_r[lane]  <= s1_entry[lane].bin * visit_delay_r;
    end
  end

  // Stages 3 to 7: the previous correction on this pilot, delta * exp(-j theta)
  typedef struct packed {
    logic [ROW_W-1:0]        row;
    logic                    lane_valid;
    logic [BIN_W-1:0]        bin;
    cplx18_t                 residual;
    logic [FFT_LOG2_MAX-1:0] visit_phase;
  } remove_side_t;

  localparam int REMOVE_SIDE_W = $bits(remove_side_t);

  logic [LANES-1:0] removed_valid;
  cplx18_t [LANES-1:0] removed_value;
  logic [LANES-1:0][REMOVE_SIDE_W-1:0] removed_side_bits;
  remove_side_t [LANES-1:0] removed_side;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_remove
    remove_side_t side;
    logic [FFT_LOG2_MAX-1:0] remove_phase;

    assign remove_phase = -rotation_index(mode_r, s2_remove_product_r[lane]);
    assign side = '{
            row: s2_row_r,
            lane_valid: s2_lanes_r[lane],
            bin: s2_entry_r[lane].bin,
            residual: s2_entry_r[lane].value,
            visit_phase: rotation_index(mode_r, s2_visit_product_r[lane])
        };

    vb_rotate #(
        .SIDE_W(REMOVE_SIDE_W)
    ) u_remove (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(s2_valid_r),
        .i_phase(remove_phase),
        .i_value(correction_r),
        .i_side (REMOVE_SIDE_W'(side)),
        .o_valid(removed_valid[lane]),
        .o_value(removed_value[lane]),
        .o_side (removed_side_bits[lane])
    );

    assign removed_side[lane] = remove_side_t'(removed_side_bits[lane]);
  end

  // Stage 8: new residual, written back
  logic [LANES-1:0] s8_lanes_r;
  logic [LANES-1:0][FFT_LOG2_MAX-1:0] s8_visit_phase_r;

  function automatic logic signed [MANT_W-1:0] residual_sub(
      input logic signed [MANT_W-1:0] residual, input logic signed [MANT_W-1:0] removed);
    return sat18(48'(residual) - 48'(removed));
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s8_valid_r <= 1'b0;
    end else begin
      s8_valid_r <= removed_valid[0];
    end
  end

  always_ff @(posedge i_clk) begin
    s8_row_r <= removed_side[0].row;
    for (int lane = 0; lane < LANES; lane++) begin
      s8_lanes_r[lane] <= removed_side[lane].lane_valid;
      s8_entry_r[lane].bin <= removed_side[lane].bin;
      s8_visit_phase_r[lane] <= removed_side[lane].visit_phase;
      if (removed_side[lane].lane_valid) begin
        s8_entry_r[lane].value.re <= residual_sub(
            removed_side[lane].residual.re, removed_value[lane].re
        );
        s8_entry_r[lane].value.im <= residual_sub(
            removed_side[lane].residual.im, removed_value[lane].im
        );
      end else begin
        s8_entry_r[lane].value <= removed_side[lane].residual;
      end
    end
  end

  // Stages 9 to 13: residual times exp(+j theta) of the visited tap
  logic [LANES-1:0] turned_valid;
  cplx18_t [LANES-1:0] turned_value;
  logic [LANES-1:0] turned_lane;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_visit
    vb_rotate #(
        .SIDE_W(1)
    ) u_visit (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(s8_valid_r),
        .i_phase(s8_visit_phase_r[lane]),
        .i_value(s8_entry_r[lane].value),
        .i_side (s8_lanes_r[lane]),
        .o_valid(turned_valid[lane]),
        .o_value(turned_value[lane]),
        .o_side (turned_lane[lane])
    );
  end

  // Stage 14: lane sum, stage 15: accumulator
  logic s14_valid_r;
  logic signed [LANE_SUM_W-1:0] lane_sum_re_r;
  logic signed [LANE_SUM_W-1:0] lane_sum_im_r;
  logic signed [ACC_W-1:0] acc_re_r;
  logic signed [ACC_W-1:0] acc_im_r;
  logic signed [LANE_SUM_W-1:0] lane_sum_re_nxt;
  logic signed [LANE_SUM_W-1:0] lane_sum_im_nxt;

  always_comb begin
    lane_sum_re_nxt = '0;
    lane_sum_im_nxt = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (turned_lane[lane]) begin
        lane_sum_re_nxt = lane_sum_re_nxt + LANE_SUM_W'(turned_value[lane].re);
        lane_sum_im_nxt = lane_sum_im_nxt + LANE_SUM_W'(turned_value[lane].im);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s14_valid_r <= 1'b0;
    end else begin
      s14_valid_r <= turned_valid[0];
    end
  end

  always_ff @(posedge i_clk) begin
    lane_sum_re_r <= lane_sum_re_nxt;
    lane_sum_im_r <= lane_sum_im_nxt;
    if (issue && (issue_row_r == '0)) begin
      acc_re_r <= '0;
      acc_im_r <= '0;
    end else if (s14_valid_r) begin
      acc_re_r <= acc_re_r + ACC_W'(lane_sum_re_r);
      acc_im_r <= acc_im_r + ACC_W'(lane_sum_im_r);
    end
  end

  // The last read of a pass reaches the accumulator after a fixed latency
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_pipe_r <= '0;
      quot_pipe_r <= '0;
    end else begin
      last_pipe_r <= {last_pipe_r[ACC_LATENCY-1:0], pass_last_issue};
      quot_pipe_r <= {quot_pipe_r[QUOT_STAGES-2:0], quot_start};
    end
  end

  // Quotient stages: partial products, sum, shift and tap update. The rounding
  // half rides on the low partial product to keep the sum at two operands.
  localparam int ROUND_HALF = 1 << (RECIP_FRAC - 1);

  logic signed [PROD_LO_W-1:0] prod_lo_re_r;
  logic signed [PROD_LO_W-1:0] prod_lo_im_r;
  logic signed [PROD_HI_W-1:0] prod_hi_re_r;
  logic signed [PROD_HI_W-1:0] prod_hi_im_r;
  logic signed [QUOT_SUM_W-1:0] quot_re_r;
  logic signed [QUOT_SUM_W-1:0] quot_im_r;
  cplx18_t delta_r;
  logic [RECIP_LO_W-1:0] recip_lo;
  logic [RECIP_HI_W-1:0] recip_hi;
  cplx18_t [TAP_MAX-1:0] values_r;

  assign recip_lo = recip_r[RECIP_LO_W-1:0];
  assign recip_hi = recip_r[LS_RECIP_W-1:RECIP_LO_W];

  always_ff @(posedge i_clk) begin
    prod_lo_re_r <= PROD_LO_W'(acc_re_r) * $signed({1'b0, recip_lo}) + PROD_LO_W'(ROUND_HALF);
    prod_lo_im_r <= PROD_LO_W'(acc_im_r) * $signed({1'b0, recip_lo}) + PROD_LO_W'(ROUND_HALF);
    prod_hi_re_r <= PROD_HI_W'(acc_re_r) * $signed({1'b0, recip_hi});
    prod_hi_im_r <= PROD_HI_W'(acc_im_r) * $signed({1'b0, recip_hi});
    quot_re_r <= (QUOT_SUM_W'(prod_hi_re_r) <<< RECIP_LO_W) + QUOT_SUM_W'(prod_lo_re_r);
    quot_im_r <= (QUOT_SUM_W'(prod_hi_im_r) <<< RECIP_LO_W) + QUOT_SUM_W'(prod_lo_im_r);
    delta_r.re <= sat18(48'(quot_re_r >>> RECIP_FRAC));
    delta_r.im <= sat18(48'(quot_im_r >>> RECIP_FRAC));
  end

  always_ff @(posedge i_clk) begin
    if (state_r == STATE_RECIP) begin
      values_r <= '0;
    end else if (quot_done) begin
      values_r[tap_r].re <= sat18(48'(values_r[tap_r].re) + 48'(delta_r.re));
      values_r[tap_r].im <= sat18(48'(values_r[tap_r].im) + 48'(delta_r.im));
    end
  end

  // The first visit has nothing to remove
  always_ff @(posedge i_clk) begin
    if (state_r == STATE_RECIP) begin
      correction_r <= '0;
      correction_delay_r <= '0;
    end else if (quot_done) begin
      correction_r <= delta_r;
      correction_delay_r <= visit_delay_r;
    end
  end

  // Values onto the half CIR scale, v = h * N * 2^-(e + 1)
  logic write_valid_r;
  logic [TAP_INDEX_W-1:0] write_slot_r;
  cplx18_t write_value_r;
  logic signed [EXP_W+1:0] scale_shift;

  assign scale_shift = (EXP_W + 2)'((mode_r == MODE_8K) ? FFT_LOG2_MAX : FFT_LOG2_2K) -
      (EXP_W + 2)'(exp_r) - 1'b1;

  function automatic logic signed [MANT_W-1:0] to_cir_scale(input logic signed [MANT_W-1:0] value,
                                                            input logic signed [EXP_W+1:0] shift);
    logic signed [47:0] wide;
    wide = 48'(value);
    if (shift >= 0) begin
      if (shift >= (EXP_W + 2)'(MANT_W)) begin
        return (value == '0) ? '0 : (value[MANT_W-1] ? -MANT_POS_MAX : MANT_POS_MAX);
      end
      return sat18(wide <<< shift);
    end
    return sat18(round_shift(wide, -int'(shift)));
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= 1'b0;
    end else begin
      write_valid_r <= (state_r == STATE_WRITE);
    end
  end

  always_ff @(posedge i_clk) begin
    write_slot_r <= TAP_INDEX_W'(write_index_r);
    write_value_r.re <= to_cir_scale(values_r[TAP_INDEX_W'(write_index_r)].re, scale_shift);
    write_value_r.im <= to_cir_scale(values_r[TAP_INDEX_W'(write_index_r)].im, scale_shift);
  end

  logic done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
    end else begin
      done_r <= (state_r == STATE_DONE);
    end
  end

  assign o_busy = (state_r != STATE_IDLE) || done_r;
  assign o_done = done_r;
  assign o_tap_index = TAP_INDEX_W'(delay_index_r);
  assign o_value_wr = write_valid_r;
  assign o_value_index = write_slot_r;
  assign o_value = write_value_r;
  assign o_pilot_count = pilot_count_r;

  // Checks
`ifndef SYNTHESIS
  ap_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (state_r == STATE_IDLE))
  else $error("vb_tapest_pilot_ls: job started while one runs");

  ap_pilot_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   grid_take && i_grid.own_pilot && i_grid.valid |-> pilot_room)
  else $error("vb_tapest_pilot_ls: more own pilots than the specification allows");

  ap_flush_no_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(row_flush_r && s8_valid_r))
  else $error("vb_tapest_pilot_ls: load and pass met on the residual write port");

  ap_quot_in_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) quot_start |-> (state_r == STATE_QUOT))
  else $error("vb_tapest_pilot_ls: pass ended outside the quotient state");

  ap_lanes_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (removed_valid == '0 || &removed_valid) && (turned_valid == '0 || &turned_valid))
  else $error("vb_tapest_pilot_ls: lanes out of step");

  ap_no_grid_outside_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_grid_ready |-> o_busy)
  else $error("vb_tapest_pilot_ls: grid stream taken outside a job");
`endif

endmodule
