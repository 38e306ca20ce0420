// Pilot unit: normalization, measurement results and both extractions
class vb_pilot_model;

  localparam int CFO_SEARCH = 8;
  localparam int CFO_METRICS = 2 * CFO_SEARCH + 1;
  localparam int TRIG_ONE = 1 << 14;

  bit reference[CARRIERS_8K];
  int continual_table[$];
  int tps_table[$];

  // Previous measurement
  bit measured;
  fft_mode_e previous_mode;
  int previous_offset;
  cplx18_t previous[];

  // Measurement results
  longint energy[SP_PHASES];
  logic signed [COHERENT_W-1:0] coherent_re[SP_PHASES];
  logic signed [COHERENT_W-1:0] coherent_im[SP_PHASES];
  int phase_best;
  bit phase_mismatch;
  logic signed [31:0] cpe_re;
  logic signed [31:0] cpe_im;
  logic signed [31:0] slope_re;
  logic signed [31:0] slope_im;
  logic signed [31:0] tps_metric;
  logic [31:0] cfo_metric[CFO_METRICS];
  int quality;
  int votes;
  int pilots;
  bit votes_valid;
  int quadrant;
  bit quadrant_valid;
  bit prev_valid;
  int grid_sat_count;

  // Timing ramp of the next extraction, 2^-28 turn per carrier
  int ramp = 0;

  int coarse_cos[32];
  int coarse_sin[32];
  int fine_cos[64];
  int fine_sin[64];

  function new(vb_tables tables);
    reference = tables.reference;
    continual_table = tables.continual;
    tps_table = tables.tps;
    foreach (coarse_cos[i]) begin
      coarse_cos[i] = $rtoi($floor(16384.0 * $cos(2.0 * 3.14159265358979323846 * i / 128.0) + 0.5));
      coarse_sin[i] = $rtoi($floor(16384.0 * $sin(2.0 * 3.14159265358979323846 * i / 128.0) + 0.5));
    end
    foreach (fine_cos[f]) begin
      fine_cos[f] = $rtoi($floor(16384.0 * $cos(2.0 * 3.14159265358979323846 * f / 8192.0) + 0.5));
      fine_sin[f] = $rtoi($floor(16384.0 * $sin(2.0 * 3.14159265358979323846 * f / 8192.0) + 0.5));
    end
    reset();
  endfunction

  function void reset();
    measured = 1'b0;
    previous_mode = MODE_2K;
    previous_offset = 0;
    previous.delete();
    quadrant = 0;
    quadrant_valid = 1'b0;
  endfunction

  // Angle of 2 pi / 2^16 per LSB to a 14-bit cosine and sine
  function void sincos(int angle, output longint cosine, output longint sine);
    int rounded;
    longint c;
    longint s;
    longint swap;
    rounded = ((angle + 4) & 'hFFFF) >> 3;
    c = coarse_cos[(rounded>>6)%32];
    s = coarse_sin[(rounded>>6)%32];
    repeat (rounded >> 11) begin
      swap = c;
      c = -s;
      s = swap;
    end
    cosine = (c * fine_cos[rounded%64] - s * fine_sin[rounded%64] + 8192) >>> 14;
    sine   = (s * fine_cos[rounded%64] + c * fine_sin[rounded%64] + 8192) >>> 14;
  endfunction

  function cplx18_t rot(cplx18_t value, longint cosine, longint sine, output bit saturated);
    cplx18_t result;
    int count;
    count = 0;
    result.re = MANT_W'(vb_numeric::saturate((longint'(value.re) * cosine - longint'(value.im) *
                                              sine + 8192) >>> 14, MANT_W, count));
    result.im = MANT_W'(vb_numeric::saturate((longint'(value.re) * sine + longint'(value.im) *
                                              cosine + 8192) >>> 14, MANT_W, count));
    saturated = (count != 0);
    return result;
  endfunction

  function void normalize_all(vb_carrier_map map, cplx18_t spectrum[], int exponent, int ref_scale,
                              output cplx18_t values[], output bit saturated[]);
    values = new[map.carrier_count];
    saturated = new[map.carrier_count];
    foreach (values[k]) begin
      values[k] = vb_numeric::normalize(spectrum[map.bin_of(k)], exponent, ref_scale, saturated[k]);
    end
  endfunction

  // Measurement of one spectrum (indexed by bin) against the previous measured symbol
  function void measure(fft_mode_e mode, int win_offset, int desc_phase, int exponent,
                        int ref_scale, cplx18_t spectrum[]);
    vb_carrier_map map;
    cplx18_t values[];
    bit saturated[];
    cplx18_t rotated;
    bit rotation_saturated;
    longint step;
    longint ramp;
    longint cosine;
    longint sine;
    longint z_re;
    longint z_im;
    longint cpe[2];
    longint upper[2];
    longint lower[2];
    longint tps_sum;
    longint cfo[CFO_METRICS][2];
    longint coherent[SP_PHASES][2];
    longint g_re;
    longint g_im;
    longint turned;
    longint both;
    int centre;
    int pilot;

    map = new(mode, continual_table, tps_table);
    normalize_all(map, spectrum, exponent, ref_scale, values, saturated);
    centre = (map.carrier_count - 1) / 2;
    step = ((longint'((win_offset - previous_offset) & 'h1FFF)) * (65536 / map.fft_size)) & 'hFFFF;
    prev_valid = measured && previous_mode == mode;

    // energies per scattered-pilot phase
    foreach (energy[p]) energy[p] = 0;
    foreach (values[k]) begin
      if (k % GRID_STEP == 0) begin
        energy[(k%SP_SPACING)/SP_STEP] += (longint'(values[k].re) * values[k].re +
                                           longint'(values[k].im) * values[k].im + 4096) >>> 13;
      end
    end
    phase_best = 0;
    for (int p = 1; p < SP_PHASES; p++) if (energy[p] > energy[phase_best]) phase_best = p;
    phase_mismatch = (phase_best != desc_phase);

    // coherent pilot correlation, each grid carrier against the one 12 below
    foreach (coherent[p]) coherent[p] = '{0, 0};
    foreach (values[k]) begin
      if (k % GRID_STEP == 0 && k >= SP_SPACING) begin
        g_re = (longint'(values[k].re) * values[k-SP_SPACING].re +
                longint'(values[k].im) * values[k-SP_SPACING].im + 4096) >>> 13;
        g_im = (longint'(values[k].im) * values[k-SP_SPACING].re -
                longint'(values[k].re) * values[k-SP_SPACING].im + 4096) >>> 13;
        if (reference[k] ^ reference[k-SP_SPACING]) begin
          g_re = -g_re;
          g_im = -g_im;
        end
        coherent[(k%SP_SPACING)/SP_STEP][0] += g_re;
        coherent[(k%SP_SPACING)/SP_STEP][1] += g_im;
      end
    end
    foreach (coherent[p]) begin
      coherent_re[p] = COHERENT_W'(coherent[p][0]);
      coherent_im[p] = COHERENT_W'(coherent[p][1]);
    end

    // differential sums, previous value turned by the window-move ramp
    cpe = '{0, 0};
    upper = '{0, 0};
    lower = '{0, 0};
    tps_sum = 0;
    foreach (cfo[j]) cfo[j] = '{0, 0};
    votes = 0;
    pilots = 0;
    foreach (values[k]) if (map.is_continual[k]) pilots++;
    if (prev_valid) begin
      foreach (values[k]) begin
        ramp = (longint'(k - centre) * step) & 'hFFFF;
        sincos(int'(ramp), cosine, sine);
        rotated = rot(previous[k], cosine, sine, rotation_saturated);
        z_re = (longint'(values[k].re) * rotated.re + longint'(values[k].im) * rotated.im + 4096)
            >>> 13;
        z_im = (longint'(values[k].im) * rotated.re - longint'(values[k].re) * rotated.im + 4096)
            >>> 13;
        if (map.is_continual[k]) begin
          cpe[0] += z_re;
          cpe[1] += z_im;
          // Vote of the pilot, its product turned by the last quadrant
          case (quadrant)
            1: turned = z_im;
            2: turned = -z_re;
            3: turned = -z_im;
            default: turned = z_re;
          endcase
          both = ((longint'(values[k].re) * values[k].re + longint'(values[k].im) * values[k].im +
                   4096) >>> 13) + ((longint'(rotated.re) * rotated.re +
                                     longint'(rotated.im) * rotated.im + 4096) >>> 13);
          if (4 * turned > both) votes++;
          if (k > centre) begin
            upper[0] += z_re;
            upper[1] += z_im;
          end
          if (k < centre) begin
            lower[0] += z_re;
            lower[1] += z_im;
          end
        end else if (map.is_tps[k]) begin
          tps_sum += z_re;
        end
        for (int j = 0; j < CFO_METRICS; j++) begin
          pilot = k - (j - CFO_SEARCH);
          if (pilot >= 0 && pilot < map.carrier_count && map.is_continual[pilot]) begin
            cfo[j][0] += z_re;
            cfo[j][1] += z_im;
          end
        end
      end
    end

    cpe_re = 32'(cpe[0]);
    cpe_im = 32'(cpe[1]);
    tps_metric = 32'(tps_sum);
    half_product(32'(upper[0]), 32'(upper[1]), 32'(lower[0]), 32'(lower[1]));
    foreach (cfo_metric[j])
    cfo_metric[j] = 32'(magnitude(32'(cfo[j][0])) + magnitude(32'(cfo[j][1])));
    quality = int'(magnitude(cpe_re) + magnitude(cpe_im));

    // Votes count only on a quadrant from a measurement with a previous symbol
    votes_valid = prev_valid && quadrant_valid;
    if (magnitude(cpe_re) >= magnitude(cpe_im)) quadrant = (cpe_re < 0) ? 2 : 0;
    else quadrant = (cpe_im < 0) ? 3 : 1;
    quadrant_valid = prev_valid;

    measured = 1'b1;
    previous_mode = mode;
    previous_offset = win_offset;
    previous = values;
  endfunction

  static function longint magnitude(logic signed [31:0] value);
    return (value < 0) ? -longint'(value) : longint'(value);
  endfunction

  // Upper half times the conjugate of the lower, both scaled into 16 bits first
  function void half_product(logic signed [31:0] upper_re, logic signed [31:0] upper_im,
                             logic signed [31:0] lower_re, logic signed [31:0] lower_im);
    longint bits;
    int shift;
    longint u_re;
    longint u_im;
    longint l_re;
    longint l_im;
    bits  = magnitude(upper_re) | magnitude(upper_im) | magnitude(lower_re) | magnitude(lower_im);
    shift = 0;
    while ((bits >> (shift + 15)) != 0) shift++;
    u_re = longint'(upper_re) >>> shift;
    u_im = longint'(upper_im) >>> shift;
    l_re = longint'(lower_re) >>> shift;
    l_im = longint'(lower_im) >>> shift;
    slope_re = 32'((u_re * l_re + u_im * l_im + 1) >>> 1);
    slope_im = 32'((u_im * l_re - u_re * l_im + 1) >>> 1);
  endfunction

  // Data extraction gives every active carrier, pilot extraction the grid pilots. A data
  // extraction reports sat_count (every active carrier), a pilot extraction grid_sat_count
  // (the grid carriers it walks).
  function void extract(fft_mode_e mode, int ext_phase, int cpe, int exponent, int ref_scale,
                        cplx18_t spectrum[], output cplx18_t data[], output grid_pilot_t pilots[$],
                        output int sat_count);
    vb_carrier_map map;
    cplx18_t values[];
    bit saturated[];
    bit rotation_saturated;
    longint cosine;
    longint sine;
    grid_pilot_t pilot;
    int count;

    map = new(mode, continual_table, tps_table);
    normalize_all(map, spectrum, exponent, ref_scale, values, saturated);
    data = new[map.carrier_count];
    pilots.delete();
    sat_count = 0;
    grid_sat_count = 0;
    foreach (values[k]) begin
      longint angle;
      angle = (-(longint'(cpe) << 12) - longint'(k - (map.carrier_count - 1) / 2) * longint'(ramp))
          & 64'hFFF_FFFF;
      sincos(int'(angle >> 12), cosine, sine);
      data[k] = rot(values[k], cosine, sine, rotation_saturated);
      if (saturated[k] || rotation_saturated) begin
        sat_count++;
        if (k % GRID_STEP == 0) grid_sat_count++;
      end
      if (k % GRID_STEP == 0 && (map.is_scattered(k, ext_phase) || map.is_continual[k])) begin
        count = 0;
        pilot.grid = GRID_W'(k / GRID_STEP);
        pilot.scattered = map.is_scattered(k, ext_phase);
        pilot.continual = map.is_continual[k];
        pilot.value = vb_numeric::pilot_ls(data[k], reference[k], count);
        pilots.push_back(pilot);
      end
    end
  endfunction

endclass
