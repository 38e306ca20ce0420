// Pre-echoes that the third-carrier grid sees at their alias

// A transmitter ahead of the main path by more than the search reaches
// before the window start shows up N/3 samples later, where it fits the guard
// as a late echo just as well. The alias trial must pick the pre-echo, and the
// window must move so that it falls MARGIN after the window start. We then
// judge the list, the centre and the output as the placement tests do, and
// require that trials were taken and that at least one moved the list.
class alias_test extends place_test;
  function new(vb_env env, fft_mode_e mode, int lead);
    super.new(env, "single_path", mode, GUARD_1_4);
    relative = '{0, -lead};
    powers_db = '{0.0, -3.0};
    paths = 2;
    salt = 101;

    // The window moves by up to a quarter guard per symbol and the lists
    // trail the captured symbols by three, so the list is read later than
    // in the other placement tests
    before_snapshot = 10;
    signal_symbols = before_snapshot + after_snapshot + 20;
    cycle_limit = longint'(real'(signal_symbols + 8) * ((mode == MODE_8K) ? 8192.0 : 2048.0) *
                           1.25 * real'(rate_den) / real'(rate_num));
  endfunction

  virtual function string name();
    return $sformatf("alias trial %s 1/4, pre-echo %0d samples early",
                     (mode == MODE_8K) ? "8K" : "2K", -relative[1]);
  endfunction

  virtual task body();
    string what = name();
    super.body();
    check_alias_counters(what);
    $display("%s: %0d alias trials taken, %0d results, %0d moved the list", what,
             vb_alias_pkg::alias_count::trials, vb_alias_pkg::alias_count::results,
             vb_alias_pkg::alias_count::wins);
    if (vb_alias_pkg::alias_count::results == 0) $fatal(1, "%s: no alias trial was taken", what);
    if (vb_alias_pkg::alias_count::wins == 0)
      $fatal(1, "%s: no alias trial moved the list to the pre-echo", what);
  endtask
endclass

function automatic vb_test create_alias_test(string name, vb_env env);
  alias_test alias_trial;
  case (name)
    "alias_pre_echo_8k": alias_trial = new(env, MODE_8K, 1000);
    "alias_pre_echo_2k": alias_trial = new(env, MODE_2K, 250);
    "alias_pre_echo_400_2k": alias_trial = new(env, MODE_2K, 400);
    default: return null;
  endcase
  return alias_trial;
endfunction
