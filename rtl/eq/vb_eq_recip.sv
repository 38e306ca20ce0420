// Reciprocal of a normalized 16-bit mantissa
//
// A 128-entry seed indexed by the seven bits under the leading one gives about
// nine good bits, and one Newton step x0 * (2 - m * x0) doubles that. Each of
// the two multiplies has a stage of its own, so the result follows the input
// by five cycles. The output approximates 2^31 / mantissa within two LSB.
module vb_eq_recip
  import vb_eq_pkg::*;
  import vb_eq_tables_pkg::*;
(
    input  logic                  i_clk,
    input  logic [MANTISSA_W-1:0] i_mantissa,
    output logic [   RECIP_W-1:0] o_recip
);

  localparam int PRODUCT_W = 2 * MANTISSA_W;
  localparam int CORRECTION_W = MANTISSA_W + 1;
  localparam int REFINED_W = MANTISSA_W + CORRECTION_W;

  logic [  MANTISSA_W-1:0] mantissa_r;
  logic [  MANTISSA_W-1:0] seed_r;
  logic [  MANTISSA_W-1:0] seed_d1_r;
  logic [  MANTISSA_W-1:0] seed_d2_r;
  logic [   PRODUCT_W-1:0] product_r;
  logic [CORRECTION_W-1:0] correction_r;
  logic [   PRODUCT_W:0]   correction_full;
  logic [   REFINED_W-1:0] refined_r;
  logic [   REFINED_W-1:0] refined_round;

  // Seed
  always_ff @(posedge i_clk) begin
    mantissa_r <= i_mantissa;
    seed_r     <= RECIP_SEED[i_mantissa[MANTISSA_W-2-:RECIP_INDEX_W]];
  end

  // m * x0
  always_ff @(posedge i_clk) begin
    product_r <= mantissa_r * seed_r;
    seed_d1_r <= seed_r;
  end

  // 2 - m * x0, rounded to 17 bits
  assign correction_full = (PRODUCT_W + 1)'(1) << PRODUCT_W;

  always_ff @(posedge i_clk) begin
    correction_r <= CORRECTION_W'((correction_full - (PRODUCT_W + 1)'(product_r)
                                   + (PRODUCT_W + 1)'(1 << 14)) >> 15);
    seed_d2_r <= seed_d1_r;
  end

  // x0 * (2 - m * x0)
  always_ff @(posedge i_clk) begin
    refined_r <= seed_d2_r * correction_r;
  end

  assign refined_round = refined_r + REFINED_W'(1 << 15);

  always_ff @(posedge i_clk) begin
    o_recip <= RECIP_W'(refined_round >> 16);
  end

  // Checks
`ifndef SYNTHESIS
  ap_recip_range :
  assert property (@(posedge i_clk) i_mantissa[MANTISSA_W-1] |-> ##5
    (o_recip >= RECIP_W'(1 << (MANTISSA_W - 1))) && (o_recip <= RECIP_W'(1 << MANTISSA_W)))
  else $error("vb_eq_recip: reciprocal %0d outside [2^15, 2^16]", o_recip);
`endif

endmodule
