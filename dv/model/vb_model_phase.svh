// Pilot-phase decision of the loops over the branch sums of the pilot measurements
class vb_phase_model;

  localparam int ENERGY_W = 33;
  localparam int COHERENT_SUM_W = 34;
  localparam int MAGNITUDE_W = 35;
  localparam int PRODUCT_W = MAGNITUDE_W + ENERGY_W + 2;
  localparam int REFUSE_FACTOR = 4;

  typedef logic [PRODUCT_W-1:0] product_t;

  static function longint magnitude(longint re, longint im);
    longint a;
    longint b;
    a = (re < 0) ? -re : re;
    b = (im < 0) ? -im : im;
    return (a >= b) ? a + (b >>> 1) : b + (a >>> 1);
  endfunction

  // Ratio of class a above that of class b, Q[a] E[b] > Q[b] E[a], or value[a] > value[b] without E
  static function bit above(longint value[SP_PHASES], longint energy[SP_PHASES], bit ratio, int a,
                            int b);
    product_t left;
    product_t right;
    if (!ratio) return value[a] > value[b];
    left  = product_t'(value[a]) * product_t'(energy[b]);
    right = product_t'(value[b]) * product_t'(energy[a]);
    return left > right;
  endfunction

  // Tournament over four classes, ties to the lower index
  static function void search(longint value[SP_PHASES], longint energy[SP_PHASES], bit ratio,
                              output int winner, output int runner_up);
    int low;
    int high;
    int low_loser;
    int high_loser;
    low = above(value, energy, ratio, 1, 0) ? 1 : 0;
    low_loser = 1 - low;
    high = above(value, energy, ratio, 3, 2) ? 3 : 2;
    high_loser = 5 - high;
    if (above(value, energy, ratio, high, low)) begin
      winner = high;
      runner_up = above(value, energy, ratio, high_loser, low) ? high_loser : low;
    end else begin
      winner = low;
      runner_up = above(value, energy, ratio, low_loser, high) ? low_loser : high;
    end
  endfunction

  // Phase and its clear flag from the summed energies and coherent correlations
  static function void decide(longint energy[SP_PHASES], longint coherent_re[SP_PHASES],
                              longint coherent_im[SP_PHASES], output int phase, output bit clear,
                              output bit coherent_clear);
    decide_expected(energy, coherent_re, coherent_im, 1'b0, 0, phase, clear, coherent_clear);
  endfunction

  // An energy winner is refused at REFUSE_FACTOR times the energy of the
  // weakest class
  static function void decide_expected(longint energy[SP_PHASES], longint coherent_re[SP_PHASES],
                                       longint coherent_im[SP_PHASES], bit tracking, int expected,
                                       output int phase, output bit clear,
                                       output bit coherent_clear);
    bit refused;
    bit keep;
    longint weakest;
    longint strength[SP_PHASES];
    longint energy_sum[SP_PHASES];
    int coherent_winner;
    int coherent_runner_up;
    int energy_winner;
    int energy_runner_up;
    product_t winner_side;
    product_t runner_up_side;
    logic signed [COHERENT_SUM_W-1:0] re;
    logic signed [COHERENT_SUM_W-1:0] im;
    logic [MAGNITUDE_W-1:0] unsigned_strength;
    logic [ENERGY_W-1:0] unsigned_energy;

    foreach (strength[p]) begin
      re = coherent_re[p][COHERENT_SUM_W-1:0];
      im = coherent_im[p][COHERENT_SUM_W-1:0];
      unsigned_strength = magnitude(longint'(re), longint'(im)) & ((64'd1 << MAGNITUDE_W) - 1);
      unsigned_energy = energy[p][ENERGY_W-1:0];
      strength[p] = longint'(unsigned_strength);
      energy_sum[p] = longint'(unsigned_energy);
    end

    search(strength, energy_sum, 1'b1, coherent_winner, coherent_runner_up);
    winner_side = product_t'(strength[coherent_winner]) * product_t'(energy_sum[coherent_runner_up]);
    runner_up_side = 2 * product_t'(strength[coherent_runner_up]) *
        product_t'(energy_sum[coherent_winner]);
    coherent_clear = (winner_side >= runner_up_side) &&
        (5 * strength[coherent_winner] >= 2 * energy_sum[coherent_winner]);

    search(energy_sum, energy_sum, 1'b0, energy_winner, energy_runner_up);
    weakest = energy_sum[0];
    foreach (energy_sum[p]) if (energy_sum[p] < weakest) weakest = energy_sum[p];
    refused = !coherent_clear && (energy_sum[energy_winner] >= REFUSE_FACTOR * weakest);
    keep = refused && tracking && (coherent_winner == expected);
    if (coherent_clear || keep) begin
      phase = coherent_winner;
      clear = 1'b1;
    end else begin
      phase = energy_winner;
      clear = !refused && (4 * energy_sum[energy_winner] >= 5 * energy_sum[energy_runner_up]);
    end
  endfunction

endclass
