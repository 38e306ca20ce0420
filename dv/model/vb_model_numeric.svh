// Rounding, saturation and the documented fixed-point steps
class vb_numeric;

  static function longint max_of(int width);
    return (longint'(1) <<< (width - 1)) - 1;
  endfunction

  // Symmetric saturation to +/-(2^(width-1) - 1)
  static function longint saturate(longint value, int width, ref int saturations);
    if (value > max_of(width)) begin
      saturations++;
      return max_of(width);
    end
    if (value < -max_of(width)) begin
      saturations++;
      return -max_of(width);
    end
    return value;
  endfunction

  // Round half up: add half an LSB, then shift right arithmetically
  static function longint round_shift(longint value, int shift);
    if (shift <= 0) return value;
    return (value + (longint'(1) <<< (shift - 1))) >>> shift;
  endfunction

  // Shift by a signed amount, left shifts saturating instead of wrapping
  static function longint scale(longint value, int shift, int width, ref int saturations);
    if (shift < 0) return saturate(round_shift(value, -shift), width, saturations);
    if (value != 0 && shift >= 62 - width) begin
      saturations++;
      return (value > 0) ? max_of(width) : -max_of(width);
    end
    return saturate(value <<< shift, width, saturations);
  endfunction

  // FFT mantissa to the carrier scale, mantissa * 2^(exp + REF_SCALE); a carrier counts as
  // saturated when either part saturates
  static function cplx18_t normalize(cplx18_t mantissa, int exponent, int ref_scale,
                                     output bit saturated);
    cplx18_t result;
    int shift;
    int count;
    count = 0;
    shift = exponent + ref_scale;
    result.re = MANT_W'(scale(longint'(mantissa.re), shift, MANT_W, count));
    result.im = MANT_W'(scale(longint'(mantissa.im), shift, MANT_W, count));
    saturated = (count != 0);
    return result;
  endfunction

  // Pilot LS value (3 y s + 2) >>> 2 with s = 1 - 2 w_k, pilots being sent at 4/3
  static function cplx18_t pilot_ls(cplx18_t received, bit reference_bit, ref int saturations);
    cplx18_t result;
    longint  sign;
    sign = reference_bit ? -1 : 1;
    result.re =
        MANT_W'(saturate((3 * sign * longint'(received.re) + 2) >>> 2, MANT_W, saturations));
    result.im =
        MANT_W'(saturate((3 * sign * longint'(received.im) + 2) >>> 2, MANT_W, saturations));
    return result;
  endfunction

  static function logic signed [OUT_W-1:0] output_component(longint value, ref int saturations);
    return OUT_W'(saturate(value, OUT_W, saturations));
  endfunction

endclass
