// Vectoring CORDIC, one micro-rotation per cycle, angle in 2*pi/2^16 units
module vb_loops_cordic #(
    parameter int IN_W = 33,
    parameter int ANGLE_W = 16,
    parameter int ITERATIONS = 16
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_start,
    input  logic signed [   IN_W-1:0] i_x,
    input  logic signed [   IN_W-1:0] i_y,
    output logic                      o_done,
    output logic signed [ANGLE_W-1:0] o_angle
);

  localparam int WORK_W = IN_W + 2;
  localparam int ITER_W = $clog2(ITERATIONS + 1);
  localparam logic [ITER_W-1:0] LAST_ITER = ITER_W'(ITERATIONS - 1);
  localparam logic signed [ANGLE_W-1:0] HALF_TURN = signed'({1'b1, {(ANGLE_W - 1) {1'b0}}});

  logic busy_r, busy_nxt;
  logic done_r, done_nxt;
  logic [ITER_W-1:0] iter_r, iter_nxt;
  logic signed [WORK_W-1:0] x_r, x_nxt;
  logic signed [WORK_W-1:0] y_r, y_nxt;
  logic signed [ANGLE_W-1:0] z_r, z_nxt;
  logic signed [ WORK_W-1:0] x_shift;
  logic signed [ WORK_W-1:0] y_shift;
  logic signed [ANGLE_W-1:0] step_angle;

  // Arctangent of 2^-i, rounded to 2*pi/2^16, entry i at bits 16i
  localparam logic [15:0][ANGLE_W-1:0] ATAN_TABLE = {
    16'd0,
    16'd1,
    16'd1,
    16'd3,
    16'd5,
    16'd10,
    16'd20,
    16'd41,
    16'd81,
    16'd163,
    16'd326,
    16'd651,
    16'd1297,
    16'd2555,
    16'd4836,
    16'd8192
  };

  assign step_angle = signed'(ATAN_TABLE[iter_r[3:0]]);
  assign x_shift = x_r >>> iter_r;
  assign y_shift = y_r >>> iter_r;

  always_comb begin
    busy_nxt = busy_r;
    done_nxt = 1'b0;
    iter_nxt = iter_r;
    x_nxt = x_r;
    y_nxt = y_r;
    z_nxt = z_r;

    // Left half-plane inputs are turned by half a turn first
    if (i_start) begin
      busy_nxt = 1'b1;
      iter_nxt = '0;
      if (i_x < 0) begin
        x_nxt = -WORK_W'(i_x);
        y_nxt = -WORK_W'(i_y);
        z_nxt = HALF_TURN;
      end else begin
        x_nxt = WORK_W'(i_x);
        y_nxt = WORK_W'(i_y);
        z_nxt = '0;
      end
    end else if (busy_r) begin
      if (y_r >= 0) begin
        x_nxt = x_r + y_shift;
        y_nxt = y_r - x_shift;
        z_nxt = z_r + step_angle;
      end else begin
        x_nxt = x_r - y_shift;
        y_nxt = y_r + x_shift;
        z_nxt = z_r - step_angle;
      end
      iter_nxt = iter_r + 1'b1;
      if (iter_r == LAST_ITER) begin
        busy_nxt = 1'b0;
        done_nxt = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      done_r <= 1'b0;
      iter_r <= '0;
    end else begin
      busy_r <= busy_nxt;
      done_r <= done_nxt;
      iter_r <= iter_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    x_r <= x_nxt;
    y_r <= y_nxt;
    z_r <= z_nxt;
  end

  assign o_done  = done_r;
  assign o_angle = z_r;

  // Checks
`ifndef SYNTHESIS
  ap_no_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r)
  else $error("vb_loops_cordic: start while busy");
`endif

endmodule
