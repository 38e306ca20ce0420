// Multipath, Doppler, sampling and carrier offset, AWGN and 12-bit ADC
class vb_channel;

  rand int unsigned tap_count;
  rand int unsigned doppler_micro;
  rand int          cfo_micro;
  rand int          ppm_milli;
  rand int unsigned start_micro;
  rand int unsigned snr_centi;
  rand bit          noise_on;
  rand bit          pre_echo;

  // Limits that tests narrow before randomize()
  int unsigned      tap_limit           = 6;
  int unsigned      doppler_limit_micro = 80_000;
  int               cfo_limit_micro     = 8_000_000;
  int               ppm_limit_milli     = 100_000;
  int unsigned      snr_low_centi       = 1000;
  int unsigned      snr_high_centi      = 3000;
  int               max_delay           = 256;
  int               sinusoids           = 8;

  constraint c_taps {tap_count inside {[1 : tap_limit]};}
  constraint c_doppler {doppler_micro <= doppler_limit_micro;}
  constraint c_cfo {cfo_micro inside {[-cfo_limit_micro : cfo_limit_micro]};}
  constraint c_ppm {ppm_milli inside {[-ppm_limit_milli : ppm_limit_milli]};}
  constraint c_start {start_micro < 1_000_000;}
  constraint c_snr {snr_centi inside {[snr_low_centi : snr_high_centi]};}

  int fft_size = FFT_N_MAX;
  int delays[];
  real gain_re[];
  real gain_im[];
  real angles[][];
  real phases[][];
  real doppler;
  real cfo;
  real cfo_phase;
  real ppm;
  real start_time;
  real snr_db;
  bit noise;
  real adc_gain = 32768.0;

  // Phase step of each tap between transmitted symbols, for a channel that is
  // constant within every symbol. The sample of symbol s through tap t turns
  // by s * step_degrees[t], so a window free of ISI sees exactly the channel
  // of its own symbol.
  real step_degrees[];
  int symbol_period = 0;

  // Amplitude of every path for transmitted symbol s, on the same symbol
  // clock as step_degrees, for a fade that is constant within each symbol.
  // Symbols past the end keep unit amplitude.
  real symbol_gain[];

  // Gain in front of the ADC for each block of level_period received samples,
  // which scales signal and noise alike. Samples past the end keep unit gain.
  real input_level[];
  int level_period = 0;

  int adc_max = 2047;
  int adc_min = -2048;
  int resample_half = 16;
  real resample_beta = 8.0;
  real kaiser_norm = 0.0;
  int clip_count;

  static function real uniform();
    return (real'($urandom) + 0.5) / 4294967296.0;
  endfunction

  static function real gaussian();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(2.0 * PI * uniform());
  endfunction

  // Taps from the randomized scalars, strongest path first
  function void post_randomize();
    int  relative [];
    real amplitude[];
    real total;
    real phase;
    int  earliest;

    relative = new[tap_count];
    amplitude = new[tap_count];
    relative[0] = 0;
    amplitude[0] = 1.0;
    for (int t = 1; t < int'(tap_count); t++) begin
      relative[t] = pre_echo ? $urandom_range(max_delay - 1 + max_delay / 4, 0) - max_delay / 4 :
          $urandom_range(max_delay - 1, 1);
      amplitude[t] = 10.0 ** (-20.0 * uniform() / 20.0);
    end
    earliest = 0;
    total = 0.0;
    foreach (relative[t]) begin
      if (relative[t] < earliest) earliest = relative[t];
      total += amplitude[t] * amplitude[t];
    end

    delays  = new[tap_count];
    gain_re = new[tap_count];
    gain_im = new[tap_count];
    angles  = new[tap_count];
    phases  = new[tap_count];
    foreach (delays[t]) begin
      delays[t] = relative[t] - earliest;
      phase = 2.0 * PI * uniform();
      gain_re[t] = amplitude[t] / $sqrt(total) * $cos(phase);
      gain_im[t] = amplitude[t] / $sqrt(total) * $sin(phase);
      angles[t] = new[sinusoids];
      phases[t] = new[sinusoids];
      for (int m = 0; m < sinusoids; m++) begin
        angles[t][m] = 2.0 * PI * uniform();
        phases[t][m] = 2.0 * PI * uniform();
      end
    end

    doppler = real'(doppler_micro) * 1e-6;
    cfo = real'(cfo_micro) * 1e-6;
    cfo_phase = 2.0 * PI * uniform();
    ppm = real'(ppm_milli) * 1e-3;
    start_time = real'(start_micro) * 1e-6;
    snr_db = real'(snr_centi) * 1e-2;
    noise = noise_on;
  endfunction

  // New carrier and sampling offsets and a new resampler start on the same
  // paths, as after the tuner has been retuned or the signal has come back
  function void retune(int cfo_micro, int ppm_milli, int start_micro);
    this.cfo_micro = cfo_micro;
    this.ppm_milli = ppm_milli;
    this.start_micro = start_micro;
    cfo = real'(cfo_micro) * 1e-6;
    cfo_phase = 2.0 * PI * uniform();
    ppm = real'(ppm_milli) * 1e-3;
    start_time = real'(start_micro) * 1e-6;
  endfunction

  // Fixed channels of the corner cases, main path at delay 64, no offsets or noise
  function void set_corner(string name, fft_mode_e mode);
    int  relative  [$];
    real powers_db [$];
    real total;
    real amplitude;
    real phase;
    int  count;
    int  paths;

    fft_size = (mode == MODE_8K) ? FFT_N_MAX : (1 << FFT_LOG2_2K);
    doppler = 0.0;
    paths = 0;
    case (name)
      "close_echoes": begin
        relative  = '{0, 1, 40};
        powers_db = '{0.0, -1.0, -6.0};
      end
      "wrapped_pre_echo": begin
        relative  = '{0, -48, 100};
        powers_db = '{0.0, -3.0, -10.0};
      end
      "long_echo": begin
        relative = '{0, 1000 * fft_size / 8192};
        powers_db = '{0.0, 0.0};
        doppler = 0.05;
        paths = 8;
      end
      "late_echo": begin
        relative  = '{0, 1500 * fft_size / 8192};
        powers_db = '{0.0, -3.0};
      end
      default: $fatal(1, "vb_channel: unknown corner channel %s", name);
    endcase

    count = relative.size();
    total = 0.0;
    foreach (powers_db[t]) total += (10.0 ** (powers_db[t] / 20.0)) ** 2;
    delays  = new[count];
    gain_re = new[count];
    gain_im = new[count];
    angles  = new[count];
    phases  = new[count];
    foreach (delays[t]) begin
      delays[t] = 64 + relative[t];
      amplitude = (10.0 ** (powers_db[t] / 20.0)) / $sqrt(total);
      phase = 2.0 * PI * real'(t) / real'(count + 1);
      gain_re[t] = amplitude * $cos(phase);
      gain_im[t] = amplitude * $sin(phase);
      angles[t] = new[paths];
      phases[t] = new[paths];
      for (int m = 0; m < paths; m++) begin
        angles[t][m] = 2.0 * PI * (real'(m) + 0.5 * real'(t)) / real'(paths);
      end
      for (int m = 0; m < paths; m++) phases[t][m] = angles[t][paths-1-m];
    end
    cfo = 0.0;
    cfo_phase = 0.0;
    ppm = 0.0;
    start_time = 0.0;
    noise = 1'b0;
    adc_gain = (mode == MODE_8K) ? 32768.0 : 16384.0;
  endfunction

  // Frequency response per FFT bin at a transmitter time, offsets excluded
  function void response(real time_index, output real re[], output real im[]);
    real gr;
    real gi;
    real angle;
    re = new[fft_size];
    im = new[fft_size];
    foreach (re[b]) begin
      re[b] = 0.0;
      im[b] = 0.0;
    end
    foreach (delays[t]) begin
      tap_gain(t, time_index, gr, gi);
      foreach (re[b]) begin
        angle = -2.0 * PI * real'(b) * real'(delays[t]) / real'(fft_size);
        re[b] += gr * $cos(angle) - gi * $sin(angle);
        im[b] += gr * $sin(angle) + gi * $cos(angle);
      end
    end
  endfunction

  virtual function void tap_gain(int tap, real time_index, output real re, output real im);
    real step;
    real angle;
    real sum_re;
    real sum_im;
    if (doppler == 0.0 || angles[tap].size() == 0) begin
      re = gain_re[tap];
      im = gain_im[tap];
      return;
    end
    step   = 2.0 * PI * doppler / real'(fft_size);
    sum_re = 0.0;
    sum_im = 0.0;
    foreach (angles[tap][m]) begin
      angle = step * $cos(angles[tap][m]) * time_index + phases[tap][m];
      sum_re += $cos(angle);
      sum_im += $sin(angle);
    end
    re = (gain_re[tap] * sum_re - gain_im[tap] * sum_im) / $sqrt(real'(angles[tap].size()));
    im = (gain_re[tap] * sum_im + gain_im[tap] * sum_re) / $sqrt(real'(angles[tap].size()));
  endfunction

  function void faded(int symbol, inout real re, inout real im);
    if (symbol < 0 || symbol >= symbol_gain.size()) return;
    re *= symbol_gain[symbol];
    im *= symbol_gain[symbol];
  endfunction

  function void stepped(int tap, int symbol, inout real re, inout real im);
    real angle = real'(symbol) * step_degrees[tap] * PI / 180.0;
    real turned_re = re * $cos(angle) - im * $sin(angle);
    im = re * $sin(angle) + im * $cos(angle);
    re = turned_re;
  endfunction

  // Channel of transmitted symbol s at one FFT bin, offsets excluded, for a
  // channel without Doppler
  function void symbol_response(int symbol, int bin, output real re, output real im);
    real gr;
    real gi;
    real angle;
    re = 0.0;
    im = 0.0;
    foreach (delays[t]) begin
      gr = gain_re[t];
      gi = gain_im[t];
      if (t < step_degrees.size()) stepped(t, symbol, gr, gi);
      faded(symbol, gr, gi);
      angle = -2.0 * PI * real'(bin) * real'(delays[t]) / real'(fft_size);
      re += gr * $cos(angle) - gi * $sin(angle);
      im += gr * $sin(angle) + gi * $cos(angle);
    end
  endfunction

  static function real bessel_i0(real x);
    real sum;
    real term;
    sum  = 1.0;
    term = 1.0;
    for (int k = 1; k < 200; k++) begin
      term = term * (x / (2.0 * real'(k))) * (x / (2.0 * real'(k)));
      sum += term;
      if (term < sum * 1e-18) break;
    end
    return sum;
  endfunction

  function real kaiser(real offset);
    real ratio;
    if (offset >= real'(resample_half) || offset <= -real'(resample_half)) return 0.0;
    ratio = offset / real'(resample_half);
    return bessel_i0(resample_beta * $sqrt(1.0 - ratio * ratio)) / kaiser_norm;
  endfunction

  static function real sinc(real x);
    if (x == 0.0) return 1.0;
    return $sin(PI * x) / (PI * x);
  endfunction

  function int count_out(int count_in);
    return int'($floor((real'(count_in - 1) - start_time) / (1.0 + ppm * 1e-6))) + 1;
  endfunction

  // Everything ahead of the ADC, in units where a unit carrier reads 1 after a forward FFT
  function void propagate(input real in_re[$], input real in_im[$], output real out_re[],
                          output real out_im[]);
    real faded_re[];
    real faded_im[];
    real gr;
    real gi;
    real sample_time;
    real distance;
    real weight;
    real angle;
    real variance;
    real re;
    real im;
    int base;
    int index;
    int count;
    int shift;

    kaiser_norm = bessel_i0(resample_beta);

    // multipath
    faded_re = new[in_re.size()];
    faded_im = new[in_re.size()];
    foreach (faded_re[n]) begin
      faded_re[n] = 0.0;
      faded_im[n] = 0.0;
    end
    foreach (delays[t]) begin
      for (int n = delays[t]; n < in_re.size(); n++) begin
        tap_gain(t, real'(n), gr, gi);
        if (symbol_period > 0 && t < step_degrees.size())
          stepped(t, (n - delays[t]) / symbol_period, gr, gi);
        if (symbol_period > 0) faded((n - delays[t]) / symbol_period, gr, gi);
        faded_re[n] += gr * in_re[n-delays[t]] - gi * in_im[n-delays[t]];
        faded_im[n] += gr * in_im[n-delays[t]] + gi * in_re[n-delays[t]];
      end
    end

    // resampling
    count  = count_out(in_re.size());
    out_re = new[count];
    out_im = new[count];
    shift  = int'($floor(start_time));
    for (int m = 0; m < count; m++) begin
      sample_time = start_time + real'(m) * (1.0 + ppm * 1e-6);
      re = 0.0;
      im = 0.0;
      if (ppm == 0.0 && start_time == real'(shift)) begin
        if (m + shift < faded_re.size()) begin
          re = faded_re[m+shift];
          im = faded_im[m+shift];
        end
      end else begin
        base = int'($floor(sample_time));
        for (int offset = -resample_half + 1; offset <= resample_half; offset++) begin
          index = base + offset;
          if (index < 0 || index >= faded_re.size()) continue;
          distance = sample_time - real'(index);
          weight   = sinc(distance) * kaiser(distance);
          re += weight * faded_re[index];
          im += weight * faded_im[index];
        end
      end

      // carrier offset
      angle = 2.0 * PI * cfo * sample_time / real'(fft_size) + cfo_phase;
      out_re[m] = re * $cos(angle) - im * $sin(angle);
      out_im[m] = re * $sin(angle) + im * $cos(angle);
    end

    // noise
    if (noise) begin
      variance = (10.0 ** (-snr_db / 10.0)) / real'(fft_size);
      foreach (out_re[m]) begin
        out_re[m] += gaussian() * $sqrt(variance / 2.0);
        out_im[m] += gaussian() * $sqrt(variance / 2.0);
      end
    end
  endfunction

  // REF_SCALE that brings a unit carrier to the carrier scale of 2^13
  function int ref_scale();
    int exponent;
    exponent = $rtoi($floor($ln(adc_gain) / $ln(2.0) + 0.5));
    if (2.0 ** exponent != adc_gain)
      $fatal(1, "vb_channel: ADC gain %f is not a power of two", adc_gain);
    return 13 - exponent;
  endfunction

  function int quantize(real value);
    real rounded;
    rounded = $floor(value * adc_gain + 0.5);
    if (rounded > real'(adc_max)) begin
      clip_count++;
      return adc_max;
    end
    if (rounded < real'(adc_min)) begin
      clip_count++;
      return adc_min;
    end
    return int'(rounded);
  endfunction

  function void adc(input real re[], input real im[], output cplx12_t samples[]);
    real level;
    samples = new[re.size()];
    foreach (samples[n]) begin
      level = 1.0;
      if (level_period > 0 && n / level_period < input_level.size())
        level = input_level[n/level_period];
      samples[n].re = SAMPLE_W'(quantize(re[n] * level));
      samples[n].im = SAMPLE_W'(quantize(im[n] * level));
    end
  endfunction

endclass
