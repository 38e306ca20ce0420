// Angle of a correlation by CORDIC vectoring, one micro-rotation per cycle.
// A vector in the left half plane is first turned by pi, then 18 rotations by atan(2^-i) drive
// its imaginary part to zero while the angle collects in units of 2 pi / 2^20. The result is
// rounded to 2 pi / 2^16.
module vb_giatan
  import vb_atan_table_pkg::ANGLE_W;
  import vb_atan_table_pkg::ATAN_STEPS;
  import vb_atan_table_pkg::ATAN_INDEX_W;
  import vb_atan_table_pkg::atan_step;
#(
    parameter int IN_W  = 30,
    parameter int OUT_W = 16
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_clear,
    input  logic                    i_start,
    input  logic signed [ IN_W-1:0] i_re,
    input  logic signed [ IN_W-1:0] i_im,
    output logic                    o_busy,
    output logic                    o_done,
    output logic signed [OUT_W-1:0] o_angle
);

  // One bit for the pi turn of the most negative input, one for the CORDIC gain
  localparam int XY_W = IN_W + 2;
  localparam int STEP_W = ATAN_INDEX_W;
  localparam logic [ANGLE_W-1:0] HALF_TURN = ANGLE_W'(1'b1) << (ANGLE_W - 1);
  localparam logic [STEP_W-1:0] LAST_STEP = STEP_W'(ATAN_STEPS - 1);
  localparam logic [ANGLE_W-1:0] ROUND_HALF = ANGLE_W'(1'b1) << (ANGLE_W - OUT_W - 1);

  logic busy_r;
  logic [STEP_W-1:0] step_r;
  logic signed [XY_W-1:0] x_r;
  logic signed [XY_W-1:0] y_r;
  logic [ANGLE_W-1:0] z_r;
  logic signed [XY_W-1:0] x_shifted;
  logic signed [XY_W-1:0] y_shifted;

  assign x_shifted = x_r >>> step_r;
  assign y_shifted = y_r >>> step_r;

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

  // Micro-rotations
  always_ff @(posedge i_clk) begin
    if (i_start && !busy_r) begin
      if (i_re < 0) begin
        x_r <= -XY_W'(i_re);
        y_r <= -XY_W'(i_im);
        z_r <= HALF_TURN;
      end else begin
        x_r <= XY_W'(i_re);
        y_r <= XY_W'(i_im);
        z_r <= '0;
      end
    end else if (busy_r) begin
      if (y_r >= 0) begin
        x_r <= x_r + y_shifted;
        y_r <= y_r - x_shifted;
        z_r <= z_r + atan_step(step_r);
      end else begin
        x_r <= x_r - y_shifted;
        y_r <= y_r + x_shifted;
        z_r <= z_r - atan_step(step_r);
      end
    end
  end

  assign o_angle = $signed(OUT_W'((z_r + ROUND_HALF) >> (ANGLE_W - OUT_W)));
  assign o_busy  = busy_r;

`ifndef SYNTHESIS
  ap_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r)
  else $error("vb_giatan: start while busy");
`endif

endmodule
