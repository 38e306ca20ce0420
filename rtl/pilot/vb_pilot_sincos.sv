// Cosine and sine of a 16-bit angle, Q14, three register stages
module vb_pilot_sincos
  import vb_pkg::ANGLE_W;
  import vb_sine_pkg::*;
(
    input  logic                      i_clk,
    input  logic        [ANGLE_W-1:0] i_angle,
    output logic signed [ TRIG_W-1:0] o_cos,
    output logic signed [ TRIG_W-1:0] o_sin
);

  localparam int PRODUCT_W = 2 * TRIG_W;
  localparam int SUM_W = PRODUCT_W + 1;
  localparam logic signed [SUM_W-1:0] HALF = SUM_W'(1 << (TRIG_FRAC - 1));

  logic        [         12:0] angle_13;
  logic        [          1:0] quadrant;
  logic signed [   TRIG_W-1:0] base_cos;
  logic signed [   TRIG_W-1:0] base_sin;
  logic signed [   TRIG_W-1:0] coarse_cos_r;
  logic signed [   TRIG_W-1:0] coarse_sin_r;
  logic signed [   TRIG_W-1:0] fine_cos_r;
  logic signed [   TRIG_W-1:0] fine_sin_r;
  logic signed [PRODUCT_W-1:0] cc_r;
  logic signed [PRODUCT_W-1:0] ss_r;
  logic signed [PRODUCT_W-1:0] sc_r;
  logic signed [PRODUCT_W-1:0] cs_r;
  logic signed [  PRODUCT_W:0] cos_sum;
  logic signed [  PRODUCT_W:0] sin_sum;
  logic signed [   TRIG_W-1:0] cos_r;
  logic signed [   TRIG_W-1:0] sin_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // The three bits below the table resolution only round
  logic        [  ANGLE_W-1:0] angle_rounded;
  /* verilator lint_on UNUSEDSIGNAL */

  // Table lookup on the angle rounded to 2*pi/8192
  assign angle_rounded = i_angle + ANGLE_W'(3'd4);
  assign angle_13 = angle_rounded[ANGLE_W-1-:13];
  assign quadrant = angle_13[12:11];
  assign base_cos = coarse_cos(angle_13[10:6]);
  assign base_sin = coarse_sin(angle_13[10:6]);

  always_ff @(posedge i_clk) begin
    case (quadrant)
      2'd0: begin
        coarse_cos_r <= base_cos;
        coarse_sin_r <= base_sin;
      end
      2'd1: begin
        coarse_cos_r <= -base_sin;
        coarse_sin_r <= base_cos;
      end
      2'd2: begin
        coarse_cos_r <= -base_cos;
        coarse_sin_r <= -base_sin;
      end
      default: begin
        coarse_cos_r <= base_sin;
        coarse_sin_r <= -base_cos;
      end
    endcase
    fine_cos_r <= fine_cos(angle_13[5:0]);
    fine_sin_r <= fine_sin(angle_13[5:0]);
  end

  // Coarse times fine
  always_ff @(posedge i_clk) begin
    cc_r <= coarse_cos_r * fine_cos_r;
    ss_r <= coarse_sin_r * fine_sin_r;
    sc_r <= coarse_sin_r * fine_cos_r;
    cs_r <= coarse_cos_r * fine_sin_r;
  end

  assign cos_sum = SUM_W'(cc_r) - SUM_W'(ss_r) + HALF;
  assign sin_sum = SUM_W'(sc_r) + SUM_W'(cs_r) + HALF;

  always_ff @(posedge i_clk) begin
    cos_r <= TRIG_W'(cos_sum >>> TRIG_FRAC);
    sin_r <= TRIG_W'(sin_sum >>> TRIG_FRAC);
  end

  assign o_cos = cos_r;
  assign o_sin = sin_r;

endmodule
