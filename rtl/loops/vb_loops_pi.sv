// PI loop filter with power-of-two gains, rounded shifts and saturation
module vb_loops_pi #(
    parameter int ERR_W = 40,
    parameter int OUT_W = 24
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_clear,
    input  logic                    i_load,
    input  logic signed [OUT_W-1:0] i_load_value,
    input  logic                    i_update,
    input  logic signed [ERR_W-1:0] i_error,
    input  logic        [      3:0] i_base_shift,
    input  logic        [      4:0] i_kp_shift,
    input  logic        [      4:0] i_ki_shift,
    output logic signed [OUT_W-1:0] o_value
);

  localparam int SHIFT_W = 6;
  // The integrator keeps FRAC_W bits below the output LSB, so that errors too
  // small to move the output still accumulate
  localparam int FRAC_W = 16;
  localparam int INTEG_W = OUT_W + FRAC_W;
  localparam int WIDE_W = ((ERR_W + FRAC_W) > INTEG_W ? (ERR_W + FRAC_W) : INTEG_W) + 1;
  localparam int STAGES = 5;
  localparam logic signed [WIDE_W-1:0] OUT_MAX = WIDE_W'((longint'(1) << (OUT_W - 1)) - 1);
  localparam logic signed [WIDE_W-1:0] OUT_MIN = -OUT_MAX;
  localparam logic signed [WIDE_W-1:0] INTEG_MAX = OUT_MAX <<< FRAC_W;
  localparam logic signed [WIDE_W-1:0] INTEG_MIN = -INTEG_MAX;
  localparam logic signed [WIDE_W-1:0] WIDE_ONE = WIDE_W'(1);
  localparam logic signed [WIDE_W-1:0] FRAC_HALF = WIDE_ONE <<< (FRAC_W - 1);
  localparam logic signed [ERR_W-1:0] ERR_ONE = ERR_W'(1);

  logic [SHIFT_W-1:0] kp_total;
  logic [SHIFT_W-1:0] ki_total;
  logic [STAGES-1:0] stage_r;
  logic abandon;

  // Shift by one less than the total, then halve with rounding. The integral
  // term is formed on the error scaled to the integrator's fraction.
  logic signed [WIDE_W-1:0] error_scaled;
  logic signed [ERR_W-1:0] kp_part_r;
  logic signed [WIDE_W-1:0] ki_part_r;
  logic kp_zero_r, ki_zero_r;
  logic signed [ ERR_W-1:0] kp_term_r;
  logic signed [WIDE_W-1:0] ki_term_r;
  logic signed [ ERR_W-1:0] kp_hold_r;

  // Integrator and output, each an add and then a saturation; stage k of
  // an update is the cycle in which stage_r[k] is set
  logic signed [WIDE_W-1:0] integ_sum_r;
  logic signed [INTEG_W-1:0] integ_r, integ_nxt;
  logic signed [WIDE_W-1:0] value_sum_r;
  logic signed [OUT_W-1:0] value_r, value_nxt;

  function automatic logic signed [OUT_W-1:0] saturate(input logic signed [WIDE_W-1:0] value);
    if (value > OUT_MAX) begin
      return OUT_W'(OUT_MAX);
    end else if (value < OUT_MIN) begin
      return OUT_W'(OUT_MIN);
    end
    return OUT_W'(value);
  endfunction

  function automatic logic signed [INTEG_W-1:0] saturate_integ(
      input logic signed [WIDE_W-1:0] value);
    if (value > INTEG_MAX) begin
      return INTEG_W'(INTEG_MAX);
    end else if (value < INTEG_MIN) begin
      return INTEG_W'(INTEG_MIN);
    end
    return INTEG_W'(value);
  endfunction

  assign kp_total = SHIFT_W'(i_base_shift) + SHIFT_W'(i_kp_shift);
  assign ki_total = SHIFT_W'(i_base_shift) + SHIFT_W'(i_ki_shift);
  assign abandon = i_load || i_clear;
  assign error_scaled = WIDE_W'(i_error) <<< FRAC_W;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
      integ_r <= '0;
      value_r <= '0;
    end else begin
      stage_r <= abandon ? '0 : {stage_r[STAGES-2:0], i_update};
      integ_r <= integ_nxt;
      value_r <= value_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    kp_part_r   <= (kp_total == '0) ? i_error : i_error >>> (kp_total - 1'b1);
    ki_part_r   <= (ki_total == '0) ? error_scaled : error_scaled >>> (ki_total - 1'b1);
    kp_zero_r   <= (kp_total == '0);
    ki_zero_r   <= (ki_total == '0);
    kp_term_r   <= kp_zero_r ? kp_part_r : (kp_part_r + ERR_ONE) >>> 1;
    ki_term_r   <= ki_zero_r ? ki_part_r : (ki_part_r + WIDE_ONE) >>> 1;
    integ_sum_r <= WIDE_W'(integ_r) + ki_term_r;
    value_sum_r <= ((WIDE_W'(integ_r) + FRAC_HALF) >>> FRAC_W) + WIDE_W'(kp_hold_r);
  end

  always_ff @(posedge i_clk) begin
    if (stage_r[1]) begin
      kp_hold_r <= kp_term_r;
    end
  end

  always_comb begin
    integ_nxt = integ_r;
    value_nxt = value_r;
    if (i_clear) begin
      integ_nxt = '0;
      value_nxt = '0;
    end else if (i_load) begin
      integ_nxt = INTEG_W'(i_load_value) <<< FRAC_W;
      value_nxt = i_load_value;
    end else begin
      if (stage_r[2]) begin
        integ_nxt = saturate_integ(integ_sum_r);
      end
      if (stage_r[4]) begin
        value_nxt = saturate(value_sum_r);
      end
    end
  end

  assign o_value = value_r;

  // Checks
`ifndef SYNTHESIS
  ap_update_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_update |-> (stage_r == '0))
  else $error("vb_loops_pi: update while the previous one is in flight");

  ap_clear_to_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_clear |=> (integ_r == '0) && (value_r == '0) && (stage_r == '0))
  else $error("vb_loops_pi: integrator, output or update left by a clear");
`endif

endmodule
