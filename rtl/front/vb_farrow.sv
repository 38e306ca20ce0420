// Cubic Lagrange resampler in Farrow form for the sampling-clock offset.
// A 32-bit position accumulator, in units of 2^-30 input samples, steps by 2^30 - i_sfo per output
// and loses one whole sample per input, so an input yields zero, one or two outputs in the two
// cycles after it. Each output is the Horner evaluation of the four-sample Lagrange polynomial at
// the fraction mu, computed at six times scale so that every coefficient is an integer.
module vb_farrow
  import vb_pkg::cplx12_t;
  import vb_pkg::SAMPLE_W;
#(
    parameter int SFO_W = 32
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_valid,
    input  cplx12_t                 i_sample,
    input  logic signed [SFO_W-1:0] i_sfo,
    output logic                    o_valid,
    output cplx12_t                 o_sample
);

  localparam int POS_W = 32;
  localparam int FRAC_W = 30;
  localparam int MU_W = 16;
  localparam int FCOEF_W = 16;
  localparam int H2_W = 17;
  localparam int H1_W = 18;
  localparam int H0_W = 19;
  localparam int RECIP_W = 16;
  localparam int RECIP_SHIFT = 18;
  localparam int Y_W = H0_W + RECIP_W + 1 - RECIP_SHIFT;
  localparam int PSUM_W = H1_W + MU_W + 1;
  localparam logic [POS_W-1:0] ONE = POS_W'(1'b1) << FRAC_W;
  localparam logic [MU_W-1:0] MU_HALF = MU_W'(1'b1) << (MU_W - 1);
  // round(2^18 / 6)
  localparam logic [RECIP_W-1:0] RECIP_SIX = RECIP_W'(43691);
  localparam logic signed [H0_W+RECIP_W:0] ROUND_HALF = 1 << (RECIP_SHIFT - 1);
  localparam logic signed [SAMPLE_W-1:0] SAMPLE_MAX = SAMPLE_W'((1 << (SAMPLE_W - 1)) - 1);

  typedef enum logic [1:0] {
    PH_IDLE   = 2'd0,
    PH_FIRST  = 2'd1,
    PH_SECOND = 2'd2
  } issue_phase_e;

  typedef struct packed {
    logic signed [FCOEF_W-1:0] a3;
    logic signed [FCOEF_W-1:0] a2;
    logic signed [FCOEF_W-1:0] a1;
    logic signed [FCOEF_W-1:0] a0;
  } coef_t;

  // Input history, index 3 is the newest sample
  cplx12_t history_r[4];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int tap = 0; tap < 4; tap++) begin
        history_r[tap] <= '0;
      end
    end else if (i_valid) begin
      for (int tap = 0; tap < 3; tap++) begin
        history_r[tap] <= history_r[tap+1];
      end
      history_r[3] <= i_sample;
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

  // Farrow coefficients at six times scale, for I and Q
  function automatic coef_t farrow_coef(
      input logic signed [SAMPLE_W-1:0] xm1, input logic signed [SAMPLE_W-1:0] x0,
      input logic signed [SAMPLE_W-1:0] x1, input logic signed [SAMPLE_W-1:0] x2);
    coef_t coef;
    int wm1;
    int w0;
    int w1;
    int w2;
    wm1 = int'(xm1);
    w0 = int'(x0);
    w1 = int'(x1);
    w2 = int'(x2);
    coef.a3 = FCOEF_W'(-wm1 + 3 * w0 - 3 * w1 + w2);
    coef.a2 = FCOEF_W'(3 * wm1 - 6 * w0 + 3 * w1);
    coef.a1 = FCOEF_W'(-2 * wm1 - 3 * w0 + 6 * w1 - w2);
    coef.a0 = FCOEF_W'(6 * w0);
    return coef;
  endfunction

  coef_t coef_re_r;
  coef_t coef_im_r;
  logic issue_r;
  logic [MU_W-1:0] mu_r;

  always_ff @(posedge i_clk) begin
    if (phase_r == PH_FIRST) begin
      coef_re_r <= farrow_coef(history_r[0].re, history_r[1].re, history_r[2].re, history_r[3].re);
      coef_im_r <= farrow_coef(history_r[0].im, history_r[1].im, history_r[2].im, history_r[3].im);
    end
    mu_r <= pos_r[FRAC_W-1-:MU_W];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_r <= 1'b0;
    end else begin
      issue_r <= issue;
    end
  end

  // Coefficient at product scale plus half an LSB of the fraction, so the shift rounds
  function automatic logic signed [PSUM_W-1:0] plus_half(input logic signed [FCOEF_W-1:0] coef);
    return PSUM_W'($signed({coef, MU_HALF}));
  endfunction

  // Horner evaluation, a multiply stage then an add stage per degree
  logic [7:0] valid_r;
  logic [MU_W-1:0] mu_pipe_r[4];
  logic signed [FCOEF_W-1:0] a2_pipe_r[2][2];
  logic signed [FCOEF_W-1:0] a1_pipe_r[2][4];
  logic signed [FCOEF_W-1:0] a0_pipe_r[2][6];
  logic signed [2*FCOEF_W:0] p3_r[2];
  logic signed [H2_W-1:0] h2_r[2];
  logic signed [H2_W+MU_W:0] p2_r[2];
  logic signed [H1_W-1:0] h1_r[2];
  logic signed [H1_W+MU_W:0] p1_r[2];
  logic signed [H0_W-1:0] h0_r[2];
  logic signed [H0_W+RECIP_W:0] py_r[2];
  logic signed [SAMPLE_W-1:0] y_r[2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[6:0], issue_r};
    end
  end

  for (genvar part = 0; part < 2; part++) begin : g_part
    coef_t coef;
    logic signed [MU_W:0] mu_s[3];
    logic signed [Y_W-1:0] y_wide;

    assign coef   = (part == 0) ? coef_re_r : coef_im_r;
    assign y_wide = Y_W'(py_r[part] >>> RECIP_SHIFT);

    for (genvar stage = 0; stage < 3; stage++) begin : g_mu
      assign mu_s[stage] = $signed({1'b0, (stage == 0) ? mu_r : mu_pipe_r[2*stage-1]});
    end

    always_ff @(posedge i_clk) begin
      p3_r[part] <= (2 * FCOEF_W + 1)'(coef.a3) * (2 * FCOEF_W + 1)'(mu_s[0]);
      a2_pipe_r[part][0] <= coef.a2;
      a1_pipe_r[part][0] <= coef.a1;
      a0_pipe_r[part][0] <= coef.a0;

      h2_r[part] <= H2_W'((plus_half(a2_pipe_r[part][0]) + PSUM_W'(p3_r[part])) >>> MU_W);
      a1_pipe_r[part][1] <= a1_pipe_r[part][0];
      a0_pipe_r[part][1] <= a0_pipe_r[part][0];

      p2_r[part] <= h2_r[part] * mu_s[1];
      a1_pipe_r[part][2] <= a1_pipe_r[part][1];
      a0_pipe_r[part][2] <= a0_pipe_r[part][1];

      h1_r[part] <= H1_W'((plus_half(a1_pipe_r[part][2]) + PSUM_W'(p2_r[part])) >>> MU_W);
      a1_pipe_r[part][3] <= a1_pipe_r[part][2];
      a0_pipe_r[part][3] <= a0_pipe_r[part][2];

      p1_r[part] <= (H1_W + MU_W + 1)'(h1_r[part]) * (H1_W + MU_W + 1)'(mu_s[2]);
      a0_pipe_r[part][4] <= a0_pipe_r[part][3];

      h0_r[part] <= H0_W'((plus_half(a0_pipe_r[part][4]) + p1_r[part]) >>> MU_W);
      a0_pipe_r[part][5] <= a0_pipe_r[part][4];

      // The rounding constant joins the partial-product tree of the multiply
      py_r[part] <= h0_r[part] * $signed({1'b0, RECIP_SIX}) + ROUND_HALF;

      if (y_wide > Y_W'(SAMPLE_MAX)) begin
        y_r[part] <= SAMPLE_MAX;
      end else if (y_wide < -Y_W'(SAMPLE_MAX)) begin
        y_r[part] <= -SAMPLE_MAX;
      end else begin
        y_r[part] <= SAMPLE_W'(y_wide);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    mu_pipe_r[0] <= mu_r;
    for (int stage = 1; stage < 4; stage++) begin
      mu_pipe_r[stage] <= mu_pipe_r[stage-1];
    end
  end

  assign o_valid = valid_r[7];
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
