// Index mapping shared by the transform engine and its proofs
package vb_fft_pkg;

  import vb_pkg::*;

  localparam int IDX_W = FFT_LOG2_MAX;
  localparam int SHIFT_W = 5;
  localparam int PEAK_W = MANT_W - 1;
  localparam int BFLY_LATENCY = 6;

  typedef logic [IDX_W-1:0] fft_idx_t;

  // Storage position of natural index k after an in-place transform of
  // 2^log2_points points. The first pass's digit is the top digit of the
  // position and the lone radix-2 bit, when there is one, is bit 0.
  function automatic fft_idx_t fft_position(fft_idx_t k, int log2_points);
    fft_idx_t pos;
    pos = '0;
    for (int d = 0; d < IDX_W / 2; d++) begin
      if (2 * d + 2 <= log2_points) begin
        pos[log2_points-2-2*d+:2] = k[2*d+:2];
      end
    end
    if (log2_points % 2 == 1) begin
      pos[0] = k[log2_points-1];
    end
    return pos;
  endfunction

  // Bank of a storage position: base-4 digit sum mod 4, lone bit counted as a digit
  function automatic logic [1:0] fft_bank(fft_idx_t pos, bit odd_points);
    logic [1:0] sum;
    sum = '0;
    if (odd_points) begin
      sum = {1'b0, pos[0]};
      for (int d = 0; 2 * d + 2 < IDX_W; d++) begin
        sum = sum + pos[2*d+1+:2];
      end
    end else begin
      for (int d = 0; 2 * d + 1 < IDX_W; d++) begin
        sum = sum + pos[2*d+:2];
      end
    end
    return sum;
  endfunction

  // One's-complement magnitude, enough for the shift rule
  function automatic logic [PEAK_W-1:0] fft_magnitude(logic signed [MANT_W-1:0] value);
    return value[MANT_W-1] ? ~value[PEAK_W-1:0] : value[PEAK_W-1:0];
  endfunction

endpackage
