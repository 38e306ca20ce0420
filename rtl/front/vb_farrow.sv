// Eight-tap cubic Farrow resampler for the sampling-clock offset.
// A 32-bit position accumulator, in units of 2^-30 input samples, steps by 2^30 - i_sfo per output
// and loses one whole sample per input, so an input yields zero, one or two outputs in the two
// cycles after it. Four constant branch filters, designed by least squares for a flat response up
// to the DVB-T band edge, run once per input on the eight-sample history, and each output is their
// Horner evaluation at t = mu - 1/2.
module vb_farrow
  import vb_pkg::cplx12_t;
  import vb_pkg::SAMPLE_W;
  import vb_farrow_coef_pkg::FARROW_HALF_TAPS;
  import vb_farrow_coef_pkg::FARROW_DEGREE;
  import vb_farrow_coef_pkg::FARROW_COEF_W;
  import vb_farrow_coef_pkg::FARROW_COEF_FRAC_W;
  import vb_farrow_coef_pkg::FARROW_COEF;
#(
    parameter int SFO_W = 32
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_valid,
    input  cplx12_t                 i_sample,
    input  logic signed [SFO_W-1:0] i_sfo,
    output logic                    o_valid,
    output logic                    o_extra,
    output cplx12_t                 o_sample
);

  localparam int TAPS = 2 * FARROW_HALF_TAPS;
  localparam int BRANCHES = FARROW_DEGREE + 1;
  localparam int POS_W = 32;
  localparam int FRAC_W = 30;
  localparam int MU_W = 16;
  localparam int PAIR_W = SAMPLE_W + 1;
  localparam int PRODUCT_W = PAIR_W + FARROW_COEF_W;
  localparam int BRANCH_SUM_W = PRODUCT_W + 2;
  localparam int V_FRAC_W = 4;
  localparam int V_SHIFT = FARROW_COEF_FRAC_W - V_FRAC_W;
  localparam int V_W = 18;
  localparam int H_W = 19;
  localparam int HORNER_W = H_W + MU_W + 2;
  localparam int Y_W = HORNER_W - MU_W - V_FRAC_W;
  localparam int MU_DELAY = 7;
  localparam int VALID_DELAY = 9;
  localparam logic [POS_W-1:0] ONE = POS_W'(1'b1) << FRAC_W;
  localparam logic signed [BRANCH_SUM_W-1:0] V_ROUND = BRANCH_SUM_W'(1) <<< (V_SHIFT - 1);
  localparam logic signed [HORNER_W-1:0] H_ROUND = HORNER_W'(1) <<< (MU_W - 1);
  localparam logic signed [HORNER_W-1:0] Y_ROUND = HORNER_W'(1) <<< (MU_W + V_FRAC_W - 1);
  localparam logic signed [SAMPLE_W-1:0] SAMPLE_MAX = SAMPLE_W'((1 << (SAMPLE_W - 1)) - 1);

  typedef enum logic [1:0] {
    PH_IDLE   = 2'd0,
    PH_FIRST  = 2'd1,
    PH_SECOND = 2'd2
  } issue_phase_e;

  // Input history, index 0 holds x(-3) and index 7 the newest sample x(4)
  cplx12_t history_r[TAPS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        history_r[tap] <= '0;
      end
    end else if (i_valid) begin
      for (int tap = 0; tap < TAPS - 1; tap++) begin
        history_r[tap] <= history_r[tap+1];
      end
      history_r[TAPS-1] <= i_sample;
    end
  end

  // Position accumulator and issue sequence
  logic signed [POS_W-1:0] sfo_wide;
  assign sfo_wide = i_sfo;

  issue_phase_e phase_r;
  issue_phase_e phase_nxt;
  logic [POS_W-1:0] pos_r;
  logic [POS_W-1:0] pos_nxt;
  logic [POS_W-1:0] step_less_one_r;
  // Bit 0 of the sum only carries the one in
  /* verilator lint_off UNUSEDSIGNAL */
  logic [POS_W:0] pos_stepped;
  /* verilator lint_on UNUSEDSIGNAL */
  logic issue;

  assign issue = (phase_r != PH_IDLE) && (pos_r < ONE);

  // We hold the step as 2^30 + ~sfo, one less than 2^30 - sfo, and add the
  // missing one as the accumulator's carry in. Negating i_sfo on its way into
  // the register took a 32-bit borrow chain, which missed the period from the
  // input port.
  assign pos_stepped = {pos_r, 1'b1} + {step_less_one_r, 1'b1};

  always_comb begin
    phase_nxt = phase_r;
    pos_nxt   = pos_r;
    case (phase_r)
      PH_IDLE: begin
        if (i_valid) begin
          phase_nxt = PH_FIRST;
          pos_nxt   = pos_r - ONE;
        end
      end
      PH_FIRST:  phase_nxt = PH_SECOND;
      PH_SECOND: phase_nxt = PH_IDLE;
      default:   phase_nxt = PH_IDLE;
    endcase
    if (issue) begin
      pos_nxt = pos_stepped[POS_W:1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r         <= PH_IDLE;
      pos_r           <= ONE;
      step_less_one_r <= ONE - 1'b1;
    end else begin
      phase_r <= phase_nxt;
      pos_r   <= pos_nxt;
      if (i_valid) begin
        step_less_one_r <= ONE + ~$unsigned(sfo_wide);
      end
    end
  end

  // Fraction as t = mu - 1/2, signed
  logic [MU_W-1:0] mu;
  logic signed [MU_W-1:0] t_pipe_r[MU_DELAY];
  logic [VALID_DELAY-1:0] valid_r;

  assign mu = pos_r[FRAC_W-1-:MU_W];

  always_ff @(posedge i_clk) begin
    t_pipe_r[0] <= $signed({~mu[MU_W-1], mu[MU_W-2:0]});
    for (int stage = 1; stage < MU_DELAY; stage++) begin
      t_pipe_r[stage] <= t_pipe_r[stage-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[VALID_DELAY-2:0], issue};
    end
  end

  // The branch filters run every cycle. The history holds for at least three cycles after an
  // input, so their results stand from the first Horner stage of the first output of that input
  // to that of its second, and no enable is needed.
  logic signed [SAMPLE_W-1:0] y_r[2];

  for (genvar part = 0; part < 2; part++) begin : g_part
    logic signed [SAMPLE_W-1:0] sample[TAPS];
    logic signed [PAIR_W-1:0] pair_sum_r[FARROW_HALF_TAPS];
    logic signed [PAIR_W-1:0] pair_diff_r[FARROW_HALF_TAPS];
    logic signed [PRODUCT_W-1:0] product_r[BRANCHES][FARROW_HALF_TAPS];
    logic signed [BRANCH_SUM_W-1:0] branch_sum[BRANCHES];
    logic signed [V_W-1:0] v_r[BRANCHES];
    logic signed [V_W-1:0] v2_pipe_r;
    logic signed [V_W-1:0] v1_pipe_r[3];
    logic signed [V_W-1:0] v0_pipe_r[5];
    logic signed [HORNER_W-1:0] p3_r;
    logic signed [H_W-1:0] h2_r;
    logic signed [HORNER_W-1:0] p2_r;
    logic signed [H_W-1:0] h1_r;
    logic signed [HORNER_W-1:0] p1_r;
    logic signed [HORNER_W-1:0] h2_sum;
    logic signed [HORNER_W-1:0] h1_sum;
    logic signed [HORNER_W-1:0] y_sum;
    logic signed [Y_W-1:0] y_wide;

    for (genvar tap = 0; tap < TAPS; tap++) begin : g_tap
      assign sample[tap] = (part == 0) ? history_r[tap].re : history_r[tap].im;
    end

    // Tap pairs x(1 + k) and x(-k)
    always_ff @(posedge i_clk) begin
      for (int k = 0; k < FARROW_HALF_TAPS; k++) begin
        pair_sum_r[k] <= PAIR_W'(sample[FARROW_HALF_TAPS+k]) + PAIR_W'(sample[FARROW_HALF_TAPS-1-k]);
        pair_diff_r[k] <= PAIR_W'(sample[FARROW_HALF_TAPS+k]) - PAIR_W'(sample[FARROW_HALF_TAPS-1-k]);
      end
    end

    // Constant products, even branches on sums and odd ones on differences
    always_ff @(posedge i_clk) begin
      for (int d = 0; d < BRANCHES; d++) begin
        for (int k = 0; k < FARROW_HALF_TAPS; k++) begin
          if (d % 2 == 0) begin
            product_r[d][k] <= PRODUCT_W'(pair_sum_r[k]) * PRODUCT_W'(FARROW_COEF[d][k]);
          end else begin
            product_r[d][k] <= PRODUCT_W'(pair_diff_r[k]) * PRODUCT_W'(FARROW_COEF[d][k]);
          end
        end
      end
    end

    // Branch sums rounded to 2^-4 of a sample
    always_comb begin
      for (int d = 0; d < BRANCHES; d++) begin
        branch_sum[d] = V_ROUND;
        for (int k = 0; k < FARROW_HALF_TAPS; k++) begin
          branch_sum[d] += BRANCH_SUM_W'(product_r[d][k]);
        end
      end
    end

    always_ff @(posedge i_clk) begin
      for (int d = 0; d < BRANCHES; d++) begin
        v_r[d] <= V_W'(branch_sum[d] >>> V_SHIFT);
      end
    end

    // Horner evaluation, a multiply stage then an add stage per degree
    assign h2_sum = (HORNER_W'(v2_pipe_r) <<< MU_W) + H_ROUND + p3_r;
    assign h1_sum = (HORNER_W'(v1_pipe_r[2]) <<< MU_W) + H_ROUND + p2_r;
    assign y_sum  = (HORNER_W'(v0_pipe_r[4]) <<< MU_W) + Y_ROUND + p1_r;
    assign y_wide = Y_W'(y_sum >>> (MU_W + V_FRAC_W));

    always_ff @(posedge i_clk) begin
      p3_r <= HORNER_W'(v_r[3]) * HORNER_W'(t_pipe_r[2]);
      v2_pipe_r <= v_r[2];
      v1_pipe_r[0] <= v_r[1];
      v0_pipe_r[0] <= v_r[0];

      h2_r <= H_W'(h2_sum >>> MU_W);
      v1_pipe_r[1] <= v1_pipe_r[0];
      v0_pipe_r[1] <= v0_pipe_r[0];

      p2_r <= HORNER_W'(h2_r) * HORNER_W'(t_pipe_r[4]);
      v1_pipe_r[2] <= v1_pipe_r[1];
      v0_pipe_r[2] <= v0_pipe_r[1];

      h1_r <= H_W'(h1_sum >>> MU_W);
      v0_pipe_r[3] <= v0_pipe_r[2];

      p1_r <= HORNER_W'(h1_r) * HORNER_W'(t_pipe_r[6]);
      v0_pipe_r[4] <= v0_pipe_r[3];

      if (y_wide > Y_W'(SAMPLE_MAX)) begin
        y_r[part] <= SAMPLE_MAX;
      end else if (y_wide < -Y_W'(SAMPLE_MAX)) begin
        y_r[part] <= -SAMPLE_MAX;
      end else begin
        y_r[part] <= SAMPLE_W'(y_wide);
      end
    end
  end

  assign o_valid = valid_r[VALID_DELAY-1];

  // Second output of one input, three cycles after that input was taken
  logic extra_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      extra_r <= 1'b0;
    end else begin
      extra_r <= (phase_r == PH_SECOND) && issue;
    end
  end

  assign o_extra = extra_r;
  assign o_sample.re = y_r[0];
  assign o_sample.im = y_r[1];

`ifndef SYNTHESIS
  ap_input_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> phase_r == PH_IDLE)
  else $error("vb_farrow: input inside the issue window of the previous one");

  // Below 2^29 a step is more than half a sample, so an input never needs a third output
  ap_sfo_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> int'(i_sfo) < (1 << 29) && int'(i_sfo) > -(1 << 29))
  else $error("vb_farrow: rate offset out of range");

  ap_two_outputs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_r == PH_SECOND |=> pos_r >= ONE)
  else $error("vb_farrow: an input needs more than two outputs");

  ap_position_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pos_r < ONE + step_less_one_r + 1'b1)
  else $error("vb_farrow: position accumulator out of range");
`endif

endmodule
