// Block-floating-point transform of the FFT engine, bit for bit
class vb_fft_fx_model;

  localparam int LMAX = FFT_LOG2_MAX;
  localparam int TWIDDLE_POINTS = 1 << LMAX;

  longint cos_table[TWIDDLE_POINTS/8+1];
  longint sin_table[TWIDDLE_POINTS/8+1];

  // Results of the last transform, natural order
  longint result_re[];
  longint result_im[];
  int exponent;
  int shifts[$];

  function new();
    foreach (cos_table[m]) begin
      cos_table[m] =
          longint'($floor(65536.0 * $cos(2.0 * 3.14159265358979323846 * m / TWIDDLE_POINTS) + 0.5));
      sin_table[m] =
          longint'($floor(65536.0 * $sin(2.0 * 3.14159265358979323846 * m / TWIDDLE_POINTS) + 0.5));
    end
  endfunction

  function void twiddle(int index, output longint re, output longint im);
    int quadrant;
    int residue;
    longint c;
    longint s;
    quadrant = (index >> (LMAX - 2)) & 3;
    residue  = index % (TWIDDLE_POINTS / 4);
    if (residue <= TWIDDLE_POINTS / 8) begin
      c = cos_table[residue];
      s = sin_table[residue];
    end else begin
      c = sin_table[TWIDDLE_POINTS/4-residue];
      s = cos_table[TWIDDLE_POINTS/4-residue];
    end
    case (quadrant)
      0: {re, im} = {c, -s};
      1: {re, im} = {-s, -c};
      2: {re, im} = {-c, s};
      default: {re, im} = {s, c};
    endcase
  endfunction

  // Largest |re| or |im|, a negative value counting as -v - 1
  static function longint peak_of(longint re[], longint im[]);
    longint peak;
    peak = 0;
    foreach (re[n]) begin
      if (((re[n] < 0) ? -re[n] - 1 : re[n]) > peak) peak = (re[n] < 0) ? -re[n] - 1 : re[n];
      if (((im[n] < 0) ? -im[n] - 1 : im[n]) > peak) peak = (im[n] < 0) ? -im[n] - 1 : im[n];
    end
    return peak;
  endfunction

  static function int bit_length(longint value);
    int length;
    length = 0;
    while (value != 0) begin
      value = value >> 1;
      length++;
    end
    return length;
  endfunction

  static function longint shift_by(longint value, int shift);
    if (shift <= 0) return value <<< -shift;
    return (value + (longint'(1) <<< (shift - 1))) >>> shift;
  endfunction

  // Natural-order input of 2^log2_points values, exponent 0
  function void transform(longint in_re[], longint in_im[], int log2_points, bit inverse);
    int points;
    int radix4_passes;
    int h;
    int q;
    int shift;
    int index[4];
    longint re[];
    longint im[];
    longint out_re[];
    longint out_im[];
    longint a_re[4];
    longint a_im[4];
    longint b_re[4];
    longint b_im[4];
    longint y_re[4];
    longint y_im[4];
    longint w_re;
    longint w_im;
    longint peak;
    int position;

    points = 1 << log2_points;
    radix4_passes = log2_points / 2;
    re = inverse ? in_im : in_re;
    im = inverse ? in_re : in_im;
    out_re = new[points];
    out_im = new[points];
    peak = peak_of(re, im);
    exponent = 0;
    shifts.delete();

    for (int pass = 0; pass < radix4_passes + (log2_points % 2); pass++) begin
      shift = bit_length(peak) - ((pass == radix4_passes) ? 15 : 14);
      if (pass > 0 && shift < 0) shift = 0;
      shifts.push_back(shift);
      exponent += shift;
      foreach (re[n]) begin
        re[n] = shift_by(re[n], shift);
        im[n] = shift_by(im[n], shift);
      end

      if (pass == radix4_passes) begin
        for (int n = 0; n < points; n += 2) begin
          out_re[n]   = re[n] + re[n+1];
          out_im[n]   = im[n] + im[n+1];
          out_re[n+1] = re[n] - re[n+1];
          out_im[n+1] = im[n] - im[n+1];
        end
      end else begin
        h = log2_points - 2 - 2 * pass;
        for (int c = 0; c < points / 4; c++) begin
          q = c % (1 << h);
          for (int m = 0; m < 4; m++) begin
            index[m] = ((c >> h) << (h + 2)) | (m << h) | q;
            a_re[m]  = re[index[m]];
            a_im[m]  = im[index[m]];
          end
          b_re[0] = a_re[0] + a_re[2];
          b_im[0] = a_im[0] + a_im[2];
          b_re[1] = a_re[1] + a_re[3];
          b_im[1] = a_im[1] + a_im[3];
          b_re[2] = a_re[0] - a_re[2];
          b_im[2] = a_im[0] - a_im[2];
          b_re[3] = a_im[1] - a_im[3];
          b_im[3] = a_re[3] - a_re[1];
          y_re = '{b_re[0] + b_re[1], b_re[2] + b_re[3], b_re[0] - b_re[1], b_re[2] - b_re[3]};
          y_im = '{b_im[0] + b_im[1], b_im[2] + b_im[3], b_im[0] - b_im[1], b_im[2] - b_im[3]};
          out_re[index[0]] = y_re[0];
          out_im[index[0]] = y_im[0];
          for (int k = 1; k < 4; k++) begin
            twiddle((k * q) << (LMAX - h - 2), w_re, w_im);
            out_re[index[k]] = (y_re[k] * w_re - y_im[k] * w_im + (1 << 15)) >>> 16;
            out_im[index[k]] = (y_re[k] * w_im + y_im[k] * w_re + (1 << 15)) >>> 16;
          end
        end
      end
      re   = out_re;
      im   = out_im;
      peak = peak_of(re, im);
    end

    // base-4 digit reversal, radix-2 bit last
    result_re = new[points];
    result_im = new[points];
    for (int k = 0; k < points; k++) begin
      position = 0;
      for (int d = 0; d < log2_points / 2; d++) begin
        position |= ((k >> (2 * d)) & 3) << (log2_points - 2 - 2 * d);
      end
      if (log2_points % 2 == 1) position |= (k >> (log2_points - 1)) & 1;
      result_re[k] = inverse ? im[position] : re[position];
      result_im[k] = inverse ? re[position] : im[position];
    end
  endfunction

endclass
