// Pilot-phase decision of the loops over the branch sums of the pilot measurements
class vb_phase_model;

  localparam int ENERGY_W = 33;
  localparam int COHERENT_SUM_W = 34;
  localparam int MAGNITUDE_W = 35;

  // Tournament over four values, ties to the lower index
  static function void search(longint value[SP_PHASES], output int winner,
                              output longint runner_up);
    int low;
    int high;
    int low_loser;
    int high_loser;
    low = (value[1] > value[0]) ? 1 : 0;
    low_loser = 1 - low;
    high = (value[3] > value[2]) ? 3 : 2;
    high_loser = 5 - high;
    if (value[high] > value[low]) begin
      winner = high;
      runner_up = (value[low] > value[high_loser]) ? value[low] : value[high_loser];
    end else begin
      winner = low;
      runner_up = (value[high] > value[low_loser]) ? value[high] : value[low_loser];
    end
  endfunction

  static function longint magnitude(longint re, longint im);
    longint a;
    longint b;
    a = (re < 0) ? -re : re;
    b = (im < 0) ? -im : im;
    return (a >= b) ? a + (b >>> 1) : b + (a >>> 1);
  endfunction

  // Phase and its clear flag from the summed energies and coherent correlations
  static function void decide(longint energy[SP_PHASES], longint coherent_re[SP_PHASES],
                              longint coherent_im[SP_PHASES], output int phase, output bit clear,
                              output bit coherent_clear);
    longint strength[SP_PHASES];
    longint energy_sum[SP_PHASES];
    longint runner_up;
    longint energy_runner_up;
    int coherent_winner;
    int energy_winner;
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

    search(strength, coherent_winner, runner_up);
    coherent_clear = (strength[coherent_winner] >= 2 * runner_up) &&
        (8 * strength[coherent_winner] >= energy_sum[coherent_winner]);

    search(energy_sum, energy_winner, energy_runner_up);
    if (coherent_clear) begin
      phase = coherent_winner;
      clear = 1'b1;
    end else begin
      phase = energy_winner;
      clear = (4 * energy_sum[energy_winner] >= 5 * energy_runner_up);
    end
  endfunction

endclass
