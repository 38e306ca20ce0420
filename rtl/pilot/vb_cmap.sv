// Carrier-map walker
//
// After i_start the walker presents every active carrier of the mode once, in
// carrier order, one per accepted beat, with its kind, grid position and FFT
// bin. Continual-pilot and TPS membership comes from two pointers into the
// ascending firmware tables, each compared against the carrier counter and
// advanced once the walk reaches its entry, so the tables are never searched.
// With GRID_ONLY set the walk visits only the third-carrier grid.
module vb_cmap
  import vb_pkg::*;
#(
    parameter  bit GRID_ONLY = 1'b0,
    // Transform size and active carriers of each mode, shrunk only by proofs
    parameter  int LOG2_8K   = FFT_LOG2_MAX,
    parameter  int LOG2_2K   = FFT_LOG2_2K,
    parameter  int ACTIVE_8K = CARRIERS_8K,
    parameter  int ACTIVE_2K = CARRIERS_2K,
    localparam int CP_PTR_W  = $clog2(CP_MAX),
    localparam int TPS_PTR_W = $clog2(TPS_MAX)
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic                                            i_start,
    input  fft_mode_e                                       i_mode,
    input  logic          [             1:0]                i_phase,
    input  logic          [      CP_MAX-1:0][CARRIER_W-1:0] i_cp_table,
    input  logic          [  CP_COUNT_W-1:0]                i_cp_count,
    input  logic          [     TPS_MAX-1:0][CARRIER_W-1:0] i_tps_table,
    input  logic          [ TPS_COUNT_W-1:0]                i_tps_count,
    output logic                                            o_busy,
    output logic                                            o_valid,
    input  logic                                            i_ready,
    output logic          [   CARRIER_W-1:0]                o_carrier,
    output carrier_kind_e                                   o_kind,
    output logic                                            o_scattered,
    output logic          [      GRID_W-1:0]                o_grid,
    output logic                                            o_on_grid,
    output logic          [FFT_LOG2_MAX-1:0]                o_bin,
    output logic                                            o_last
);

  localparam int OFFSET_W = $clog2(SP_SPACING);
  localparam logic [OFFSET_W-1:0] OFFSET_STEP = OFFSET_W'(unsigned'(SP_STEP));
  localparam int GRID_PHASE_W = $clog2(GRID_STEP);
  localparam logic [GRID_PHASE_W-1:0] GRID_PHASE_LAST = GRID_PHASE_W'(GRID_STEP - 1);
  localparam int STRIDE = GRID_ONLY ? GRID_STEP : 1;
  localparam logic [OFFSET_W-1:0] OFFSET_STRIDE = OFFSET_W'(unsigned'(STRIDE));
  localparam logic [OFFSET_W-1:0] OFFSET_WRAP = OFFSET_W'(unsigned'(SP_SPACING - STRIDE));

  // Walker state, describing the next carrier to present
  logic                             run_r;
  logic                             run_nxt;
  logic          [   CARRIER_W-1:0] carrier_r;
  logic          [   CARRIER_W-1:0] carrier_nxt;
  logic          [    OFFSET_W-1:0] offset_r;
  logic          [    OFFSET_W-1:0] offset_nxt;
  logic          [GRID_PHASE_W-1:0] grid_phase_r;
  logic          [      GRID_W-1:0] grid_r;
  logic          [      GRID_W-1:0] grid_nxt;
  logic          [FFT_LOG2_MAX-1:0] bin_r;
  logic          [FFT_LOG2_MAX-1:0] bin_nxt;
  logic          [    CP_PTR_W-1:0] cp_ptr_r;
  logic          [    CP_PTR_W-1:0] cp_ptr_nxt;
  logic          [   CARRIER_W-1:0] cp_entry_r;
  logic          [   CARRIER_W-1:0] cp_entry_nxt;
  logic                             cp_left_r;
  logic                             cp_left_nxt;
  logic          [   TPS_PTR_W-1:0] tps_ptr_r;
  logic          [   TPS_PTR_W-1:0] tps_ptr_nxt;
  logic          [   CARRIER_W-1:0] tps_entry_r;
  logic          [   CARRIER_W-1:0] tps_entry_nxt;
  logic                             tps_left_r;
  logic                             tps_left_nxt;

  // Presented carrier
  logic                             valid_r;
  logic                             valid_nxt;
  logic          [   CARRIER_W-1:0] out_carrier_r;
  carrier_kind_e                    out_kind_r;
  logic                             out_scattered_r;
  logic          [      GRID_W-1:0] out_grid_r;
  logic                             out_on_grid_r;
  logic          [FFT_LOG2_MAX-1:0] out_bin_r;
  logic                             out_last_r;

  logic                             advance;
  logic                             step;
  logic                             is_continual;
  logic                             cp_reached;
  logic                             tps_reached;
  logic                             is_tps;
  logic                             is_scattered;
  logic                             is_last;
  carrier_kind_e                    kind;
  logic          [   CARRIER_W-1:0] last_carrier;
  logic          [FFT_LOG2_MAX-1:0] first_bin;
  logic          [FFT_LOG2_MAX-1:0] bin_mask;
  logic          [    OFFSET_W-1:0] scattered_offset;
  logic          [   CARRIER_W-1:0] cp_following;
  logic          [   CARRIER_W-1:0] tps_following;

  // Mode constants
  always_comb begin
    if (i_mode == MODE_8K) begin
      last_carrier = CARRIER_W'(ACTIVE_8K - 1);
      first_bin    = FFT_LOG2_MAX'((1 << LOG2_8K) - (ACTIVE_8K - 1) / 2);
      bin_mask     = FFT_LOG2_MAX'((1 << LOG2_8K) - 1);
    end else begin
      last_carrier = CARRIER_W'(ACTIVE_2K - 1);
      first_bin    = FFT_LOG2_MAX'((1 << LOG2_2K) - (ACTIVE_2K - 1) / 2);
      bin_mask     = FFT_LOG2_MAX'((1 << LOG2_2K) - 1);
    end
  end

  assign scattered_offset = OFFSET_STEP * {2'b00, i_phase};

  // Kind of the carrier under the walker
  assign is_continual = cp_left_r && (cp_entry_r == carrier_r);
  assign is_tps = tps_left_r && (tps_entry_r == carrier_r);

  // An entry the walk has reached or stepped over moves its pointer on
  assign cp_reached = cp_left_r && (cp_entry_r <= carrier_r);
  assign tps_reached = tps_left_r && (tps_entry_r <= carrier_r);
  assign is_scattered = (offset_r == scattered_offset);
  assign is_last = (carrier_r == last_carrier);

  always_comb begin
    if (is_continual) begin
      kind = CARRIER_CP;
    end else if (is_tps) begin
      kind = CARRIER_TPS;
    end else if (is_scattered) begin
      kind = CARRIER_SP;
    end else begin
      kind = CARRIER_DATA;
    end
  end

  // Entries after the current pointers, read from registers only
  always_comb begin
    cp_following = '0;
    for (int entry = 1; entry < CP_MAX; entry++) begin
      if (cp_ptr_r == CP_PTR_W'(unsigned'(entry - 1))) begin
        cp_following = i_cp_table[entry];
      end
    end
    tps_following = '0;
    for (int entry = 1; entry < TPS_MAX; entry++) begin
      if (tps_ptr_r == TPS_PTR_W'(unsigned'(entry - 1))) begin
        tps_following = i_tps_table[entry];
      end
    end
  end

  assign advance = !valid_r || i_ready;
  assign step = run_r && advance;

  // Walker
  always_comb begin
    run_nxt       = run_r;
    carrier_nxt   = carrier_r;
    offset_nxt    = offset_r;
    grid_nxt      = grid_r;
    bin_nxt       = bin_r;
    cp_ptr_nxt    = cp_ptr_r;
    cp_entry_nxt  = cp_entry_r;
    cp_left_nxt   = cp_left_r;
    tps_ptr_nxt   = tps_ptr_r;
    tps_entry_nxt = tps_entry_r;
    tps_left_nxt  = tps_left_r;

    if (i_start) begin
      run_nxt       = 1'b1;
      carrier_nxt   = '0;
      offset_nxt    = '0;
      grid_nxt      = '0;
      bin_nxt       = first_bin;
      cp_ptr_nxt    = '0;
      cp_entry_nxt  = i_cp_table[0];
      cp_left_nxt   = (i_cp_count != '0);
      tps_ptr_nxt   = '0;
      tps_entry_nxt = i_tps_table[0];
      tps_left_nxt  = (i_tps_count != '0);
    end else if (step) begin
      run_nxt     = !is_last;
      carrier_nxt = carrier_r + CARRIER_W'(unsigned'(STRIDE));
      offset_nxt  = (offset_r >= OFFSET_WRAP) ? offset_r - OFFSET_WRAP : offset_r + OFFSET_STRIDE;
      if (GRID_ONLY || (grid_phase_r == GRID_PHASE_LAST)) begin
        grid_nxt = grid_r + 1'b1;
      end
      bin_nxt = (bin_r + FFT_LOG2_MAX'(unsigned'(STRIDE))) & bin_mask;

      if (cp_reached) begin
        cp_ptr_nxt   = cp_ptr_r + 1'b1;
        cp_entry_nxt = cp_following;
        cp_left_nxt  = ({1'b0, cp_ptr_r} + 1'b1 < {1'b0, i_cp_count});
      end
      if (tps_reached) begin
        tps_ptr_nxt   = tps_ptr_r + 1'b1;
        tps_entry_nxt = tps_following;
        tps_left_nxt  = ({1'b0, tps_ptr_r} + 1'b1 < {1'b0, i_tps_count});
      end
    end
  end

  // Carrier index modulo the grid step. The grid walk moves a whole grid
  // step at a time, so its phase stays at zero.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grid_phase_r <= '0;
    end else if (i_start || GRID_ONLY) begin
      grid_phase_r <= '0;
    end else if (step) begin
      grid_phase_r <= (grid_phase_r == GRID_PHASE_LAST) ? '0 : grid_phase_r + 1'b1;
    end
  end

  // Output register
  always_comb begin
    valid_nxt = valid_r;
    if (advance) begin
      valid_nxt = run_r && !i_start;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r       <= 1'b0;
      valid_r     <= 1'b0;
      carrier_r   <= '0;
      offset_r    <= '0;
      grid_r      <= '0;
      bin_r       <= '0;
      cp_ptr_r    <= '0;
      cp_entry_r  <= '0;
      cp_left_r   <= 1'b0;
      tps_ptr_r   <= '0;
      tps_entry_r <= '0;
      tps_left_r  <= 1'b0;
    end else begin
      run_r       <= run_nxt;
      valid_r     <= valid_nxt;
      carrier_r   <= carrier_nxt;
      offset_r    <= offset_nxt;
      grid_r      <= grid_nxt;
      bin_r       <= bin_nxt;
      cp_ptr_r    <= cp_ptr_nxt;
      cp_entry_r  <= cp_entry_nxt;
      cp_left_r   <= cp_left_nxt;
      tps_ptr_r   <= tps_ptr_nxt;
      tps_entry_r <= tps_entry_nxt;
      tps_left_r  <= tps_left_nxt;
    end
  end

  // The carrier is reset, unlike the rest of the payload, because the pilot
  // unit takes its reference-sign address from it on every cycle, valid or
  // not, and the sign RAM is read on every running cycle. A walker that has
  // not yet been started would otherwise address past the end of the table.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_carrier_r <= '0;
    end else if (step) begin
      out_carrier_r <= carrier_r;
    end
  end

  // Rest of the payload follows the valid bit
  always_ff @(posedge i_clk) begin
    if (step) begin
      out_kind_r      <= kind;
      out_scattered_r <= is_scattered;
      out_grid_r      <= grid_r;
      out_on_grid_r   <= (grid_phase_r == '0);
      out_bin_r       <= bin_r;
      out_last_r      <= is_last;
    end
  end

  assign o_busy      = run_r || valid_r;
  assign o_valid     = valid_r;
  assign o_carrier   = out_carrier_r;
  assign o_kind      = out_kind_r;
  assign o_scattered = out_scattered_r;
  assign o_grid      = out_grid_r;
  assign o_on_grid   = out_on_grid_r;
  assign o_bin       = out_bin_r;
  assign o_last      = out_last_r;

`ifndef SYNTHESIS
  default clocking checks_clock @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  logic [CARRIER_W+3:0] presented;
  logic [CARRIER_W-1:0] following_r;
  logic                 cp_more;
  logic                 tps_more;

  assign presented = {o_carrier, o_kind, o_scattered, o_last};
  assign cp_more   = ({1'b0, cp_ptr_r} + 1'b1 < {1'b0, i_cp_count});
  assign tps_more  = ({1'b0, tps_ptr_r} + 1'b1 < {1'b0, i_tps_count});

  always_ff @(posedge i_clk) begin
    following_r <= o_carrier + CARRIER_W'(unsigned'(STRIDE));
  end

  // Checks
  ap_start_idle :
  assert property (i_start |-> !o_busy)
  else $error("vb_cmap: start while busy");

  ap_payload_stable :
  assert property (o_valid && !i_ready |=> o_valid && $stable(presented))
  else $error("vb_cmap: payload changed while stalled");

  ap_order :
  assert property (o_valid && i_ready && !o_last ##1 o_valid |-> o_carrier == following_r)
  else $error("vb_cmap: carriers out of order");

  ap_grid_only :
  assert property (o_valid |-> o_on_grid || !GRID_ONLY)
  else $error("vb_cmap: carrier %0d off the grid in a grid walk", o_carrier);

  ap_cp_ascending :
  assert property (step && cp_reached && cp_more |-> cp_following > cp_entry_r)
  else $error("vb_cmap: continual-pilot table not ascending at entry %0d", cp_ptr_r);

  ap_carrier_range :
  assert property (int'(o_carrier) < CARRIERS_8K)
  else $error("vb_cmap: presented carrier %0d past the 8K carriers", o_carrier);

  ap_tps_ascending :
  assert property (step && tps_reached && tps_more |-> tps_following > tps_entry_r)
  else $error("vb_cmap: TPS table not ascending at entry %0d", tps_ptr_r);
`endif

endmodule
