// Branch front end: Farrow resampler followed by the carrier derotator
module vb_ingress
  import vb_pkg::cplx12_t;
  import vb_pkg::PHASE_W;
#(
    parameter int SFO_W = 32
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  cplx12_t                   i_sample,
    input  logic signed [PHASE_W-1:0] i_cfo,
    input  logic signed [  SFO_W-1:0] i_sfo,
    output logic                      o_valid,
    output cplx12_t                   o_sample,
    output logic                      o_extra
);

  logic resampled_valid;
  cplx12_t resampled;

  vb_farrow #(
      .SFO_W(SFO_W)
  ) u_farrow (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_valid),
      .i_sample(i_sample),
      .i_sfo   (i_sfo),
      .o_valid (resampled_valid),
      .o_sample(resampled),
      .o_extra (o_extra)
  );

  vb_nco u_nco (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (resampled_valid),
      .i_sample(resampled),
      .i_cfo   (i_cfo),
      .o_valid (o_valid),
      .o_sample(o_sample)
  );

`ifndef SYNTHESIS
  logic [2:0] valid_history_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_history_r <= '0;
    end else begin
      valid_history_r <= {valid_history_r[1:0], o_valid};
    end
  end

  // Two outputs per input leave at most two valid cycles in any four
  logic [2:0] output_count;

  assign output_count = 3'(o_valid) + 3'(valid_history_r[0]) + 3'(valid_history_r[1])
      + 3'(valid_history_r[2]);

  ap_output_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) output_count <= 3'd2)
  else $error("vb_ingress: more than two outputs in one slot");
`endif

endmodule
