// Double-precision radix-2 transform, NumPy conventions
class vb_fft_model;

  // Forward: X[k] = sum x[n] exp(-j 2 pi n k / N). Inverse: NumPy ifft, so scaled by 1/N.
  static function void transform(inout real re[], inout real im[], input bit inverse);
    int  size;
    int  bits;
    int  reversed;
    real sign;
    real tr;
    real ti;
    real wr;
    real wi;
    real angle;
    int  half;

    size = re.size();
    bits = $clog2(size);
    if ((1 << bits) != size || im.size() != size) begin
      $fatal(1, "vb_fft_model: size %0d is not a power of two", size);
    end

    // bit reversal
    for (int n = 0; n < size; n++) begin
      reversed = 0;
      for (int b = 0; b < bits; b++) begin
        reversed |= ((n >> b) & 1) << (bits - 1 - b);
      end
      if (reversed > n) begin
        tr = re[n];
        ti = im[n];
        re[n] = re[reversed];
        im[n] = im[reversed];
        re[reversed] = tr;
        im[reversed] = ti;
      end
    end

    // butterflies
    sign = inverse ? 1.0 : -1.0;
    for (int span = 2; span <= size; span *= 2) begin
      half = span / 2;
      for (int j = 0; j < half; j++) begin
        angle = sign * 2.0 * PI * real'(j) / real'(span);
        wr = $cos(angle);
        wi = $sin(angle);
        for (int start = 0; start < size; start += span) begin
          tr = wr * re[start+j+half] - wi * im[start+j+half];
          ti = wr * im[start+j+half] + wi * re[start+j+half];
          re[start+j+half] = re[start+j] - tr;
          im[start+j+half] = im[start+j] - ti;
          re[start+j] = re[start+j] + tr;
          im[start+j] = im[start+j] + ti;
        end
      end
    end

    if (inverse) begin
      for (int n = 0; n < size; n++) begin
        re[n] = re[n] / real'(size);
        im[n] = im[n] / real'(size);
      end
    end
  endfunction

endclass
