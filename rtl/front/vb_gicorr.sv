// Guard-interval correlator for one lag, running the four guard hypotheses of that lag in turn.
// Each new lag product is written to a product delay line and, over the four cycles of a slot,
// updates the moving sum and energy of every guard length. Each hypothesis takes the largest
// magnitude in blocks of one symbol period as its peak, and the start of the run of samples passing
// the quality test that contains the peak as its edge. Edges give the spacing and centre the next
// block, because a strong echo turns the peak into a plateau while the rising flank stays steep.
// The timing comes from the rise, where the flank reaches 3/4 of the previous peak, or from the
// peak itself for guards of 64 and 128 samples.
module vb_gicorr #(
    parameter int LAG_LOG2 = 13,
    parameter int GUARD_MIN_LOG2 = 8,
    parameter int CORR_W = 18,
    parameter int ENERGY_W = 17,
    parameter int SUM_W = 30,
    parameter int TAG_W = 16
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_restart,
    input  logic                       i_valid,
    input  logic signed [  CORR_W-1:0] i_corr_re,
    input  logic signed [  CORR_W-1:0] i_corr_im,
    input  logic        [ENERGY_W-1:0] i_energy,
    input  logic        [   TAG_W-1:0] i_tag,
    output logic                       o_eval_valid,
    output logic        [         1:0] o_eval_guard,
    output logic        [         1:0] o_eval_run,
    output logic        [   TAG_W-1:0] o_eval_tag,
    output logic        [   TAG_W-1:0] o_eval_rise,
    output logic                       o_eval_rise_ok,
    output logic signed [   SUM_W+1:0] o_eval_re,
    output logic signed [   SUM_W+1:0] o_eval_im,
    output logic        [   SUM_W-1:0] o_eval_energy,
    output logic        [   SUM_W-1:0] o_eval_mag
);

  localparam int GUARDS = 4;
  localparam int DEPTH = 1 << (GUARD_MIN_LOG2 + GUARDS - 1);
  localparam int ADDR_W = GUARD_MIN_LOG2 + GUARDS - 1;
  localparam int WORD_W = 2 * CORR_W + ENERGY_W;
  localparam int DIFF_W = CORR_W + 1;
  localparam int REM_W = TAG_W;
  localparam logic [1:0] RUN_MAX = 2'd3;
  localparam int SHORT_GUARD_LOG2 = 7;
  localparam logic [ADDR_W:0] FILL_FULL = (ADDR_W + 1)'(DEPTH);

  typedef logic [1:0] guard_index_t;

  function automatic logic [ADDR_W:0] guard_length(input guard_index_t guard);
    return (ADDR_W + 1)'(1'b1) << (GUARD_MIN_LOG2 + int'(guard));
  endfunction

  // A quarter guard, because a wrong guard of the same mode misses the spacing by at least half its
  // own length. The shortest guard gets 3/8, because its nearest wrong guard misses by a whole
  // guard length and its 64-sample window in 2K leaves the edge noisier.
  function automatic logic signed [TAG_W:0] spacing_tol(input guard_index_t guard);
    logic [ADDR_W:0] tolerance;
    tolerance = guard_length(guard) >> 2;
    if (guard == '0) begin
      tolerance = tolerance + (guard_length(guard) >> 3);
    end
    return $signed((TAG_W + 1)'(tolerance));
  endfunction

  // The top of a sum over 64 or 128 samples swings by a third from symbol to symbol, and behind a
  // strong echo a single rise wanders by 20 samples rms. These guards take their timing from the
  // peak, which stays on the plateau between the paths and so never lands early.
  function automatic logic short_guard(input guard_index_t guard);
    return (GUARD_MIN_LOG2 + int'(guard)) <= SHORT_GUARD_LOG2;
  endfunction

  function automatic logic [REM_W-1:0] period(input guard_index_t guard);
    return REM_W'(unsigned'((1 << LAG_LOG2) + (1 << (GUARD_MIN_LOG2 + int'(guard)))));
  endfunction

  // Slot pass over the four hypotheses, longest guard first
  logic pass_active_r;
  logic [1:0] pass_count_r;
  logic signed [CORR_W-1:0] cur_re_r;
  logic signed [CORR_W-1:0] cur_im_r;
  logic [ENERGY_W-1:0] cur_energy_r;
  logic [TAG_W-1:0] cur_tag_r;
  logic [ADDR_W-1:0] write_ptr_r;
  logic [ADDR_W:0] fill_r;
  guard_index_t pass_guard;

  assign pass_guard = guard_index_t'(2'd3 - pass_count_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_active_r <= 1'b0;
      pass_count_r  <= '0;
      write_ptr_r   <= '0;
      fill_r        <= '0;
    end else begin
      if (i_valid) begin
        pass_active_r <= 1'b1;
        pass_count_r  <= '0;
      end else if (pass_active_r) begin
        pass_count_r <= pass_count_r + 2'd1;
        if (pass_count_r == 2'd3) begin
          pass_active_r <= 1'b0;
        end
      end
      if (pass_active_r && pass_count_r == 2'd3) begin
        write_ptr_r <= write_ptr_r + ADDR_W'(1'b1);
        if (fill_r != FILL_FULL) begin
          fill_r <= fill_r + (ADDR_W + 1)'(1'b1);
        end
      end
      if (i_restart) begin
        fill_r <= '0;
        pass_active_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      cur_re_r     <= i_corr_re;
      cur_im_r     <= i_corr_im;
      cur_energy_r <= i_energy;
      cur_tag_r    <= i_tag;
    end
  end

  // Product delay line
  logic [WORD_W-1:0] old_word;
  logic [ADDR_W-1:0] read_addr;

  assign read_addr = write_ptr_r - ADDR_W'(guard_length(pass_guard));

  vb_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_products (
      .i_clk    (i_clk),
      .i_wr_en  (pass_active_r && pass_count_r == 2'd3),
      .i_wr_addr(write_ptr_r),
      .i_wr_data({cur_re_r, cur_im_r, cur_energy_r}),
      .i_wr_mask('1),
      .i_rd_en  (pass_active_r),
      .i_rd_addr(read_addr),
      .o_rd_data(old_word)
  );

  // Pipeline valid and hypothesis index per stage
  localparam int STAGES = 7;
  logic [STAGES-1:0] stage_valid_r;
  guard_index_t stage_guard_r[STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      stage_valid_r <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[STAGES-2:0], pass_active_r};
    end
  end

  always_ff @(posedge i_clk) begin
    stage_guard_r[0] <= pass_guard;
    for (int stage = 1; stage < STAGES; stage++) begin
      stage_guard_r[stage] <= stage_guard_r[stage-1];
    end
  end

  // Stage 0: carry the new product while the old one is read
  logic signed [CORR_W-1:0] s0_re_r;
  logic signed [CORR_W-1:0] s0_im_r;
  logic [ENERGY_W-1:0] s0_energy_r;
  logic [TAG_W-1:0] s0_tag_r;
  logic s0_old_valid_r;

  always_ff @(posedge i_clk) begin
    s0_re_r        <= cur_re_r;
    s0_im_r        <= cur_im_r;
    s0_energy_r    <= cur_energy_r;
    s0_tag_r       <= cur_tag_r;
    s0_old_valid_r <= fill_r >= guard_length(pass_guard);
  end

  // Stage 1: new minus old, the old product is zero until the line holds a whole guard
  logic signed [CORR_W-1:0] old_re;
  logic signed [CORR_W-1:0] old_im;
  logic [ENERGY_W-1:0] old_energy;
  logic signed [DIFF_W-1:0] s1_re_r;
  logic signed [DIFF_W-1:0] s1_im_r;
  logic signed [ENERGY_W:0] s1_energy_r;
  logic [TAG_W-1:0] s1_tag_r;

  assign old_re = $signed(s0_old_valid_r ? old_word[WORD_W-1-:CORR_W] : '0);
  assign old_im = $signed(s0_old_valid_r ? old_word[ENERGY_W+:CORR_W] : '0);
  assign old_energy = s0_old_valid_r ? old_word[ENERGY_W-1:0] : '0;

  always_ff @(posedge i_clk) begin
    s1_re_r     <= DIFF_W'(s0_re_r) - DIFF_W'(old_re);
    s1_im_r     <= DIFF_W'(s0_im_r) - DIFF_W'(old_im);
    s1_energy_r <= $signed({1'b0, s0_energy_r}) - $signed({1'b0, old_energy});
    s1_tag_r    <= s0_tag_r;
  end

  // Stage 2: moving sums
  logic signed [SUM_W-1:0] sum_re_r[GUARDS];
  logic signed [SUM_W-1:0] sum_im_r[GUARDS];
  logic signed [SUM_W-1:0] sum_energy_r[GUARDS];
  logic signed [SUM_W-1:0] s2_re_r;
  logic signed [SUM_W-1:0] s2_im_r;
  logic signed [SUM_W-1:0] s2_energy_r;
  logic [TAG_W-1:0] s2_tag_r;
  logic signed [SUM_W-1:0] next_re;
  logic signed [SUM_W-1:0] next_im;
  logic signed [SUM_W-1:0] next_energy;

  assign next_re = sum_re_r[stage_guard_r[1]] + SUM_W'(s1_re_r);
  assign next_im = sum_im_r[stage_guard_r[1]] + SUM_W'(s1_im_r);
  assign next_energy = sum_energy_r[stage_guard_r[1]] + SUM_W'(s1_energy_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      for (int guard = 0; guard < GUARDS; guard++) begin
        sum_re_r[guard]     <= '0;
        sum_im_r[guard]     <= '0;
        sum_energy_r[guard] <= '0;
      end
    end else if (stage_valid_r[1]) begin
      sum_re_r[stage_guard_r[1]]     <= next_re;
      sum_im_r[stage_guard_r[1]]     <= next_im;
      sum_energy_r[stage_guard_r[1]] <= next_energy;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_re_r     <= next_re;
    s2_im_r     <= next_im;
    s2_energy_r <= next_energy;
    s2_tag_r    <= s1_tag_r;
  end

  // Stages 3 to 5: magnitude as max + 3/8 min, three times the energy
  logic [SUM_W-1:0] s3_abs_re_r;
  logic [SUM_W-1:0] s3_abs_im_r;
  logic [SUM_W-1:0] s4_max_r;
  logic [SUM_W-1:0] s4_min_r;
  logic [SUM_W-1:0] s5_mag_r;
  logic signed [SUM_W-1:0] s3_re_r;
  logic signed [SUM_W-1:0] s3_im_r;
  logic signed [SUM_W-1:0] s4_re_r;
  logic signed [SUM_W-1:0] s4_im_r;
  logic signed [SUM_W-1:0] s5_re_r;
  logic signed [SUM_W-1:0] s5_im_r;
  logic [SUM_W-1:0] s3_energy_r;
  logic [SUM_W-1:0] s4_energy_r;
  logic [SUM_W-1:0] s5_energy_r;
  logic [SUM_W+1:0] s4_energy_level_r;
  logic [SUM_W+1:0] s5_energy_level_r;
  logic [TAG_W-1:0] s3_tag_r;
  logic [TAG_W-1:0] s4_tag_r;
  logic [TAG_W-1:0] s5_tag_r;

  always_ff @(posedge i_clk) begin
    s3_abs_re_r <= (s2_re_r < 0) ? $unsigned(-s2_re_r) : $unsigned(s2_re_r);
    s3_abs_im_r <= (s2_im_r < 0) ? $unsigned(-s2_im_r) : $unsigned(s2_im_r);
    s3_re_r     <= s2_re_r;
    s3_im_r     <= s2_im_r;
    s3_energy_r <= $unsigned(s2_energy_r);
    s3_tag_r    <= s2_tag_r;

    s4_max_r    <= (s3_abs_re_r > s3_abs_im_r) ? s3_abs_re_r : s3_abs_im_r;
    s4_min_r    <= (s3_abs_re_r > s3_abs_im_r) ? s3_abs_im_r : s3_abs_re_r;
    s4_re_r     <= s3_re_r;
    s4_im_r     <= s3_im_r;
    s4_energy_r <= s3_energy_r;
    s4_tag_r    <= s3_tag_r;

    s5_mag_r    <= s4_max_r + (s4_min_r >> 2) + (s4_min_r >> 3);
    s5_re_r     <= s4_re_r;
    s5_im_r     <= s4_im_r;
    s5_energy_r <= s4_energy_r;
    s5_tag_r    <= s4_tag_r;
  end

  // The 8K lag tests against E / 4 instead of 3E / 8. At 100 ppm the delayed copy
  // is 0.82 samples off after 8,192 samples, which caps 2 |S| / E near 0.39.
  always_ff @(posedge i_clk) begin
    if (LAG_LOG2 > vb_pkg::FFT_LOG2_2K) begin
      s4_energy_level_r <= (SUM_W + 2)'({s3_energy_r, 1'b0});
    end else begin
      s4_energy_level_r <= (SUM_W + 2)'(s3_energy_r) + (SUM_W + 2)'({s3_energy_r, 1'b0});
    end
    s5_energy_level_r <= s4_energy_level_r;
  end

  // Stage 6: quality test of every sample, 2 |S| / E at least 3/8 (1/4 at the 8K lag)
  logic s6_good_r;
  logic [SUM_W-1:0] s6_mag_r;
  logic signed [SUM_W-1:0] s6_re_r;
  logic signed [SUM_W-1:0] s6_im_r;
  logic [SUM_W-1:0] s6_energy_r;
  logic [TAG_W-1:0] s6_tag_r;

  always_ff @(posedge i_clk) begin
    s6_good_r   <= ({s5_mag_r, 4'b0} >= (SUM_W + 4)'(s5_energy_level_r)) && (s5_energy_r != '0);
    s6_mag_r    <= s5_mag_r;
    s6_re_r     <= s5_re_r;
    s6_im_r     <= s5_im_r;
    s6_energy_r <= s5_energy_r;
    s6_tag_r    <= s5_tag_r;
  end

  // Stage 7: block peak and leading edge per hypothesis
  logic [SUM_W-1:0] peak_mag_r[GUARDS];
  logic peak_good_r[GUARDS];
  logic [TAG_W-1:0] peak_tag_r[GUARDS];
  logic signed [SUM_W-1:0] peak_re_r[GUARDS];
  logic signed [SUM_W-1:0] peak_im_r[GUARDS];
  logic [SUM_W-1:0] peak_energy_r[GUARDS];
  logic [REM_W-1:0] remain_r[GUARDS];
  logic [TAG_W-1:0] peak_edge_r[GUARDS];
  logic [TAG_W-1:0] peak_rise_r[GUARDS];
  logic good_open_r[GUARDS];
  logic [TAG_W-1:0] good_start_r[GUARDS];
  logic high_open_r[GUARDS];
  logic [TAG_W-1:0] high_start_r[GUARDS];
  logic [SUM_W-1:0] level_r[GUARDS];
  logic [SUM_W-1:0] hold_level_r[GUARDS];
  logic [TAG_W-1:0] prev_rise_r[GUARDS];
  logic prev_trusted_r[GUARDS];
  logic [TAG_W-1:0] prev_tag_r[GUARDS];
  logic signed [SUM_W-1:0] prev_re_r[GUARDS];
  logic signed [SUM_W-1:0] prev_im_r[GUARDS];
  logic signed [SUM_W:0] prev_pair_re_r[GUARDS];
  logic signed [SUM_W:0] prev_pair_im_r[GUARDS];
  logic prev_good_r[GUARDS];
  logic [1:0] run_r[GUARDS];

  guard_index_t peak_guard;
  logic [TAG_W-1:0] since_prev;
  logic blanked;
  logic better;
  logic sample_good;
  logic [TAG_W-1:0] run_start;
  logic sample_high;
  logic sample_hold;
  logic in_rise;
  logic [TAG_W-1:0] high_start;
  logic [TAG_W-1:0] rise;
  logic block_end;

  assign peak_guard = stage_guard_r[STAGES-1];
  assign since_prev = s6_tag_r - prev_tag_r[peak_guard];
  assign blanked = prev_good_r[peak_guard] && (since_prev < (period(peak_guard) >> 1));
  assign better = !blanked && (s6_mag_r > peak_mag_r[peak_guard]);
  assign sample_good = !blanked && s6_good_r;
  assign run_start = good_open_r[peak_guard] ? good_start_r[peak_guard] : s6_tag_r;
  assign sample_high = !blanked && (s6_mag_r >= level_r[peak_guard]);
  assign sample_hold = !blanked && (s6_mag_r >= hold_level_r[peak_guard]);
  assign in_rise = high_open_r[peak_guard] ? sample_hold : sample_high;
  assign high_start = high_open_r[peak_guard] ? high_start_r[peak_guard] : s6_tag_r;
  assign rise = (in_rise && !short_guard(peak_guard)) ? high_start : s6_tag_r;
  assign block_end = remain_r[peak_guard] == REM_W'(1'b1);

  logic s7_valid_r;
  logic s7_good_r;
  logic [SUM_W-1:0] top;
  guard_index_t s7_guard_r;
  logic [SUM_W-1:0] s7_mag_r;
  logic [TAG_W-1:0] s7_tag_r;
  logic [TAG_W-1:0] s7_end_tag_r;
  logic [TAG_W-1:0] s7_edge_tag_r;
  logic [TAG_W-1:0] s7_rise_tag_r;
  logic signed [SUM_W-1:0] s7_re_r;
  logic signed [SUM_W-1:0] s7_im_r;
  logic [SUM_W-1:0] s7_energy_r;

  always_ff @(posedge i_clk) begin
    s7_mag_r      <= better ? s6_mag_r : peak_mag_r[peak_guard];
    s7_good_r     <= better ? s6_good_r : peak_good_r[peak_guard];
    s7_tag_r      <= better ? s6_tag_r : peak_tag_r[peak_guard];
    s7_re_r       <= better ? s6_re_r : peak_re_r[peak_guard];
    s7_im_r       <= better ? s6_im_r : peak_im_r[peak_guard];
    s7_energy_r   <= better ? s6_energy_r : peak_energy_r[peak_guard];
    s7_edge_tag_r <= better ? run_start : peak_edge_r[peak_guard];
    s7_rise_tag_r <= better ? rise : peak_rise_r[peak_guard];
    s7_end_tag_r  <= s6_tag_r;
    s7_guard_r    <= peak_guard;
  end

  assign top = s7_good_r ? s7_mag_r : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      s7_valid_r <= 1'b0;
    end else begin
      s7_valid_r <= stage_valid_r[STAGES-1] && block_end;
    end
  end

  // Stage 8: spacing from the previous edge, offset of the edge from the block end
  logic s8_valid_r;
  logic s8_good_r;
  guard_index_t s8_guard_r;
  logic signed [TAG_W:0] s8_spacing_err_r;
  logic signed [TAG_W-1:0] s8_lead_r;
  logic [TAG_W-1:0] s8_tag_r;
  logic [TAG_W-1:0] s8_edge_tag_r;
  logic [TAG_W-1:0] s8_rise_tag_r;
  logic signed [TAG_W:0] s8_rise_err_r;
  logic [SUM_W-1:0] s8_mag_r;
  logic signed [SUM_W-1:0] s8_re_r;
  logic signed [SUM_W-1:0] s8_im_r;
  logic [SUM_W-1:0] s8_energy_r;
  logic [TAG_W-1:0] spacing;
  logic [TAG_W-1:0] rise_spacing;
  logic s8_rise_trusted_r;
  logic [SUM_W-1:0] level_low;
  logic [SUM_W-1:0] level_high;
  logic level_trusted;

  assign spacing = s7_edge_tag_r - prev_tag_r[s7_guard_r];
  assign rise_spacing = s7_rise_tag_r - prev_rise_r[s7_guard_r];

  // A level taken from a top far from this block's own peak puts the rise elsewhere on the flank.
  // This happens in the first blocks of a signal and in a fade, so such a rise is not averaged.
  assign level_low = (s7_mag_r >> 1) + (s7_mag_r >> 3);
  assign level_high = s7_mag_r - (s7_mag_r >> 3);
  assign level_trusted = (level_r[s7_guard_r] >= level_low) && (level_r[s7_guard_r] <= level_high);

  always_ff @(posedge i_clk) begin
    s8_spacing_err_r  <= $signed({1'b0, spacing}) - $signed({1'b0, period(s7_guard_r)});
    s8_lead_r         <= $signed(s7_edge_tag_r - s7_end_tag_r);
    s8_good_r         <= s7_good_r;
    s8_guard_r        <= s7_guard_r;
    s8_tag_r          <= s7_tag_r;
    s8_edge_tag_r     <= s7_edge_tag_r;
    s8_rise_tag_r     <= s7_rise_tag_r;
    s8_rise_err_r     <= $signed({1'b0, rise_spacing}) - $signed({1'b0, period(s7_guard_r)});
    s8_rise_trusted_r <= short_guard(s7_guard_r) || level_trusted;
    s8_mag_r          <= s7_mag_r;
    s8_re_r           <= s7_re_r;
    s8_im_r           <= s7_im_r;
    s8_energy_r       <= s7_energy_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      s8_valid_r <= 1'b0;
    end else begin
      s8_valid_r <= s7_valid_r;
    end
  end

  // Stage 9: spacing test and the realigned block length
  logic s9_valid_r;
  guard_index_t s9_guard_r;
  logic s9_good_r;
  logic s9_consistent_r;
  logic [REM_W-1:0] s9_remain_r;
  logic [TAG_W-1:0] s9_tag_r;
  logic [TAG_W-1:0] s9_edge_tag_r;
  logic [TAG_W-1:0] s9_rise_tag_r;
  logic [TAG_W-1:0] s9_rise_mean_r;
  logic s9_rise_close_r;
  logic s9_rise_trusted_r;
  logic [SUM_W-1:0] s9_mag_r;
  logic signed [SUM_W-1:0] s9_re_r;
  logic signed [SUM_W-1:0] s9_im_r;
  logic [SUM_W-1:0] s9_energy_r;

  logic signed [TAG_W:0] tol8;
  logic paired;
  logic rise_ok;

  assign tol8 = spacing_tol(s8_guard_r);

  always_ff @(posedge i_clk) begin
    s9_good_r <= s8_good_r;
    s9_consistent_r <= (s8_spacing_err_r >= -tol8) && (s8_spacing_err_r <= tol8);
    s9_remain_r <= $unsigned(s8_lead_r) + period(s8_guard_r) + (period(s8_guard_r) >> 1);
    s9_guard_r <= s8_guard_r;
    s9_tag_r <= s8_tag_r;
    s9_edge_tag_r <= s8_edge_tag_r;
    s9_rise_tag_r <= s8_rise_tag_r;
    s9_rise_mean_r <= s8_rise_tag_r - TAG_W'(s8_rise_err_r >>> 1);
    s9_rise_close_r <= (s8_rise_err_r >= -tol8) && (s8_rise_err_r <= tol8);
    s9_rise_trusted_r <= s8_rise_trusted_r;
    s9_mag_r <= s8_mag_r;
    s9_re_r <= s8_re_r;
    s9_im_r <= s8_im_r;
    s9_energy_r <= s8_energy_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      s9_valid_r <= 1'b0;
    end else begin
      s9_valid_r <= s8_valid_r;
    end
  end

  // Stage 10: run of good, correctly spaced peaks
  logic [1:0] run_nxt;

  always_comb begin
    if (!s9_good_r) begin
      run_nxt = '0;
    end else if (prev_good_r[s9_guard_r] && s9_consistent_r) begin
      run_nxt = (run_r[s9_guard_r] == RUN_MAX) ? RUN_MAX : run_r[s9_guard_r] + 2'd1;
    end else begin
      run_nxt = 2'd1;
    end
  end

  // Hypothesis state: block peak and edge at stage 7, run and realignment at stage 10
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      for (int guard = 0; guard < GUARDS; guard++) begin
        peak_mag_r[guard]     <= '0;
        peak_good_r[guard]    <= 1'b0;
        good_open_r[guard]    <= 1'b0;
        high_open_r[guard]    <= 1'b0;
        level_r[guard]        <= '0;
        hold_level_r[guard]   <= '0;
        remain_r[guard]       <= period(guard_index_t'(guard));
        prev_good_r[guard]    <= 1'b0;
        prev_trusted_r[guard] <= 1'b0;
        run_r[guard]          <= '0;
      end
    end else begin
      if (stage_valid_r[STAGES-1]) begin
        good_open_r[peak_guard] <= sample_good && !block_end;
        high_open_r[peak_guard] <= in_rise && !block_end;
        if (block_end) begin
          peak_mag_r[peak_guard]  <= '0;
          peak_good_r[peak_guard] <= 1'b0;
          remain_r[peak_guard]    <= period(peak_guard);
        end else begin
          remain_r[peak_guard] <= remain_r[peak_guard] - REM_W'(1'b1);
          if (better) begin
            peak_mag_r[peak_guard]  <= s6_mag_r;
            peak_good_r[peak_guard] <= s6_good_r;
          end
        end
      end
      // The level is in place two cycles after the block end, before the next sample of the
      // hypothesis reaches stage 7
      if (s7_valid_r) begin
        level_r[s7_guard_r]      <= (top >> 1) + (top >> 2);
        hold_level_r[s7_guard_r] <= (top >> 2) + (top >> 3);
      end
      if (s9_valid_r) begin
        prev_good_r[s9_guard_r] <= s9_good_r;
        prev_trusted_r[s9_guard_r] <= s9_rise_trusted_r;
        run_r[s9_guard_r] <= run_nxt;
        if (s9_good_r) begin
          remain_r[s9_guard_r] <= s9_remain_r;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_valid_r[STAGES-1] && !block_end && better) begin
      peak_tag_r[peak_guard]    <= s6_tag_r;
      peak_re_r[peak_guard]     <= s6_re_r;
      peak_im_r[peak_guard]     <= s6_im_r;
      peak_energy_r[peak_guard] <= s6_energy_r;
      peak_edge_r[peak_guard]   <= run_start;
      peak_rise_r[peak_guard]   <= rise;
    end
    if (stage_valid_r[STAGES-1]) begin
      good_start_r[peak_guard] <= run_start;
      high_start_r[peak_guard] <= high_start;
    end
    if (s9_valid_r) begin
      prev_tag_r[s9_guard_r]  <= s9_edge_tag_r;
      prev_rise_r[s9_guard_r] <= rise_ok ? s9_rise_mean_r : s9_rise_tag_r;
      prev_re_r[s9_guard_r]   <= s9_re_r;
      prev_im_r[s9_guard_r]   <= s9_im_r;
    end
  end

  // Report. A peak that continues a run reports its S summed with those of the previous one or
  // two peaks of the run, which cuts the noise power in the offset angle by up to three. The
  // pair sum of each peak is kept, so that the sum of three needs one adder.
  logic signed [  SUM_W:0] pair_re;
  logic signed [  SUM_W:0] pair_im;
  logic signed [SUM_W+1:0] run_re;
  logic signed [SUM_W+1:0] run_im;

  assign paired  = s9_good_r && prev_good_r[s9_guard_r] && s9_consistent_r;
  assign rise_ok = paired && s9_rise_close_r && s9_rise_trusted_r && prev_trusted_r[s9_guard_r];
  assign pair_re = (SUM_W + 1)'(s9_re_r) + (paired ? (SUM_W + 1)'(prev_re_r[s9_guard_r]) : '0);
  assign pair_im = (SUM_W + 1)'(s9_im_r) + (paired ? (SUM_W + 1)'(prev_im_r[s9_guard_r]) : '0);
  assign run_re  = (SUM_W + 2)'(s9_re_r) + (paired ? (SUM_W + 2)'(prev_pair_re_r[s9_guard_r]) : '0);
  assign run_im  = (SUM_W + 2)'(s9_im_r) + (paired ? (SUM_W + 2)'(prev_pair_im_r[s9_guard_r]) : '0);

  always_ff @(posedge i_clk) begin
    if (s9_valid_r) begin
      prev_pair_re_r[s9_guard_r] <= pair_re;
      prev_pair_im_r[s9_guard_r] <= pair_im;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      o_eval_valid <= 1'b0;
    end else begin
      o_eval_valid <= s9_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_eval_guard   <= s9_guard_r;
    o_eval_run     <= run_nxt;
    o_eval_tag     <= s9_tag_r;
    o_eval_rise    <= rise_ok ? s9_rise_mean_r : s9_rise_tag_r;
    o_eval_rise_ok <= rise_ok;
    o_eval_re      <= run_re;
    o_eval_im      <= run_im;
    o_eval_energy  <= s9_energy_r;
    o_eval_mag     <= s9_mag_r;
  end

`ifndef SYNTHESIS
  ap_slot_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> !pass_active_r || pass_count_r == 2'd3)
  else $error("vb_gicorr: new product before the previous pass ended");

  // Stage 10 writes back three cycles after stage 7, so the two never meet on one hypothesis
  ap_writeback_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s9_valid_r && stage_valid_r[STAGES-1] |-> s9_guard_r != peak_guard)
  else $error("vb_gicorr: stage 7 and stage 10 update one hypothesis");

  // The level of a hypothesis is written the cycle after its block ends, never while stage 7
  // works on it
  ap_level_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s7_valid_r && stage_valid_r[STAGES-1] |-> s7_guard_r != peak_guard)
  else $error("vb_gicorr: level written while stage 7 reads it");

  ap_remain_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) remain_r[peak_guard] != '0)
  else $error("vb_gicorr: empty block");

  // A run of good samples stays inside its block, so the edge is at most 3P/2 before the peak
  logic signed [TAG_W-1:0] edge_age;

  assign edge_age = $signed(s9_tag_r - s9_edge_tag_r);

  ap_edge_before_peak :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s9_valid_r && s9_good_r |-> edge_age >= 0)
  else $error("vb_gicorr: edge after its peak");
`endif

endmodule
