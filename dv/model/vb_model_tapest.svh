// Tap estimator: search, re-estimation, gain correction and tap vector
class vb_tapest_model;

  localparam int OP_SEARCH_GRID = 0;
  localparam int OP_SEARCH_FULL = 1;
  localparam int MAX_TAPS = 32;
  localparam int MAX_ITERATIONS = 48;
  localparam int KERNEL_HALF = 16;
  localparam int KERNEL_WORDS = 2 * KERNEL_HALF + 1;
  localparam int GAIN_WORDS = 64;
  localparam int GRID_SPAN_2K = 683;
  localparam int GRID_SPAN_8K = 2731;
  localparam longint MANT_MAX = (1 << (MANT_W - 1)) - 1;
  localparam int THRESH_SHIFT = 8;
  localparam int LSE_SHIFT = 32;
  localparam longint MEASURE_LIMIT = (1 << 18) - 1;
  localparam int LSE_BITS = 49;
  localparam int FALLBACK_SHIFT_2K = 32;
  localparam int FALLBACK_SHIFT_8K = 36;
  // Tap values sit at half the CIR's LS scale, so the kernel share shifts by 15
  localparam int RECIP_LOG2 = 33;
  localparam int SHARE_SHIFT = 15;

  localparam int STOP_NO_CANDIDATE = 0;
  localparam int STOP_TAP_CAP = 1;
  localparam int STOP_LSE = 2;
  localparam int STOP_ITER_CAP = 3;

  // Both transform-memory sets, natural order
  cplx18_t memory[2][FFT_N_MAX];

  // Held list and the operation that filled it
  int tap_delay[$];
  cplx18_t tap_value[$];
  bit from_grid;
  int list_exp;
  // Set by a grid search that committed taps. The caller clears it when that
  // search falls back, so it marks the list that the grid estimate was built from.
  bit estimate;
  // Set by a grid search that left no estimate, cleared by a full-density search
  bit rejected;

  // Tables
  longint kernel[KERNEL_WORDS];
  longint gain[GAIN_WORDS];

  // Results of the last search
  int search_taps;
  int iterations;
  int stop;
  longint lse;
  int iter_delay[$];
  bit iter_commit[$];
  cplx18_t iter_value[$];
  longint iter_lse[$];

  function new();
    reset();
  endfunction

  function void reset();
    tap_delay.delete();
    tap_value.delete();
    from_grid = 1'b0;
    list_exp  = 0;
    estimate  = 1'b0;
    rejected  = 1'b0;
  endfunction

  // Exponent of the list's values as the 6-bit snapshot field holds it
  function int value_exp();
    logic signed [EXP_W-1:0] wrapped;
    wrapped = EXP_W'(list_exp + 1);
    return int'(wrapped);
  endfunction

  static function int size_of(fft_mode_e mode);
    return (mode == MODE_8K) ? FFT_N_MAX : (1 << FFT_LOG2_2K);
  endfunction

  static function longint sat18(longint value);
    if (value > MANT_MAX) return MANT_MAX;
    if (value < -MANT_MAX) return -MANT_MAX;
    return value;
  endfunction

  static function longint round_shift(longint value, int shift);
    return (value + (longint'(1) << (shift - 1))) >>> shift;
  endfunction

  static function longint magnitude(longint re, longint im);
    longint a;
    longint b;
    a = (re < 0) ? -re : re;
    b = (im < 0) ? -im : im;
    return (a > b) ? a + (b >>> 1) : b + (a >>> 1);
  endfunction

  static function longint wrap_tau(int tau);
    longint value;
    value = tau & 14'h3fff;
    return (value >= (1 << 13)) ? value - (1 << 14) : value;
  endfunction

  // Sum of the tail bounds of the taps committed so far in this search
  function longint tail_bound(int delay, int committed, int size);
    longint bound;
    int distance;
    int shift;
    bound = 0;
    if (committed == 0) return 0;
    foreach (tap_delay[t]) begin
      distance = (delay - tap_delay[t] + size) % size;
      if (size - distance < distance) distance = size - distance;
      if (distance <= KERNEL_HALF) continue;
      shift = $clog2(distance + 1) - 1;
      bound += magnitude(tap_value[t].re, tap_value[t].im) >> shift;
    end
    return bound;
  endfunction

  // level * 2^shift, rounded up for a negative shift
  static function longint scale_up(longint level, int shift);
    longint low;
    if (level == 0) return 0;
    if (shift >= 0) return (shift + $clog2(level + 1) >= 63) ? 64'h7fff_ffff_ffff_ffff :
        level << shift;
    if (-shift >= 62) return 1;
    low = level & ((longint'(1) << -shift) - 1);
    return (level >> -shift) + ((low != 0) ? 1 : 0);
  endfunction

  // Carrier-scale thresholds against mantissas of exponent e
  static function longint measure_threshold(longint level, int exponent);
    longint value;
    value = scale_up(level, THRESH_SHIFT - exponent);
    return (value > MEASURE_LIMIT || value < 0) ? MEASURE_LIMIT : value;
  endfunction

  // Smallest LSE at which a search falls back, on the carrier scale of its size
  static function longint fallback_limit(longint level, int exponent, fft_mode_e mode);
    longint value;
    int unit = (mode == MODE_8K) ? FALLBACK_SHIFT_8K : FALLBACK_SHIFT_2K;
    value = scale_up(level, unit - 2 * exponent);
    return (value > (longint'(1) << LSE_BITS) || value < 0) ? (longint'(1) << LSE_BITS) : value;
  endfunction

  // A search with taps that did not stop on its LSE threshold and left the
  // LSE at or above the level keeps the interpolated estimate
  function bit falls_back(int level, int exponent, fft_mode_e mode);
    if (level == 0 || search_taps == 0 || stop == STOP_LSE) return 1'b0;
    return lse >= fallback_limit(longint'(level), exponent, mode);
  endfunction

  // A tap of the held list N/64 or more (circular) from the one-dimensional
  // centre, further out than the own-pilot interpolation of a fallback holds
  function bit beyond_reach(fft_mode_e mode, int centre);
    int size = size_of(mode);
    int offset;
    foreach (tap_delay[t]) begin
      offset = ((tap_delay[t] - centre) % size + size) % size;
      if (size - offset < offset) offset = size - offset;
      if (64 * offset >= size) return 1'b1;
    end
    return 1'b0;
  endfunction

  static function longint lse_limit(longint level, int exponent);
    longint value;
    value = scale_up(level, LSE_SHIFT - 2 * exponent);
    return (value > (longint'(1) << LSE_BITS) || value < 0) ? (longint'(1) << LSE_BITS) : value;
  endfunction

  function longint reciprocal();
    return (kernel[KERNEL_HALF] >= (1 << 15)) ? (longint'(1) << RECIP_LOG2) / kernel[KERNEL_HALF] : 0;
  endfunction

  static function cplx18_t ls_value(longint re, longint im, longint recip);
    cplx18_t value;
    value.re = sat18(round_shift(re * recip, 18));
    value.im = sat18(round_shift(im * recip, 18));
    return value;
  endfunction

  function void load_tables(int kernel_words[KERNEL_WORDS], int gain_words[GAIN_WORDS]);
    foreach (kernel[j]) kernel[j] = kernel_words[j];
    foreach (gain[k]) gain[k] = gain_words[k];
  endfunction

  function void search(int op, fft_mode_e mode, int tau_c, int tap_cap, int iter_cap,
                       int search_win, int thresh_start, int thresh_fall, longint lse_thresh,
                       int rd_set, int exponent);
    int size;
    int length;
    int first;
    int delay;
    int best;
    int history[$];
    int where[KERNEL_WORDS];
    bit in_span[];
    bit seeded;
    bit narrow;
    int kept[$];
    bit picked;
    bit candidate;
    bit commit;
    longint threshold;
    longint limit;
    longint recip;
    longint measure[];
    longint best_measure;
    longint change;
    longint s_re;
    longint s_im;
    longint new_re[KERNEL_WORDS];
    longint new_im[KERNEL_WORDS];
    cplx18_t value;
    cplx18_t sample;

    size = size_of(mode);
    tap_cap = (tap_cap > MAX_TAPS) ? MAX_TAPS : tap_cap;
    iter_cap = (iter_cap > MAX_ITERATIONS) ? MAX_ITERATIONS : iter_cap;
    if (op == OP_SEARCH_GRID) length = (mode == MODE_8K) ? GRID_SPAN_8K : GRID_SPAN_2K;
    else length = (search_win > size) ? size : search_win;
    first = int'((wrap_tau(tau_c) - (length >> 1)) % size);
    if (first < 0) first += size;
    seeded = (op == OP_SEARCH_FULL) && estimate;
    estimate = 1'b0;
    narrow = (op == OP_SEARCH_FULL) && rejected && (length < grid_span(mode));
    rejected = (op == OP_SEARCH_GRID);

    search_taps = 0;
    iterations = 0;
    stop = STOP_NO_CANDIDATE;
    lse = 0;
    iter_delay.delete();
    iter_commit.delete();
    iter_value.delete();
    iter_lse.delete();

    // No scan at zero caps, an empty window, or a narrow full-density span
    // after a grid search that left no estimate
    if (tap_cap == 0 || iter_cap == 0 || length == 0 || narrow) begin
      stop = (tap_cap == 0) ? STOP_TAP_CAP : (iter_cap == 0) ? STOP_ITER_CAP : STOP_NO_CANDIDATE;
      return;
    end

    // Grid taps outside the span stay in the list and count against the cap
    if (seeded) begin
      foreach (tap_delay[t]) if ((tap_delay[t] - first + size) % size >= length) kept.push_back(t);
    end
    if (kept.size() >= tap_cap) begin
      stop = STOP_TAP_CAP;
      return;
    end

    in_span = new[size];
    for (int i = 0; i < length; i++) begin
      sample = memory[rd_set][(first+i)%size];
      in_span[(first+i)%size] = 1'b1;
      lse += longint'(sample.re) * sample.re + longint'(sample.im) * sample.im;
    end
    recip = reciprocal();
    threshold = thresh_start & 16'hffff;
    limit = lse_limit(lse_thresh & 32'hffff_ffff, exponent);
    measure = new[length + 2];

    forever begin
      // Scan: peaks of the measure at or above the threshold, not in the history
      for (int i = 0; i < length + 2; i++) begin
        sample = memory[rd_set][(first+i-1+size)%size];
        measure[i] = magnitude(sample.re, sample.im);
      end
      best = -1;
      best_measure = -1;
      for (int i = 0; i < length; i++) begin
        candidate = (measure[i+1] - measure[i] > 0) && (measure[i+2] - measure[i+1] <= 0) &&
            (measure[i+1] >= measure_threshold(threshold, exponent));
        if (!candidate) continue;
        picked = 1'b0;
        foreach (history[h]) if (history[h] == (first + i) % size) picked = 1'b1;
        if (!picked && measure[i+1] > best_measure) begin
          best = i;
          best_measure = measure[i+1];
        end
      end
      if (best < 0) begin
        stop = STOP_NO_CANDIDATE;
        break;
      end

      // Single-tap LS and the energy change of its kernel subtraction
      delay  = (first + best) % size;
      sample = memory[rd_set][delay];
      value  = ls_value(sample.re, sample.im, recip);
      change = 0;
      for (int j = 0; j < KERNEL_WORDS; j++) begin
        where[j] = (delay + j - KERNEL_HALF + size) % size;
        sample = memory[rd_set][where[j]];
        s_re = round_shift(longint'(value.re) * kernel[j], SHARE_SHIFT);
        s_im = round_shift(longint'(value.im) * kernel[j], SHARE_SHIFT);
        new_re[j] = sat18(sample.re - s_re);
        new_im[j] = sat18(sample.im - s_im);
        if (in_span[where[j]]) begin
          change += new_re[j] * new_re[j] + new_im[j] * new_im[j];
          change -= longint'(sample.re) * sample.re + longint'(sample.im) * sample.im;
        end
      end

      // Commit or reject
      commit = (change < 0) && (best_measure > tail_bound(delay, search_taps, size));
      if (commit) begin
        for (int j = 0; j < KERNEL_WORDS; j++) begin
          memory[rd_set][where[j]].re = new_re[j];
          memory[rd_set][where[j]].im = new_im[j];
        end
        if (search_taps == 0) begin
          int kept_delay[$];
          foreach (kept[k]) kept_delay.push_back(tap_delay[kept[k]]);
          tap_delay = kept_delay;
          tap_value.delete();
          foreach (kept[k]) tap_value.push_back('0);
          from_grid = (op == OP_SEARCH_GRID);
          list_exp  = exponent;
        end
        tap_delay.push_back(delay);
        tap_value.push_back(value);
        search_taps++;
        lse += change;
      end
      history.push_back(delay);
      iter_delay.push_back(delay);
      iter_commit.push_back(commit);
      iter_value.push_back(value);
      iter_lse.push_back(lse);
      iterations++;
      threshold = (threshold * (thresh_fall & 16'hffff)) >> 16;

      // Stop rules in the order of the specification
      if (kept.size() + search_taps == tap_cap) begin
        stop = STOP_TAP_CAP;
        break;
      end
      if (lse < limit) begin
        stop = STOP_LSE;
        break;
      end
      if (iterations == iter_cap) begin
        stop = STOP_ITER_CAP;
        break;
      end
    end
    estimate = (op == OP_SEARCH_GRID) && (search_taps != 0);
    rejected = (op == OP_SEARCH_GRID) && (search_taps == 0);
  endfunction

  function void values(fft_mode_e mode, int tau_c, int rd_set);
    int size;
    int order[$];
    int index;
    int where;
    int distance;
    int bin;
    int shift;
    longint inverse;
    longint strength[$];
    longint recip;
    longint a_re;
    longint a_im;
    longint delta;
    cplx18_t value;
    cplx18_t renewed;
    cplx18_t sample;

    if (tap_delay.size() == 0) return;
    size  = size_of(mode);
    recip = reciprocal();

    // Strongest first, the lower list index among equal measures
    foreach (tap_value[i]) begin
      strength.push_back(magnitude(tap_value[i].re, tap_value[i].im));
      order.push_back(i);
    end
    for (int i = 1; i < order.size(); i++) begin
      for (int j = i; j > 0; j--) begin
        if (strength[order[j]] > strength[order[j-1]]) begin
          index = order[j];
          order[j] = order[j-1];
          order[j-1] = index;
        end
      end
    end

    // Re-estimation with the others removed
    foreach (order[n]) begin
      index = order[n];
      value = tap_value[index];
      sample = memory[rd_set][tap_delay[index]];
      a_re = sample.re + round_shift(longint'(value.re) * kernel[KERNEL_HALF], SHARE_SHIFT);
      a_im = sample.im + round_shift(longint'(value.im) * kernel[KERNEL_HALF], SHARE_SHIFT);
      renewed = ls_value(a_re, a_im, recip);
      for (int j = 0; j < KERNEL_WORDS; j++) begin
        where = (tap_delay[index] + j - KERNEL_HALF + size) % size;
        sample = memory[rd_set][where];
        memory[rd_set][where].re = sat18(
            sample.re + round_shift(
                longint'(value.re) * kernel[j], SHARE_SHIFT
            ) - round_shift(
                longint'(renewed.re) * kernel[j], SHARE_SHIFT)
        );
        memory[rd_set][where].im = sat18(
            sample.im + round_shift(
                longint'(value.im) * kernel[j], SHARE_SHIFT
            ) - round_shift(
                longint'(renewed.im) * kernel[j], SHARE_SHIFT)
        );
      end
      tap_value[index] = renewed;
    end

    // Gain correction of a grid list
    if (!from_grid) return;
    foreach (tap_delay[i]) begin
      delta = (tap_delay[i] - wrap_tau(tau_c)) % size;
      if (delta < 0) delta += size;
      if (delta >= size / 2) delta -= size;
      distance = int'((delta < 0) ? -delta : delta);
      shift = (mode == MODE_8K) ? 5 : 3;
      bin = distance >> shift;
      if (bin >= GAIN_WORDS - 1) begin
        inverse = gain[GAIN_WORDS-1];
      end else begin
        inverse = gain[bin] + round_shift((gain[bin+1] - gain[bin]) * (distance % (1 << shift)),
                                          shift);
      end
      tap_value[i].re = sat18(round_shift(longint'(tap_value[i].re) * inverse, 14));
      tap_value[i].im = sat18(round_shift(longint'(tap_value[i].im) * inverse, 14));
    end
  endfunction

  // The list is written in the window of the written symbol, shift samples
  // after that of the searched one
  function void write(fft_mode_e mode, int wr_set, int shift);
    int size = size_of(mode);
    for (int n = 0; n < size; n++) memory[wr_set][n] = '0;
    foreach (tap_delay[i]) memory[wr_set][((tap_delay[i] + shift) % size + size) % size] = tap_value[i];
  endfunction

  static function int grid_span(fft_mode_e mode);
    return (mode == MODE_8K) ? GRID_SPAN_8K : GRID_SPAN_2K;
  endfunction

  // Start of the grid span around tau_c, as a delay in [0, N)
  static function int span_start(fft_mode_e mode, int tau_c);
    int size = size_of(mode);
    int first = int'((wrap_tau(tau_c) - (grid_span(mode) >> 1)) % size);
    return (first < 0) ? first + size : first;
  endfunction

  // Trial vector of an alias trial: taps from span offset alias_from on go S earlier
  function void write_trial(fft_mode_e mode, int wr_set, int tau_c, int alias_from);
    int size = size_of(mode);
    int first = span_start(mode, tau_c);
    int index;
    for (int n = 0; n < size; n++) memory[wr_set][n] = '0;
    foreach (tap_delay[i]) begin
      index = tap_delay[i];
      if ((tap_delay[i] - first + size) % size >= alias_from)
        index = (tap_delay[i] - grid_span(mode) + size) % size;
      memory[wr_set][index] = tap_value[i];
    end
  endfunction

endclass
