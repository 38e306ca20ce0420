// DVB-T transmitter: pilots, TPS, QAM data, IFFT and guard interval
class vb_tx;

  rand fft_mode_e      mode;
  rand guard_e         guard;
  rand constellation_e constellation;
  rand int unsigned    first_symbol;
  rand bit             pattern_data;
  rand int unsigned    pattern_seed;

  constraint c_first {first_symbol < SUPERFRAME_SYMBOLS;}
  constraint c_seed {pattern_seed inside {[1 : 32'h7FFF_FFFF]};}
  constraint c_constellation {constellation != 2'd3;}

  string positions_path = "dvbt_positions.txt";

  // Data on every active carrier, for a guard-repeated OFDM signal that is not DVB-T
  bit pilots_off = 1'b0;
  int code_rate_hp = 1;

  int fft_size;
  int carrier_count;
  int guard_length;
  int levels;
  real divisor;
  int continual[$];
  int tps[$];
  bit prbs[];
  bit tps_frame_bits[FRAMES_PER_SUPERFRAME][SYMBOLS_PER_FRAME];
  int next_symbol;
  longint pattern_state;

  // Last built symbol
  int symbol_index;
  int symbol_in_frame;
  int frame;
  bit tps_bit;
  real carrier_re[];
  real carrier_im[];
  carrier_kind_e kind[];
  int level_i[];
  int level_q[];

  function void post_randomize();
    configure();
  endfunction

  function void configure();
    fft_size = (mode == MODE_8K) ? FFT_N_MAX : (1 << FFT_LOG2_2K);
    carrier_count = (mode == MODE_8K) ? CARRIERS_8K : CARRIERS_2K;
    guard_length = fft_size / guard_divisor();
    case (constellation)
      CONST_QPSK: begin
        levels  = 2;
        divisor = $sqrt(2.0);
      end
      CONST_16QAM: begin
        levels  = 4;
        divisor = $sqrt(10.0);
      end
      default: begin
        levels  = 8;
        divisor = $sqrt(42.0);
      end
    endcase
    load_positions();
    build_prbs();
    for (int f = 0; f < FRAMES_PER_SUPERFRAME; f++) build_tps_frame(f);
    next_symbol   = int'(first_symbol);
    pattern_state = longint'(pattern_seed) & LCG_MASK;
  endfunction

  function int guard_divisor();
    return 32 >> int'(guard);
  endfunction

  function void load_positions();
    int fd;
    string line;
    string key;
    int value;
    continual.delete();
    tps.delete();
    void'($value$plusargs("positions=%s", positions_path));
    fd = $fopen(positions_path, "r");
    if (fd == 0) $fatal(1, "vb_tx: cannot open %s", positions_path);
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(line, "%s %d", key, value) != 2) $fatal(1, "vb_tx: bad line '%s'", line);
      if (value >= carrier_count) continue;
      if (key == "cp") continual.push_back(value);
      else if (key == "tps") tps.push_back(value);
      else $fatal(1, "vb_tx: bad line '%s'", line);
    end
    $fclose(fd);
  endfunction

  // X^11 + X^2 + 1 from all ones, first output bit for carrier 0
  function void build_prbs();
    bit [10:0] state;
    bit feedback;
    state = '1;
    prbs  = new[carrier_count];
    for (int k = 0; k < carrier_count; k++) begin
      prbs[k] = state[0];
      feedback = state[0] ^ state[2];
      state = {feedback, state[10:1]};
    end
  endfunction

  function void build_tps_frame(int number);
    bit bits[SYMBOLS_PER_FRAME];
    bit [15:0] sync;
    int remainder;
    int top;

    sync = 16'b0011_0101_1110_1110;
    if (number % 2 == 1) sync = ~sync;
    foreach (bits[n]) bits[n] = 1'b0;
    for (int n = 0; n < 16; n++) bits[1+n] = sync[15-n];

    // length 23, frame number, constellation, non-hierarchical, rates, guard, mode
    {bits[17], bits[18], bits[19], bits[20], bits[21], bits[22]} = 6'b010111;
    {bits[23], bits[24]} = 2'(number);
    {bits[25], bits[26]} = 2'(constellation);
    {bits[30], bits[31], bits[32]} = 3'(code_rate_hp);
    {bits[36], bits[37]} = 2'(guard);
    {bits[38], bits[39]} = {1'b0, mode == MODE_8K};

    // BCH(67,53) parity over s1..s53
    remainder = 0;
    for (int n = 1; n <= 53; n++) begin
      top = ((remainder >> 13) & 1) ^ int'(bits[n]);
      remainder = (remainder << 1) & 'h3FFF;
      if (top != 0) remainder ^= TPS_BCH_GENERATOR & 'h3FFF;
    end
    for (int n = 0; n < 14; n++) bits[54+n] = 1'((remainder >> (13 - n)) & 1);

    foreach (bits[n]) tps_frame_bits[number][n] = bits[n];
  endfunction

  // Frame bits as firmware reads them, bit s in bit s mod 32 of word s / 32
  function logic [31:0] tps_register_word(int number, int word);
    logic [31:0] value;
    value = '0;
    for (int s = 32 * word; s < SYMBOLS_PER_FRAME && s < 32 * word + 32; s++) begin
      value[s%32] = tps_frame_bits[number][s];
    end
    return value;
  endfunction

  function int draw(int range);
    pattern_state = (LCG_MULTIPLIER * pattern_state + LCG_INCREMENT) & LCG_MASK;
    return int'((pattern_state >> 16) % longint'(range));
  endfunction

  function int data_index();
    if (pattern_data) return draw(levels);
    return int'($urandom_range(levels - 1, 0));
  endfunction

  function void build_symbol(int index);
    int  flips;
    real tps_sign;
    int  data_count;
    int  offset;

    symbol_index = index;
    symbol_in_frame = index % SYMBOLS_PER_FRAME;
    frame = (index / SYMBOLS_PER_FRAME) % FRAMES_PER_SUPERFRAME;
    tps_bit = tps_frame_bits[frame][symbol_in_frame];
    carrier_re = new[carrier_count];
    carrier_im = new[carrier_count];
    kind = new[carrier_count];

    // carrier kinds, a continual pilot on a scattered position counting as continual
    foreach (kind[k]) kind[k] = CARRIER_DATA;
    offset = SP_STEP * (symbol_in_frame % SP_PHASES);
    for (int k = offset; k < carrier_count; k += SP_SPACING) kind[k] = CARRIER_SP;
    foreach (continual[n]) kind[continual[n]] = CARRIER_CP;
    foreach (tps[n]) kind[tps[n]] = CARRIER_TPS;
    if (pilots_off) foreach (kind[k]) kind[k] = CARRIER_DATA;

    // pilots and TPS
    flips = 0;
    for (int n = 1; n <= symbol_in_frame; n++) flips += int'(tps_frame_bits[frame][n]);
    tps_sign   = (flips % 2 == 1) ? -1.0 : 1.0;
    data_count = 0;
    foreach (kind[k]) begin
      carrier_im[k] = 0.0;
      case (kind[k])
        CARRIER_SP, CARRIER_CP: carrier_re[k] = prbs[k] ? -PILOT_AMPLITUDE : PILOT_AMPLITUDE;
        CARRIER_TPS: carrier_re[k] = prbs[k] ? -tps_sign : tps_sign;
        default: data_count++;
      endcase
    end

    // data, I then Q per carrier in carrier order
    level_i = new[data_count];
    level_q = new[data_count];
    data_count = 0;
    foreach (kind[k]) begin
      if (kind[k] != CARRIER_DATA) continue;
      level_i[data_count] = 2 * data_index() - (levels - 1);
      level_q[data_count] = 2 * data_index() - (levels - 1);
      carrier_re[k] = real'(level_i[data_count]) / divisor;
      carrier_im[k] = real'(level_q[data_count]) / divisor;
      data_count++;
    end
  endfunction

  function int bin_of(int carrier);
    return (carrier - (carrier_count - 1) / 2 + fft_size) % fft_size;
  endfunction

  // Append the next symbol, guard interval first
  function void next(ref real out_re[$], ref real out_im[$]);
    real re[];
    real im[];
    build_symbol(next_symbol);
    next_symbol++;
    re = new[fft_size];
    im = new[fft_size];
    foreach (re[n]) begin
      re[n] = 0.0;
      im[n] = 0.0;
    end
    foreach (carrier_re[k]) begin
      re[bin_of(k)] = carrier_re[k];
      im[bin_of(k)] = carrier_im[k];
    end
    vb_fft_model::transform(re, im, 1'b1);
    for (int n = fft_size - guard_length; n < fft_size; n++) begin
      out_re.push_back(re[n]);
      out_im.push_back(im[n]);
    end
    for (int n = 0; n < fft_size; n++) begin
      out_re.push_back(re[n]);
      out_im.push_back(im[n]);
    end
  endfunction

endclass
