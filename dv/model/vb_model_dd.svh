// Decision-directed pseudo-pilots: LS value of every active carrier in bin order
class vb_dd_model;

  localparam longint MANT_MAX = (1 << (MANT_W - 1)) - 1;

  // Image of the last job per branch, natural bin order, guard bins zero
  cplx18_t image[MAX_BRANCHES][];

  static function longint sat18(longint value);
    if (value > MANT_MAX) return MANT_MAX;
    if (value < -MANT_MAX) return -MANT_MAX;
    return value;
  endfunction

  static function longint round_shift(longint value, int shift);
    return (value + (longint'(1) <<< (shift - 1))) >>> shift;
  endfunction

  // Signed odd level index of one decided component, on the slicer's edges
  static function int level_index(longint value, int constellation);
    longint magnitude = (value < 0) ? -value : value;
    int index = 1;
    if (constellation == 1) begin
      if (magnitude >= 324) index = 3;
    end else if (constellation >= 2) begin
      if (magnitude >= 474) index = 7;
      else if (magnitude >= 316) index = 5;
      else if (magnitude >= 158) index = 3;
    end
    return (value < 0) ? -index : index;
  endfunction

  // Mantissa m and shift s of 512 / (L e) for the unordered pair of magnitudes
  static function void reciprocal(int constellation, int low, int high, output longint mantissa,
                                  output int shift);
    mantissa = 0;
    shift = 0;
    case (constellation)
      0: begin
        shift = 17;
        mantissa = 92692;
      end
      1: begin
        if (low == 1 && high == 1) {shift, mantissa} = {32'd16, 64'd103563};
        if (low == 1 && high == 3) {shift, mantissa} = {32'd18, 64'd82850};
        if (low == 3 && high == 3) {shift, mantissa} = {32'd19, 64'd92056};
      end
      default: begin
        if (low == 1 && high == 1) {shift, mantissa} = {32'd15, 64'd106185};
        if (low == 1 && high == 3) {shift, mantissa} = {32'd17, 64'd84948};
        if (low == 1 && high == 5) {shift, mantissa} = {32'd19, 64'd130689};
        if (low == 1 && high == 7) {shift, mantissa} = {32'd19, 64'd67958};
        if (low == 3 && high == 3) {shift, mantissa} = {32'd18, 64'd94387};
        if (low == 3 && high == 5) {shift, mantissa} = {32'd19, 64'd99939};
        if (low == 3 && high == 7) {shift, mantissa} = {32'd20, 64'd117170};
        if (low == 5 && high == 5) {shift, mantissa} = {32'd19, 64'd67958};
        if (low == 5 && high == 7) {shift, mantissa} = {32'd20, 64'd91836};
        if (low == 7 && high == 7) {shift, mantissa} = {32'd20, 64'd69345};
      end
    endcase
  endfunction

  static function cplx18_t data_ls(cplx18_t y, out_carrier_t decision, int constellation);
    int a_re = level_index(longint'(decision.i), constellation);
    int a_im = level_index(longint'(decision.q), constellation);
    int low;
    int high;
    int shift;
    longint mantissa;
    longint p_re;
    longint p_im;
    cplx18_t value;
    low  = (a_re < 0) ? -a_re : a_re;
    high = (a_im < 0) ? -a_im : a_im;
    if (low > high) {low, high} = {high, low};
    reciprocal(constellation, low, high, mantissa, shift);
    p_re = a_re * longint'(y.re) + a_im * longint'(y.im);
    p_im = a_re * longint'(y.im) - a_im * longint'(y.re);
    value.re = MANT_W'(sat18(round_shift(p_re * mantissa, shift)));
    value.im = MANT_W'(sat18(round_shift(p_im * mantissa, shift)));
    return value;
  endfunction

  // One job. Decisions and kinds are those of the first equalizer pass, y
  // and the scaled estimate per branch and carrier in carrier order.
  function void run(fft_mode_e mode, int constellation, int rel_min, vb_tables tables,
                    carrier_kind_e kinds[$], out_carrier_t decisions[$], cplx18_t y[MAX_BRANCHES][],
                    cplx18_t h[MAX_BRANCHES][$], int branches);
    int size = (mode == MODE_8K) ? FFT_N_MAX : (1 << FFT_LOG2_2K);
    int count = kinds.size();
    int bin;
    int sign;
    cplx18_t value;
    for (int b = 0; b < branches; b++) begin
      image[b] = new[size];
      foreach (image[b][n]) image[b][n] = '0;
      for (int k = 0; k < count; k++) begin
        bin = (k - (count - 1) / 2 + size) % size;
        case (kinds[k])
          CARRIER_SP, CARRIER_CP: begin
            sign = tables.reference[k] ? -1 : 1;
            value.re = MANT_W'(sat18(round_shift(3 * sign * longint'(y[b][k].re), 2)));
            value.im = MANT_W'(sat18(round_shift(3 * sign * longint'(y[b][k].im), 2)));
          end
          CARRIER_DATA: begin
            if (int'(decisions[k].reliability) >= rel_min)
              value = data_ls(y[b][k], decisions[k], constellation);
            else value = h[b][k];
          end
          default: value = h[b][k];
        endcase
        image[b][bin] = value;
      end
    end
  endfunction

endclass
