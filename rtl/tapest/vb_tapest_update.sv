// Kernel update of one tap: LS value, new residual and energy change
//
// The unit reads the nine groups around a delay into a buffer and forms the
// tap's LS value from the residual at the delay, with the tap's previous value
// added back when it re-estimates. It then runs the 33 kernel delays through
// the subtraction one per cycle, keeps the new residual in the buffer and sums
// the energy change inside the span. The buffer is written back only when the
// controller commits.
module vb_tapest_update
  import vb_pkg::*;
  import vb_tapest_pkg::*;
(
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    // Job, stable from start to the decision
    input  logic                                         i_start,
    input  fft_mode_e                                    i_mode,
    input  logic                                         i_tm_set,
    input  logic        [     DELAY_W-1:0]               i_delay,
    input  cplx18_t                                      i_value_add,
    input  logic        [     DELAY_W-1:0]               i_span_start,
    input  logic        [      SPAN_W-1:0]               i_span,
    input  logic        [KERNEL_WORDS-1:0][KERNEL_W-1:0] i_kernel,
    input  logic        [     RECIP_W-1:0]               i_recip,
    // Result and decision
    output logic                                         o_computed,
    output cplx18_t                                      o_value,
    output logic signed [     DELTA_W-1:0]               o_delta,
    input  logic                                         i_decide,
    input  logic                                         i_commit,
    output logic                                         o_written,
    // Transform memory
    output tm_req_t                                      o_tm_req,
    input  tm_rsp_t                                      i_tm_rsp
);

  localparam int BEAT_W = $clog2(UPDATE_GROUPS + 1);
  localparam int PRODUCT_W = 2 * MANT_W;
  localparam int SHARE_W = PRODUCT_W - SHARE_SHIFT + 1;
  localparam int SUM_W = SHARE_W + 1;
  localparam int LS_PRODUCT_W = SUM_W + RECIP_W + 1;
  localparam int ENERGY_W = PRODUCT_W + 1;
  localparam int LANE_STAGES = 8;
  localparam int CENTRE_STAGES = 5;
  localparam int KERNEL_INDEX_W = UPDATE_INDEX_W + 1;

  typedef enum logic [2:0] {
    STATE_IDLE,
    STATE_READ,
    STATE_CENTRE,
    STATE_LANES,
    STATE_DECIDE,
    STATE_WRITE
  } state_e;

  state_e                                       state_r;
  logic        [        BEAT_W-1:0]             issue_r;
  logic        [        BEAT_W-1:0]             landed_r;
  logic        [       GROUP_W-1:0]             first_group_r;
  logic        [               1:0]             first_lane_r;
  logic        [       GROUP_W-1:0]             group_mask;
  logic        [       DELAY_W-1:0]             delay_mask;
  logic        [       DELAY_W-1:0]             first_delay;

  logic        [       TM_RD_LAT:0]             read_valid_r;
  logic        [       TM_RD_LAT:0][BEAT_W-1:0] read_beat_r;
  cplx18_t     [  UPDATE_LANES-1:0]             buffer_r;

  logic        [   CENTRE_STAGES:1]             centre_valid_r;
  cplx18_t                                      centre_r;
  logic signed [         SUM_W-1:0]             sum_re_r;
  logic signed [         SUM_W-1:0]             sum_im_r;
  logic signed [     PRODUCT_W-1:0]             own_re;
  logic signed [     PRODUCT_W-1:0]             own_im;
  logic signed [  LS_PRODUCT_W-1:0]             ls_re;
  logic signed [  LS_PRODUCT_W-1:0]             ls_im;
  cplx18_t                                      value_r;

  logic        [UPDATE_INDEX_W-1:0]             lane_r;
  logic        [     LANE_STAGES:0]             lane_valid_r;
  logic                                         lanes_open_r;
  logic        [UPDATE_INDEX_W-1:0]             lane_index_r   [LANE_STAGES+1];
  cplx18_t                                      lane_old_r     [LANE_STAGES+1];
  logic        [     LANE_STAGES:0]             lane_inspan_r;
  logic signed [      KERNEL_W-1:0]             kappa_r;
  logic signed [     PRODUCT_W-1:0]             add_re;
  logic signed [     PRODUCT_W-1:0]             add_im;
  logic signed [     PRODUCT_W-1:0]             sub_re;
  logic signed [     PRODUCT_W-1:0]             sub_im;
  logic signed [       SHARE_W-1:0]             share_add_re_r;
  logic signed [       SHARE_W-1:0]             share_add_im_r;
  logic signed [       SHARE_W-1:0]             share_sub_re_r;
  logic signed [       SHARE_W-1:0]             share_sub_im_r;
  cplx18_t                                      new_r;
  logic signed [     PRODUCT_W-1:0]             new_square_re;
  logic signed [     PRODUCT_W-1:0]             new_square_im;
  logic signed [     PRODUCT_W-1:0]             old_square_re;
  logic signed [     PRODUCT_W-1:0]             old_square_im;
  logic        [      ENERGY_W-1:0]             new_energy_r;
  logic        [      ENERGY_W-1:0]             old_energy_r;
  logic signed [        ENERGY_W:0]             term_r;
  logic signed [       DELTA_W-1:0]             delta_r;

  logic                                         computed_r;
  logic                                         written_r;
  logic        [        BEAT_W-1:0]             write_r;

  assign group_mask  = (i_mode == MODE_8K) ? GROUP_W'((FFT_N_MAX / 4) - 1) :
                                             GROUP_W'((FFT_N_MAX / 16) - 1);
  assign delay_mask = (i_mode == MODE_8K) ? DELAY_W'(FFT_N_MAX - 1) : DELAY_W'((FFT_N_MAX / 4) - 1);
  assign first_delay = (i_delay - DELAY_W'(KERNEL_HALF)) & delay_mask;

  // Control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= STATE_IDLE;
      issue_r <= '0;
      lane_r  <= '0;
      write_r <= '0;
    end else begin
      unique case (state_r)
        STATE_IDLE: begin
          if (i_start) begin
            state_r <= STATE_READ;
            issue_r <= '0;
          end
        end
        STATE_READ: begin
          if (issue_r != BEAT_W'(UPDATE_GROUPS)) begin
            issue_r <= issue_r + 1'b1;
          end
          if (landed_r == BEAT_W'(UPDATE_GROUPS)) begin
            state_r <= STATE_CENTRE;
          end
        end
        STATE_CENTRE: begin
          if (centre_valid_r[CENTRE_STAGES]) begin
            state_r <= STATE_LANES;
            lane_r  <= '0;
          end
        end
        STATE_LANES: begin
          if (lane_r != UPDATE_INDEX_W'(UPDATE_LANES - 1)) begin
            lane_r <= lane_r + 1'b1;
          end
          if (lane_valid_r[LANE_STAGES] &&
              lane_index_r[LANE_STAGES] == UPDATE_INDEX_W'(UPDATE_LANES - 1)) begin
            state_r <= STATE_DECIDE;
          end
        end
        STATE_DECIDE: begin
          if (i_decide) begin
            state_r <= i_commit ? STATE_WRITE : STATE_IDLE;
            write_r <= '0;
          end
        end
        STATE_WRITE: begin
          write_r <= write_r + 1'b1;
          if (write_r == BEAT_W'(UPDATE_GROUPS - 1)) begin
            state_r <= STATE_IDLE;
          end
        end
        default: state_r <= STATE_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      first_group_r <= first_delay[DELAY_W-1:2];
      first_lane_r  <= first_delay[1:0];
    end
  end

  // Reads of the nine groups
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= '0;
      landed_r     <= '0;
    end else begin
      read_valid_r <= {
        read_valid_r[TM_RD_LAT-1:0], (state_r == STATE_READ) && (issue_r != BEAT_W'(UPDATE_GROUPS))
      };
      if (i_start) begin
        landed_r <= '0;
      end else if (read_valid_r[TM_RD_LAT]) begin
        landed_r <= landed_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    read_beat_r <= {read_beat_r[TM_RD_LAT-1:0], issue_r};
  end

  always_ff @(posedge i_clk) begin
    if (read_valid_r[TM_RD_LAT]) begin
      for (int lane = 0; lane < 4; lane++) begin
        buffer_r[4*int'(read_beat_r[TM_RD_LAT])+lane] <= i_tm_rsp.rdata[lane];
      end
    end else if (lane_valid_r[4]) begin
      buffer_r[lane_index_r[4]] <= new_r;
    end
  end

  // Own contribution of the previous value at the centre
  vb_tapest_mul #(
      .A_W(MANT_W),
      .B_W(KERNEL_W)
  ) u_own_re (
      .i_clk    (i_clk),
      .i_a      (i_value_add.re),
      .i_b      (i_kernel[KERNEL_HALF]),
      .o_product(own_re)
  );

  vb_tapest_mul #(
      .A_W(MANT_W),
      .B_W(KERNEL_W)
  ) u_own_im (
      .i_clk    (i_clk),
      .i_a      (i_value_add.im),
      .i_b      (i_kernel[KERNEL_HALF]),
      .o_product(own_im)
  );

  // LS value of the centre, residual plus own contribution
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      centre_valid_r <= '0;
    end else begin
      centre_valid_r <= {
        centre_valid_r[CENTRE_STAGES-1:1],
        (state_r == STATE_READ) && (landed_r == BEAT_W'(UPDATE_GROUPS))
      };
    end
  end

  always_ff @(posedge i_clk) begin
    centre_r <= buffer_r[UPDATE_INDEX_W'(first_lane_r)+UPDATE_INDEX_W'(KERNEL_HALF)];
    sum_re_r <= SUM_W'(centre_r.re) + SUM_W'(round_shift(48'(own_re), SHARE_SHIFT));
    sum_im_r <= SUM_W'(centre_r.im) + SUM_W'(round_shift(48'(own_im), SHARE_SHIFT));
  end

  vb_tapest_mul #(
      .A_W(SUM_W),
      .B_W(RECIP_W + 1)
  ) u_ls_re (
      .i_clk    (i_clk),
      .i_a      (sum_re_r),
      .i_b      ($signed({1'b0, i_recip})),
      .o_product(ls_re)
  );

  vb_tapest_mul #(
      .A_W(SUM_W),
      .B_W(RECIP_W + 1)
  ) u_ls_im (
      .i_clk    (i_clk),
      .i_a      (sum_im_r),
      .i_b      ($signed({1'b0, i_recip})),
      .o_product(ls_im)
  );

  always_ff @(posedge i_clk) begin
    if (centre_valid_r[CENTRE_STAGES-1]) begin
      value_r.re <= sat18(round_shift(48'(ls_re), 18));
      value_r.im <= sat18(round_shift(48'(ls_im), 18));
    end
  end

  // Kernel delays, one per cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_valid_r <= '0;
    end else begin
      lane_valid_r <= {lane_valid_r[LANE_STAGES-1:0], lanes_open_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lanes_open_r <= 1'b0;
    end else if (state_r == STATE_CENTRE && centre_valid_r[CENTRE_STAGES]) begin
      lanes_open_r <= 1'b1;
    end else if (lane_r == UPDATE_INDEX_W'(UPDATE_LANES - 1)) begin
      lanes_open_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    logic signed [KERNEL_INDEX_W-1:0] kernel_index;
    logic [DELAY_W-1:0] position;
    logic [DELAY_W-1:0] offset;
    kernel_index = KERNEL_INDEX_W'(lane_r) - KERNEL_INDEX_W'(first_lane_r);
    position = ({first_group_r, 2'b00} + DELAY_W'(lane_r)) & delay_mask;
    offset = (position - i_span_start) & delay_mask;
    kappa_r <= (kernel_index >= 0 && kernel_index < KERNEL_INDEX_W'(KERNEL_WORDS)) ?
        i_kernel[kernel_index[UPDATE_INDEX_W-1:0]] : '0;
    lane_index_r[0] <= lane_r;
    lane_old_r[0] <= buffer_r[lane_r];
    lane_inspan_r[0] <= SPAN_W'(offset) < i_span;
    for (int stage = 1; stage <= LANE_STAGES; stage++) begin
      lane_index_r[stage]  <= lane_index_r[stage-1];
      lane_old_r[stage]    <= lane_old_r[stage-1];
      lane_inspan_r[stage] <= lane_inspan_r[stage-1];
    end
  end

  vb_tapest_mul #(
      .A_W(MANT_W),
      .B_W(KERNEL_W)
  ) u_add_re (
      .i_clk    (i_clk),
      .i_a      (i_value_add.re),
      .i_b      (kappa_r),
      .o_product(add_re)
  );

  vb_tapest_mul #(
      .A_W(MANT_W),
      .B_W(KERNEL_W)
  ) u_add_im (
      .i_clk    (i_clk),
      .i_a      (i_value_add.im),
      .i_b      (kappa_r),
      .o_product(add_im)
  );

  vb_tapest_mul #(
      .A_W(MANT_W),
      .B_W(KERNEL_W)
  ) u_sub_re (
      .i_clk    (i_clk),
      .i_a      (value_r.re),
      .i_b      (kappa_r),
      .o_product(sub_re)
  );

  vb_tapest_mul #(
      .A_W(MANT_W),
      .B_W(KERNEL_W)
  ) u_sub_im (
      .i_clk    (i_clk),
      .i_a      (value_r.im),
      .i_b      (kappa_r),
      .o_product(sub_im)
  );

  // Kernel shares, new residual
  always_ff @(posedge i_clk) begin
    share_add_re_r <= SHARE_W'(round_shift(48'(add_re), SHARE_SHIFT));
    share_add_im_r <= SHARE_W'(round_shift(48'(add_im), SHARE_SHIFT));
    share_sub_re_r <= SHARE_W'(round_shift(48'(sub_re), SHARE_SHIFT));
    share_sub_im_r <= SHARE_W'(round_shift(48'(sub_im), SHARE_SHIFT));
    new_r.re <= sat18(48'(lane_old_r[3].re) + 48'(share_add_re_r) - 48'(share_sub_re_r));
    new_r.im <= sat18(48'(lane_old_r[3].im) + 48'(share_add_im_r) - 48'(share_sub_im_r));
  end

  // Energy change inside the span
  vb_tapest_mul #(
      .A_W(MANT_W),
      .B_W(MANT_W)
  ) u_new_square_re (
      .i_clk    (i_clk),
      .i_a      (new_r.re),
      .i_b      (new_r.re),
      .o_product(new_square_re)
  );

  vb_tapest_mul #(
      .A_W(MANT_W),
      .B_W(MANT_W)
  ) u_new_square_im (
      .i_clk    (i_clk),
      .i_a      (new_r.im),
      .i_b      (new_r.im),
      .o_product(new_square_im)
  );

  vb_tapest_mul #(
      .A_W(MANT_W),
      .B_W(MANT_W)
  ) u_old_square_re (
      .i_clk    (i_clk),
      .i_a      (lane_old_r[4].re),
      .i_b      (lane_old_r[4].re),
      .o_product(old_square_re)
  );

  vb_tapest_mul #(
      .A_W(MANT_W),
      .B_W(MANT_W)
  ) u_old_square_im (
      .i_clk    (i_clk),
      .i_a      (lane_old_r[4].im),
      .i_b      (lane_old_r[4].im),
      .o_product(old_square_im)
  );

  always_ff @(posedge i_clk) begin
    new_energy_r <= ENERGY_W'(unsigned'(new_square_re)) + ENERGY_W'(unsigned'(new_square_im));
    old_energy_r <= ENERGY_W'(unsigned'(old_square_re)) + ENERGY_W'(unsigned'(old_square_im));
    term_r <= lane_inspan_r[7] ? $signed({1'b0, new_energy_r}) - $signed({1'b0, old_energy_r}) : '0;
  end

  always_ff @(posedge i_clk) begin
    if (state_r == STATE_CENTRE) begin
      delta_r <= '0;
    end else if (lane_valid_r[LANE_STAGES]) begin
      delta_r <= delta_r + DELTA_W'(term_r);
    end
  end

  // Result once the last delay is summed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      computed_r <= 1'b0;
    end else begin
      computed_r <= (state_r == STATE_LANES) && lane_valid_r[LANE_STAGES] &&
          (lane_index_r[LANE_STAGES] == UPDATE_INDEX_W'(UPDATE_LANES - 1));
    end
  end

  assign o_computed = computed_r;
  assign o_value    = value_r;
  assign o_delta    = delta_r;

  // Write-back and read requests
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_tm_req.valid <= 1'b0;
      written_r      <= 1'b0;
    end else begin
      o_tm_req.valid <= ((state_r == STATE_READ) && (issue_r != BEAT_W'(UPDATE_GROUPS))) ||
          (state_r == STATE_WRITE);
      written_r <= (state_r == STATE_WRITE) && (write_r == BEAT_W'(UPDATE_GROUPS - 1));
    end
  end

  always_ff @(posedge i_clk) begin
    o_tm_req.set <= i_tm_set;
    if (state_r == STATE_WRITE) begin
      o_tm_req.write <= 1'b1;
      o_tm_req.group <= (first_group_r + GROUP_W'(write_r)) & group_mask;
      for (int lane = 0; lane < 4; lane++) begin
        o_tm_req.wdata[lane] <= buffer_r[4*int'(write_r)+lane];
      end
    end else begin
      o_tm_req.write <= 1'b0;
      o_tm_req.group <= (first_group_r + GROUP_W'(issue_r)) & group_mask;
      o_tm_req.wdata <= '0;
    end
  end

  assign o_written = written_r;

  // Invariants
`ifndef SYNTHESIS
  ap_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (state_r == STATE_IDLE))
  else $error("vb_tapest_update: update started while one runs");

  ap_decide_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_decide |-> (state_r == STATE_DECIDE))
  else $error("vb_tapest_update: decision without a computed update");

  ap_response_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_valid_r[TM_RD_LAT] |-> i_tm_rsp.valid)
  else $error("vb_tapest_update: read data missing at the expected latency");
`endif

endmodule
