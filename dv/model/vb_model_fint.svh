// Frequency interpolation: centring, four-tap filter, own-pilot bypass, bin image
class vb_fint_model;

  localparam int COEF_ROWS = 64;

  vb_rotator rotator;
  logic signed [COEF_W-1:0] coef[COEF_ROWS][4];

  // Estimate of the last job in bin order, guard bins zero
  cplx18_t image[];

  function new();
    rotator = new();
  endfunction

  // Row r is words 2r (taps 0 and 1) and 2r + 1 (taps 2 and 3), low half first
  function void load_coefficients(logic [31:0] words[$]);
    foreach (coef[r]) begin
      coef[r][0] = words[2*r][15:0];
      coef[r][1] = words[2*r][31:16];
      coef[r][2] = words[2*r+1][15:0];
      coef[r][3] = words[2*r+1][31:16];
    end
  endfunction

  // The APB window holds one coefficient per word, tap t of row r in word 4r + t
  function void load_apb_words(logic [31:0] words[$]);
    foreach (coef[r]) foreach (coef[r][t]) coef[r][t] = words[4*r+t][15:0];
  endfunction

  function void interpolate(fft_mode_e mode, est_mode_e est_mode, int phase, int tau_c,
                            grid_value_t grid[$]);
    int carriers;
    int size;
    int centre;
    int spacing;
    int offset;
    int count;
    int interval;
    int position;
    int first;
    int row;
    int saturations;
    cplx18_t points[$];
    cplx18_t fill;
    cplx18_t pre;
    cplx18_t filtered;
    cplx18_t taps[4];
    logic signed [COEF_W-1:0] weights[4];
    longint sum_re;
    longint sum_im;

    carriers = (mode == MODE_8K) ? CARRIERS_8K : CARRIERS_2K;
    size = (mode == MODE_8K) ? FFT_N_MAX : (1 << FFT_LOG2_2K);
    centre = (carriers - 1) / 2;
    spacing = (est_mode == EST_2D) ? GRID_STEP : SP_SPACING;
    offset = (est_mode == EST_2D) ? 0 : SP_STEP * phase;

    // pre-rotation and fill of invalid filter points
    fill = '0;
    foreach (grid[g]) begin
      pre = rotator.rotate(
          grid[g].valid ? grid[g].value : '0,
          vb_rotator::index_of(
              mode, longint'(GRID_STEP * g - centre) * tau_c)
      );
      if (est_mode == EST_2D || g % SP_PHASES == phase) begin
        if (grid[g].valid) fill = pre;
        points.push_back(fill);
      end
    end
    count = points.size();

    image = new[size];
    foreach (image[b]) image[b] = '0;
    for (int k = 0; k < carriers; k++) begin
      if (k % GRID_STEP == 0 && grid[k/GRID_STEP].own_pilot) begin
        image[(k-centre+size)%size] = grid[k/GRID_STEP].value;
        continue;
      end

      // taps and coefficient row of the interval
      position = k - offset;
      interval = (position < 0) ? -1 : position / spacing;
      if (interval < 0 || interval >= count - 1) begin
        first = (interval < 0) ? 0 : count - 1;
        foreach (taps[t]) taps[t] = points[first];
        weights = '{16'sd16384, 16'sd0, 16'sd0, 16'sd0};
      end else begin
        row = (est_mode == EST_2D) ? 0 : 9;
        if (interval == 0) begin
          first = 0;
        end else if (interval == count - 2) begin
          first = count - 4;
          row += (est_mode == EST_2D) ? 6 : 24;
        end else begin
          first = interval - 1;
          row += (est_mode == EST_2D) ? 3 : 12;
        end
        row += ((position % spacing) + spacing) % spacing;
        foreach (taps[t]) taps[t] = points[first+t];
        weights = coef[row];
      end

      // filter and post-rotation
      sum_re = 0;
      sum_im = 0;
      foreach (taps[t]) begin
        sum_re += longint'(weights[t]) * taps[t].re;
        sum_im += longint'(weights[t]) * taps[t].im;
      end
      saturations = 0;
      filtered.re = MANT_W'(vb_numeric::saturate((sum_re + 8192) >>> 14, MANT_W, saturations));
      filtered.im = MANT_W'(vb_numeric::saturate((sum_im + 8192) >>> 14, MANT_W, saturations));
      image[(k-centre+size)%size] =
          rotator.rotate(filtered, vb_rotator::index_of(mode, -longint'(k - centre) * tau_c));
    end
  endfunction

endclass
