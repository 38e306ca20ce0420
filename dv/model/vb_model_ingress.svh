// Front end of one branch: Farrow resampler, then the carrier-offset derotator
class vb_ingress_model;

  localparam longint ONE = longint'(1) << 30;
  localparam longint RECIP_SIX = 43691;
  localparam int SAMPLE_MAX = 2047;

  int sine[1024];
  longint history_re[4];
  longint history_im[4];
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

  // Lagrange cubic through x(-1) .. x(2) at the 16-bit fraction mu, six times scale
  static function longint lagrange(longint x[4], longint mu);
    longint a3;
    longint a2;
    longint a1;
    longint a0;
    longint h2;
    longint h1;
    longint h0;
    a3 = -x[0] + 3 * x[1] - 3 * x[2] + x[3];
    a2 = 3 * x[0] - 6 * x[1] + 3 * x[2];
    a1 = -2 * x[0] - 3 * x[1] + 6 * x[2] - x[3];
    a0 = 6 * x[1];
    h2 = (a2 * 65536 + 32768 + a3 * mu) >>> 16;
    h1 = (a1 * 65536 + 32768 + h2 * mu) >>> 16;
    h0 = (a0 * 65536 + 32768 + h1 * mu) >>> 16;
    return clip((h0 * RECIP_SIX + (1 << 17)) >>> 18);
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

  // One accepted input gives zero, one or two corrected samples
  function void push(cplx12_t sample, int cfo, longint sfo, ref cplx12_t outputs[$]);
    longint step;
    longint mu;
    for (int n = 0; n < 3; n++) begin
      history_re[n] = history_re[n+1];
      history_im[n] = history_im[n+1];
    end
    history_re[3] = sample.re;
    history_im[3] = sample.im;
    position -= ONE;
    step = ONE - sfo;
    repeat (2) begin
      if (position < ONE) begin
        mu = (position >> 14) & 'hFFFF;
        outputs.push_back(derotate(lagrange(history_re, mu), lagrange(history_im, mu), cfo));
        position += step;
      end
    end
  endfunction

endclass
