// Correlation quality 2 |S| / E in steps of 1/256 by restoring division, a bit per cycle
module vb_giratio #(
    parameter int IN_W = 30,
    parameter int QUALITY_W = 8
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_clear,
    input  logic                 i_start,
    input  logic [     IN_W-1:0] i_mag,
    input  logic [     IN_W-1:0] i_energy,
    output logic                 o_done,
    output logic [QUALITY_W-1:0] o_quality
);

  // 2 |S| / E stays below 2, so the quotient needs one bit above the output
  localparam int QUOT_W = QUALITY_W + 1;
  localparam int NUM_W = IN_W + QUOT_W + 1;
  localparam int STEP_W = $clog2(QUOT_W + 1);
  localparam logic [QUALITY_W-1:0] QUALITY_MAX = '1;
  localparam logic [STEP_W-1:0] LAST_STEP = STEP_W'(QUOT_W - 1);

  logic busy_r;
  logic [STEP_W-1:0] step_r;
  logic [NUM_W-1:0] remainder_r;
  logic [NUM_W-1:0] divisor_r;
  logic [QUOT_W-1:0] quotient_r;
  logic energy_zero_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      busy_r <= 1'b0;
      step_r <= '0;
      o_done <= 1'b0;
    end else begin
      o_done <= 1'b0;
      if (i_start && !busy_r) begin
        busy_r <= 1'b1;
        step_r <= '0;
      end else if (busy_r) begin
        if (step_r == LAST_STEP) begin
          busy_r <= 1'b0;
          o_done <= 1'b1;
        end
        step_r <= step_r + STEP_W'(1'b1);
      end
    end
  end

  // Divisor starts at E * 2^(QUOT_W-1) and halves every step
  always_ff @(posedge i_clk) begin
    if (i_start && !busy_r) begin
      remainder_r <= NUM_W'(i_mag) << (QUALITY_W + 1);
      divisor_r <= NUM_W'(i_energy) << (QUOT_W - 1);
      quotient_r <= '0;
      energy_zero_r <= i_energy == '0;
    end else if (busy_r) begin
      if (remainder_r >= divisor_r) begin
        remainder_r <= remainder_r - divisor_r;
        quotient_r  <= {quotient_r[QUOT_W-2:0], 1'b1};
      end else begin
        quotient_r <= {quotient_r[QUOT_W-2:0], 1'b0};
      end
      divisor_r <= divisor_r >> 1;
    end
  end

  // A zero energy divides to all ones and is reported as zero quality
  always_comb begin
    if (energy_zero_r) begin
      o_quality = '0;
    end else if (quotient_r[QUOT_W-1]) begin
      o_quality = QUALITY_MAX;
    end else begin
      o_quality = quotient_r[QUALITY_W-1:0];
    end
  end

`ifndef SYNTHESIS
  ap_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r)
  else $error("vb_giratio: start while busy");
`endif

endmodule
