// FFT window timing in accepted samples
//
// Once armed, the first symbol start from the guard correlator fixes the
// window so that it opens the back-off before the useful part, and a window
// start is then given every symbol period. Until a tap list arrives, each
// later symbol start sets the move of the next period that restores that
// placement, up to a quarter guard. A tap list sets a target offset that puts
// its earliest tap the margin after the window start, and the window then
// steps towards it by at most a quarter guard per period. Moves are applied
// when a period ends, and the accumulated move is kept modulo N.
module vb_loops_window
  import vb_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_arm,
    input  logic                           i_disarm,
    input  logic                           i_valid,
    input  logic                           i_sym_start,
    input  fft_mode_e                      i_mode,
    input  guard_e                         i_guard,
    input  logic        [            11:0] i_backoff,
    input  logic        [            11:0] i_margin,
    input  logic                           i_taps_on,
    input  logic                           i_list_new,
    input  fft_mode_e                      i_list_mode,
    input  logic        [FFT_LOG2_MAX-1:0] i_list_offset,
    // Only the delay modulo N moves the window
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic signed [       TAU_W-1:0] i_list_earliest,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           o_armed,
    output logic                           o_win_start,
    output logic        [FFT_LOG2_MAX-1:0] o_win_offset,
    output logic                           o_start_valid,
    output logic        [FFT_LOG2_MAX-1:0] o_start_offset
);

  localparam int COUNT_W = FFT_LOG2_MAX + 1;
  localparam int MOVE_W = FFT_LOG2_MAX;
  localparam logic [COUNT_W-1:0] USEFUL_8K = COUNT_W'(1 << FFT_LOG2_MAX);
  localparam logic [COUNT_W-1:0] USEFUL_2K = COUNT_W'(1 << FFT_LOG2_2K);

  typedef enum logic [1:0] {
    WIN_OFF,
    WIN_WAIT,
    WIN_RUN
  } win_state_e;

  win_state_e state_r, state_nxt;
  logic [COUNT_W-1:0] count_r, count_nxt;
  logic signed [MOVE_W-1:0] move_r, move_nxt;
  logic [FFT_LOG2_MAX-1:0] offset_r, offset_nxt;
  logic [COUNT_W-1:0] period_r;
  logic [COUNT_W-1:0] last_r;
  logic [FFT_LOG2_MAX-1:0] mask_r;
  logic judge_r, judge_nxt;
  logic signed [COUNT_W:0] diff_r;
  logic signed [COUNT_W:0] wrapped_r;
  logic [COUNT_W-1:0] sym_pos_r, sym_pos_nxt;
  logic decide_r;
  logic apply_r;
  logic signed [MOVE_W-1:0] pending_r, pending_nxt;
  logic settle_r, settle_nxt;

  // Last symbol start in the timing of window offset 0
  logic [FFT_LOG2_MAX-1:0] sym_offset_r, sym_offset_nxt;
  logic wrap_r;
  logic [FFT_LOG2_MAX-1:0] start_offset_r;

  // Placement from the tap list
  logic tap_mode_r;
  logic [2:0] tap_arm_r;
  logic [FFT_LOG2_MAX-1:0] target_r;
  logic [FFT_LOG2_MAX-1:0] planned_r;
  logic signed [MOVE_W-1:0] error_r;
  logic signed [MOVE_W-1:0] step_r;
  logic signed [MOVE_W-1:0] step_max_r;

  // Symbol period N + G, the last sample index of this period and the mask N - 1
  always_ff @(posedge i_clk) begin
    logic [COUNT_W-1:0] useful;
    useful = (i_mode == MODE_8K) ? USEFUL_8K : USEFUL_2K;
    period_r <= useful + (useful >> (3'd5 - {1'b0, i_guard}));
    last_r <= period_r + unsigned'(COUNT_W'(move_r)) - 1'b1;
    mask_r <= (i_mode == MODE_8K) ? '1 : FFT_LOG2_MAX'((1 << FFT_LOG2_2K) - 1);
    step_max_r <= MOVE_W'(useful >> (3'd7 - {1'b0, i_guard}));
  end

  // Target offset of the list, and the next step towards it, three stages
  always_ff @(posedge i_clk) begin
    logic [FFT_LOG2_MAX-1:0] error;
    if (i_list_new && (i_list_mode == i_mode)) begin
      target_r <= (i_list_offset + FFT_LOG2_MAX'(i_list_earliest) - FFT_LOG2_MAX'(i_margin)) & mask_r;
    end
    planned_r <= (offset_r + unsigned'(FFT_LOG2_MAX'(move_r))) & mask_r;
    error = (target_r - planned_r) & mask_r;
    if (mask_r[FFT_LOG2_MAX-1]) begin
      error_r <= signed'(error);
    end else begin
      error_r <= MOVE_W'(signed'(error[FFT_LOG2_2K-1:0]));
    end
    if (error_r > step_max_r) begin
      step_r <= step_max_r;
    end else if (error_r < -step_max_r) begin
      step_r <= -step_max_r;
    end else begin
      step_r <= error_r;
    end
  end

  // The tap list takes over once its step is through the stages above, and
  // gives way to the guard correlator at a disarm or a tap cap of 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tap_arm_r  <= '0;
      tap_mode_r <= 1'b0;
    end else if (i_disarm || !i_taps_on || (state_r == WIN_OFF)) begin
      tap_arm_r  <= '0;
      tap_mode_r <= 1'b0;
    end else begin
      tap_arm_r <= {tap_arm_r[1:0], i_list_new && (i_list_mode == i_mode) && (state_r == WIN_RUN)};
      if (tap_arm_r[2]) begin
        tap_mode_r <= 1'b1;
      end
    end
  end

  // Placement error of a symbol start, judged over three cycles. A start past
  // half a period belongs to the next window.
  always_ff @(posedge i_clk) begin
    diff_r <= signed'({1'b0, sym_pos_r}) - signed'({1'b0, COUNT_W'(i_backoff)});
    if (diff_r >= signed'({2'b00, period_r[COUNT_W-1:1]})) begin
      wrapped_r <= diff_r - signed'({1'b0, period_r});
      wrap_r <= 1'b1;
    end else begin
      wrapped_r <= diff_r;
      wrap_r <= 1'b0;
    end
  end

  // Window offset plus the sample of the last symbol start, less a period when
  // the start belongs to the next window. The guard correlator holds the main
  // path there, so the back-off centre of any window is this minus its offset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_offset_r <= '0;
    end else if (state_r != WIN_RUN) begin
      start_offset_r <= FFT_LOG2_MAX'(i_backoff) & mask_r;
    end else if (apply_r) begin
      start_offset_r <= (sym_offset_r + FFT_LOG2_MAX'(sym_pos_r) -
                         (wrap_r ? FFT_LOG2_MAX'(period_r) : '0)) & mask_r;
    end
  end

  always_comb begin
    state_nxt = state_r;
    count_nxt = count_r;
    move_nxt = move_r;
    offset_nxt = offset_r;
    judge_nxt = 1'b0;
    sym_pos_nxt = sym_pos_r;
    sym_offset_nxt = sym_offset_r;
    pending_nxt = pending_r;
    settle_nxt = settle_r;

    case (state_r)
      WIN_OFF: begin
        if (i_arm) begin
          state_nxt  = WIN_WAIT;
          offset_nxt = '0;
          move_nxt   = '0;
        end
      end
      WIN_WAIT: begin
        if (i_valid && i_sym_start) begin
          state_nxt   = WIN_RUN;
          count_nxt   = COUNT_W'(i_backoff) + 1'b1;
          pending_nxt = '0;
          settle_nxt  = 1'b0;
        end
      end
      WIN_RUN: begin
        if (i_valid && i_sym_start) begin
          judge_nxt = 1'b1;
          sym_pos_nxt = count_r;
          sym_offset_nxt = offset_r;
        end

        // The start of the period after a move is not judged, because its
        // window opened before the move took effect
        if (apply_r && !tap_mode_r && !settle_r) begin
          if (wrapped_r > signed'((COUNT_W + 1)'(step_max_r))) begin
            pending_nxt = step_max_r;
          end else if (wrapped_r < -signed'((COUNT_W + 1)'(step_max_r))) begin
            pending_nxt = -step_max_r;
          end else begin
            pending_nxt = MOVE_W'(wrapped_r);
          end
        end

        // The step of a new period is known before its last sample
        if (i_valid) begin
          if (count_r >= last_r) begin
            count_nxt   = '0;
            move_nxt    = tap_mode_r ? step_r : pending_r;
            settle_nxt  = !tap_mode_r && (pending_r != '0);
            pending_nxt = '0;
            offset_nxt  = (offset_r + unsigned'(FFT_LOG2_MAX'(move_r))) & mask_r;
          end else begin
            count_nxt = count_r + 1'b1;
          end
        end
      end
      default: state_nxt = WIN_OFF;
    endcase

    if (i_disarm) begin
      state_nxt = WIN_OFF;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= WIN_OFF;
      count_r <= '0;
      move_r <= '0;
      offset_r <= '0;
      judge_r <= 1'b0;
      decide_r <= 1'b0;
      apply_r <= 1'b0;
      sym_pos_r <= '0;
      sym_offset_r <= '0;
      pending_r <= '0;
      settle_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      count_r <= count_nxt;
      move_r <= move_nxt;
      offset_r <= offset_nxt;
      judge_r <= judge_nxt;
      decide_r <= judge_r;
      apply_r <= decide_r;
      sym_pos_r <= sym_pos_nxt;
      sym_offset_r <= sym_offset_nxt;
      pending_r <= pending_nxt;
      settle_r <= settle_nxt;
    end
  end

  assign o_armed = (state_r != WIN_OFF);
  assign o_win_start = (state_r == WIN_RUN) && i_valid && (count_r == '0) && !i_disarm;
  assign o_win_offset = offset_r;
  assign o_start_valid = (state_r == WIN_RUN);
  assign o_start_offset = start_offset_r;

  // Checks
`ifndef SYNTHESIS
  ap_move_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (move_r <= step_max_r) && (move_r >= -step_max_r) || !o_armed)
  else $error("vb_loops_window: move %0d beyond a quarter guard", move_r);

  ap_pending_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (pending_r <= step_max_r) && (pending_r >= -step_max_r) || !o_armed)
  else $error("vb_loops_window: pending move %0d beyond a quarter guard", pending_r);

  ap_list_same_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_list_new && (state_r == WIN_RUN) |-> i_list_mode == i_mode)
  else $error("vb_loops_window: tap list of the other mode");

  ap_disarm_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_disarm |=> (state_r == WIN_OFF) && !tap_mode_r)
  else $error("vb_loops_window: window still armed after a disarm");

  ap_arm_from_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r == WIN_OFF) && (state_nxt == WIN_WAIT) |=> (offset_r == '0) &&
                   (move_r == '0))
  else $error("vb_loops_window: armed with offset %0d and move %0d", offset_r, move_r);
`endif

endmodule
