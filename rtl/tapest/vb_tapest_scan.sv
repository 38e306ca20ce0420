// One scan of the search span for the strongest new tap candidate
//
// The scan reads one group of four delays per cycle from the delay before the
// span to the delay after it. Each beat is judged once the first lane of the
// next beat is in, so every delay sees both neighbours for its first
// differences. Delays already in the search history are masked by comparing
// each requested group with the history while the read is in flight, and the
// first scan of a search also sums the residual energy of the span.
module vb_tapest_scan
  import vb_pkg::*;
  import vb_tapest_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    // Scan parameters, stable while the scan runs
    input  logic                                    i_start,
    input  fft_mode_e                               i_mode,
    input  logic                                    i_tm_set,
    input  logic      [   GROUP_W-1:0]              i_first_group,
    input  logic      [           1:0]              i_first_lane,
    input  logic      [     GROUP_W:0]              i_beats,
    input  logic      [    SPAN_W-1:0]              i_span,
    input  logic      [     MAG_W-1:0]              i_thresh,
    input  logic      [  HIST_MAX-1:0][DELAY_W-1:0] i_hist,
    input  logic      [HIST_INDEX_W:0]              i_hist_count,
    // Transform memory
    output tm_req_t                                 o_tm_req,
    input  tm_rsp_t                                 i_tm_rsp,
    // Result
    output logic                                    o_done,
    output logic                                    o_found,
    output logic      [   DELAY_W-1:0]              o_best_delay,
    output logic      [     MAG_W-1:0]              o_best_magnitude,
    output logic      [     LSE_W-1:0]              o_energy
);

  localparam int BASE_W = SPAN_W + 2;
  localparam int SQUARE_W = 2 * MANT_W;
  localparam int LANE_ENERGY_W = SQUARE_W + 1;
  localparam int PAIR_ENERGY_W = SQUARE_W + 2;
  localparam int BEAT_ENERGY_W = SQUARE_W + 3;
  // Squares take two stages, then lane sum, pair sum and beat sum
  localparam int ENERGY_STAGES = 5;

  typedef struct packed {
    logic                     valid;
    logic [GROUP_W-1:0]       group;
    logic signed [BASE_W-1:0] base;
  } beat_meta_t;

  typedef struct packed {
    logic                  valid;
    logic [GROUP_W-1:0]    group;
    logic [3:0]            eligible;
    logic [3:0]            used;
    logic [3:0][MAG_W-1:0] magnitude;
  } beat_t;

  typedef struct packed {
    logic               valid;
    logic [MAG_W-1:0]   magnitude;
    logic [DELAY_W-1:0] delay;
  } pick_t;

  logic                                        scanning_r;
  logic        [        GROUP_W:0]             beats_left_r;
  logic        [      GROUP_W-1:0]             group_r;
  logic signed [       BASE_W-1:0]             base_r;
  logic        [      GROUP_W-1:0]             group_mask;

  beat_meta_t                                  meta_r         [4];
  logic        [     HIST_MAX-1:0]             hist_hit_r;
  logic        [              3:0]             hist_lane_r;
  logic        [              3:0]             hist_lane_d_r;

  logic                                        a1_valid_r;
  logic        [      GROUP_W-1:0]             a1_group_r;
  logic        [              3:0]             a1_eligible_r;
  logic        [              3:0]             a1_used_r;
  logic        [              3:0][MANT_W-1:0] a1_abs_re_r;
  logic        [              3:0][MANT_W-1:0] a1_abs_im_r;
  cplx18_t     [              3:0]             a1_data_r;
  beat_t                                       a2_r;
  beat_t                                       cur_r;
  logic        [        MAG_W-1:0]             prev_mag_r;

  logic        [              3:0]             cand_r;
  logic                                        eval_valid_r;
  logic        [      GROUP_W-1:0]             eval_group_r;
  logic        [              3:0][ MAG_W-1:0] eval_mag_r;
  pick_t       [              1:0]             pair_r;
  pick_t                                       beat_best_r;
  pick_t                                       best_r;

  logic signed [     SQUARE_W-1:0]             square_re      [4];
  logic signed [     SQUARE_W-1:0]             square_im      [4];
  logic        [              3:0]             energy_mask_r  [2];
  logic        [  ENERGY_STAGES:1]             energy_valid_r;
  logic        [LANE_ENERGY_W-1:0]             lane_energy_r  [4];
  logic        [PAIR_ENERGY_W-1:0]             pair_energy_r  [2];
  logic        [BEAT_ENERGY_W-1:0]             beat_energy_r;
  logic        [        LSE_W-1:0]             energy_r;

  logic                                        pipe_busy;
  logic                                        done_r;

  assign group_mask = (i_mode == MODE_8K) ? GROUP_W'((FFT_N_MAX / 4) - 1) :
                                            GROUP_W'((FFT_N_MAX / 16) - 1);

  // Request issue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scanning_r   <= 1'b0;
      beats_left_r <= '0;
    end else if (i_start) begin
      scanning_r   <= 1'b1;
      beats_left_r <= i_beats;
    end else begin
      if (beats_left_r != '0) begin
        beats_left_r <= beats_left_r - 1'b1;
      end
      if (o_done) begin
        scanning_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      group_r <= i_first_group;
      base_r  <= -BASE_W'(i_first_lane);
    end else if (beats_left_r != '0) begin
      group_r <= (group_r + 1'b1) & group_mask;
      base_r  <= base_r + BASE_W'(4);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_tm_req.valid <= 1'b0;
    end else begin
      o_tm_req.valid <= (beats_left_r != '0) && !i_start;
    end
  end

  always_ff @(posedge i_clk) begin
    o_tm_req.write <= 1'b0;
    o_tm_req.set   <= i_tm_set;
    o_tm_req.group <= group_r;
    o_tm_req.wdata <= '0;
  end

  // Beat bookkeeping while the read is in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < 4; stage++) begin
        meta_r[stage].valid <= 1'b0;
      end
    end else begin
      meta_r[0].valid <= (beats_left_r != '0) && !i_start;
      for (int stage = 1; stage < 4; stage++) begin
        meta_r[stage].valid <= meta_r[stage-1].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    meta_r[0].group <= group_r;
    meta_r[0].base  <= base_r;
    for (int stage = 1; stage < 4; stage++) begin
      meta_r[stage].group <= meta_r[stage-1].group;
      meta_r[stage].base  <= meta_r[stage-1].base;
    end
  end

  // History compare, one group against every entry
  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < HIST_MAX; entry++) begin
      hist_hit_r[entry] <= (HIST_INDEX_W + 1)'(entry) < i_hist_count &&
          i_hist[entry][DELAY_W-1:2] == meta_r[0].group;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < 4; lane++) begin
      hist_lane_r[lane] <= 1'b0;
      for (int entry = 0; entry < HIST_MAX; entry++) begin
        if (hist_hit_r[entry] && i_hist[entry][1:0] == 2'(lane)) begin
          hist_lane_r[lane] <= 1'b1;
        end
      end
    end
    hist_lane_d_r <= hist_lane_r;
  end

  // Absolute values and span test
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a1_valid_r <= 1'b0;
    end else begin
      a1_valid_r <= meta_r[3].valid && i_tm_rsp.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    a1_group_r <= meta_r[3].group;
    a1_data_r  <= i_tm_rsp.rdata;
    for (int lane = 0; lane < 4; lane++) begin
      a1_abs_re_r[lane] <= abs18(i_tm_rsp.rdata[lane].re);
      a1_abs_im_r[lane] <= abs18(i_tm_rsp.rdata[lane].im);
      a1_eligible_r[lane] <= (meta_r[3].base + BASE_W'(lane) >= BASE_W'(1)) &&
          (meta_r[3].base + BASE_W'(lane) <= $signed(
          BASE_W'(i_span)
      ));
    end
    a1_used_r <= hist_lane_d_r;
  end

  // Magnitude measure
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a2_r.valid <= 1'b0;
    end else begin
      a2_r.valid <= a1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    a2_r.group    <= a1_group_r;
    a2_r.eligible <= a1_eligible_r;
    a2_r.used     <= a1_used_r;
    for (int lane = 0; lane < 4; lane++) begin
      a2_r.magnitude[lane] <= mag_measure(a1_abs_re_r[lane], a1_abs_im_r[lane]);
    end
  end

  // Judge the previous beat once the next one is in
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_r.valid  <= 1'b0;
      eval_valid_r <= 1'b0;
    end else begin
      eval_valid_r <= cur_r.valid;
      if (a2_r.valid) begin
        cur_r.valid <= 1'b1;
      end else if (cur_r.valid) begin
        cur_r.valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (a2_r.valid) begin
      cur_r.group     <= a2_r.group;
      cur_r.eligible  <= a2_r.eligible;
      cur_r.used      <= a2_r.used;
      cur_r.magnitude <= a2_r.magnitude;
      prev_mag_r      <= cur_r.magnitude[3];
    end
  end

  always_ff @(posedge i_clk) begin
    logic [MAG_W-1:0] left;
    logic [MAG_W-1:0] right;
    for (int lane = 0; lane < 4; lane++) begin
      left  = (lane == 0) ? prev_mag_r : cur_r.magnitude[(lane+3)%4];
      right = (lane == 3) ? a2_r.magnitude[0] : cur_r.magnitude[(lane+1)%4];
      cand_r[lane] <= cur_r.eligible[lane] && !cur_r.used[lane] &&
          (cur_r.magnitude[lane] > left) && (right <= cur_r.magnitude[lane]) &&
          (cur_r.magnitude[lane] >= i_thresh);
    end
    eval_group_r <= cur_r.group;
    eval_mag_r   <= cur_r.magnitude;
  end

  // Best of each lane pair, lower lane on a tie
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_r[0].valid   <= 1'b0;
      pair_r[1].valid   <= 1'b0;
      beat_best_r.valid <= 1'b0;
    end else begin
      pair_r[0].valid   <= eval_valid_r && (cand_r[0] || cand_r[1]);
      pair_r[1].valid   <= eval_valid_r && (cand_r[2] || cand_r[3]);
      beat_best_r.valid <= pair_r[0].valid || pair_r[1].valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int pair = 0; pair < 2; pair++) begin
      logic take_upper;
      take_upper = cand_r[2*pair+1] &&
          (!cand_r[2*pair] || eval_mag_r[2*pair+1] > eval_mag_r[2*pair]);
      pair_r[pair].magnitude <= eval_mag_r[2*pair+int'(take_upper)];
      pair_r[pair].delay     <= {eval_group_r, 1'(pair), take_upper};
    end
  end

  // Best of the beat
  always_ff @(posedge i_clk) begin
    if (pair_r[1].valid && (!pair_r[0].valid || pair_r[1].magnitude > pair_r[0].magnitude)) begin
      beat_best_r.magnitude <= pair_r[1].magnitude;
      beat_best_r.delay     <= pair_r[1].delay;
    end else begin
      beat_best_r.magnitude <= pair_r[0].magnitude;
      beat_best_r.delay     <= pair_r[0].delay;
    end
  end

  // Running best, the earlier delay on a tie
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      best_r.valid <= 1'b0;
    end else if (i_start) begin
      best_r.valid <= 1'b0;
    end else if (beat_best_r.valid &&
                 (!best_r.valid || beat_best_r.magnitude > best_r.magnitude)) begin
      best_r.valid <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_best_r.valid && (!best_r.valid || beat_best_r.magnitude > best_r.magnitude)) begin
      best_r.magnitude <= beat_best_r.magnitude;
      best_r.delay     <= beat_best_r.delay;
    end
  end

  // Span energy
  for (genvar lane = 0; lane < 4; lane++) begin : g_square
    vb_tapest_mul #(
        .A_W(MANT_W),
        .B_W(MANT_W)
    ) u_square_re (
        .i_clk    (i_clk),
        .i_a      (a1_data_r[lane].re),
        .i_b      (a1_data_r[lane].re),
        .o_product(square_re[lane])
    );

    vb_tapest_mul #(
        .A_W(MANT_W),
        .B_W(MANT_W)
    ) u_square_im (
        .i_clk    (i_clk),
        .i_a      (a1_data_r[lane].im),
        .i_b      (a1_data_r[lane].im),
        .o_product(square_im[lane])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      energy_valid_r <= '0;
    end else begin
      energy_valid_r <= {energy_valid_r[ENERGY_STAGES-1:1], a1_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    energy_mask_r[0] <= a1_eligible_r;
    energy_mask_r[1] <= energy_mask_r[0];
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < 4; lane++) begin
      lane_energy_r[lane] <= energy_mask_r[1][lane] ?
          LANE_ENERGY_W'(unsigned'(square_re[lane])) + LANE_ENERGY_W'(unsigned'(square_im[lane])) :
          '0;
    end
    for (int pair = 0; pair < 2; pair++) begin
      pair_energy_r[pair] <= PAIR_ENERGY_W'(lane_energy_r[2*pair]) +
          PAIR_ENERGY_W'(lane_energy_r[2*pair+1]);
    end
    beat_energy_r <= BEAT_ENERGY_W'(pair_energy_r[0]) + BEAT_ENERGY_W'(pair_energy_r[1]);
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      energy_r <= '0;
    end else if (energy_valid_r[ENERGY_STAGES]) begin
      energy_r <= energy_r + LSE_W'(beat_energy_r);
    end
  end

  // End of scan once the pipeline has drained
  assign pipe_busy = (beats_left_r != '0) || o_tm_req.valid || meta_r[0].valid ||
      meta_r[1].valid || meta_r[2].valid || meta_r[3].valid || a1_valid_r || a2_r.valid ||
      cur_r.valid || eval_valid_r || pair_r[0].valid || pair_r[1].valid ||
      beat_best_r.valid || (energy_valid_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
    end else begin
      done_r <= scanning_r && !i_start && !pipe_busy && !done_r;
    end
  end

  assign o_done           = done_r;
  assign o_found          = best_r.valid;
  assign o_best_delay     = best_r.delay;
  assign o_best_magnitude = best_r.magnitude;
  assign o_energy         = energy_r;

  // Invariants
`ifndef SYNTHESIS
  ap_response_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) meta_r[3].valid |-> i_tm_rsp.valid)
  else $error("vb_tapest_scan: read data missing at the expected latency");

  ap_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !scanning_r)
  else $error("vb_tapest_scan: scan started while one runs");

  function automatic logic in_history(input logic [DELAY_W-1:0] delay);
    for (int entry = 0; entry < HIST_MAX; entry++) begin
      if ((HIST_INDEX_W + 1)'(entry) < i_hist_count && i_hist[entry] == delay) return 1'b1;
    end
    return 1'b0;
  endfunction

  ap_pick_new :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_best_r.valid |-> !in_history(
      beat_best_r.delay
  ))
  else $error("vb_tapest_scan: history delay picked as a candidate");

  if (TM_RD_LAT != 3) begin : g_latency_check
    $error("vb_tapest_scan: the beat bookkeeping assumes a read latency of 3");
  end
`endif

endmodule
