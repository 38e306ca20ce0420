// Guard-interval synchronizer: mode and guard detection, coarse symbol timing and fractional
// carrier offset from the correlation of each sample with the sample one useful period earlier.
// Samples are rounded to 8-bit I and Q into an 8,192-deep delay line, and the lag-2048 and
// lag-8192 products, summed over branches, feed one correlator per mode that tracks all four
// guard lengths. The first enabled hypothesis to show three good peaks at its own spacing is
// taken, and from then on the rises of its peaks place the symbol starts, never later than the
// peaks themselves would, and the peaks give the offset and quality. The schedule moves only on
// the mean error of four tracked peaks, and an early mean beyond the window back-off is always
// followed.
module vb_gisync
  import vb_pkg::cplx12_t;
  import vb_pkg::SAMPLE_W;
  import vb_pkg::fft_mode_e;
  import vb_pkg::MODE_2K;
  import vb_pkg::MODE_8K;
  import vb_pkg::guard_e;
#(
    parameter int NUM_BRANCHES = 1,
    parameter int CFO_W = 16,
    parameter int QUALITY_W = 8
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_valid,
    input  cplx12_t                     i_sample     [NUM_BRANCHES],
    input  logic                        i_force_mode,
    input  fft_mode_e                   i_mode,
    input  logic                        i_force_guard,
    input  guard_e                      i_guard,
    input  logic        [         11:0] i_backoff,
    input  logic                        i_restart,
    output logic                        o_det_valid,
    output fft_mode_e                   o_mode,
    output guard_e                      o_guard,
    output logic                        o_sym_start,
    output logic signed [    CFO_W-1:0] o_frac_cfo,
    output logic        [QUALITY_W-1:0] o_quality
);

  localparam int LINE_W = 8;
  localparam int LINE_SHIFT = SAMPLE_W - LINE_W;
  localparam int LINE_LOG2 = 13;
  localparam int LAG_2K_LOG2 = 11;
  localparam int GUARD_MIN_2K_LOG2 = 6;
  localparam int GUARD_MIN_8K_LOG2 = 8;
  localparam int TAG_W = 16;
  localparam int PROD_W = 2 * LINE_W;
  localparam int CORR_W = 18;
  localparam int ENERGY_W = 17;
  localparam int SUM_W = 30;
  localparam int FIFO_DEPTH = 4;
  localparam int FIFO_PTR_W = 2;
  localparam int WORD_W = NUM_BRANCHES * 2 * LINE_W;
  localparam int SLOT_CYCLES = 4;
  localparam logic [1:0] RUN_DETECT = 2'd3;
  localparam logic [TAG_W-1:0] SHORT_GUARD = TAG_W'(128);
  localparam logic [LINE_LOG2-1:0] LAG_2K_OFFSET = LINE_LOG2'(1 << LAG_2K_LOG2);
  localparam logic [LINE_LOG2:0] LAG_2K_FILL = (LINE_LOG2 + 1)'(1 << LAG_2K_LOG2);
  localparam logic [FIFO_PTR_W:0] FIFO_FULL = (FIFO_PTR_W + 1)'(FIFO_DEPTH);
  localparam logic signed [LINE_W-1:0] LINE_MAX = LINE_W'((1 << (LINE_W - 1)) - 1);

  typedef struct packed {
    logic signed [LINE_W-1:0] im;
    logic signed [LINE_W-1:0] re;
  } line_sample_t;

  typedef enum logic {
    ST_SEARCH = 1'b0,
    ST_LOCKED = 1'b1
  } sync_state_e;

  // Round to the delay-line precision
  function automatic line_sample_t to_line(input cplx12_t sample);
    line_sample_t result;
    logic signed [SAMPLE_W:0] re_rounded;
    logic signed [SAMPLE_W:0] im_rounded;
    re_rounded = ((SAMPLE_W + 1)'(sample.re) + (SAMPLE_W + 1)'(1 << (LINE_SHIFT - 1))) >>> LINE_SHIFT;
    im_rounded = ((SAMPLE_W + 1)'(sample.im) + (SAMPLE_W + 1)'(1 << (LINE_SHIFT - 1))) >>> LINE_SHIFT;
    result.re = (re_rounded > (SAMPLE_W + 1)'(LINE_MAX)) ? LINE_MAX
        : (re_rounded < -(SAMPLE_W + 1)'(LINE_MAX)) ? -LINE_MAX : LINE_W'(re_rounded);
    result.im = (im_rounded > (SAMPLE_W + 1)'(LINE_MAX)) ? LINE_MAX
        : (im_rounded < -(SAMPLE_W + 1)'(LINE_MAX)) ? -LINE_MAX : LINE_W'(im_rounded);
    return result;
  endfunction

  // Input FIFO, re-pacing the occasional second sample of a slot
  logic [WORD_W-1:0] fifo_r[FIFO_DEPTH];
  logic [FIFO_PTR_W-1:0] fifo_wr_r;
  logic [FIFO_PTR_W-1:0] fifo_rd_r;
  logic [FIFO_PTR_W:0] fifo_count_r;
  logic [WORD_W-1:0] push_word;
  logic [1:0] slot_wait_r;
  logic pop;

  for (genvar branch = 0; branch < NUM_BRANCHES; branch++) begin : g_push
    assign push_word[branch*2*LINE_W+:2*LINE_W] = to_line(i_sample[branch]);
  end

  assign pop = (fifo_count_r != '0) && (slot_wait_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_wr_r    <= '0;
      fifo_rd_r    <= '0;
      fifo_count_r <= '0;
      slot_wait_r  <= '0;
    end else begin
      if (i_valid) begin
        fifo_wr_r <= fifo_wr_r + FIFO_PTR_W'(1'b1);
      end
      if (pop) begin
        fifo_rd_r   <= fifo_rd_r + FIFO_PTR_W'(1'b1);
        slot_wait_r <= 2'(SLOT_CYCLES - 1);
      end else if (slot_wait_r != '0) begin
        slot_wait_r <= slot_wait_r - 2'd1;
      end
      fifo_count_r <= fifo_count_r + (FIFO_PTR_W + 1)'(i_valid) - (FIFO_PTR_W + 1)'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      fifo_r[fifo_wr_r] <= push_word;
    end
  end

  // Slot schedule: read lag 2048, read lag 8192, write, multiply, two adder stages
  logic [5:0] slot_valid_r;
  logic [LINE_LOG2-1:0] line_ptr_r;
  logic [LINE_LOG2:0] line_fill_r;
  logic [TAG_W-1:0] pop_tag_r;
  logic [WORD_W-1:0] new_word_r;
  logic [WORD_W-1:0] old_2k_r;
  logic [WORD_W-1:0] old_8k_r;
  logic [TAG_W-1:0] tag_r[6];
  logic lag_2k_ok_r[3];
  logic lag_8k_ok_r[3];
  logic [WORD_W-1:0] line_rdata;
  logic line_en;
  logic line_we;
  logic [LINE_LOG2-1:0] line_addr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
      line_ptr_r   <= '0;
      line_fill_r  <= '0;
      pop_tag_r    <= '0;
    end else begin
      slot_valid_r <= {slot_valid_r[4:0], pop};
      if (pop) begin
        pop_tag_r <= pop_tag_r + TAG_W'(1'b1);
        if (!line_fill_r[LINE_LOG2]) begin
          line_fill_r <= line_fill_r + (LINE_LOG2 + 1)'(1'b1);
        end
      end
      if (slot_valid_r[1]) begin
        line_ptr_r <= line_ptr_r + LINE_LOG2'(1'b1);
      end
      if (i_restart) begin
        line_fill_r <= '0;
      end
    end
  end

  assign line_en   = pop || slot_valid_r[0] || slot_valid_r[1];
  assign line_we   = slot_valid_r[1];
  assign line_addr = pop ? line_ptr_r - LAG_2K_OFFSET : line_ptr_r;

  vb_ram_sp #(
      .DEPTH(1 << LINE_LOG2),
      .WIDTH(WORD_W)
  ) u_line (
      .i_clk  (i_clk),
      .i_en   (line_en),
      .i_we   (line_we),
      .i_addr (line_addr),
      .i_wdata(new_word_r),
      .o_rdata(line_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (pop) begin
      new_word_r     <= fifo_r[fifo_rd_r];
      tag_r[0]       <= pop_tag_r;
      lag_2k_ok_r[0] <= line_fill_r >= LAG_2K_FILL;
      lag_8k_ok_r[0] <= line_fill_r[LINE_LOG2];
    end
    if (slot_valid_r[0]) begin
      old_2k_r <= line_rdata;
    end
    if (slot_valid_r[1]) begin
      old_8k_r <= line_rdata;
    end
    for (int stage = 1; stage < 6; stage++) begin
      tag_r[stage] <= tag_r[stage-1];
    end
    for (int stage = 1; stage < 3; stage++) begin
      lag_2k_ok_r[stage] <= lag_2k_ok_r[stage-1];
      lag_8k_ok_r[stage] <= lag_8k_ok_r[stage-1];
    end
  end

  // Products per branch: r[n] conj(r[n-L]) and the energies of both samples
  function automatic logic [PROD_W-1:0] energy(input line_sample_t sample);
    return $unsigned(
        PROD_W'(sample.re) * PROD_W'(sample.re) + PROD_W'(sample.im) * PROD_W'(sample.im));
  endfunction

  logic signed [PROD_W:0] corr_re_r[2][NUM_BRANCHES];
  logic signed [PROD_W:0] corr_im_r[2][NUM_BRANCHES];
  logic [PROD_W:0] energy_r[2][NUM_BRANCHES];
  logic signed [PROD_W-1:0] rr_r[2][NUM_BRANCHES];
  logic signed [PROD_W-1:0] ii_r[2][NUM_BRANCHES];
  logic signed [PROD_W-1:0] ir_r[2][NUM_BRANCHES];
  logic signed [PROD_W-1:0] ri_r[2][NUM_BRANCHES];
  logic [PROD_W-1:0] old_sq_r[2][NUM_BRANCHES];
  logic [PROD_W-1:0] new_sq_r[NUM_BRANCHES];

  for (genvar branch = 0; branch < NUM_BRANCHES; branch++) begin : g_branch
    line_sample_t now_sample;
    line_sample_t old_sample [2];

    assign now_sample = new_word_r[branch*2*LINE_W+:2*LINE_W];
    assign old_sample[0] = lag_2k_ok_r[2] ? old_2k_r[branch*2*LINE_W+:2*LINE_W] : '0;
    assign old_sample[1] = lag_8k_ok_r[2] ? old_8k_r[branch*2*LINE_W+:2*LINE_W] : '0;

    always_ff @(posedge i_clk) begin
      new_sq_r[branch] <= energy(now_sample);
      for (int lag = 0; lag < 2; lag++) begin
        rr_r[lag][branch] <= now_sample.re * old_sample[lag].re;
        ii_r[lag][branch] <= now_sample.im * old_sample[lag].im;
        ir_r[lag][branch] <= now_sample.im * old_sample[lag].re;
        ri_r[lag][branch] <= now_sample.re * old_sample[lag].im;
        old_sq_r[lag][branch] <= energy(old_sample[lag]);
      end
    end

    always_ff @(posedge i_clk) begin
      for (int lag = 0; lag < 2; lag++) begin
        corr_re_r[lag][branch] <= (PROD_W + 1)'(rr_r[lag][branch]) + (PROD_W + 1)'(ii_r[lag][branch]);
        corr_im_r[lag][branch] <= (PROD_W + 1)'(ir_r[lag][branch]) - (PROD_W + 1)'(ri_r[lag][branch]);
        energy_r[lag][branch] <= (PROD_W + 1)'(old_sq_r[lag][branch]) + (PROD_W + 1)'(new_sq_r[branch]);
      end
    end
  end

  // Branch sums
  logic signed [CORR_W-1:0] lag_re_r[2];
  logic signed [CORR_W-1:0] lag_im_r[2];
  logic [ENERGY_W-1:0] lag_energy_r[2];

  always_ff @(posedge i_clk) begin
    for (int lag = 0; lag < 2; lag++) begin
      logic signed [CORR_W-1:0] re_sum;
      logic signed [CORR_W-1:0] im_sum;
      logic [ENERGY_W-1:0] energy_sum;
      re_sum = '0;
      im_sum = '0;
      energy_sum = '0;
      for (int branch = 0; branch < NUM_BRANCHES; branch++) begin
        re_sum = re_sum + CORR_W'(corr_re_r[lag][branch]);
        im_sum = im_sum + CORR_W'(corr_im_r[lag][branch]);
        energy_sum = energy_sum + energy_r[lag][branch];
      end
      lag_re_r[lag] <= re_sum;
      lag_im_r[lag] <= im_sum;
      lag_energy_r[lag] <= energy_sum;
    end
  end

  // One correlator per mode
  logic eval_valid[2];
  logic [1:0] eval_guard[2];
  logic [1:0] eval_run[2];
  logic [TAG_W-1:0] eval_tag[2];
  logic [TAG_W-1:0] eval_rise[2];
  logic eval_rise_ok[2];
  logic signed [SUM_W+1:0] eval_re[2];
  logic signed [SUM_W+1:0] eval_im[2];
  logic [SUM_W-1:0] eval_energy[2];
  logic [SUM_W-1:0] eval_mag[2];

  for (genvar lag = 0; lag < 2; lag++) begin : g_corr
    vb_gicorr #(
        .LAG_LOG2      ((lag == 0) ? LAG_2K_LOG2 : LINE_LOG2),
        .GUARD_MIN_LOG2((lag == 0) ? GUARD_MIN_2K_LOG2 : GUARD_MIN_8K_LOG2),
        .CORR_W        (CORR_W),
        .ENERGY_W      (ENERGY_W),
        .SUM_W         (SUM_W),
        .TAG_W         (TAG_W)
    ) u_corr (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_restart     (i_restart),
        .i_valid       (slot_valid_r[5]),
        .i_corr_re     (lag_re_r[lag]),
        .i_corr_im     (lag_im_r[lag]),
        .i_energy      (lag_energy_r[lag]),
        .i_tag         (tag_r[5]),
        .o_eval_valid  (eval_valid[lag]),
        .o_eval_guard  (eval_guard[lag]),
        .o_eval_run    (eval_run[lag]),
        .o_eval_tag    (eval_tag[lag]),
        .o_eval_rise   (eval_rise[lag]),
        .o_eval_rise_ok(eval_rise_ok[lag]),
        .o_eval_re     (eval_re[lag]),
        .o_eval_im     (eval_im[lag]),
        .o_eval_energy (eval_energy[lag]),
        .o_eval_mag    (eval_mag[lag])
    );
  end

  // Peak report, 8K first when both arrive together unless locked to 2K
  sync_state_e state_r;
  fft_mode_e mode_r;
  logic pick_8k;
  logic ev_valid_r;
  fft_mode_e ev_mode_r;
  guard_e ev_guard_r;
  logic [1:0] ev_run_r;
  logic [TAG_W-1:0] ev_tag_r;
  logic [TAG_W-1:0] ev_rise_r;
  logic signed [TAG_W-1:0] ev_lead_r;
  logic ev_rise_ok_r;
  logic signed [SUM_W+1:0] ev_re_r;
  logic signed [SUM_W+1:0] ev_im_r;
  logic [SUM_W-1:0] ev_energy_r;
  logic [SUM_W-1:0] ev_mag_r;

  assign pick_8k = eval_valid[1] && !(eval_valid[0] && state_r == ST_LOCKED && mode_r == MODE_2K);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      ev_valid_r <= 1'b0;
    end else begin
      ev_valid_r <= (eval_valid[0] || eval_valid[1]);
    end
  end

  always_ff @(posedge i_clk) begin
    ev_mode_r    <= pick_8k ? MODE_8K : MODE_2K;
    ev_guard_r   <= guard_e'(eval_guard[pick_8k]);
    ev_run_r     <= eval_run[pick_8k];
    ev_tag_r     <= eval_tag[pick_8k];
    ev_rise_r    <= eval_rise[pick_8k];
    ev_lead_r    <= $signed(eval_tag[pick_8k] - eval_rise[pick_8k]);
    ev_rise_ok_r <= eval_rise_ok[pick_8k];
    ev_re_r      <= eval_re[pick_8k];
    ev_im_r      <= eval_im[pick_8k];
    ev_energy_r  <= eval_energy[pick_8k];
    ev_mag_r     <= eval_mag[pick_8k];
  end

  // Hypothesis lengths
  function automatic logic [TAG_W-1:0] guard_length(input fft_mode_e mode, input guard_e guard);
    int base;
    base = (mode == MODE_8K) ? GUARD_MIN_8K_LOG2 : GUARD_MIN_2K_LOG2;
    return TAG_W'(unsigned'(1 << (base + int'(guard))));
  endfunction

  function automatic logic [TAG_W-1:0] useful_length(input fft_mode_e mode);
    return TAG_W'(unsigned'(1 << ((mode == MODE_8K) ? LINE_LOG2 : LAG_2K_LOG2)));
  endfunction

  // Acceptance
  guard_e guard_r;
  logic [TAG_W-1:0] period_r;
  logic [TAG_W-1:0] tol_r;
  logic enabled;
  logic accept;
  logic acc_valid_r;
  logic acc_first_r;
  logic [TAG_W-1:0] acc_start_r;
  logic acc_rise_ok_r;

  assign enabled = (!i_force_mode || i_mode == ev_mode_r) && (!i_force_guard || i_guard == ev_guard_r);
  assign accept = ev_valid_r && ((state_r == ST_SEARCH) ? (enabled && ev_run_r == RUN_DETECT)
      : (ev_mode_r == mode_r && ev_guard_r == guard_r && ev_run_r >= 2'd2));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      state_r     <= ST_SEARCH;
      acc_valid_r <= 1'b0;
      acc_first_r <= 1'b0;
    end else begin
      acc_valid_r <= accept;
      acc_first_r <= accept && state_r == ST_SEARCH;
      if (accept && state_r == ST_SEARCH) begin
        state_r <= ST_LOCKED;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r   <= MODE_2K;
      guard_r  <= guard_e'(2'd0);
      period_r <= '0;
      tol_r    <= '0;
    end else if (accept && state_r == ST_SEARCH) begin
      mode_r   <= ev_mode_r;
      guard_r  <= ev_guard_r;
      period_r <= useful_length(ev_mode_r) + guard_length(ev_mode_r, ev_guard_r);
      tol_r    <= guard_length(ev_mode_r, ev_guard_r) >> 3;
    end
  end

  // The flank starts 3G/4 before the rise, and the first useful sample follows it by 2G. For
  // guards up to 128 samples the rise is the peak, which the useful sample follows by G + 1.
  // The correlation climbs until the end of the earliest path's guard, so only noise puts the
  // peak before it. A rise less than G/4 ahead of the peak is late, and the peak places the start.
  always_ff @(posedge i_clk) begin
    logic [TAG_W-1:0] guard_len;
    logic long_guard;
    guard_len  = guard_length(ev_mode_r, ev_guard_r);
    long_guard = guard_len > SHORT_GUARD;
    if (long_guard && ev_lead_r < $signed(guard_len >> 2)) begin
      acc_start_r <= ev_tag_r + TAG_W'(1'b1) + guard_len;
    end else begin
      acc_start_r <= ev_rise_r + TAG_W'(1'b1) + guard_len + (long_guard ? (guard_len >> 2) : '0);
    end
    acc_rise_ok_r <= ev_rise_ok_r;
  end

  // Offset of a tracked peak from the schedule, folded into half a period either side
  logic [TAG_W-1:0] in_count_r;
  logic [TAG_W-1:0] next_start_r;
  logic signed [TAG_W-1:0] fold_r[4];
  logic fold_valid_r;
  logic signed [TAG_W-1:0] folded_r;
  logic folded_valid_r;
  logic signed [TAG_W+1:0] group_sum_r;
  logic signed [TAG_W+1:0] group_total;
  logic [1:0] group_count_r;
  logic signed [TAG_W-1:0] mean_r;
  logic mean_valid_r;
  logic signed [TAG_W-1:0] error_r;
  logic error_valid_r;
  logic first_group_r;
  logic signed [TAG_W-1:0] band;
  logic signed [TAG_W-1:0] backoff;
  logic signed [TAG_W-1:0] early_band_r;
  logic signed [TAG_W-1:0] half_period;
  logic signed [TAG_W-1:0] tol;
  logic signed [TAG_W-1:0] folded;
  logic folded_found;

  assign half_period = $signed(period_r >> 1);
  assign tol = $signed(tol_r);

  always_ff @(posedge i_clk) begin
    for (int fold = 0; fold < 4; fold++) begin
      fold_r[fold] <= $signed(acc_start_r - next_start_r + TAG_W'(unsigned'(fold)) * period_r);
    end
  end

  always_comb begin
    folded = '0;
    folded_found = 1'b0;
    for (int fold = 3; fold >= 0; fold--) begin
      if (fold_r[fold] >= -half_period && fold_r[fold] < half_period) begin
        folded = fold_r[fold];
        folded_found = 1'b1;
      end
    end
  end

  // Mean error of each group of four tracked peaks, with a dead band of G/8. The first group
  // after detection gets G/32, because the start placed at detection rests on at most three
  // rises and its error can sit inside G/8 for good.
  assign group_total = group_sum_r + (TAG_W + 2)'(folded_r);
  assign band = first_group_r ? (tol >>> 2) : tol;

  // Early means get the smaller of the band and BACKOFF, because the window opens BACKOFF
  // samples before the scheduled start and a channel that came earlier still would put the next
  // symbol into the window.
  assign backoff = $signed(TAG_W'(i_backoff));

  always_ff @(posedge i_clk) begin
    early_band_r <= (backoff < band) ? backoff : band;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      fold_valid_r   <= 1'b0;
      folded_valid_r <= 1'b0;
      group_sum_r    <= '0;
      group_count_r  <= '0;
      mean_valid_r   <= 1'b0;
      error_valid_r  <= 1'b0;
      first_group_r  <= 1'b1;
    end else begin
      fold_valid_r   <= acc_valid_r && !acc_first_r && acc_rise_ok_r;
      folded_valid_r <= fold_valid_r && folded_found;
      mean_valid_r   <= folded_valid_r && (group_count_r == 2'd3);
      if (folded_valid_r) begin
        group_count_r <= group_count_r + 2'd1;
        group_sum_r   <= (group_count_r == 2'd3) ? '0 : group_total;
      end
      error_valid_r <= mean_valid_r && (mean_r > band || mean_r < -early_band_r);
      if (mean_valid_r) begin
        first_group_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    folded_r <= folded;
    mean_r   <= TAG_W'((group_total + (TAG_W + 2)'(2)) >>> 2);
    error_r  <= mean_r;
  end

  // Peak measurement results
  logic signed [CFO_W-1:0] angle;
  logic [QUALITY_W-1:0] ratio;
  logic angle_done;
  logic ratio_done;
  logic angle_busy;
  logic signed [CFO_W-1:0] pending_cfo_r;
  logic [QUALITY_W-1:0] pending_quality_r;
  logic pending_r;

  // Symbol start schedule against the count of accepted input samples
  logic signed [TAG_W-1:0] late;
  logic start_now;

  assign late = $signed(in_count_r - next_start_r);
  assign start_now = o_det_valid && i_valid && (in_count_r == next_start_r);
  assign o_sym_start = start_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_count_r <= '0;
    end else if (i_valid) begin
      in_count_r <= in_count_r + TAG_W'(1'b1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      next_start_r <= '0;
      o_det_valid  <= 1'b0;
    end else begin
      if (angle_done && state_r == ST_LOCKED) begin
        o_det_valid <= 1'b1;
      end
      if (acc_first_r) begin
        next_start_r <= acc_start_r;
      end else if (error_valid_r) begin
        next_start_r <= next_start_r + $unsigned(error_r);
      end else if (start_now || (o_det_valid && !i_valid && late > 0)) begin
        next_start_r <= next_start_r + period_r;
      end
    end
  end


  assign o_mode  = mode_r;
  assign o_guard = guard_r;

  // Angle and quality of each accepted peak. The detecting one is shown with o_det_valid, because
  // the loops load the offset as detection rises, and later ones from the next symbol start.
  vb_giatan #(
      .IN_W (SUM_W + 2),
      .OUT_W(CFO_W)
  ) u_atan (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_restart),
      .i_start(accept && !angle_busy),
      .i_re   (ev_re_r),
      .i_im   (ev_im_r),
      .o_busy (angle_busy),
      .o_done (angle_done),
      .o_angle(angle)
  );

  vb_giratio #(
      .IN_W     (SUM_W),
      .QUALITY_W(QUALITY_W)
  ) u_ratio (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_clear  (i_restart),
      .i_start  (accept && !angle_busy),
      .i_mag    (ev_mag_r),
      .i_energy (ev_energy_r),
      .o_done   (ratio_done),
      .o_quality(ratio)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      pending_r         <= 1'b0;
      pending_cfo_r     <= '0;
      pending_quality_r <= '0;
      o_frac_cfo        <= '0;
      o_quality         <= '0;
    end else begin
      if (ratio_done) begin
        pending_quality_r <= ratio;
      end
      if (angle_done && !o_det_valid) begin
        o_frac_cfo <= angle;
        o_quality  <= ratio;
      end else if (angle_done) begin
        pending_cfo_r <= angle;
        pending_r     <= 1'b1;
      end else if (start_now && pending_r) begin
        pending_r <= 1'b0;
      end
      if (start_now && pending_r) begin
        o_frac_cfo <= pending_cfo_r;
        o_quality  <= pending_quality_r;
      end
    end
  end

`ifndef SYNTHESIS
  ap_fifo_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> fifo_count_r != FIFO_FULL || pop)
  else $error("vb_gisync: input FIFO overflow");

  ap_fifo_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_count_r <= FIFO_FULL)
  else $error("vb_gisync: FIFO count out of range");

  // The divider finishes first, so both results are in when the angle is
  ap_measure_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) angle_done |-> !u_ratio.busy_r)
  else $error("vb_gisync: quality not ready with the angle");

  ap_start_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sym_start |-> i_valid && o_det_valid)
  else $error("vb_gisync: symbol start without a sample");

  logic locked_before_r;
  fft_mode_e mode_before_r;
  guard_e guard_before_r;

  always_ff @(posedge i_clk) begin
    locked_before_r <= o_det_valid;
    mode_before_r   <= o_mode;
    guard_before_r  <= o_guard;
  end

  ap_lock_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_restart)
    locked_before_r && o_det_valid |-> o_mode == mode_before_r && o_guard == guard_before_r)
  else $error("vb_gisync: mode or guard changed while locked");
`endif

endmodule
