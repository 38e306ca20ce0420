// Paths that fade in while the signal runs
class vb_ramp_channel extends vb_channel;
  // Path t is silent before received sample ramp_begin[t] and its amplitude
  // rises linearly to full at ramp_end[t]. Paths past the end of the arrays
  // keep their full amplitude throughout.
  int ramp_begin[];
  int ramp_end[];

  function real ramp(int tap, real time_index);
    if (tap >= ramp_begin.size()) return 1.0;
    if (time_index <= real'(ramp_begin[tap])) return 0.0;
    if (time_index >= real'(ramp_end[tap])) return 1.0;
    return (time_index - real'(ramp_begin[tap])) / real'(ramp_end[tap] - ramp_begin[tap]);
  endfunction

  virtual function void tap_gain(int tap, real time_index, output real re, output real im);
    real scale = ramp(tap, time_index);
    super.tap_gain(tap, time_index, re, im);
    re *= scale;
    im *= scale;
  endfunction
endclass
