// Front end of one branch: Farrow resampler, then the carrier-offset derotator
class vb_ingress_model;

  localparam longint ONE = longint'(1) << 30;
  localparam int SAMPLE_MAX = 2047;
  localparam int TAPS = 8;

  // Branch-filter coefficients C[d][k] of the eight-tap kernel, units of 2^-12
  localparam int KERNEL[4][4] = '{
      '{2572, -768, 368, -180},
      '{5111, -485, 128, -38},
      '{-2132, 3147, -1531, 753},
      '{-4101, 1967, -522, 154}
  };

  int sine[1024];

  // history[k + 3] is x(k), x(4) the newest
  longint history_re[TAPS];
  longint history_im[TAPS];
  longint position;
  longint phase;

  function new();
    foreach (sine[i]) begin
      sine[i] = $rtoi(
          $floor(32767.0 * $sin(3.14159265358979323846 / 2.0 * (real'(i) + 0.5) / 1024.0) + 0.5));
    end
    reset();
  endfunction

  function void reset();
    foreach (history_re[n]) begin
      history_re[n] = 0;
      history_im[n] = 0;
    end
    position = ONE;
    phase = 0;
  endfunction

  static function longint clip(longint value);
    if (value > SAMPLE_MAX) return SAMPLE_MAX;
    if (value < -SAMPLE_MAX) return -SAMPLE_MAX;
    return value;
  endfunction

  // Cubic in t = mu - 1/2 over x(-3) .. x(4), with pair sums for the even
  // branch filters and pair differences for the odd ones
  static function longint kernel(longint x[TAPS], longint mu);
    longint pair;
    longint v[4];
    longint t;
    longint h2;
    longint h1;
    for (int d = 0; d < 4; d++) begin
      v[d] = 0;
      for (int k = 0; k < 4; k++) begin
        pair = (d % 2 == 0) ? x[4+k] + x[3-k] : x[4+k] - x[3-k];
        v[d] += longint'(KERNEL[d][k]) * pair;
      end
      v[d] = (v[d] + (1 << 7)) >>> 8;
    end
    t  = mu - (1 << 15);
    h2 = (v[2] * 65536 + 32768 + v[3] * t) >>> 16;
    h1 = (v[1] * 65536 + 32768 + h2 * t) >>> 16;
    return clip((v[0] * 65536 + (1 << 19) + h1 * t) >>> 20);
  endfunction

  function cplx12_t derotate(longint re, longint im, int cfo);
    int quadrant;
    int index;
    longint c;
    longint s;
    cplx12_t result;
    quadrant = int'(phase >> 22);
    index = int'((phase >> 12) & 1023);
    case (quadrant)
      0: {c, s} = {longint'(sine[1023-index]), longint'(sine[index])};
      1: {c, s} = {-longint'(sine[index]), longint'(sine[1023-index])};
      2: {c, s} = {-longint'(sine[1023-index]), -longint'(sine[index])};
      default: {c, s} = {longint'(sine[index]), -longint'(sine[1023-index])};
    endcase
    result.re = SAMPLE_W'(clip((re * c + im * s + (1 << 14)) >>> 15));
    result.im = SAMPLE_W'(clip((im * c - re * s + (1 << 14)) >>> 15));
    phase = (phase + longint'(cfo)) & 'hFF_FFFF;
    return result;
  endfunction

  // Resampler alone: one accepted input gives zero, one or two outputs
  // before the derotator
  function void resample(cplx12_t sample, longint sfo, ref longint out_re[$],
                         ref longint out_im[$]);
    longint step;
    longint mu;
    for (int n = 0; n < TAPS - 1; n++) begin
      history_re[n] = history_re[n+1];
      history_im[n] = history_im[n+1];
    end
    history_re[TAPS-1] = sample.re;
    history_im[TAPS-1] = sample.im;
    position -= ONE;
    step = ONE - sfo;
    repeat (2) begin
      if (position < ONE) begin
        mu = (position >> 14) & 'hFFFF;
        out_re.push_back(kernel(history_re, mu));
        out_im.push_back(kernel(history_im, mu));
        position += step;
      end
    end
  endfunction

  // One accepted input gives zero, one or two corrected samples
  function void push(cplx12_t sample, int cfo, longint sfo, ref cplx12_t outputs[$]);
    longint step;
    longint mu;
    for (int n = 0; n < TAPS - 1; n++) begin
      history_re[n] = history_re[n+1];
      history_im[n] = history_im[n+1];
    end
    history_re[TAPS-1] = sample.re;
    history_im[TAPS-1] = sample.im;
    position -= ONE;
    step = ONE - sfo;
    repeat (2) begin
      if (position < ONE) begin
        mu = (position >> 14) & 'hFFFF;
        outputs.push_back(derotate(kernel(history_re, mu), kernel(history_im, mu), cfo));
        position += step;
      end
    end
  endfunction

endclass
