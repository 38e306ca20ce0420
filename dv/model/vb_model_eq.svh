// Equalizer: combining, quotient, reliability, decisions, noise and MER
class vb_eq_model;

  localparam longint WEIGHT_ONE = 1 << 16;
  localparam longint LOG_NOISE_INIT = 5120;
  localparam longint REL_GAIN = 1541;
  localparam longint MER_GAIN = 12330;
  localparam int NOISE_CORR_LAST = 159;
  localparam longint NOISE_MAX = (longint'(1) << 48) - 1;

  typedef logic signed [127:0] wide_t;

  int branches;
  int recip_seed[128];
  int log2_frac[128];
  longint noise[MAX_BRANCHES];
  bit noise_valid;

  // Estimate exponent and lock-quality decision of each branch, taken at
  // the start of a job
  int est_exp[MAX_BRANCHES];
  bit branch_ok[MAX_BRANCHES];

  // Results of the last job. A first pass gives every active carrier, with
  // its kind and the estimate on the carrier scale.
  out_carrier_t outputs[$];
  int carriers[$];
  carrier_kind_e kinds[$];
  cplx18_t scaled[MAX_BRANCHES][$];
  int mer;
  longint dec_err;

  function new(int branches);
    this.branches = branches;
    foreach (recip_seed[i]) begin
      recip_seed[i] = $rtoi($floor(65536.0 / (1.0 + (real'(i) + 0.5) / 128.0) + 0.5));
      log2_frac[i]  = $rtoi($floor(256.0 * $ln(1.0 + (real'(i) + 0.5) / 128.0) / $ln(2.0) + 0.5));
    end
    foreach (est_exp[b]) est_exp[b] = 0;
    foreach (branch_ok[b]) branch_ok[b] = 1'b1;
    clear();
  endfunction

  // Estimate word to the carrier scale, value * 2^exponent
  static function logic signed [MANT_W-1:0] scale_estimate(longint value, int exponent);
    longint scaled;
    int shift;
    if (exponent < 0) begin
      shift  = (-exponent > 40) ? 40 : -exponent;
      scaled = (value + (longint'(1) <<< (shift - 1))) >>> shift;
    end else begin
      shift  = (exponent > 40) ? 40 : exponent;
      scaled = value <<< shift;
    end
    return MANT_W'(saturate(scaled, (1 << 17) - 1));
  endfunction

  function void clear();
    noise_valid = 1'b0;
    foreach (noise[b]) noise[b] = 0;
  endfunction

  static function int leading_one(longint value);
    for (int e = 63; e >= 0; e--) if (value[e]) return e;
    return -1;
  endfunction

  // About 2^31 / M for a mantissa in [2^15, 2^16)
  function longint recip(longint mantissa);
    longint seed;
    longint correction;
    seed = recip_seed[(mantissa>>8)&127];
    correction = ((longint'(1) << 32) - mantissa * seed + (1 << 14)) >>> 15;
    return (seed * correction + (1 << 15)) >>> 16;
  endfunction

  // log2 with 256 LSB per octave
  function longint log2_fixed(longint value);
    int e;
    int fraction;
    if (value == 0) return 0;
    e = leading_one(value);
    fraction = (e >= 7) ? int'((value >> (e - 7)) & 127) : int'((value << (7 - e)) & 127);
    return 256 * e + log2_frac[fraction];
  endfunction

  static function longint saturate(longint value, longint limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  static function longint saturate_wide(wide_t value, longint limit);
    if (value > wide_t'(limit)) return limit;
    if (value < -wide_t'(limit)) return -limit;
    return longint'(value);
  endfunction

  static function longint slice(longint value, int constellation);
    longint magnitude;
    longint level;
    magnitude = (value < 0) ? -value : value;
    case (constellation)
      0: level = 362;
      1: level = (magnitude >= 324) ? 486 : 162;
      default: begin
        level = 79;
        if (magnitude >= 158) level = 237;
        if (magnitude >= 316) level = 395;
        if (magnitude >= 474) level = 553;
      end
    endcase
    return (value < 0) ? -level : level;
  endfunction

  function void prepare(fft_mode_e mode, output longint weights[MAX_BRANCHES],
                        output longint log_noise);
    longint count_log;
    longint total;
    longint mantissa;
    longint part;
    int zeros;
    count_log  = (mode == MODE_8K) ? 3216 : 2704;
    weights[1] = 0;
    if (branches == 2 && branch_ok[0] != branch_ok[1]) begin
      int live = branch_ok[0] ? 0 : 1;
      weights[live]   = WEIGHT_ONE;
      weights[1-live] = 0;
      log_noise = noise_valid ? log2_fixed(noise[live]) - count_log : LOG_NOISE_INIT;
    end else if (!noise_valid) begin
      weights[0] = (branches == 1) ? WEIGHT_ONE : WEIGHT_ONE / 2;
      weights[1] = WEIGHT_ONE / 2;
      log_noise  = LOG_NOISE_INIT;
    end else if (branches == 1) begin
      weights[0] = WEIGHT_ONE;
      log_noise  = log2_fixed(noise[0]) - count_log;
    end else begin
      total = noise[0] + noise[1];
      zeros = 48 - leading_one(total);
      mantissa = (total << zeros) >> 33;
      part = (noise[1] << zeros) >> 33;
      weights[0] = (part * recip(mantissa) + (1 << 14)) >>> 15;
      if (weights[0] > WEIGHT_ONE) weights[0] = WEIGHT_ONE;
      weights[1] = WEIGHT_ONE - weights[0];
      log_noise  = log2_fixed(noise[0]) + log2_fixed(weights[0]) - 4096 - count_log;
    end
  endfunction

  // One job; h and y per branch and carrier, carrier order
  function void equalize(vb_carrier_map map, int phase, int constellation, bit final_pass,
                         int avg_shift, cplx18_t h[MAX_BRANCHES][], cplx18_t y[MAX_BRANCHES][]);
    longint weights[MAX_BRANCHES];
    longint log_noise;
    longint g_re;
    longint g_im;
    longint den;
    wide_t num_re;
    wide_t num_im;
    longint mantissa;
    longint inverse;
    longint norm_re;
    longint norm_im;
    longint z_re;
    longint z_im;
    longint x_re;
    longint x_im;
    longint product;
    longint p_re;
    longint p_im;
    longint e_re;
    longint e_im;
    longint signal;
    longint error;
    longint noise_sums[MAX_BRANCHES];
    longint measured;
    longint offset;
    longint ratio;
    longint gain;
    wide_t corrected;
    int index;
    out_carrier_t point;
    cplx18_t hk[MAX_BRANCHES];
    carrier_kind_e kind;
    int zeros;
    int data_index;

    if (constellation == 3) constellation = 2;
    prepare(map.mode, weights, log_noise);
    outputs.delete();
    carriers.delete();
    kinds.delete();
    foreach (scaled[b]) scaled[b].delete();
    signal = 0;
    error  = 0;
    dec_err = 0;
    foreach (noise_sums[b]) noise_sums[b] = 0;
    data_index = 0;

    for (int k = 0; k < map.carrier_count; k++) begin
      kind = carrier_kind_e'(map.kind(k, phase));
      if (kind != CARRIER_DATA && final_pass) continue;

      // estimate scale
      for (int b = 0; b < branches; b++) begin
        hk[b].re = scale_estimate(longint'(h[b][k].re), est_exp[b]);
        hk[b].im = scale_estimate(longint'(h[b][k].im), est_exp[b]);
        if (!final_pass) scaled[b].push_back(hk[b]);
      end
      kinds.push_back(kind);

      // combining
      den = 0;
      num_re = 0;
      num_im = 0;
      for (int b = 0; b < branches; b++) begin
        g_re = (weights[b] * hk[b].re + (1 << 15)) >>> 16;
        g_im = (weights[b] * hk[b].im + (1 << 15)) >>> 16;
        den += g_re * hk[b].re + g_im * hk[b].im;
        num_re += wide_t'(g_re * y[b][k].re + g_im * y[b][k].im);
        num_im += wide_t'(g_re * y[b][k].im - g_im * y[b][k].re);
      end

      // quotient
      if (den == 0) begin
        z_re = 0;
        z_im = 0;
      end else begin
        zeros = 36 - leading_one(den);
        mantissa = (den << zeros) >> 21;
        inverse = recip(mantissa);
        norm_re = saturate_wide(((num_re <<< zeros) + (1 << 20)) >>> 21, (1 << 19) - 1);
        norm_im = saturate_wide(((num_im <<< zeros) + (1 << 20)) >>> 21, (1 << 19) - 1);
        z_re = saturate((norm_re * inverse + (1 << 21)) >>> 22, 2047);
        z_im = saturate((norm_im * inverse + (1 << 21)) >>> 22, 2047);
      end

      // reliability and decision
      product = (log2_fixed(den) - log_noise) * REL_GAIN;
      point.reliability = (product < 0) ? 8'd0 : (((product + (1 << 15)) >>> 16) > 255) ? 8'd255 :
          REL_W'((product + (1 << 15)) >>> 16);
      x_re = slice(z_re, constellation);
      x_im = slice(z_im, constellation);
      point.i = OUT_W'(final_pass ? z_re : x_re);
      point.q = OUT_W'(final_pass ? z_im : x_im);
      outputs.push_back(point);
      carriers.push_back(k);
      data_index++;

      // statistics
      signal += x_re * x_re + x_im * x_im;
      error += (z_re - x_re) * (z_re - x_re) + (z_im - x_im) * (z_im - x_im);
      if (kind == CARRIER_DATA)
        dec_err += (z_re - x_re) * (z_re - x_re) + (z_im - x_im) * (z_im - x_im);
      for (int b = 0; b < branches; b++) begin
        p_re = hk[b].re * x_re - hk[b].im * x_im;
        p_im = hk[b].re * x_im + hk[b].im * x_re;
        e_re = saturate(y[b][k].re - ((p_re + 256) >>> 9), (1 << 17) - 1);
        e_im = saturate(y[b][k].im - ((p_im + 256) >>> 9), (1 << 17) - 1);
        noise_sums[b] += e_re * e_re + e_im * e_im;
      end
    end

    // MER ratio, decision-error correction, noise update
    if (final_pass) begin
      ratio = log2_fixed(signal) - log2_fixed((error == 0) ? 1 : error);
      index = (ratio < 0) ? 0 : int'(ratio >>> 4);
      if (index > NOISE_CORR_LAST) index = NOISE_CORR_LAST;
      // The rows are constants of the specification, taken from the generated package
      case (constellation)
        0: gain = longint'(vb_eq_tables_pkg::NOISE_CORR_QPSK[index]);
        1: gain = longint'(vb_eq_tables_pkg::NOISE_CORR_QAM16[index]);
        default: gain = longint'(vb_eq_tables_pkg::NOISE_CORR_QAM64[index]);
      endcase
      for (int b = 0; b < branches; b++) begin
        corrected = (wide_t'(noise_sums[b]) * wide_t'(gain) + wide_t'(1 << 11)) >>> 12;
        measured = (corrected > wide_t'(NOISE_MAX)) ? NOISE_MAX : longint'(corrected);
        if (noise_valid) begin
          offset   = (avg_shift == 0) ? 0 : longint'(1) << (avg_shift - 1);
          noise[b] = noise[b] + ((measured - noise[b] + offset) >>> avg_shift);
        end else begin
          noise[b] = measured;
        end
        if (noise[b] < 1) noise[b] = 1;
      end
      noise_valid = 1'b1;
      product = ratio * MER_GAIN;
      mer = (product < 0) ? 0 : (((product + (1 << 15)) >>> 16) > 65535) ? 65535 :
          int'((product + (1 << 15)) >>> 16);
    end
  endfunction

endclass
