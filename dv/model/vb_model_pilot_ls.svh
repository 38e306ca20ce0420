// One-dimensional tap values: single-tap LS sweeps on the symbol's own pilots
class vb_pilot_ls_model;

  localparam int PILOT_LIMIT = 746;
  localparam int SWEEP_LIMIT = 12;
  localparam int RECIP_LOG2 = 20;

  vb_rotator rotator;

  // Results of the last job
  int pilot_count;
  int value_index[$];
  cplx18_t value_written[$];

  function new();
    rotator = new();
  endfunction

  static function int angle(fft_mode_e mode, int bin, int delay);
    longint product = longint'(bin) * delay;
    if (mode == MODE_8K) return int'(product % 8192);
    return 4 * int'(product % 2048);
  endfunction

  static function int negate(int angle);
    return (8192 - angle) % 8192;
  endfunction

  static function longint sat18(longint value);
    return vb_tapest_model::sat18(value);
  endfunction

  // Values of the taps at the given delays from the grid stream of a
  // one-dimensional interpolation job. Each written value is on the scale of
  // a grid CIR of exponent cir_exp.
  function void run(fft_mode_e mode, int sweeps, int cir_exp, int delays[$],
                    grid_value_t grid[$]);
    int carriers;
    int size;
    int log2_points;
    int count;
    int pilot_bins[$];
    cplx18_t residual[$];
    cplx18_t turned;
    cplx18_t removed;
    cplx18_t delta;
    cplx18_t correction;
    int correction_delay;
    longint recip;
    longint sum_re;
    longint sum_im;
    longint h_re[$];
    longint h_im[$];
    int saturations;

    carriers = (mode == MODE_8K) ? CARRIERS_8K : CARRIERS_2K;
    size = vb_tapest_model::size_of(mode);
    log2_points = (mode == MODE_8K) ? FFT_LOG2_MAX : FFT_LOG2_2K;
    value_index.delete();
    value_written.delete();

    // Own pilots in stream order
    foreach (grid[g]) begin
      if (!grid[g].own_pilot || !grid[g].valid || pilot_bins.size() == PILOT_LIMIT) continue;
      pilot_bins.push_back(((GRID_STEP * g - (carriers - 1) / 2) % size + size) % size);
      residual.push_back(grid[g].value);
    end
    pilot_count = pilot_bins.size();
    if (pilot_count == 0 || delays.size() == 0) return;

    count = (sweeps < 1) ? 1 : (sweeps > SWEEP_LIMIT) ? SWEEP_LIMIT : sweeps;
    recip = (longint'(1) << RECIP_LOG2) / pilot_count;
    foreach (delays[t]) begin
      h_re.push_back(0);
      h_im.push_back(0);
    end
    correction = '0;
    correction_delay = 0;

    // Sweeps over the list, the previous correction removed on the way
    for (int sweep = 0; sweep < count; sweep++) begin
      foreach (delays[t]) begin
        sum_re = 0;
        sum_im = 0;
        foreach (pilot_bins[p]) begin
          removed = rotator.rotate(correction, negate(angle(mode, pilot_bins[p], correction_delay)));
          residual[p].re = MANT_W'(sat18(longint'(residual[p].re) - removed.re));
          residual[p].im = MANT_W'(sat18(longint'(residual[p].im) - removed.im));
          turned = rotator.rotate(residual[p], angle(mode, pilot_bins[p], delays[t]));
          sum_re += turned.re;
          sum_im += turned.im;
        end
        delta.re = MANT_W'(sat18((sum_re * recip + (longint'(1) << 19)) >>> 20));
        delta.im = MANT_W'(sat18((sum_im * recip + (longint'(1) << 19)) >>> 20));
        h_re[t] = sat18(h_re[t] + delta.re);
        h_im[t] = sat18(h_im[t] + delta.im);
        correction = delta;
        correction_delay = delays[t];
      end
    end

    // Carrier scale to the scale of the grid CIR's list
    saturations = 0;
    foreach (delays[t]) begin
      value_index.push_back(t);
      delta.re = MANT_W'(vb_numeric::scale(h_re[t], log2_points - cir_exp - 1, MANT_W,
                                           saturations));
      delta.im = MANT_W'(vb_numeric::scale(h_im[t], log2_points - cir_exp - 1, MANT_W,
                                           saturations));
      value_written.push_back(delta);
    end
  endfunction

endclass
