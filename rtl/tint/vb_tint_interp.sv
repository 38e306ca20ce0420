// Grid stream of the output symbol from the pilot store
//
// The job walks every grid position of the target symbol once. Own pilots
// (scattered on the symbol's phase, continual from the table) come from the
// target's slot in its own timing. In two-dimensional mode every other position
// takes the pseudo-pilot that its writer, the first symbol stored after the
// target with that position's phase, left in the target's slot, or the latest
// scattered pilot of the target's epoch when no writer is stored, rotated from
// the source window into the target window. The stream is credit paced into a
// FIFO because the RAM pipeline cannot stall.
module vb_tint_interp
  import vb_pkg::*;
  import vb_tint_pkg::*;
(
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic                                          i_start,
    /* verilator lint_off UNUSEDSIGNAL */
    // Guard and frame fields of the descriptor play no part here
    input  sym_desc_t                                     i_target_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  est_mode_e                                     i_est_mode,
    input  logic        [      CP_MAX-1:0][CARRIER_W-1:0] i_cp_table,
    input  logic        [  CP_COUNT_W-1:0]                i_cp_count,
    input  slot_desc_t  [  SLOT_COUNT-1:0]                i_desc,
    input  logic        [      SLOT_W-1:0]                i_next_slot,
    input  logic                                          i_store_idle,
    output logic                                          o_busy,
    output logic                                          o_done,
    output logic                                          o_target_missing,
    // RAM reads
    output logic                                          o_read_en,
    output logic        [      SLOT_W-1:0]                o_read_slot,
    output logic        [      GRID_W-1:0]                o_read_addr,
    input  logic        [SLOT_ENTRY_W-1:0]                i_slot_rdata,
    input  logic        [    LATEST_W-1:0]                i_latest_rdata,
    // Grid stream
    output logic                                          o_grid_valid,
    input  logic                                          i_grid_ready,
    output grid_value_t                                   o_grid
);

  localparam int FIFO_DEPTH = 16;
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int GRID_VALUE_W = $bits(grid_value_t);

  typedef enum logic [1:0] {
    STATE_IDLE,
    STATE_WAIT,
    STATE_RUN,
    STATE_DRAIN
  } state_e;

  // Sideband carried around the rotator
  typedef struct packed {
    logic [GRID_W-1:0] grid;
    logic              own_pilot;
    logic              valid;
  } side_t;

  localparam int SIDE_W = $bits(side_t);

  state_e state_r;
  state_e state_nxt;

  // Job parameters
  logic [SLOT_W-1:0] target_slot_nxt;
  logic target_found_nxt;
  // Offset 0 is the target itself and never has a writer
  logic [3:0] writer_present_nxt;
  logic [3:0][FFT_LOG2_MAX-1:0] writer_win_nxt;
  logic [SLOT_W-1:0] target_slot_r;
  logic [3:0] writer_present_r;
  logic [3:0][FFT_LOG2_MAX-1:0] writer_win_r;
  logic [EPOCH_W-1:0] target_epoch_r;
  logic [1:0] target_phase_r;
  logic [FFT_LOG2_MAX-1:0] target_win_r;
  fft_mode_e mode_r;
  est_mode_e est_mode_r;
  logic target_missing_r;

  always_comb begin
    target_found_nxt = 1'b0;
    target_slot_nxt  = '0;
    for (int s = 0; s < SLOT_COUNT; s++) begin
      if (i_desc[s].present && i_desc[s].tag == i_target_desc.tag) begin
        target_found_nxt = 1'b1;
        target_slot_nxt  = SLOT_W'(s);
      end
    end
  end

  // Writers from the registered target slot, in the wait state. The symbols
  // stored after the target run from the slot after it to the newest, and the
  // first of them with each phase is the writer of that phase.
  always_comb begin
    logic [SLOT_W-1:0] later;
    logic [SLOT_W-1:0] slot;
    logic [1:0] offset;
    later = i_next_slot - target_slot_r - 1'b1;
    writer_present_nxt = '0;
    writer_win_nxt = '0;
    for (int k = SLOT_COUNT - 1; k >= 1; k--) begin
      slot   = target_slot_r + SLOT_W'(k);
      offset = i_desc[slot].pilot_phase - target_phase_r;
      if (SLOT_W'(k) <= later && i_desc[slot].present && offset != 2'd0) begin
        writer_present_nxt[offset] = 1'b1;
        writer_win_nxt[offset] = i_desc[slot].win_offset;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      target_slot_r <= '0;
      target_epoch_r <= '0;
      target_phase_r <= '0;
      target_win_r <= '0;
      mode_r <= MODE_8K;
      est_mode_r <= EST_2D;
    end else if (i_start) begin
      target_slot_r <= target_slot_nxt;
      target_epoch_r <= i_target_desc.epoch;
      target_phase_r <= i_target_desc.pilot_phase;
      target_win_r <= i_target_desc.win_offset;
      mode_r <= i_target_desc.mode;
      est_mode_r <= i_est_mode;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      writer_present_r <= '0;
      writer_win_r <= '0;
    end else if (state_r == STATE_WAIT) begin
      writer_present_r <= writer_present_nxt;
      writer_win_r <= writer_win_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      target_missing_r <= 1'b0;
    end else if (i_start) begin
      target_missing_r <= !target_found_nxt;
    end
  end

  assign o_target_missing = target_missing_r;

  // Issue counters: grid position, its carrier and its FFT bin
  logic issue;
  logic last_issue;
  logic [GRID_W-1:0] grid_r;
  logic [CARRIER_W-1:0] carrier_r;
  logic [FFT_LOG2_MAX-1:0] bin_r;
  logic [GRID_W-1:0] last_grid;
  logic [GRID_W-1:0] pop_count_r;
  logic [FFT_LOG2_MAX-1:0] centre;
  logic fifo_pop;
  logic fifo_push;
  logic [FIFO_COUNT_W-1:0] fifo_count;
  logic [3:0] in_flight_r;

  assign last_grid = (mode_r == MODE_8K) ? GRID_W'(GRID_8K - 1) : GRID_W'(GRID_2K - 1);
  assign centre = (i_target_desc.mode == MODE_8K) ? FFT_LOG2_MAX'(CENTRE_8K) : FFT_LOG2_MAX'(CENTRE_2K);
  assign issue = (state_r == STATE_RUN)
      && ((FIFO_COUNT_W + 1)'(fifo_count) + (FIFO_COUNT_W + 1)'(in_flight_r) < (FIFO_COUNT_W + 1)'(FIFO_DEPTH));
  assign last_issue = issue && (grid_r == last_grid);

  // Continual-pilot table walk, two entries prefetched so that pilots on
  // neighbouring grid positions match on consecutive cycles
  logic [CP_INDEX_W:0] cp_index_r;
  logic [CARRIER_W-1:0] cp_current_r;
  logic [CARRIER_W-1:0] cp_next_r;
  logic cp_live;
  logic cp_match;
  logic cp_advance;
  logic [CP_INDEX_W:0] cp_fetch_index;

  assign cp_live = (CP_COUNT_W'(cp_index_r) < i_cp_count);
  assign cp_match = cp_live && (cp_current_r == carrier_r);
  assign cp_advance = issue && cp_live && (cp_current_r <= carrier_r);
  assign cp_fetch_index = cp_index_r + (CP_INDEX_W + 1)'(2);

  // The table is padded to a power of two so that the prefetch index never
  // leaves it. The padding never matches a carrier.
  localparam int CP_PADDED = 1 << CP_INDEX_W;

  logic [CP_PADDED-1:0][CARRIER_W-1:0] cp_padded;

  assign cp_padded = {{(CP_PADDED - CP_MAX) {{CARRIER_W{1'b1}}}}, i_cp_table};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cp_index_r <= '0;
      cp_current_r <= '1;
      cp_next_r <= '1;
    end else if (i_start) begin
      cp_index_r <= '0;
      cp_current_r <= i_cp_table[0];
      cp_next_r <= i_cp_table[1];
    end else if (cp_advance) begin
      cp_index_r <= cp_index_r + 1'b1;
      cp_current_r <= cp_next_r;
      cp_next_r <= cp_fetch_index[CP_INDEX_W] ? '1 : cp_padded[cp_fetch_index[CP_INDEX_W-1:0]];
    end
  end

  // Job control
  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      STATE_IDLE: if (i_start) state_nxt = STATE_WAIT;
      STATE_WAIT: if (i_store_idle) state_nxt = STATE_RUN;
      STATE_RUN: if (last_issue) state_nxt = STATE_DRAIN;
      STATE_DRAIN: if (fifo_pop && pop_count_r == last_grid) state_nxt = STATE_IDLE;
      default: state_nxt = STATE_IDLE;
    endcase
  end

  logic done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= STATE_IDLE;
      done_r <= 1'b0;
      grid_r <= '0;
      carrier_r <= '0;
      bin_r <= '0;
      pop_count_r <= '0;
      in_flight_r <= '0;
    end else begin
      state_r <= state_nxt;
      done_r <= (state_r == STATE_DRAIN) && (state_nxt == STATE_IDLE);
      in_flight_r <= in_flight_r + 4'(issue) - 4'(fifo_push);
      if (i_start) begin
        grid_r <= '0;
        carrier_r <= '0;
        bin_r <= -centre;
        pop_count_r <= '0;
      end else begin
        if (issue) begin
          grid_r <= grid_r + 1'b1;
          carrier_r <= carrier_r + CARRIER_W'(GRID_STEP);
          bin_r <= bin_r + FFT_LOG2_MAX'(GRID_STEP);
        end
        if (fifo_pop) begin
          pop_count_r <= pop_count_r + 1'b1;
        end
      end
    end
  end

  assign o_busy = (state_r != STATE_IDLE) || done_r;
  assign o_done = done_r;

  assign o_read_en = issue;
  assign o_read_slot = target_slot_r;
  assign o_read_addr = grid_r;

  // Stage 1: RAM data, choose the source
  logic r1_valid_r;
  logic [GRID_W-1:0] r1_grid_r;
  logic [FFT_LOG2_MAX-1:0] r1_bin_r;
  logic r1_own_r;
  logic [1:0] r1_offset_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_valid_r <= 1'b0;
    end else begin
      r1_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    r1_grid_r <= grid_r;
    r1_bin_r <= bin_r;
    r1_own_r <= (grid_r[1:0] == target_phase_r) || cp_match;
    r1_offset_r <= grid_r[1:0] - target_phase_r;
  end

  slot_entry_t entry;
  /* verilator lint_off UNUSEDSIGNAL */
  // The tag of the latest pilot is checked only by the writer
  latest_sp_t latest;
  /* verilator lint_on UNUSEDSIGNAL */
  logic pick_valid;
  cplx18_t pick_value;
  logic [FFT_LOG2_MAX-1:0] pick_delay;

  assign entry  = slot_entry_t'(i_slot_rdata);
  assign latest = latest_sp_t'(i_latest_rdata);

  always_comb begin
    pick_valid = 1'b0;
    pick_value = '0;
    pick_delay = '0;
    if (r1_own_r) begin
      pick_valid = 1'b1;
      pick_value = entry.value;
    end else if (est_mode_r == EST_1D) begin
      pick_valid = 1'b0;
    end else if (writer_present_r[r1_offset_r]) begin
      pick_valid = entry.valid;
      pick_value = entry.valid ? entry.value : '0;
      pick_delay = target_win_r - writer_win_r[r1_offset_r];
    end else if (latest.valid && latest.epoch == target_epoch_r) begin
      pick_valid = 1'b1;
      pick_value = latest.value;
      pick_delay = target_win_r - latest.win_offset;
    end
  end

  // Stage 2: rotation angle
  logic r2_valid_r;
  side_t r2_side_r;
  cplx18_t r2_value_r;
  logic [FFT_LOG2_MAX-1:0] r2_bin_r;
  logic [FFT_LOG2_MAX-1:0] r2_delay_r;
  logic [FFT_LOG2_MAX-1:0] product;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r2_valid_r <= 1'b0;
    end else begin
      r2_valid_r <= r1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    r2_side_r  <= '{grid: r1_grid_r, own_pilot: r1_own_r, valid: pick_valid};
    r2_value_r <= pick_value;
    r2_bin_r   <= r1_bin_r;
    r2_delay_r <= pick_delay;
  end

  assign product = r2_bin_r * r2_delay_r;

  logic r3_valid_r;
  side_t r3_side_r;
  cplx18_t r3_value_r;
  logic [FFT_LOG2_MAX-1:0] r3_phase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r3_valid_r <= 1'b0;
    end else begin
      r3_valid_r <= r2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    r3_side_r  <= r2_side_r;
    r3_value_r <= r2_value_r;
    r3_phase_r <= rotation_index(mode_r, product);
  end

  // Stages 4 to 8: rotation into the target window
  cplx18_t rot_value;
  logic [SIDE_W-1:0] rot_side_bits;
  side_t rot_side;
  grid_value_t push_value;
  logic [GRID_VALUE_W-1:0] fifo_data;
  logic fifo_empty;

  vb_rotate #(
      .SIDE_W(SIDE_W)
  ) u_rotate (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(r3_valid_r),
      .i_phase(r3_phase_r),
      .i_value(r3_value_r),
      .i_side (SIDE_W'(r3_side_r)),
      .o_valid(fifo_push),
      .o_value(rot_value),
      .o_side (rot_side_bits)
  );

  assign rot_side = side_t'(rot_side_bits);
  assign push_value = '{
          grid: rot_side.grid,
          own_pilot: rot_side.own_pilot,
          valid: rot_side.valid,
          value: rot_value
      };

  assign fifo_pop = o_grid_valid && i_grid_ready;

  vb_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(GRID_VALUE_W)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (fifo_push),
      .i_data (GRID_VALUE_W'(push_value)),
      .i_pop  (fifo_pop),
      .o_empty(fifo_empty),
      .o_data (fifo_data),
      .o_count(fifo_count)
  );

  assign o_grid_valid = !fifo_empty;
  assign o_grid = grid_value_t'(fifo_data);

  // Checks
`ifndef SYNTHESIS
  ap_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (state_r == STATE_IDLE))
  else $error("vb_tint_interp: job started while one runs");

  ap_target_stored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> target_found_nxt)
  else $error("vb_tint_interp: target symbol is not in the pilot store");

  ap_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (FIFO_COUNT_W + 1)'(fifo_count) + (FIFO_COUNT_W + 1)'(in_flight_r) <= (FIFO_COUNT_W + 1)'(FIFO_DEPTH))
  else $error("vb_tint_interp: credit count exceeded");

  ap_grid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_grid_valid && !i_grid_ready) |=> (o_grid_valid && $stable(
      o_grid
  )))
  else $error("vb_tint_interp: grid payload changed while stalled");

  ap_grid_only_in_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_grid_valid |-> o_busy)
  else $error("vb_tint_interp: grid value outside a job");
`endif

endmodule
