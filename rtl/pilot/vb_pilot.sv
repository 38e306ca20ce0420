// Pilot unit of one branch
//
// A measurement job walks every active carrier of the spectrum in the
// transform memory, normalizes it to the carrier scale and hands it to the
// measurement datapath, which compares it with the previous measured symbol.
// An extraction job walks the spectrum again and sends either the LS value of
// every pilot to the pilot store or every carrier to the data delay. Every job
// takes one carrier per cycle through one fixed pipeline, fed by a carrier-map
// walker that visits every carrier or, for pilots, only the third-carrier grid.
module vb_pilot
  import vb_pkg::*;
  import vb_pilot_pkg::*;
  import vb_sine_pkg::TRIG_W;
#(
    parameter int FIFO_DEPTH = 16
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_start_meas,
    input  logic                                         i_start_ext,
    output logic                                         o_meas_done,
    output logic                                         o_ext_done,
    output logic                                         o_busy,
    input  logic                                         i_set,
    input  logic signed [      EXP_W-1:0]                i_exp,
    input  logic signed [    SCALE_W-1:0]                i_ref_scale,
    /* verilator lint_off UNUSEDSIGNAL */
    // Tags and frame fields of the descriptor belong to later units
    input  sym_desc_t                                    i_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [            1:0]                i_ext_phase,
    input  logic                                         i_ext_data,
    input  logic        [    ANGLE_W-1:0]                i_cpe,
    input  logic        [     RAMP_W-1:0]                i_ramp,
    input  logic        [     CP_MAX-1:0][CARRIER_W-1:0] i_cp_table,
    input  logic        [ CP_COUNT_W-1:0]                i_cp_count,
    input  logic        [    TPS_MAX-1:0][CARRIER_W-1:0] i_tps_table,
    input  logic        [TPS_COUNT_W-1:0]                i_tps_count,
    output logic        [SIGN_ADDR_W-1:0]                o_sign_addr,
    input  logic        [           31:0]                i_sign_word,
    output tm_req_t                                      o_tm_req,
    input  tm_rsp_t                                      i_tm_rsp,
    output logic        [            3:0][ ENERGY_W-1:0] o_phase_energy,
    output coherent_t   [            3:0]                o_coherent,
    output logic        [            1:0]                o_phase_best,
    output logic                                         o_phase_mismatch,
    output corr_t                                        o_cpe_corr,
    output corr_t                                        o_slope_corr,
    output logic signed [     CORR_W-1:0]                o_tps_metric,
    output logic        [CFO_OFFSETS-1:0][ METRIC_W-1:0] o_cfo_metric,
    output logic        [   METRIC_W-1:0]                o_quality,
    output logic        [   METRIC_W-1:0]                o_power,
    output logic        [ CP_COUNT_W-1:0]                o_votes,
    output logic        [ CP_COUNT_W-1:0]                o_pilots,
    output logic                                         o_prev_valid,
    output logic                                         o_pilot_valid,
    input  logic                                         i_pilot_ready,
    output grid_pilot_t                                  o_pilot,
    output logic                                         o_data_valid,
    input  logic                                         i_data_ready,
    output cplx18_t                                      o_data,
    output logic        [SAT_COUNT_W-1:0]                o_sat_count
);

  // Stage of the response is fixed by the client-port latency
  localparam int STAGES = 6;
  localparam int RSP_STAGE = 1 + TM_RD_LAT;
  localparam logic [1:0] PREP_LAST = 2'd3;
  localparam int CP_PTR_W = $clog2(CP_MAX);
  localparam int INFLIGHT_W = $clog2(FIFO_DEPTH + 1);
  localparam int CENTER_W = CARRIER_W - 1;
  localparam logic [CARRIER_W:0] NEAR_RANGE = (CARRIER_W + 1)'(unsigned'(CFO_RANGE_MAX));
  localparam logic [3:0] OFFSET_LAST = 4'(unsigned'(SP_SPACING - 1));

  typedef enum logic [1:0] {
    STATE_IDLE,
    STATE_PREP,
    STATE_RUN,
    STATE_FINISH
  } state_e;

  // Job control
  state_e                                             state_r;
  state_e                                             state_nxt;
  logic                                               extract_r;
  logic                                               ext_data_r;
  logic                                               extract_nxt;
  logic          [             1:0]                   prep_count_r;
  logic                                               meas_done_r;
  logic                                               ext_done_r;
  logic                                               start;
  logic                                               cmap_start;
  logic                                               finish_start;
  logic                                               finish_exit;
  logic                                               meas_results_ready;
  logic          [     SHIFT_W-1:0]                   left_shift_r;
  logic signed   [         EXP_W:0]                   block_shift;
  logic signed   [         EXP_W:0]                   clamped_shift;

  // Mode constants
  logic          [   CARRIER_W-1:0]                   last_carrier;
  logic          [    CENTER_W-1:0]                   center;

  // Previous measured symbol
  logic                                               prev_valid_r;
  fft_mode_e                                          prev_mode_r;
  logic          [FFT_LOG2_MAX-1:0]                   prev_offset_r;
  logic                                               bank_r;
  logic                                               prev_valid_out_r;
  logic          [FFT_LOG2_MAX-1:0]                   window_move;
  logic          [      RAMP_W-1:0]                   unit_step_r;
  logic          [      RAMP_W-1:0]                   ramp_step_r;
  logic          [      RAMP_W-1:0]                   times_213_r;
  logic          [      RAMP_W-1:0]                   ramp_first_r;
  logic                                               ramp_8k_r;

  // Carrier-map walker
  logic                                               grid_walk;
  logic          [             1:0]                   walk_busy;
  logic          [             1:0]                   walk_valid;
  logic          [             1:0][   CARRIER_W-1:0] walk_carrier;
  carrier_kind_e [             1:0]                   walk_kind;
  logic          [             1:0]                   walk_scattered;
  logic          [             1:0][      GRID_W-1:0] walk_grid;
  logic          [             1:0]                   walk_on_grid;
  logic          [             1:0][FFT_LOG2_MAX-1:0] walk_bin;
  logic          [             1:0]                   walk_last;
  logic                                               cmap_busy;
  logic                                               cmap_valid;
  logic                                               cmap_ready;
  logic          [   CARRIER_W-1:0]                   cmap_carrier;
  carrier_kind_e                                      cmap_kind;
  logic                                               cmap_scattered;
  logic          [      GRID_W-1:0]                   cmap_grid;
  logic                                               cmap_on_grid;
  logic          [FFT_LOG2_MAX-1:0]                   cmap_bin;
  logic                                               cmap_last;
  logic          [             1:0]                   cmap_phase;
  logic                                               fire;

  // Per-carrier counters that follow the walker
  logic          [    CP_PTR_W-1:0]                   near_ptr_r;
  logic          [   CARRIER_W-1:0]                   near_entry_r;
  logic                                               near_left_r;
  logic          [   CARRIER_W-1:0]                   near_following;
  logic                                               near_pass;
  logic                                               near;
  logic          [ PREV_ADDR_W-1:0]                   rank_r;
  logic          [      RAMP_W-1:0]                   ramp_r;
  logic          [             3:0]                   offset_r;
  logic          [             1:0]                   offset_class;
  carrier_tag_t                                       tag_0;

  // Pipeline
  logic          [        STAGES:1]                   valid_r;
  carrier_tag_t                                       tag_r              [1:STAGES];
  tm_req_t                                            tm_req_r;
  cplx18_t       [             3:0]                   group_r;
  logic          [     GROUP_W-1:0]                   read_group_r;
  logic                                               first_r;
  logic                                               fresh;
  cplx18_t                                            mantissa;
  cplx18_t                                            value_6;
  logic                                               sat_6;
  logic          [     ANGLE_W-1:0]                   trig_angle;
  logic          [     ANGLE_W-1:0]                   cpe_angle_r;
  logic signed   [      TRIG_W-1:0]                   trig_cos;
  logic signed   [      TRIG_W-1:0]                   trig_sin;
  logic          [  INFLIGHT_W-1:0]                   inflight_r;
  logic                                               ext_pop;
  logic                                               ext_last_done;
  logic                                               meas_last_done;

  // Carrier count and centre of the mode
  always_comb begin
    if (i_desc.mode == MODE_8K) begin
      last_carrier = CARRIER_W'(CARRIERS_8K - 1);
      center       = CENTER_W'((CARRIERS_8K - 1) / 2);
    end else begin
      last_carrier = CARRIER_W'(CARRIERS_2K - 1);
      center       = CENTER_W'((CARRIERS_2K - 1) / 2);
    end
  end

  // Block shift, clamped where the result no longer changes
  assign block_shift = (EXP_W + 1)'(i_exp) + (EXP_W + 1)'(i_ref_scale);
  always_comb begin
    if (block_shift < (EXP_W + 1)'(SHIFT_MIN)) begin
      clamped_shift = (EXP_W + 1)'(SHIFT_MIN);
    end else if (block_shift > (EXP_W + 1)'(SHIFT_MAX)) begin
      clamped_shift = (EXP_W + 1)'(SHIFT_MAX);
    end else begin
      clamped_shift = block_shift;
    end
  end

  // Window move since the previous measured symbol
  assign window_move = i_desc.win_offset - prev_offset_r;

  // Job sequence
  assign start = (i_start_meas || i_start_ext) && (state_r == STATE_IDLE);
  assign cmap_start = (state_r == STATE_PREP) && (prep_count_r == PREP_LAST);
  assign finish_start = (state_r == STATE_RUN) && (extract_r ? ext_last_done : meas_last_done);
  assign finish_exit = (state_r == STATE_FINISH) && (extract_r || meas_results_ready);

  always_comb begin
    state_nxt   = state_r;
    extract_nxt = extract_r;
    case (state_r)
      STATE_IDLE: begin
        if (start) begin
          state_nxt   = STATE_PREP;
          extract_nxt = i_start_ext;
        end
      end
      STATE_PREP: begin
        if (cmap_start) begin
          state_nxt = STATE_RUN;
        end
      end
      STATE_RUN: begin
        if (finish_start) begin
          state_nxt = STATE_FINISH;
        end
      end
      STATE_FINISH: begin
        if (finish_exit) begin
          state_nxt = STATE_IDLE;
        end
      end
      default: begin
        state_nxt = STATE_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= STATE_IDLE;
      extract_r    <= 1'b0;
      prep_count_r <= '0;
      meas_done_r  <= 1'b0;
      ext_done_r   <= 1'b0;
    end else begin
      state_r      <= state_nxt;
      extract_r    <= extract_nxt;
      prep_count_r <= (state_r == STATE_PREP) ? prep_count_r + 1'b1 : '0;
      meas_done_r  <= finish_exit && !extract_r;
      ext_done_r   <= finish_exit && extract_r;
    end
  end

  // Job parameters, held for the whole job
  always_ff @(posedge i_clk) begin
    if (start) begin
      left_shift_r <= $unsigned(SHIFT_W'(clamped_shift - (EXP_W + 1)'(SHIFT_MIN)));
      cpe_angle_r  <= i_start_ext ? i_cpe : '0;
      ramp_8k_r    <= (i_desc.mode == MODE_8K);
      if (i_start_ext) begin
        ext_data_r  <= i_ext_data;
        unit_step_r <= -i_ramp;
        ramp_step_r <= i_ext_data ? -i_ramp : -(i_ramp + (i_ramp << 1));
      end else if (i_desc.mode == MODE_8K) begin
        unit_step_r <= RAMP_W'(window_move) << (RAMP_W - FFT_LOG2_MAX);
        ramp_step_r <= RAMP_W'(window_move) << (RAMP_W - FFT_LOG2_MAX);
      end else begin
        unit_step_r <= RAMP_W'(window_move) << (RAMP_W - FFT_LOG2_2K);
        ramp_step_r <= RAMP_W'(window_move) << (RAMP_W - FFT_LOG2_2K);
      end
    end

    // The centre carrier is 213 times 4 in 2K and 213 times 16 in 8K, so the
    // ramp start takes shifts and adds over two of the preparation cycles. The
    // mode is taken from a register, because the descriptor port is too late
    // for the shift in front of this subtraction.
    if (state_r == STATE_PREP) begin
      times_213_r <= (unit_step_r << 7) + (unit_step_r << 6) + (unit_step_r << 4) +
          (unit_step_r << 2) + unit_step_r;
      ramp_first_r <= -(RAMP_W'(cpe_angle_r) << (RAMP_W - ANGLE_W)) -
          (times_213_r << (ramp_8k_r ? 4 : 2));
    end
  end

  // Previous measured symbol
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_valid_r     <= 1'b0;
      prev_mode_r      <= MODE_2K;
      prev_offset_r    <= '0;
      bank_r           <= 1'b0;
      prev_valid_out_r <= 1'b0;
    end else if (finish_exit && !extract_r) begin
      prev_valid_r     <= 1'b1;
      prev_mode_r      <= i_desc.mode;
      prev_offset_r    <= i_desc.win_offset;
      bank_r           <= !bank_r;
      prev_valid_out_r <= prev_valid_r && (prev_mode_r == i_desc.mode);
    end
  end

  // Carrier map, scattered positions of the extraction phase
  assign cmap_phase = extract_r ? i_ext_phase : i_desc.pilot_phase;
  assign cmap_ready = (state_r == STATE_RUN) && (!extract_r || (int'(inflight_r) < FIFO_DEPTH));
  assign fire = cmap_valid && cmap_ready;

  // A pilot extraction needs only the third-carrier grid, so it takes the
  // second walker, which steps three carriers at a time. The walker select
  // comes from the copy of i_ext_data, because it steers the whole carrier
  // path and the port settles late.
  assign grid_walk = extract_r && !ext_data_r;

  for (genvar walk = 0; walk < 2; walk++) begin : g_walk
    vb_cmap #(
        .GRID_ONLY(walk == 1)
    ) u_cmap (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_start    (cmap_start && (grid_walk == walk[0])),
        .i_mode     (i_desc.mode),
        .i_phase    (cmap_phase),
        .i_cp_table (i_cp_table),
        .i_cp_count (i_cp_count),
        .i_tps_table(i_tps_table),
        .i_tps_count(i_tps_count),
        .o_busy     (walk_busy[walk]),
        .o_valid    (walk_valid[walk]),
        .i_ready    (cmap_ready),
        .o_carrier  (walk_carrier[walk]),
        .o_kind     (walk_kind[walk]),
        .o_scattered(walk_scattered[walk]),
        .o_grid     (walk_grid[walk]),
        .o_on_grid  (walk_on_grid[walk]),
        .o_bin      (walk_bin[walk]),
        .o_last     (walk_last[walk])
    );
  end

  assign cmap_busy      = |walk_busy;
  assign cmap_valid     = walk_valid[grid_walk];
  assign cmap_carrier   = walk_carrier[grid_walk];
  assign cmap_kind      = walk_kind[grid_walk];
  assign cmap_scattered = walk_scattered[grid_walk];
  assign cmap_grid      = walk_grid[grid_walk];
  assign cmap_on_grid   = walk_on_grid[grid_walk];
  assign cmap_bin       = walk_bin[grid_walk];
  assign cmap_last      = walk_last[grid_walk];

  // Carriers within CFO_RANGE_MAX of a continual pilot, by a pointer that
  // trails the walker by CFO_RANGE_MAX carriers
  always_comb begin
    near_following = '0;
    for (int entry = 1; entry < CP_MAX; entry++) begin
      if (near_ptr_r == CP_PTR_W'(unsigned'(entry - 1))) begin
        near_following = i_cp_table[entry];
      end
    end
  end

  assign near_pass = near_left_r &&
      ((CARRIER_W + 1)'(near_entry_r) + NEAR_RANGE == (CARRIER_W + 1)'(cmap_carrier));
  assign near = near_left_r && (near_entry_r <= last_carrier) &&
      ((CARRIER_W + 1)'(near_entry_r) <= (CARRIER_W + 1)'(cmap_carrier) + NEAR_RANGE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      near_ptr_r   <= '0;
      near_entry_r <= '0;
      near_left_r  <= 1'b0;
      rank_r       <= '0;
      ramp_r       <= '0;
      offset_r     <= '0;
    end else if (cmap_start) begin
      near_ptr_r   <= '0;
      near_entry_r <= i_cp_table[0];
      near_left_r  <= (i_cp_count != '0);
      rank_r       <= '0;
      ramp_r       <= ramp_first_r;
      offset_r     <= '0;
    end else if (fire) begin
      if (near_pass) begin
        near_ptr_r   <= near_ptr_r + 1'b1;
        near_entry_r <= near_following;
        near_left_r  <= ({1'b0, near_ptr_r} + 1'b1 < {1'b0, i_cp_count});
      end
      if (tag_0.in_store) begin
        rank_r <= rank_r + 1'b1;
      end
      ramp_r   <= ramp_r + ramp_step_r;
      offset_r <= (offset_r == OFFSET_LAST) ? '0 : offset_r + 1'b1;
    end
  end

  always_comb begin
    case (offset_r)
      4'd0, 4'd1, 4'd2: offset_class = 2'd0;
      4'd3, 4'd4, 4'd5: offset_class = 2'd1;
      4'd6, 4'd7, 4'd8: offset_class = 2'd2;
      default:          offset_class = 2'd3;
    endcase
  end

  // Tag of the carrier under the walker
  always_comb begin
    tag_0.carrier      = cmap_carrier;
    tag_0.grid         = cmap_grid;
    tag_0.on_grid      = cmap_on_grid;
    tag_0.lane         = cmap_bin[1:0];
    tag_0.fresh        = fresh;
    tag_0.offset_class = offset_class;
    tag_0.continual    = (cmap_kind == CARRIER_CP);
    tag_0.tps          = (cmap_kind == CARRIER_TPS);
    tag_0.scattered    = cmap_scattered;
    tag_0.in_store     = near || (cmap_kind == CARRIER_TPS);
    tag_0.rank         = rank_r;
    tag_0.relative     = $signed(KREL_W'(cmap_carrier) - KREL_W'(center));
    tag_0.ramp         = ramp_r[RAMP_W-1-:ANGLE_W];
    tag_0.sign         = 1'b0;
    tag_0.last         = cmap_last;
  end

  // Reads: a transform-memory group at the first carrier taken from it, a sign
  // word for every carrier
  assign fresh = first_r || (cmap_bin[FFT_LOG2_MAX-1:2] != read_group_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tm_req_r.valid <= 1'b0;
      first_r        <= 1'b0;
    end else begin
      tm_req_r.valid <= fire && fresh;
      if (cmap_start) begin
        first_r <= 1'b1;
      end else if (fire) begin
        first_r <= 1'b0;
      end
    end
    if (fire) begin
      read_group_r <= cmap_bin[FFT_LOG2_MAX-1:2];
    end
    tm_req_r.write <= 1'b0;
    tm_req_r.set   <= i_set;
    tm_req_r.group <= cmap_bin[FFT_LOG2_MAX-1:2];
    tm_req_r.wdata <= '0;
  end

  assign o_tm_req    = tm_req_r;
  assign o_sign_addr = cmap_carrier[CARRIER_W-1:5];

  // Carrier pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-1:1], fire};
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r[1] <= tag_0;
    for (int stage = 2; stage <= STAGES; stage++) begin
      tag_r[stage] <= tag_r[stage-1];
    end
    tag_r[2].sign <= i_sign_word[tag_r[1].carrier[4:0]];
  end

  // Lane of the latest group read
  always_ff @(posedge i_clk) begin
    if (i_tm_rsp.valid) begin
      group_r <= i_tm_rsp.rdata;
    end
  end

  assign mantissa = tag_r[RSP_STAGE].fresh ? i_tm_rsp.rdata[tag_r[RSP_STAGE].lane] :
      group_r[tag_r[RSP_STAGE].lane];

  vb_pilot_norm u_norm (
      .i_clk  (i_clk),
      .i_mant (mantissa),
      .i_left (left_shift_r),
      .o_value(value_6),
      .o_sat  (sat_6)
  );

  // One angle unit serves the window-move ramp of a measurement and the common
  // phase with the timing ramp of an extraction
  assign trig_angle = tag_r[1].ramp;

  vb_pilot_sincos u_sincos (
      .i_clk  (i_clk),
      .i_angle(trig_angle),
      .o_cos  (trig_cos),
      .o_sin  (trig_sin)
  );

  vb_pilot_meas u_meas (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (start && !i_start_ext),
      .i_active        (!extract_r),
      .i_bank          (bank_r),
      .i_cp_enter      (fire && !extract_r && (cmap_kind == CARRIER_CP)),
      .i_read          (valid_r[3] && tag_r[3].in_store),
      .i_read_rank     (tag_r[3].rank),
      .i_ramp_cos      (trig_cos),
      .i_ramp_sin      (trig_sin),
      .i_valid_6       (valid_r[6]),
      .i_tag_6         (tag_r[6]),
      .i_value_6       (value_6),
      .i_finish        (finish_start && !extract_r),
      .o_results_ready (meas_results_ready),
      .i_expected_phase(i_desc.pilot_phase),
      .o_last_done     (meas_last_done),
      .o_phase_energy  (o_phase_energy),
      .o_coherent      (o_coherent),
      .o_phase_best    (o_phase_best),
      .o_phase_mismatch(o_phase_mismatch),
      .o_cpe_corr      (o_cpe_corr),
      .o_slope_corr    (o_slope_corr),
      .o_tps_metric    (o_tps_metric),
      .o_cfo_metric    (o_cfo_metric),
      .o_quality       (o_quality),
      .o_power         (o_power),
      .o_votes         (o_votes),
      .o_pilots        (o_pilots)
  );

  vb_pilot_ext #(
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_ext (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (start && i_start_ext),
      .i_active     (extract_r),
      .i_send_data  (ext_data_r),
      .i_cos_4      (trig_cos),
      .i_sin_4      (trig_sin),
      .i_valid_6    (valid_r[6]),
      .i_tag_6      (tag_r[6]),
      .i_value_6    (value_6),
      .i_sat_6      (sat_6),
      .o_pop        (ext_pop),
      .o_last_done  (ext_last_done),
      .o_pilot_valid(o_pilot_valid),
      .i_pilot_ready(i_pilot_ready),
      .o_pilot      (o_pilot),
      .o_data_valid (o_data_valid),
      .i_data_ready (i_data_ready),
      .o_data       (o_data),
      .o_sat_count  (o_sat_count)
  );

  // Extraction carriers issued and not yet taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r <= '0;
    end else begin
      inflight_r <= inflight_r + INFLIGHT_W'(fire && extract_r) - INFLIGHT_W'(ext_pop);
    end
  end

  assign o_meas_done  = meas_done_r;
  assign o_ext_done   = ext_done_r;
  assign o_busy       = (state_r != STATE_IDLE) || meas_done_r || ext_done_r;
  assign o_prev_valid = prev_valid_out_r;

`ifndef SYNTHESIS
  default clocking checks_clock @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Checks
  if (TM_RD_LAT != 3) begin : g_latency_check
    $error("vb_pilot: the pipeline is staged for a client-port latency of 3");
  end

  ap_start_idle :
  assert property ((i_start_meas || i_start_ext) |-> !o_busy && !(i_start_meas && i_start_ext))
  else $error("vb_pilot: job started while busy or both jobs started");

  ap_response_expected :
  assert property (i_tm_rsp.valid == (valid_r[RSP_STAGE] && tag_r[RSP_STAGE].fresh))
  else $error("vb_pilot: transform-memory response out of step");

  ap_measure_contiguous :
  assert property (!extract_r && valid_r[1] && !tag_r[1].last |-> fire)
  else $error("vb_pilot: gap in the measurement carrier stream");

  ap_rank_range :
  assert property (fire && tag_0.in_store |-> int'(rank_r) < PREV_DEPTH)
  else $error("vb_pilot: previous-symbol store overflow");

  ap_inflight_range :
  assert property (int'(inflight_r) <= FIFO_DEPTH)
  else $error("vb_pilot: more carriers in flight than FIFO places");

  ap_walker_idle_after_job :
  assert property (finish_exit |-> !cmap_busy)
  else $error("vb_pilot: walker still busy at the end of a job");
`endif

endmodule
