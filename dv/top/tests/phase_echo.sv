// Pilot phase behind an echo near an odd multiple of N/12

// A -3 dB echo 171 samples (2K) or 683 samples (8K) after the main path at a
// 1/8 guard, close to N/12. Scattered-pilot class p then sees a channel gain
// near 1 + a^2 + 2a cos(theta - p pi/2) over most of the band, so a wrong
// class can hold more energy than the boosted pilots of the sent one. The echo
// phase theta at carrier 0 is 210 degrees, where make test-py_phase_echo_n12
// finds a wrong class by the slip margin on half the symbols in both modes.
// Judged as every path test: no window dropped, no slip or lock loss, lock
// held, tags stepping with the sent symbols, every output at the MER bound
// and bit-exact against the model.
class phase_echo_test extends path_test;
  localparam real ECHO_DEGREES = 210.0;

  function new(vb_env env, fft_mode_e mode);
    int fft_size;
    super.new(env, mode, GUARD_1_8, 2);
    fft_size = (mode == MODE_8K) ? 8192 : 2048;
    salt = 117 + ((mode == MODE_8K) ? 40 : 0);
    echo_delay = (mode == MODE_8K) ? 683 : 171;
    outputs_wanted = 12;
    signal_symbols = 40;
    cycle_limit = longint'(real'(signal_symbols + 6) * real'(fft_size) * (1.0 + 1.0 / 8.0) *
                           real'(rate_den) / real'(rate_num));
  endfunction

  virtual function string name();
    return {super.name(), $sformatf(" echo %0d late at %.0f degrees", echo_delay, ECHO_DEGREES)};
  endfunction

  // Echo phase at carrier 0, then the mean channel power of each pilot class
  virtual function void shape_signal();
    real main_angle;
    real echo_angle;
    real echo_amplitude;
    real centre;
    real re;
    real im;
    real power[4];
    int count[4];

    centre = real'((tx.carrier_count - 1) / 2);
    main_angle = $atan2(channel.gain_im[0], channel.gain_re[0]);
    echo_amplitude = $sqrt(channel.gain_re[1] ** 2 + channel.gain_im[1] ** 2);
    echo_angle = main_angle + ECHO_DEGREES * PI / 180.0 -
        2.0 * PI * centre * real'(echo_delay) / real'(tx.fft_size);
    channel.gain_re[1] = echo_amplitude * $cos(echo_angle);
    channel.gain_im[1] = echo_amplitude * $sin(echo_angle);

    foreach (power[p]) begin
      power[p] = 0.0;
      count[p] = 0;
    end
    for (int k = 0; k < tx.carrier_count; k += 3) begin
      channel.symbol_response(0, tx.bin_of(k), re, im);
      power[(k%12)/3] += re * re + im * im;
      count[(k%12)/3]++;
    end
    $display(
        "signal: echo at %.0f degrees against the main path at carrier 0, class powers %.3f %.3f %.3f %.3f",
        ECHO_DEGREES, power[0] / count[0], power[1] / count[1], power[2] / count[2],
        power[3] / count[3]);
  endfunction
endclass

// Two branches with the paths at the same delays, the echo of branch 1 a
// quarter turn further than that of branch 0 (300 degrees at carrier 0). Over
// every echo phase of branch 0, make test-py_phase_echo_n12 finds 105 false
// slips in 768 symbols with the summed class energies and none with the
// summed coherent correlations.
class phase_echo_2b_test extends phase_echo_test;
  localparam real BRANCH_TURN_DEGREES = 90.0;
  localparam real BRANCH_DEGREES = 40.0;

  function new(vb_env env, fft_mode_e mode);
    super.new(env, mode);
    salt = 121 + ((mode == MODE_8K) ? 40 : 0);
  endfunction

  virtual function string name();
    return {super.name(), $sformatf(", %.0f degrees further in branch 1", BRANCH_TURN_DEGREES)};
  endfunction

  // Branch 1 takes the paths of branch 0, turned by a branch phase, and the echo a quarter turn more
  virtual function void shape_signal();
    vb_channel other;
    real turn;
    super.shape_signal();
    if (source.channels.size() != 2) $fatal(1, "%s: runs on the two-branch build only", name());
    other = source.channels[1];
    other.delays = channel.delays;
    foreach (other.gain_re[t]) begin
      turn = (BRANCH_DEGREES + ((t == 1) ? BRANCH_TURN_DEGREES : 0.0)) * PI / 180.0;
      other.gain_re[t] = channel.gain_re[t] * $cos(turn) - channel.gain_im[t] * $sin(turn);
      other.gain_im[t] = channel.gain_re[t] * $sin(turn) + channel.gain_im[t] * $cos(turn);
    end
    $display("signal: branch 1 has the paths of branch 0, the echo %.0f degrees further",
             BRANCH_TURN_DEGREES);
  endfunction
endclass

function automatic vb_test create_phase_echo_test(string name, vb_env env);
  phase_echo_test test;
  phase_echo_2b_test two_branch_test;
  case (name)
    "phase_echo_n12_2k": test = new(env, MODE_2K);
    "phase_echo_n12_8k": test = new(env, MODE_8K);
    "phase_echo_n12_turn_2k": begin
      two_branch_test = new(env, MODE_2K);
      test = two_branch_test;
    end
    default: return null;
  endcase
  return test;
endfunction
