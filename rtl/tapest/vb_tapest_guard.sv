// Kernel-tail bound at a picked delay from the taps committed so far
//
// The 33-word kernel leaves the tails of every committed tap in the residual.
// We bound the tail of tap t at distance D (more than 16 samples) by
// m(v_t) >> floor(log2 D), which is never below the true kernel envelope
// because v_t is at half scale, and sum the bounds over the taps one per cycle while the kernel
// update reads its groups. A pick that does not rise above the sum is a tail.
module vb_tapest_guard
  import vb_pkg::*;
  import vb_tapest_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_start,
    input  fft_mode_e               i_mode,
    input  logic      [DELAY_W-1:0] i_delay,
    input  tap_t      [TAP_MAX-1:0] i_taps,
    input  logic      [  TAP_W-1:0] i_count,
    output logic                    o_ready,
    output logic      [BOUND_W-1:0] o_bound
);

  localparam int EXPONENT_W = $clog2(DELAY_W + 1);
  localparam int STAGES = 4;

  logic                  running_r;
  logic [     TAP_W-1:0] next_r;
  logic [      STAGES:1] valid_r;
  logic [   DELAY_W-1:0] offset_r;
  logic [    MANT_W-1:0] abs_re_r;
  logic [    MANT_W-1:0] abs_im_r;
  logic [   DELAY_W-1:0] distance_r;
  logic [     MAG_W-1:0] magnitude_r;
  logic                  far_r;
  logic [EXPONENT_W-1:0] exponent_r;
  logic [     MAG_W-1:0] magnitude_d_r;
  logic [     MAG_W-1:0] term_r;
  logic [   BOUND_W-1:0] bound_r;
  logic [   DELAY_W-1:0] delay_mask;
  logic [   DELAY_W-1:0] distance;
  logic [EXPONENT_W-1:0] exponent;

  assign delay_mask = (i_mode == MODE_8K) ? DELAY_W'(FFT_N_MAX - 1) : DELAY_W'((FFT_N_MAX / 4) - 1);

  // One committed tap per cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      next_r    <= '0;
      valid_r   <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-1:1], running_r && (next_r != i_count)};
      if (i_start) begin
        running_r <= 1'b1;
        next_r    <= '0;
      end else if (running_r) begin
        if (next_r == i_count) begin
          running_r <= 1'b0;
        end else begin
          next_r <= next_r + 1'b1;
        end
      end
    end
  end

  // Offset and absolute parts
  always_ff @(posedge i_clk) begin
    offset_r <= (i_delay - i_taps[next_r[TAP_INDEX_W-1:0]].delay) & delay_mask;
    abs_re_r <= abs18(i_taps[next_r[TAP_INDEX_W-1:0]].value.re);
    abs_im_r <= abs18(i_taps[next_r[TAP_INDEX_W-1:0]].value.im);
  end

  // Distance either way round the buffer, magnitude of the tap
  always_comb begin
    if (i_mode == MODE_8K) begin
      distance = offset_r[DELAY_W-1] ? DELAY_W'(-offset_r) : offset_r;
    end else begin
      distance = offset_r[DELAY_W-3] ? (DELAY_W'(-offset_r) & delay_mask) : offset_r;
    end
  end

  always_ff @(posedge i_clk) begin
    distance_r  <= distance;
    magnitude_r <= mag_measure(abs_re_r, abs_im_r);
  end

  // Position of the leading one
  always_comb begin
    exponent = '0;
    for (int bit_index = 0; bit_index < DELAY_W; bit_index++) begin
      if (distance_r[bit_index]) exponent = EXPONENT_W'(bit_index);
    end
  end

  always_ff @(posedge i_clk) begin
    far_r         <= distance_r > DELAY_W'(KERNEL_HALF);
    exponent_r    <= exponent;
    magnitude_d_r <= magnitude_r;
  end

  always_ff @(posedge i_clk) begin
    term_r <= far_r ? (magnitude_d_r >> exponent_r) : '0;
  end

  // Sum of the bounds
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      bound_r <= '0;
    end else if (valid_r[STAGES]) begin
      bound_r <= bound_r + BOUND_W'(term_r);
    end
  end

  assign o_ready = !running_r && (valid_r == '0) && !i_start;
  assign o_bound = bound_r;

  // Invariants
`ifndef SYNTHESIS
  ap_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (!running_r && valid_r == '0))
  else $error("vb_tapest_guard: bound started while one runs");

  ap_count_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) running_r |-> (i_count <= TAP_W'(TAP_MAX)))
  else $error("vb_tapest_guard: tap count above the limit");
`endif

endmodule
