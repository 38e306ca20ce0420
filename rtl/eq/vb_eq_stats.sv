// Per-symbol noise, branch weights and MER of the equalizer
//
// Before a symbol the branch weights a_b = 2^16 s_other / (s_0 + s_1) and the
// log2 of the combined noise s_0 s_1 / (s_0 + s_1) are formed from the
// smoothed noise sums, through one reciprocal and the log table. After a final
// pass the MER is taken from the log ratio of decision power to decision-error
// power, and the same ratio picks the gain that takes the decision-error bias
// out of the new noise sums before they are smoothed in. Both run as short
// fixed step sequences, because they happen once per symbol.
module vb_eq_stats
  import vb_pkg::*;
  import vb_eq_pkg::*;
  import vb_eq_tables_pkg::*;
#(
    parameter int NUM_BRANCHES = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Control
    input  logic                              i_prep,
    input  logic                              i_final,
    input  logic                              i_noise_clear,
    input  logic           [NUM_BRANCHES-1:0] i_branch_ok,
    input  fft_mode_e                         i_mode,
    input  constellation_e                    i_constellation,
    input  logic           [ AVG_SHIFT_W-1:0] i_avg_shift,
    output logic                              o_prep_done,
    output logic                              o_final_done,

    // Symbol sums
    input logic [     POWER_W-1:0]              i_signal,
    input logic [     POWER_W-1:0]              i_error,
    input logic [NUM_BRANCHES-1:0][NOISE_W-1:0] i_noise,

    // Results
    output logic        [NUM_BRANCHES-1:0][WEIGHT_W-1:0] o_weight,
    output logic signed [       LOG_W-1:0]               o_log_noise,
    output logic        [       MER_W-1:0]               o_mer,
    output logic                                         o_mer_valid
);

  localparam int SUM_W = NOISE_W + 1;
  localparam int LZ_W = $clog2(SUM_W);
  localparam int STEP_W = 5;
  localparam int PART_PROD_W = MANTISSA_W + RECIP_W;
  localparam int MER_PROD_W = LOG_W + 1 + 15;
  localparam int CORR_INDEX_W = $clog2(NOISE_CORR_ENTRIES);
  localparam int CORR_SHIFT = $clog2(NOISE_CORR_STEP);
  localparam logic signed [LOG_W:0] CORR_RATIO_LIMIT = (LOG_W + 1)'(NOISE_CORR_ENTRIES * NOISE_CORR_STEP);
  localparam int SLICE_W = 16;
  localparam int SLICES = NOISE_W / SLICE_W;
  localparam int SLICE_PROD_W = SLICE_W + NOISE_CORR_W;
  localparam int CORR_LOW_W = 2 * SLICE_W + 1 + SLICE_W;
  localparam int CORR_HIGH_W = SLICE_PROD_W + 1;
  localparam int CORR_TOTAL_W = CORR_HIGH_W + 2 * SLICE_W;
  localparam logic [WEIGHT_W-1:0] WEIGHT_FULL = WEIGHT_W'(WEIGHT_ONE);
  localparam logic [WEIGHT_W-1:0] WEIGHT_HALF = WEIGHT_W'(WEIGHT_ONE / 2);

  // Step numbers of the two sequences
  localparam logic [STEP_W-1:0] PREP_SUM = 5'd0;
  localparam logic [STEP_W-1:0] PREP_NORM = 5'd1;
  localparam logic [STEP_W-1:0] PREP_PART = 5'd7;
  localparam logic [STEP_W-1:0] PREP_WEIGHT = 5'd8;
  localparam logic [STEP_W-1:0] PREP_LOG = 5'd11;
  localparam logic [STEP_W-1:0] PREP_LAST = 5'd12;
  localparam logic [STEP_W-1:0] FINAL_SIGNAL = 5'd3;
  localparam logic [STEP_W-1:0] FINAL_ERROR = 5'd7;
  localparam logic [STEP_W-1:0] FINAL_RATIO = 5'd8;
  localparam logic [STEP_W-1:0] FINAL_INDEX = 5'd9;
  localparam logic [STEP_W-1:0] FINAL_GAIN = 5'd10;
  localparam logic [STEP_W-1:0] FINAL_SLICES = 5'd11;
  localparam logic [STEP_W-1:0] FINAL_LOW = 5'd12;
  localparam logic [STEP_W-1:0] FINAL_CORRECT = 5'd13;
  localparam logic [STEP_W-1:0] FINAL_DIFF = 5'd14;
  localparam logic [STEP_W-1:0] FINAL_SCALE = 5'd15;
  localparam logic [STEP_W-1:0] FINAL_SMOOTH = 5'd16;
  localparam logic [STEP_W-1:0] FINAL_FLOOR = 5'd17;
  localparam logic [STEP_W-1:0] FINAL_LAST = 5'd17;

  typedef enum logic [1:0] {
    STATS_IDLE,
    STATS_PREP,
    STATS_FINAL
  } stats_state_e;

  stats_state_e                                  state_r;
  stats_state_e                                  state_nxt;
  logic         [      STEP_W-1:0]               step_r;
  logic         [      STEP_W-1:0]               step_nxt;
  logic         [NUM_BRANCHES-1:0][ NOISE_W-1:0] noise_r;
  logic         [NUM_BRANCHES-1:0][ NOISE_W-1:0] noise_nxt;
  logic                                          noise_valid_r;
  logic                                          noise_valid_nxt;
  logic         [NUM_BRANCHES-1:0][WEIGHT_W-1:0] weight_r;
  logic signed  [       LOG_W-1:0]               log_noise_r;
  logic         [       MER_W-1:0]               mer_r;
  logic                                          mer_valid_r;

  logic         [       SUM_W-1:0]               sum_r;
  logic         [        LZ_W-1:0]               sum_zeros;
  // Only the top sixteen bits of the normalized sums are kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [       SUM_W-1:0]               sum_shifted;
  logic         [       SUM_W-1:0]               part_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [  MANTISSA_W-1:0]               mantissa_r;
  logic         [  MANTISSA_W-1:0]               part_r;
  logic         [     RECIP_W-1:0]               recip;
  logic         [ PART_PROD_W-1:0]               part_prod_r;
  logic         [ PART_PROD_W-1:0]               part_round;
  logic         [    WEIGHT_W-1:0]               weight_first_r;
  logic         [     NOISE_W-1:0]               log_input;
  logic         [       LOG_W-1:0]               log_value;
  logic         [       LOG_W-1:0]               log_first_r;
  logic         [       LOG_W-1:0]               log_signal_r;
  logic         [       LOG_W-1:0]               log_error_r;
  logic signed  [         LOG_W:0]               ratio_r;
  logic signed  [  MER_PROD_W-1:0]               mer_prod_r;
  logic signed  [  MER_PROD_W-1:0]               mer_round;
  logic signed  [       LOG_W+1:0]               log_noise_full;
  logic signed  [       LOG_W-1:0]               log_noise_one;
  logic                                          one_live;
  logic                                          last_live;
  logic signed  [       SUM_W-1:0]               smooth_offset;
  logic signed  [       SUM_W-1:0]               smooth_offset_r;
  logic         [ AVG_SHIFT_W-1:0]               avg_shift_r;
  logic signed  [       SUM_W-1:0]               noise_diff_r    [NUM_BRANCHES];
  logic signed  [       SUM_W-1:0]               noise_step_r    [NUM_BRANCHES];
  logic         [NUM_BRANCHES-1:0][ NOISE_W-1:0] noise_sum_r;
  logic         [CORR_INDEX_W-1:0]               corr_index_r;
  logic         [NOISE_CORR_W-1:0]               corr_gain_r;
  logic         [SLICE_PROD_W-1:0]               corr_slice_r    [NUM_BRANCHES] [SLICES];
  logic         [  CORR_LOW_W-1:0]               corr_low_r      [NUM_BRANCHES];
  logic         [SLICE_PROD_W-1:0]               corr_high_r     [NUM_BRANCHES];
  logic         [CORR_TOTAL_W-1:0]               corr_total      [NUM_BRANCHES];
  logic         [NUM_BRANCHES-1:0][ NOISE_W-1:0] corrected_r;


  // Sequencer
  always_comb begin
    state_nxt = state_r;
    step_nxt  = step_r + 1'b1;
    case (state_r)
      STATS_IDLE: begin
        step_nxt = '0;
        if (i_prep) begin
          state_nxt = STATS_PREP;
        end else if (i_final) begin
          state_nxt = STATS_FINAL;
        end
      end
      STATS_PREP: begin
        if (step_r == PREP_LAST) begin
          state_nxt = STATS_IDLE;
        end
      end
      STATS_FINAL: begin
        if (step_r == FINAL_LAST) begin
          state_nxt = STATS_IDLE;
        end
      end
      default: state_nxt = STATS_IDLE;
    endcase
  end

  // Decision-error correction of each branch sum, Q' = (Q G + 2^11) >> 12 with
  // G from the MER ratio. The 48 x 16 product is taken as three 16 x 16 slices
  // and summed over two steps.
  always_ff @(posedge i_clk) begin
    if ((state_r == STATS_FINAL) && (step_r == FINAL_INDEX)) begin
      if (ratio_r < 0) begin
        corr_index_r <= '0;
      end else if (ratio_r >= CORR_RATIO_LIMIT) begin
        corr_index_r <= CORR_INDEX_W'(NOISE_CORR_ENTRIES - 1);
      end else begin
        corr_index_r <= CORR_INDEX_W'(ratio_r >>> CORR_SHIFT);
      end
    end
    if ((state_r == STATS_FINAL) && (step_r == FINAL_GAIN)) begin
      case (i_constellation)
        CONST_QPSK:  corr_gain_r <= NOISE_CORR_QPSK[corr_index_r];
        CONST_16QAM: corr_gain_r <= NOISE_CORR_QAM16[corr_index_r];
        default:     corr_gain_r <= NOISE_CORR_QAM64[corr_index_r];
      endcase
    end
    for (int branch = 0; branch < NUM_BRANCHES; branch++) begin
      if ((state_r == STATS_FINAL) && (step_r == FINAL_SLICES)) begin
        for (int slice = 0; slice < SLICES; slice++) begin
          corr_slice_r[branch][slice] <= i_noise[branch][slice*SLICE_W+:SLICE_W] * corr_gain_r;
        end
      end
      if ((state_r == STATS_FINAL) && (step_r == FINAL_LOW)) begin
        corr_low_r[branch] <= CORR_LOW_W'(corr_slice_r[branch][0]) +
            (CORR_LOW_W'(corr_slice_r[branch][1]) << SLICE_W) +
            CORR_LOW_W'(1 << (NOISE_CORR_FRAC_W - 1));
        corr_high_r[branch] <= corr_slice_r[branch][2];
      end
      if ((state_r == STATS_FINAL) && (step_r == FINAL_CORRECT)) begin
        corrected_r[branch] <= (corr_total[branch][CORR_TOTAL_W-1:NOISE_W+NOISE_CORR_FRAC_W] != '0) ?
            '1 : corr_total[branch][NOISE_W+NOISE_CORR_FRAC_W-1:NOISE_CORR_FRAC_W];
      end
    end
  end

  always_comb begin
    for (int branch = 0; branch < NUM_BRANCHES; branch++) begin
      corr_total[branch] = {
        CORR_HIGH_W'(corr_high_r[branch]) + CORR_HIGH_W'(corr_low_r[branch][CORR_LOW_W-1:2*SLICE_W]),
        corr_low_r[branch][2*SLICE_W-1:0]
      };
    end
  end

  // Noise smoothing s += round((meas - s) / 2^AVG_SHIFT), floored at one, over four steps.
  // The shift is sampled with the difference, so the port path ends in a register.
  always_ff @(posedge i_clk) begin
    if ((state_r == STATS_FINAL) && (step_r == FINAL_DIFF)) begin
      avg_shift_r     <= i_avg_shift;
      smooth_offset_r <= smooth_offset;
    end
    for (int branch = 0; branch < NUM_BRANCHES; branch++) begin
      if ((state_r == STATS_FINAL) && (step_r == FINAL_DIFF)) begin
        noise_diff_r[branch] <= $signed({1'b0, corrected_r[branch]}) -
            $signed({1'b0, noise_r[branch]});
      end
      if ((state_r == STATS_FINAL) && (step_r == FINAL_SCALE)) begin
        noise_step_r[branch] <= (noise_diff_r[branch] + smooth_offset_r) >>> avg_shift_r;
      end
      if ((state_r == STATS_FINAL) && (step_r == FINAL_SMOOTH)) begin
        noise_sum_r[branch] <= noise_valid_r ?
            NOISE_W'($signed({1'b0, noise_r[branch]}) + noise_step_r[branch]) : corrected_r[branch];
      end
    end
  end

  assign smooth_offset = (i_avg_shift == '0) ? '0 : SUM_W'(1) <<< (i_avg_shift - 1'b1);

  always_comb begin
    noise_nxt = noise_r;
    noise_valid_nxt = noise_valid_r;
    if ((state_r == STATS_IDLE) && i_noise_clear) begin
      noise_valid_nxt = 1'b0;
    end
    if ((state_r == STATS_FINAL) && (step_r == FINAL_FLOOR)) begin
      for (int branch = 0; branch < NUM_BRANCHES; branch++) begin
        noise_nxt[branch] = (noise_sum_r[branch] == '0) ? NOISE_W'(1) : noise_sum_r[branch];
      end
      noise_valid_nxt = 1'b1;
    end
  end

  // Normalized noise sum and the other branch's share
  assign sum_shifted  = sum_r << sum_zeros;
  assign part_shifted = SUM_W'(noise_r[NUM_BRANCHES-1]) << sum_zeros;

  always_comb begin
    sum_zeros = '0;
    for (int bit_index = 0; bit_index < SUM_W; bit_index++) begin
      if (sum_r[bit_index]) begin
        sum_zeros = LZ_W'(SUM_W - 1 - bit_index);
      end
    end
  end

  vb_eq_recip u_recip (
      .i_clk     (i_clk),
      .i_mantissa(mantissa_r),
      .o_recip   (recip)
  );

  assign part_round = part_prod_r + PART_PROD_W'(1 << 14);

  // A branch below the lock threshold gives no decision error, so its noise sum
  // falls towards one and would take the whole weight. With exactly one branch
  // passing, that branch alone is used.
  assign one_live   = (NUM_BRANCHES > 1) && (i_branch_ok[0] != i_branch_ok[NUM_BRANCHES-1]);
  assign last_live  = one_live && i_branch_ok[NUM_BRANCHES-1];

  // Log table input per step
  always_comb begin
    log_input = last_live ? noise_r[NUM_BRANCHES-1] : noise_r[0];
    if (state_r == STATS_PREP && step_r > PREP_WEIGHT) begin
      log_input = NOISE_W'(weight_first_r);
    end else if (state_r == STATS_FINAL) begin
      if (step_r <= FINAL_SIGNAL) begin
        log_input = NOISE_W'(i_signal);
      end else begin
        log_input = (i_error == '0) ? NOISE_W'(1) : NOISE_W'(i_error);
      end
    end
  end

  vb_eq_log2 #(
      .IN_W(NOISE_W)
  ) u_log (
      .i_clk  (i_clk),
      .i_value(log_input),
      .o_log  (log_value)
  );

  // Combined noise: log s_0 + log a_0 - 16 octaves, less the carrier count
  always_comb begin
    if (NUM_BRANCHES > 1) begin
      log_noise_full = $signed({2'b00, log_first_r}) + $signed({2'b00, log_value}) -
          (LOG_W + 2)'(16 * LOG_ONE);
    end else begin
      log_noise_full = $signed({2'b00, log_first_r});
    end
    log_noise_full = log_noise_full - ((i_mode == MODE_8K) ? (LOG_W + 2)'(LOG_COUNT_8K) :
                                       (LOG_W + 2)'(LOG_COUNT_2K));
    log_noise_one = LOG_W'(log_first_r - ((i_mode == MODE_8K) ? LOG_W'(LOG_COUNT_8K) :
                                          LOG_W'(LOG_COUNT_2K)));
  end

  assign mer_round = mer_prod_r + MER_PROD_W'(1 << 15);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= STATS_IDLE;
      step_r        <= '0;
      noise_r       <= '0;
      noise_valid_r <= 1'b0;
      weight_r      <= '0;
      log_noise_r   <= '0;
      mer_r         <= '0;
      mer_valid_r   <= 1'b0;
    end else begin
      state_r       <= state_nxt;
      step_r        <= step_nxt;
      noise_r       <= noise_nxt;
      noise_valid_r <= noise_valid_nxt;
      mer_valid_r   <= 1'b0;

      if ((state_r == STATS_PREP) && (step_r == PREP_LOG)) begin
        if (one_live) begin
          weight_r[0] <= last_live ? '0 : WEIGHT_FULL;
          weight_r[NUM_BRANCHES-1] <= last_live ? WEIGHT_FULL : '0;
          log_noise_r <= noise_valid_r ? log_noise_one : LOG_W'(LOG_NOISE_INIT);
        end else if (!noise_valid_r) begin
          for (int branch = 0; branch < NUM_BRANCHES; branch++) begin
            weight_r[branch] <= (NUM_BRANCHES > 1) ? WEIGHT_HALF : WEIGHT_FULL;
          end
          log_noise_r <= LOG_W'(LOG_NOISE_INIT);
        end else begin
          if (NUM_BRANCHES > 1) begin
            weight_r[0] <= weight_first_r;
            weight_r[NUM_BRANCHES-1] <= WEIGHT_FULL - weight_first_r;
          end else begin
            weight_r[0] <= WEIGHT_FULL;
          end
          log_noise_r <= LOG_W'(log_noise_full);
        end
      end

      if ((state_r == STATS_FINAL) && (step_r == FINAL_LAST)) begin
        mer_valid_r <= 1'b1;
        if (mer_prod_r < 0) begin
          mer_r <= '0;
        end else if ((mer_round >>> 16) > MER_PROD_W'({MER_W{1'b1}})) begin
          mer_r <= '1;
        end else begin
          mer_r <= MER_W'(mer_round >>> 16);
        end
      end
    end
  end

  // Sequence datapath, meaningful only at its own steps
  always_ff @(posedge i_clk) begin
    if ((state_r == STATS_PREP) && (step_r == PREP_SUM)) begin
      sum_r <= SUM_W'(noise_r[0]) + SUM_W'(noise_r[NUM_BRANCHES-1]);
    end
    if ((state_r == STATS_PREP) && (step_r == PREP_NORM)) begin
      mantissa_r <= sum_shifted[SUM_W-1-:MANTISSA_W];
      part_r     <= part_shifted[SUM_W-1-:MANTISSA_W];
    end
    if ((state_r == STATS_PREP) && (step_r == PREP_PART)) begin
      part_prod_r <= part_r * recip;
      log_first_r <= log_value;
    end
    if ((state_r == STATS_PREP) && (step_r == PREP_WEIGHT)) begin
      weight_first_r <= ((part_round >> 15) > PART_PROD_W'(WEIGHT_ONE)) ? WEIGHT_FULL :
          WEIGHT_W'(part_round >> 15);
    end
    if ((state_r == STATS_FINAL) && (step_r == FINAL_SIGNAL)) begin
      log_signal_r <= log_value;
    end
    if ((state_r == STATS_FINAL) && (step_r == FINAL_ERROR)) begin
      log_error_r <= log_value;
    end
    if ((state_r == STATS_FINAL) && (step_r == FINAL_RATIO)) begin
      ratio_r <= $signed({1'b0, log_signal_r}) - $signed({1'b0, log_error_r});
    end
    if ((state_r == STATS_FINAL) && (step_r == FINAL_INDEX)) begin
      mer_prod_r <= MER_PROD_W'(ratio_r) * MER_PROD_W'(MER_GAIN);
    end
  end

  assign o_prep_done = (state_r == STATS_PREP) && (step_r == PREP_LAST);
  assign o_final_done = (state_r == STATS_FINAL) && (step_r == FINAL_LAST);
  assign o_weight = weight_r;
  assign o_log_noise = log_noise_r;
  assign o_mer = mer_r;
  assign o_mer_valid = mer_valid_r;

  // Checks
`ifndef SYNTHESIS
  ap_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_prep || i_final) |-> (state_r == STATS_IDLE))
  else $error("vb_eq_stats: sequence started while busy");

  ap_weights_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_prep_done && (NUM_BRANCHES > 1) |=> (int'(o_weight[0]) + int'(o_weight[NUM_BRANCHES-1]) == WEIGHT_ONE))
  else $error("vb_eq_stats: branch weights do not sum to one");

  ap_noise_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) noise_valid_r |-> (noise_r[0] != '0))
  else $error("vb_eq_stats: noise estimate reached zero");
`endif

endmodule
