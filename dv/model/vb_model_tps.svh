// TPS bit decision, frame register layout and sync-word match
class vb_tps_model;

  // A negative sum of Re(y_l conj(y_(l-1))) over TPS carriers and branches gives 1
  static function bit decide(longint metric);
    return metric < 0;
  endfunction

  static function longint metric_term(cplx18_t current, cplx18_t previous);
    return longint'(current.re) * longint'(previous.re) +
        longint'(current.im) * longint'(previous.im);
  endfunction

  // Bit s of the frame is bit s mod 32 of word s / 32
  static function logic [APB_DATA_W-1:0] register_word(bit bits[SYMBOLS_PER_FRAME], int word);
    logic [APB_DATA_W-1:0] value;
    value = '0;
    for (int s = 0; s < SYMBOLS_PER_FRAME; s++) begin
      if (s / APB_DATA_W == word) value[s%APB_DATA_W] = bits[s];
    end
    return value;
  endfunction

  // s1 in bit 15 of the sync register; the inverted word matches too
  static function bit sync_match(bit bits[SYMBOLS_PER_FRAME], logic [15:0] sync_word);
    logic [15:0] received;
    for (int n = 0; n < 16; n++) received[15-n] = bits[1+n];
    return (received == sync_word) || (received == ~sync_word);
  endfunction

endclass
