// Reciprocal of the kernel centre, floor(2^33 / centre), by restoring division
module vb_tapest_recip
  import vb_pkg::*;
  import vb_tapest_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_start,
    input  logic signed [KERNEL_W-1:0] i_centre,
    output logic                       o_ready,
    output logic        [ RECIP_W-1:0] o_recip
);

  localparam int REM_W = KERNEL_W;
  localparam int STEP_W = $clog2(RECIP_W + 1);
  // A centre below 2^15 is not a valid kernel and gives 0
  localparam logic signed [KERNEL_W-1:0] CENTRE_MIN = KERNEL_W'(1 << 15);

  logic [  STEP_W-1:0] steps_r;
  logic [   REM_W-1:0] remainder_r;
  logic [ RECIP_W-1:0] quotient_r;
  logic [KERNEL_W-1:0] divisor_r;
  logic                valid_r;
  logic [     REM_W:0] shifted;

  assign shifted = {remainder_r, 1'b0};

  // The numerator's bits above the quotient, below the divisor
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      steps_r <= '0;
      valid_r <= 1'b0;
    end else if (i_start) begin
      steps_r <= STEP_W'(RECIP_W);
      valid_r <= (i_centre >= CENTRE_MIN);
    end else if (steps_r != '0) begin
      steps_r <= steps_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      remainder_r <= REM_W'(1 << (RECIP_LOG2 - RECIP_W));
      quotient_r  <= '0;
      divisor_r   <= i_centre;
    end else if (steps_r != '0) begin
      if (shifted >= (REM_W + 1)'(divisor_r)) begin
        remainder_r <= REM_W'(shifted - (REM_W + 1)'(divisor_r));
        quotient_r  <= {quotient_r[RECIP_W-2:0], 1'b1};
      end else begin
        remainder_r <= REM_W'(shifted);
        quotient_r  <= {quotient_r[RECIP_W-2:0], 1'b0};
      end
    end
  end

  assign o_ready = (steps_r == '0) && !i_start;
  assign o_recip = valid_r ? quotient_r : '0;

  // Invariants
`ifndef SYNTHESIS
  ap_start_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (steps_r == STEP_W'(1)) |=> (o_ready || i_start))
  else $error("vb_tapest_recip: division did not finish");
`endif

endmodule
