// Sparse tap vector into every group of the transform memory, and snapshot
//
// Each group is compared with every list delay, and the matching taps are
// selected into their lanes one stage later, so the job writes one group per
// cycle and every group exactly once. The snapshot port copies the list in the
// first cycles of the job. A trial vector writes the taps from a given span
// offset on one grid span earlier.
module vb_tapest_vector
  import vb_pkg::*;
  import vb_tapest_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_start,
    input  fft_mode_e                   i_mode,
    input  logic                        i_tm_set,
    input  logic                        i_snap_req,
    // Trial vector, its span start and the offset of the first moved tap
    input  logic                        i_trial,
    input  logic      [    DELAY_W-1:0] i_span_start,
    input  logic      [    DELAY_W-1:0] i_alias_from,
    // Window offset of the list's symbol less that of the written symbol
    input  logic      [    DELAY_W-1:0] i_shift,
    input  tap_t      [    TAP_MAX-1:0] i_taps,
    input  logic      [      TAP_W-1:0] i_count,
    output logic                        o_done,
    // Transform memory
    output tm_req_t                     o_tm_req,
    // Snapshot
    output logic                        o_snap_wr,
    output logic      [TAP_INDEX_W-1:0] o_snap_index,
    output logic      [    DELAY_W-1:0] o_snap_delay,
    output cplx18_t                     o_snap_value,
    output logic                        o_snap_done,
    output logic      [      TAP_W-1:0] o_snap_count
);

  logic                    running_r;
  logic [  GROUP_W:0]      group_r;
  logic [  GROUP_W:0]      group_end;
  logic                    hit_valid_r;
  logic [GROUP_W-1:0]      hit_group_r;
  logic [TAP_MAX-1:0][3:0] hit_r;
  logic                    snap_active_r;
  logic [  TAP_W-1:0]      snap_next_r;
  logic                    done_r;
  logic [DELAY_W-1:0]      delay_mask;
  logic [DELAY_W-1:0]      grid_span;
  logic [TAP_MAX-1:0]      moved_r;
  logic [DELAY_W-1:0]      shifted_r [TAP_MAX];
  logic [DELAY_W-1:0]      target_r  [TAP_MAX];

  assign group_end = (i_mode == MODE_8K) ? (GROUP_W + 1)'(FFT_N_MAX / 4) :
                                           (GROUP_W + 1)'(FFT_N_MAX / 16);

  // Group counter
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      group_r   <= '0;
    end else if (i_start) begin
      running_r <= 1'b1;
      group_r   <= '0;
    end else if (running_r) begin
      group_r <= group_r + 1'b1;
      if (group_r == group_end - 1'b1) begin
        running_r <= 1'b0;
      end
    end
  end

  // Index of every tap, worked out in the two cycles between the job start and
  // the first group. The list and the job parameters hold for the whole job.
  assign delay_mask = (i_mode == MODE_8K) ? DELAY_W'(FFT_N_MAX - 1) : DELAY_W'(FFT_N_MAX / 4 - 1);
  assign grid_span  = (i_mode == MODE_8K) ? DELAY_W'(SPAN_GRID_8K) : DELAY_W'(SPAN_GRID_2K);

  always_ff @(posedge i_clk) begin
    for (int tap = 0; tap < TAP_MAX; tap++) begin
      moved_r[tap] <= i_trial &&
          (((i_taps[tap].delay - i_span_start) & delay_mask) >= i_alias_from);
      shifted_r[tap] <= (i_taps[tap].delay - grid_span) & delay_mask;
      target_r[tap] <= ((moved_r[tap] ? shifted_r[tap] : i_taps[tap].delay) + i_shift) &
          delay_mask;
    end
  end

  // Delay match per tap and lane
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_valid_r <= 1'b0;
    end else begin
      hit_valid_r <= running_r;
    end
  end

  always_ff @(posedge i_clk) begin
    hit_group_r <= group_r[GROUP_W-1:0];
    for (int tap = 0; tap < TAP_MAX; tap++) begin
      for (int lane = 0; lane < 4; lane++) begin
        hit_r[tap][lane] <= (TAP_W'(tap) < i_count) &&
            (target_r[tap][DELAY_W-1:2] == group_r[GROUP_W-1:0]) &&
            (target_r[tap][1:0] == 2'(lane));
      end
    end
  end

  // Lane select and write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_tm_req.valid <= 1'b0;
    end else begin
      o_tm_req.valid <= hit_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    cplx18_t [3:0] lanes;
    lanes = '0;
    for (int tap = 0; tap < TAP_MAX; tap++) begin
      for (int lane = 0; lane < 4; lane++) begin
        lanes[lane] = lanes[lane] | (hit_r[tap][lane] ? i_taps[tap].value : '0);
      end
    end
    o_tm_req.write <= 1'b1;
    o_tm_req.set   <= i_tm_set;
    o_tm_req.group <= hit_group_r;
    o_tm_req.wdata <= lanes;
  end

  // Snapshot copy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_active_r <= 1'b0;
      snap_next_r   <= '0;
      o_snap_wr     <= 1'b0;
      o_snap_done   <= 1'b0;
    end else begin
      o_snap_wr   <= 1'b0;
      o_snap_done <= 1'b0;
      if (i_start) begin
        snap_active_r <= i_snap_req;
        snap_next_r   <= '0;
      end else if (snap_active_r) begin
        if (snap_next_r == i_count) begin
          snap_active_r <= 1'b0;
          o_snap_done   <= 1'b1;
        end else begin
          o_snap_wr   <= 1'b1;
          snap_next_r <= snap_next_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_snap_index <= snap_next_r[TAP_INDEX_W-1:0];
    o_snap_delay <= (i_taps[snap_next_r[TAP_INDEX_W-1:0]].delay + i_shift) & delay_mask;
    o_snap_value <= i_taps[snap_next_r[TAP_INDEX_W-1:0]].value;
    o_snap_count <= i_count;
  end

  // Done after the last write and the snapshot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
    end else begin
      done_r <= !i_start && !running_r && !hit_valid_r && o_tm_req.valid && !snap_active_r;
    end
  end

  assign o_done = done_r;

  // Invariants
`ifndef SYNTHESIS
  ap_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !running_r && !snap_active_r)
  else $error("vb_tapest_vector: write started while one runs");

  ap_count_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) running_r |-> (i_count <= TAP_W'(TAP_MAX)))
  else $error("vb_tapest_vector: tap count above the limit");
`endif

endmodule
