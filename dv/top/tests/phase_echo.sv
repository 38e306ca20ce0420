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

function automatic vb_test create_phase_echo_test(string name, vb_env env);
  phase_echo_test test;
  case (name)
    "phase_echo_n12_2k": test = new(env, MODE_2K);
    "phase_echo_n12_8k": test = new(env, MODE_8K);
    default: return null;
  endcase
  return test;
endfunction
