// Equalizer, branch combining and output stream
//
// A job equalizes one output symbol. The carrier map walks every active
// carrier, the channel estimate of each branch is read four bins at a time from
// its transform memory and the data carriers arrive from the data delay, and
// every data carrier goes through a fixed-latency datapath into an output FIFO.
// A carrier enters only when the FIFO is sure to have room for it, so output
// backpressure holds the input side instead of stalling the pipeline. The final
// pass feeds the output stream and updates noise and MER. The first pass sends
// every active carrier with its decision, received values and estimate to the
// decision-directed unit instead, and a trial pass only sums its decision error.
module vb_eq
  import vb_pkg::*;
  import vb_eq_pkg::*;
#(
    parameter int NUM_BRANCHES = 1,
    // Transform size, active and data carriers of each mode, shrunk only by proofs
    parameter int LOG2_8K      = FFT_LOG2_MAX,
    parameter int LOG2_2K      = FFT_LOG2_2K,
    parameter int ACTIVE_8K    = CARRIERS_8K,
    parameter int ACTIVE_2K    = CARRIERS_2K,
    parameter int DATA_8K      = DATA_CARRIERS_8K,
    parameter int DATA_2K      = DATA_CARRIERS_2K
) (
    input logic i_clk,
    input logic i_rst_n,

    // Job
    input  logic                                             i_start,
    input  logic                                             i_final,
    input  logic                                             i_trial,
    /* verilator lint_off UNUSEDSIGNAL */
    // Epoch, window offset and guard of the descriptor do not affect equalization
    input  sym_desc_t                                        i_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  constellation_e                                   i_constellation,
    input  logic           [NUM_BRANCHES-1:0]                i_h_set,
    input  logic           [NUM_BRANCHES-1:0][EST_EXP_W-1:0] i_est_exp,
    input  logic           [ AVG_SHIFT_W-1:0]                i_avg_shift,
    input  logic                                             i_noise_clear,
    input  logic           [NUM_BRANCHES-1:0]                i_branch_ok,
    output logic                                             o_busy,
    output logic                                             o_done,

    // Carrier map tables
    input logic [     CP_MAX-1:0][CARRIER_W-1:0] i_cp_table,
    input logic [ CP_COUNT_W-1:0]                i_cp_count,
    input logic [    TPS_MAX-1:0][CARRIER_W-1:0] i_tps_table,
    input logic [TPS_COUNT_W-1:0]                i_tps_count,

    // Channel estimate from the transform memories
    output tm_req_t [NUM_BRANCHES-1:0] o_tm_req,
    input  tm_rsp_t [NUM_BRANCHES-1:0] i_tm_rsp,

    // Carriers from the data delay
    input  logic    [NUM_BRANCHES-1:0] i_rd_valid,
    output logic    [NUM_BRANCHES-1:0] o_rd_ready,
    input  cplx18_t [NUM_BRANCHES-1:0] i_rd_data,

    // Output stream
    output logic        o_m_tvalid,
    input  logic        i_m_tready,
    output logic [31:0] o_m_tdata,
    output logic [31:0] o_m_tuser,
    output logic        o_m_tlast,

    // Carriers of the first pass
    output logic                             o_dec_valid,
    input  logic                             i_dec_ready,
    output out_carrier_t                     o_dec_data,
    output logic          [   CARRIER_W-1:0] o_dec_carrier,
    output carrier_kind_e                    o_dec_kind,
    output logic                             o_dec_last,
    output cplx18_t       [NUM_BRANCHES-1:0] o_dec_y,
    output cplx18_t       [NUM_BRANCHES-1:0] o_dec_h,

    // Decision error and symbol MER
    output logic [POWER_W-1:0] o_dec_err,
    output logic [  MER_W-1:0] o_mer,
    output logic [  TAG_W-1:0] o_mer_tag,
    output logic               o_mer_valid
);

  localparam int HBUF_DEPTH = 8;
  localparam int HBUF_COUNT_W = $clog2(HBUF_DEPTH + 1);
  localparam int HBUF_W = NUM_BRANCHES * 4 * CPLX18_W;
  localparam int OUT_DEPTH = 32;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int DATA_COUNT_W = $clog2(ACTIVE_8K + 1);
  localparam int GROUP_COUNT_W = GROUP_W + 1;
  localparam int DRAIN_W = 5;
  localparam int DRAIN_CYCLES = DP_STAT_LAT + 4;
  localparam int SHIFT_MAX = MANT_W;
  localparam int SCALED_W = 2 * MANT_W + 1;
  localparam logic signed [SCALED_W-1:0] MANT_MAX = SCALED_W'((1 << (MANT_W - 1)) - 1);

  typedef enum logic [2:0] {
    EQ_IDLE,
    EQ_PREP,
    EQ_RUN,
    EQ_DRAIN,
    EQ_FINAL,
    EQ_FLUSH
  } eq_state_e;

  typedef struct packed {
    out_carrier_t         carrier;
    logic [CARRIER_W-1:0] index;
    carrier_kind_e        kind;
    logic                 last;
  } out_entry_t;

  typedef struct packed {
    cplx18_t y;
    cplx18_t h;
  } side_entry_t;

  // Job state
  eq_state_e                                                     state_r;
  eq_state_e                                                     state_nxt;
  logic           [             GROUP_W-1:0]                     start_group;
  logic           [       GROUP_COUNT_W-1:0]                     start_groups;
  logic                                                          final_r;
  logic                                                          trial_r;
  fft_mode_e                                                     mode_r;
  out_user_t                                                     user_r;
  constellation_e                                                constellation_r;
  logic           [        NUM_BRANCHES-1:0]                     h_set_r;
  logic           [        NUM_BRANCHES-1:0][     EST_EXP_W-1:0] est_exp_r;
  logic           [        NUM_BRANCHES-1:0]                     branch_ok_r;
  logic           [        DATA_COUNT_W-1:0]                     data_count_r;
  logic           [        DATA_COUNT_W-1:0]                     data_count_nxt;
  logic           [        DATA_COUNT_W-1:0]                     data_expected;
  logic           [             DRAIN_W-1:0]                     drain_r;
  logic           [             DRAIN_W-1:0]                     drain_nxt;
  logic                                                          done_r;
  logic                                                          done_nxt;

  // Channel fetch
  logic           [             GROUP_W-1:0]                     group_r;
  logic           [             GROUP_W-1:0]                     group_nxt;
  logic           [       GROUP_COUNT_W-1:0]                     groups_left_r;
  logic           [       GROUP_COUNT_W-1:0]                     groups_left_nxt;
  logic           [        HBUF_COUNT_W-1:0]                     outstanding_r;
  logic           [        HBUF_COUNT_W-1:0]                     hbuf_count;
  logic                                                          hbuf_empty;
  logic           [              HBUF_W-1:0]                     hbuf_push_data;
  logic           [              HBUF_W-1:0]                     hbuf_head;
  logic                                                          fetch;
  logic                                                          fetch_r;
  logic                                                          fetch_nxt;
  logic           [        HBUF_COUNT_W-1:0]                     in_use_nxt;
  logic                                                          hbuf_pop;
  logic           [             GROUP_W-1:0]                     group_mask;

  // Carrier map
  logic                                                          map_start;
  logic                                                          map_valid;
  logic                                                          map_ready;
  logic           [           CARRIER_W-1:0]                     map_carrier;
  carrier_kind_e                                                 map_kind;
  logic           [                     1:0]                     map_lane;
  logic                                                          map_last;
  logic                                                          map_busy;

  // Join
  logic                                                          inputs_valid;
  logic                                                          is_data;
  logic                                                          room;
  logic                                                          take;
  logic                                                          enter;
  cplx18_t        [        NUM_BRANCHES-1:0]                     entry_h;
  cplx18_t        [        NUM_BRANCHES-1:0][               3:0] head_group;
  logic           [         OUT_COUNT_W-1:0]                     in_flight_r;
  logic                                                          enter_r;
  cplx18_t        [        NUM_BRANCHES-1:0]                     entry_h_r;
  cplx18_t        [        NUM_BRANCHES-1:0]                     entry_y_r;
  logic           [           CARRIER_W-1:0]                     entry_carrier_r;
  logic                                                          entry_last_r;
  carrier_kind_e                                                 entry_kind_r;
  logic                                                          entry_last;

  // Estimate scaling
  logic                                                          scaled_valid_r;
  cplx18_t        [        NUM_BRANCHES-1:0]                     scaled_h_r;
  cplx18_t        [        NUM_BRANCHES-1:0]                     scaled_y_r;
  logic           [           CARRIER_W-1:0]                     scaled_carrier_r;
  carrier_kind_e                                                 scaled_kind_r;
  logic                                                          scaled_last_r;
  logic           [         OUT_COUNT_W-1:0]                     in_flight_nxt;

  // Datapath and statistics
  logic           [        NUM_BRANCHES-1:0][      WEIGHT_W-1:0] weight;
  logic signed    [               LOG_W-1:0]                     log_noise;
  logic                                                          dp_out_valid;
  cplx_out_t                                                     dp_out_z;
  cplx_out_t                                                     dp_out_decision;
  logic           [               REL_W-1:0]                     dp_out_rel;
  logic           [           CARRIER_W-1:0]                     dp_out_carrier;
  carrier_kind_e                                                 dp_out_kind;
  logic                                                          dp_out_last;
  cplx18_t        [        NUM_BRANCHES-1:0]                     dp_out_h;
  cplx18_t        [        NUM_BRANCHES-1:0]                     dp_out_y;
  logic                                                          dp_stat_valid;
  logic           [             POWER_W-1:0]                     dp_stat_signal;
  logic           [             POWER_W-1:0]                     dp_stat_error;
  logic           [        NUM_BRANCHES-1:0][BRANCH_NOISE_W-1:0] dp_stat_noise;
  logic           [             POWER_W-1:0]                     signal_sum_r;
  logic           [             POWER_W-1:0]                     error_sum_r;
  logic           [DP_STAT_LAT-DP_OUT_LAT:1]                     stat_data_r;
  logic           [        NUM_BRANCHES-1:0][       NOISE_W-1:0] noise_sum_r;
  logic                                                          prep_done;
  logic                                                          final_done;

  // Output FIFO
  out_entry_t                                                    out_push_data;
  out_entry_t                                                    out_head;
  side_entry_t    [        NUM_BRANCHES-1:0]                     side_head;
  logic                                                          out_empty;
  logic           [         OUT_COUNT_W-1:0]                     out_count;
  logic                                                          out_pop;
  logic                                                          m_valid;
  logic                                                          dec_valid;
  logic           [        DATA_COUNT_W-1:0]                     beats_expected;

  // Mode constants
  always_comb begin
    if (mode_r == MODE_8K) begin
      data_expected = DATA_COUNT_W'(DATA_8K);
      beats_expected = final_r ? DATA_COUNT_W'(DATA_8K) : DATA_COUNT_W'(ACTIVE_8K);
      group_mask = GROUP_W'((1 << LOG2_8K) / 4 - 1);
    end else begin
      data_expected = DATA_COUNT_W'(DATA_2K);
      beats_expected = final_r ? DATA_COUNT_W'(DATA_2K) : DATA_COUNT_W'(ACTIVE_2K);
      group_mask = GROUP_W'((1 << LOG2_2K) / 4 - 1);
    end
  end

  // Job sequence
  always_comb begin
    state_nxt = state_r;
    drain_nxt = drain_r;
    done_nxt  = 1'b0;
    map_start = 1'b0;
    case (state_r)
      EQ_IDLE: begin
        if (i_start) begin
          state_nxt = EQ_PREP;
          map_start = 1'b1;
        end
      end
      EQ_PREP: begin
        if (prep_done) begin
          state_nxt = EQ_RUN;
        end
      end
      EQ_RUN: begin
        drain_nxt = '0;
        if (take && map_last) begin
          state_nxt = EQ_DRAIN;
        end
      end
      EQ_DRAIN: begin
        drain_nxt = drain_r + 1'b1;
        if (drain_r == DRAIN_W'(DRAIN_CYCLES - 1)) begin
          state_nxt = final_r ? EQ_FINAL : EQ_FLUSH;
        end
      end
      EQ_FINAL: begin
        if (final_done) begin
          state_nxt = EQ_FLUSH;
        end
      end
      EQ_FLUSH: begin
        if (out_empty) begin
          state_nxt = EQ_IDLE;
          done_nxt  = 1'b1;
        end
      end
      default: state_nxt = EQ_IDLE;
    endcase
  end

  vb_cmap #(
      .LOG2_8K  (LOG2_8K),
      .LOG2_2K  (LOG2_2K),
      .ACTIVE_8K(ACTIVE_8K),
      .ACTIVE_2K(ACTIVE_2K)
  ) u_cmap (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (map_start),
      .i_mode     (i_desc.mode),
      .i_phase    (i_desc.pilot_phase),
      .i_cp_table (i_cp_table),
      .i_cp_count (i_cp_count),
      .i_tps_table(i_tps_table),
      .i_tps_count(i_tps_count),
      .o_busy     (map_busy),
      .o_valid    (map_valid),
      .i_ready    (map_ready),
      .o_carrier  (map_carrier),
      .o_kind     (map_kind),
      /* verilator lint_off PINCONNECTEMPTY */
      // Grid and bin outputs serve the pilot extraction only
      .o_scattered(),
      .o_grid     (),
      .o_on_grid  (),
      .o_bin      (),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_last     (map_last)
  );

  // Channel fetch, limited so that every response finds a free entry. Each
  // fetch is decided a cycle ahead, so the request valid leaves a register.
  // The entries in use, held or outstanding, change by the fetch and the pop
  // alone, because a response only moves one from outstanding to held.
  assign in_use_nxt = hbuf_count + outstanding_r + HBUF_COUNT_W'(fetch) - HBUF_COUNT_W'(hbuf_pop);
  assign fetch_nxt = ((state_nxt == EQ_PREP) || (state_nxt == EQ_RUN)) &&
      (groups_left_nxt != '0) && (32'(in_use_nxt) < HBUF_DEPTH);
  assign fetch = fetch_r;

  always_comb begin
    for (int branch = 0; branch < NUM_BRANCHES; branch++) begin
      o_tm_req[branch] = '0;
      o_tm_req[branch].valid = fetch;
      o_tm_req[branch].set = h_set_r[branch];
      o_tm_req[branch].group = group_r;
    end
  end

  // First group and group count of the new job's mode
  always_comb begin
    if (i_desc.mode == MODE_8K) begin
      start_group  = GROUP_W'(((1 << LOG2_8K) - (ACTIVE_8K - 1) / 2) / 4);
      start_groups = GROUP_COUNT_W'((ACTIVE_8K + 3) / 4);
    end else begin
      start_group  = GROUP_W'(((1 << LOG2_2K) - (ACTIVE_2K - 1) / 2) / 4);
      start_groups = GROUP_COUNT_W'((ACTIVE_2K + 3) / 4);
    end
  end

  always_comb begin
    group_nxt = group_r;
    groups_left_nxt = groups_left_r;
    if (map_start) begin
      group_nxt = start_group;
      groups_left_nxt = start_groups;
    end else if (fetch) begin
      group_nxt = (group_r + 1'b1) & group_mask;
      groups_left_nxt = groups_left_r - 1'b1;
    end
  end


  always_comb begin
    for (int branch = 0; branch < NUM_BRANCHES; branch++) begin
      hbuf_push_data[branch*4*CPLX18_W+:4*CPLX18_W] = i_tm_rsp[branch].rdata;
    end
  end

  vb_fifo #(
      .DEPTH(HBUF_DEPTH),
      .WIDTH(HBUF_W)
  ) u_hbuf (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_tm_rsp[0].valid),
      .i_data (hbuf_push_data),
      .i_pop  (hbuf_pop),
      .o_data (hbuf_head),
      .o_empty(hbuf_empty),
      .o_count(hbuf_count)
  );

  // Join of map, channel and data, one carrier per cycle
  assign head_group = hbuf_head;
  assign inputs_valid = (state_r == EQ_RUN) && map_valid && !hbuf_empty && (&i_rd_valid);
  assign is_data = (map_kind == CARRIER_DATA);
  assign room = (32'(out_count) + 32'(in_flight_r) < OUT_DEPTH);

  // The final pass passes data carriers only, the first pass every active carrier
  assign take = inputs_valid && ((!is_data && final_r) || room);
  assign enter = take && (!final_r || (is_data && (data_count_r < data_expected)));
  assign entry_last = final_r ? (data_count_r == data_expected - 1'b1) : map_last;
  assign map_ready = take;
  assign o_rd_ready = {NUM_BRANCHES{take}};
  // Bin 0 is carrier (K - 1) / 2, a multiple of four, so the lane is the carrier's low bits
  assign map_lane = map_carrier[1:0];
  assign hbuf_pop = take && ((map_lane == 2'd3) || map_last);

  always_comb begin
    for (int branch = 0; branch < NUM_BRANCHES; branch++) begin
      entry_h[branch] = head_group[branch][map_lane];
    end
  end

  always_comb begin
    data_count_nxt = data_count_r;
    if (map_start) begin
      data_count_nxt = '0;
    end else if (enter && is_data) begin
      data_count_nxt = data_count_r + 1'b1;
    end
  end

  // Join register, so that the FIFO and lane muxes do not share a stage with the first multiply
  always_ff @(posedge i_clk) begin
    entry_h_r       <= entry_h;
    entry_y_r       <= i_rd_data;
    entry_carrier_r <= map_carrier;
    entry_kind_r    <= map_kind;
    entry_last_r    <= entry_last;
  end

  // Estimate to the carrier scale, H * 2^e rounded half up and saturated. The
  // shift is limited to 18, because from there on every 18-bit word gives 0 or
  // a saturated value anyway.
  function automatic logic signed [MANT_W-1:0] scale(input logic signed [MANT_W-1:0] value,
                                                     input logic signed [EST_EXP_W-1:0] exponent);
    logic signed [SCALED_W-1:0] wide;
    int shift;
    wide = SCALED_W'(value);
    if (exponent < 0) begin
      shift = (-int'(exponent) > SHIFT_MAX) ? SHIFT_MAX : -int'(exponent);
      wide  = (wide + (SCALED_W'(1) <<< (shift - 1))) >>> shift;
    end else begin
      shift = (int'(exponent) > SHIFT_MAX) ? SHIFT_MAX : int'(exponent);
      wide  = wide <<< shift;
    end
    if (wide > MANT_MAX) begin
      wide = MANT_MAX;
    end else if (wide < -MANT_MAX) begin
      wide = -MANT_MAX;
    end
    return wide[MANT_W-1:0];
  endfunction

  always_ff @(posedge i_clk) begin
    for (int branch = 0; branch < NUM_BRANCHES; branch++) begin
      scaled_h_r[branch].re <= scale(entry_h_r[branch].re, est_exp_r[branch]);
      scaled_h_r[branch].im <= scale(entry_h_r[branch].im, est_exp_r[branch]);
    end
    scaled_y_r       <= entry_y_r;
    scaled_carrier_r <= entry_carrier_r;
    scaled_kind_r    <= entry_kind_r;
    scaled_last_r    <= entry_last_r;
  end

  assign in_flight_nxt = in_flight_r + OUT_COUNT_W'(enter) - OUT_COUNT_W'(dp_out_valid);

  vb_eq_dp #(
      .NUM_BRANCHES(NUM_BRANCHES)
  ) u_dp (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_weight       (weight),
      .i_log_noise    (log_noise),
      .i_constellation(constellation_r),
      .i_valid        (scaled_valid_r),
      .i_h            (scaled_h_r),
      .i_y            (scaled_y_r),
      .i_carrier      (scaled_carrier_r),
      .i_kind         (scaled_kind_r),
      .i_last         (scaled_last_r),
      .o_out_valid    (dp_out_valid),
      .o_out_z        (dp_out_z),
      .o_out_decision (dp_out_decision),
      .o_out_rel      (dp_out_rel),
      .o_out_carrier  (dp_out_carrier),
      .o_out_kind     (dp_out_kind),
      .o_out_last     (dp_out_last),
      .o_out_h        (dp_out_h),
      .o_out_y        (dp_out_y),
      .o_stat_valid   (dp_stat_valid),
      .o_stat_signal  (dp_stat_signal),
      .o_stat_error   (dp_stat_error),
      .o_stat_noise   (dp_stat_noise)
  );

  vb_eq_stats #(
      .NUM_BRANCHES(NUM_BRANCHES)
  ) u_stats (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_prep         (map_start),
      .i_final        ((state_r == EQ_DRAIN) && (state_nxt == EQ_FINAL)),
      .i_noise_clear  (i_noise_clear),
      .i_branch_ok    (branch_ok_r),
      .i_mode         (mode_r),
      .i_constellation(constellation_r),
      .i_avg_shift    (i_avg_shift),
      .o_prep_done    (prep_done),
      .o_final_done   (final_done),
      .i_signal       (signal_sum_r),
      .i_error        (error_sum_r),
      .i_noise        (noise_sum_r),
      .o_weight       (weight),
      .o_log_noise    (log_noise),
      .o_mer          (o_mer),
      .o_mer_valid    (o_mer_valid)
  );

  // Output FIFO, the first pass sends decisions and the final pass equalized carriers
  always_comb begin
    out_push_data.carrier.reliability = dp_out_rel;
    if (final_r) begin
      out_push_data.carrier.i = dp_out_z.re;
      out_push_data.carrier.q = dp_out_z.im;
    end else begin
      out_push_data.carrier.i = dp_out_decision.re;
      out_push_data.carrier.q = dp_out_decision.im;
    end
    out_push_data.index = dp_out_carrier;
    out_push_data.kind  = dp_out_kind;
    out_push_data.last  = dp_out_last;
  end

  vb_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(out_entry_t))
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (dp_out_valid),
      .i_data (out_push_data),
      .i_pop  (out_pop),
      .o_data (out_head),
      .o_empty(out_empty),
      .o_count(out_count)
  );

  // Received value and estimate of each branch for the first-pass stream, in
  // FIFOs of their own beside the output FIFO. One FIFO of all branches would
  // pass the 4,096 bits above which an array must become a RAM macro.
  for (genvar branch = 0; branch < NUM_BRANCHES; branch++) begin : g_side
    vb_fifo #(
        .DEPTH(OUT_DEPTH),
        .WIDTH($bits(side_entry_t))
    ) u_side (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (dp_out_valid),
        .i_data ({dp_out_y[branch], dp_out_h[branch]}),
        .i_pop  (out_pop),
        .o_data (side_head[branch]),
        /* verilator lint_off PINCONNECTEMPTY */
        // Fill level and empty flag are those of the output FIFO
        .o_empty(),
        .o_count()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    assign o_dec_y[branch] = side_head[branch].y;
    assign o_dec_h[branch] = side_head[branch].h;
  end

  // Only data carriers count in the decision error, and a first or trial pass
  // also equalizes pilots. Their kind leaves the datapath five stages before
  // the error powers.
  always_ff @(posedge i_clk) begin
    stat_data_r <= {stat_data_r[DP_STAT_LAT-DP_OUT_LAT-1:1], dp_out_kind == CARRIER_DATA};
  end

  assign m_valid = !out_empty && final_r && i_rst_n;
  assign dec_valid = !out_empty && !final_r && !trial_r && i_rst_n;
  assign out_pop = (m_valid && i_m_tready) || (dec_valid && i_dec_ready) || (!out_empty && trial_r);

  // Registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= EQ_IDLE;
      final_r         <= 1'b0;
      trial_r         <= 1'b0;
      mode_r          <= MODE_2K;
      user_r          <= '0;
      constellation_r <= CONST_QPSK;
      h_set_r         <= '0;
      est_exp_r       <= '0;
      branch_ok_r     <= '0;
      data_count_r    <= '0;
      drain_r         <= '0;
      done_r          <= 1'b0;
      group_r         <= '0;
      groups_left_r   <= '0;
      outstanding_r   <= '0;
      fetch_r         <= 1'b0;
      in_flight_r     <= '0;
      enter_r         <= 1'b0;
      scaled_valid_r  <= 1'b0;
      signal_sum_r    <= '0;
      error_sum_r     <= '0;
      noise_sum_r     <= '0;
    end else begin
      state_r        <= state_nxt;
      data_count_r   <= data_count_nxt;
      drain_r        <= drain_nxt;
      done_r         <= done_nxt;
      group_r        <= group_nxt;
      groups_left_r  <= groups_left_nxt;
      outstanding_r  <= outstanding_r + HBUF_COUNT_W'(fetch) - HBUF_COUNT_W'(i_tm_rsp[0].valid);
      fetch_r        <= fetch_nxt;
      in_flight_r    <= in_flight_nxt;
      enter_r        <= enter;
      scaled_valid_r <= enter_r;
      if (map_start) begin
        final_r             <= i_final;
        trial_r             <= i_trial && !i_final;
        mode_r              <= i_desc.mode;
        user_r.tag          <= i_desc.tag;
        user_r.frame_sync   <= i_desc.frame_sync;
        user_r.sym_in_frame <= i_desc.frame_sync ? i_desc.sym_in_frame : '0;
        user_r.frame_cnt    <= i_desc.frame_sync ? i_desc.frame_cnt : '0;
        constellation_r     <= i_constellation;
        h_set_r             <= i_h_set;
        est_exp_r           <= i_est_exp;
        branch_ok_r         <= i_branch_ok;
        signal_sum_r        <= '0;
        error_sum_r         <= '0;
        noise_sum_r         <= '0;
      end else if (dp_stat_valid) begin
        signal_sum_r <= signal_sum_r + dp_stat_signal;
        if (stat_data_r[DP_STAT_LAT-DP_OUT_LAT]) begin
          error_sum_r <= error_sum_r + dp_stat_error;
        end
        for (int branch = 0; branch < NUM_BRANCHES; branch++) begin
          noise_sum_r[branch] <= noise_sum_r[branch] + NOISE_W'(dp_stat_noise[branch]);
        end
      end
    end
  end

  // Outputs
  assign o_busy = (state_r != EQ_IDLE) || done_r;
  assign o_done = done_r;

  assign o_m_tvalid = m_valid;
  assign o_m_tdata = out_head.carrier;
  assign o_m_tuser = user_r;
  assign o_m_tlast = out_head.last;

  assign o_dec_valid = dec_valid;
  assign o_dec_data = out_head.carrier;
  assign o_dec_carrier = out_head.index;
  assign o_dec_kind = out_head.kind;
  assign o_dec_last = out_head.last;

  assign o_mer_tag = user_r.tag;
  assign o_dec_err = error_sum_r;

  // Checks
`ifndef SYNTHESIS
  logic [DATA_COUNT_W-1:0] beats_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || map_start) begin
      beats_r <= '0;
    end else if (out_pop) begin
      beats_r <= beats_r + 1'b1;
    end
  end

  ap_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (state_r == EQ_IDLE))
  else $error("vb_eq: start while busy");

  ap_fetch_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fetch == (((state_r == EQ_PREP) || (state_r == EQ_RUN)) && (groups_left_r != '0) &&
              (32'(hbuf_count) + 32'(outstanding_r) < HBUF_DEPTH)))
  else $error("vb_eq: fetch register differs from the fetch rule");

  ap_trial_first_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start && i_trial |-> !i_final)
  else $error("vb_eq: trial pass started as a final pass");

  ap_trial_silent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trial_r |-> !o_dec_valid && !o_m_tvalid)
  else $error("vb_eq: trial pass sent a carrier");

  ap_m_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_tvalid && !i_m_tready |=> o_m_tvalid && $stable(
      {o_m_tdata, o_m_tuser, o_m_tlast}
  ))
  else $error("vb_eq: output changed while stalled");

  ap_dec_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dec_valid && !i_dec_ready |=> o_dec_valid && $stable(
      {o_dec_data, o_dec_carrier, o_dec_kind, o_dec_last, o_dec_y, o_dec_h}
  ))
  else $error("vb_eq: decision changed while stalled");

  ap_tlast_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_pop |-> (out_head.last == (beats_r == beats_expected - 1'b1)))
  else $error("vb_eq: last flag on beat %0d of %0d", beats_r, beats_expected);

  ap_symbol_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> (beats_r == beats_expected))
  else $error("vb_eq: symbol ended after %0d of %0d carriers", beats_r, beats_expected);

  // Output order, also checked formally at 64 and 32 points
  logic [CARRIER_W-1:0] sent_carrier_r;

  always_ff @(posedge i_clk) begin
    if (out_pop) begin
      sent_carrier_r <= out_head.index;
    end
  end

  ap_out_ascending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_pop && (beats_r != '0) |-> (out_head.index > sent_carrier_r))
  else $error("vb_eq: carrier %0d left after carrier %0d", out_head.index, sent_carrier_r);

  // Final-pass stream, as proved on formal/out_order at 64 and 32 points
  sym_desc_t start_desc_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      start_desc_r <= i_desc;
    end
  end

  ap_desc_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r != EQ_IDLE) || done_r |-> (i_desc == start_desc_r))
  else $error("vb_eq: descriptor changed during a job");

  ap_out_in_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_tvalid || o_dec_valid |-> (state_r != EQ_IDLE))
  else $error("vb_eq: carrier sent outside a job");

  ap_out_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_tvalid |-> (o_m_tuser[TAG_W-1:0] == start_desc_r.tag))
  else $error("vb_eq: tag %0d sent in the job of tag %0d", o_m_tuser[TAG_W-1:0], start_desc_r.tag);

  ap_final_data_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_tvalid |-> (out_head.kind == CARRIER_DATA))
  else $error("vb_eq: carrier %0d of kind %0d in a final pass", out_head.index, out_head.kind);

  ap_final_no_decisions :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) final_r |-> !o_dec_valid)
  else $error("vb_eq: decision sent by a final pass");

  ap_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(out_count) + 32'(in_flight_r) <= OUT_DEPTH)
  else $error("vb_eq: output FIFO credit exceeded");

  ap_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tm_rsp[0].valid |-> (outstanding_r != '0))
  else $error("vb_eq: transform-memory response without a request");

  ap_rsp_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tm_rsp[0].valid |-> (i_tm_rsp[NUM_BRANCHES-1].valid))
  else $error("vb_eq: branch responses out of step");

  ap_map_finished :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == EQ_DRAIN) |-> !map_busy && (groups_left_r == '0))
  else $error("vb_eq: carrier map or channel fetch still running after the last carrier");
`endif

endmodule
