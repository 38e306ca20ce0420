// Estimate exponent of every branch
//
// An estimate built from the tap vector is left on the mantissa scale of the
// tap values and of the forward transform of the vector. We keep the exponent
// of the last inverse transform, take it over for the list when a search
// commits a tap, and at the forward transform of the vector form the exponent
// that brings the estimate to the carrier scale. An interpolated estimate is
// on the carrier scale already.
module vb_seq_exp
  import vb_pkg::*;
  import vb_seq_pkg::*;
#(
    parameter int NUM_BRANCHES = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input seq_step_e                               i_step,
    input fft_mode_e                               i_mode,
    input logic      [NUM_BRANCHES-1:0]            i_fft_done,
    input logic      [NUM_BRANCHES-1:0][EXP_W-1:0] i_fft_exp,
    input logic      [NUM_BRANCHES-1:0]            i_tapest_done,
    input logic      [NUM_BRANCHES-1:0][TAP_W-1:0] i_tapest_taps,
    input logic      [NUM_BRANCHES-1:0]            i_interp_end,

    output logic [NUM_BRANCHES-1:0][EST_EXP_W-1:0] o_est_exp
);

  logic signed [EST_EXP_W-1:0] log2_points;
  logic [NUM_BRANCHES-1:0][EXP_W-1:0] cir_exp_r, cir_exp_nxt;
  logic [NUM_BRANCHES-1:0][EXP_W-1:0] list_exp_r, list_exp_nxt;
  logic [NUM_BRANCHES-1:0][EST_EXP_W-1:0] est_exp_r, est_exp_nxt;
  logic inverse_step;
  logic search_step;
  logic vector_step;

  assign log2_points  = (i_mode == MODE_8K) ? EST_EXP_W'(FFT_LOG2_MAX) : EST_EXP_W'(FFT_LOG2_2K);

  assign inverse_step = (i_step == STEP_IFFT_GRID) || (i_step == STEP_IFFT_DD);
  assign search_step  = (i_step == STEP_SEARCH_GRID) || (i_step == STEP_SEARCH_DD);
  assign vector_step  = (i_step == STEP_FFT_H1) || (i_step == STEP_FFT_H2) ||
      (i_step == STEP_TRIAL_FFT);

  always_comb begin
    cir_exp_nxt  = cir_exp_r;
    list_exp_nxt = list_exp_r;
    est_exp_nxt  = est_exp_r;
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      if (i_fft_done[b] && inverse_step) begin
        cir_exp_nxt[b] = i_fft_exp[b];
      end
      if (i_tapest_done[b] && search_step && (i_tapest_taps[b] != '0)) begin
        // Tap values are half the CIR's scale
        list_exp_nxt[b] = cir_exp_r[b] + 1'b1;
      end

      // value = mantissa * 2^(e_list + e_vector) / N
      if (i_fft_done[b] && vector_step) begin
        est_exp_nxt[b] = EST_EXP_W'($signed(list_exp_r[b])) + EST_EXP_W'($signed(i_fft_exp[b])) -
            log2_points;
      end
      if (i_interp_end[b]) begin
        est_exp_nxt[b] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cir_exp_r  <= '0;
      list_exp_r <= '0;
      est_exp_r  <= '0;
    end else begin
      cir_exp_r  <= cir_exp_nxt;
      list_exp_r <= list_exp_nxt;
      est_exp_r  <= est_exp_nxt;
    end
  end

  assign o_est_exp = est_exp_r;

`ifndef SYNTHESIS
  ap_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_fft_done & i_interp_end) == '0)
  else $error("vb_seq_exp: estimate from a transform and an interpolation in one cycle");
`endif

endmodule
