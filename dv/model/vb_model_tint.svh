// Rotation of vb_rotate: quarter-wave Q1.14 table, round half up, saturation
class vb_rotator;

  int sine[2049];

  function new();
    foreach (sine[i]) begin
      sine[i] = $rtoi($floor(16384.0 * $sin(2.0 * 3.14159265358979323846 * i / 8192.0) + 0.5));
    end
  endfunction

  // value * exp(+j 2 pi index / 8192)
  function cplx18_t rotate(cplx18_t value, int index);
    int quadrant;
    int low;
    longint s;
    longint c;
    int count;
    cplx18_t result;
    quadrant = (index >> 11) & 3;
    low = index & 2047;
    case (quadrant)
      0: {s, c} = {longint'(sine[low]), longint'(sine[2048-low])};
      1: {s, c} = {longint'(sine[2048-low]), -longint'(sine[low])};
      2: {s, c} = {-longint'(sine[low]), -longint'(sine[2048-low])};
      default: {s, c} = {-longint'(sine[2048-low]), longint'(sine[low])};
    endcase
    count = 0;
    result.re = MANT_W'(vb_numeric::saturate((longint'(value.re) * c - longint'(value.im) * s +
                                              8192) >>> 14, MANT_W, count));
    result.im = MANT_W'(vb_numeric::saturate((longint'(value.re) * s + longint'(value.im) * c +
                                              8192) >>> 14, MANT_W, count));
    return result;
  endfunction

  // Angle index for an angle of (value mod 8192) x 2 pi / 8192 in 8K; 2K uses 4 (value mod 2048)
  static function int index_of(fft_mode_e mode, longint value);
    value = ((value % 8192) + 8192) % 8192;
    return (mode == MODE_8K) ? int'(value) : 4 * int'(value % 2048);
  endfunction

endclass

// Pilot store, time interpolation and grid read-out of one branch
class vb_tint_model;

  localparam int SLOTS = 4;
  localparam int TAG_MOD = 1 << TAG_W;

  typedef struct {
    bit valid;
    bit written;
    cplx18_t value;
  } entry_t;

  typedef struct {
    bit valid;
    int tag;
    int epoch;
    int win;
    cplx18_t value;
  } latest_t;

  vb_rotator rotator;
  bit present[SLOTS];
  sym_desc_t desc[SLOTS];
  entry_t slot[SLOTS][GRID_8K];
  latest_t latest[GRID_8K];
  int wr_slot;
  bit target_missing;

  function new();
    rotator = new();
    reset();
  endfunction

  // Descriptors and the latest-pilot RAM are cleared, slot RAMs keep stale contents
  function void reset();
    foreach (present[s]) present[s] = 1'b0;
    foreach (latest[g]) latest[g].valid = 1'b0;
    foreach (slot[s, g]) slot[s][g].written = 1'b0;
    wr_slot = 0;
  endfunction

  // Angle index of grid position g for a window moved by d samples
  static function int rotation_index(fft_mode_e mode, int grid, int delay);
    int carriers;
    int size;
    int bin;
    carriers = (mode == MODE_8K) ? CARRIERS_8K : CARRIERS_2K;
    size = (mode == MODE_8K) ? FFT_N_MAX : (1 << FFT_LOG2_2K);
    bin = (GRID_STEP * grid - (carriers - 1) / 2 + size) % size;
    delay = ((delay % FFT_N_MAX) + FFT_N_MAX) % FFT_N_MAX;
    if (mode == MODE_8K) return int'((longint'(bin) * delay) % 8192);
    return 4 * int'((longint'(bin) * delay) % 2048);
  endfunction

  static function cplx18_t blend(cplx18_t older, cplx18_t newer, int j);
    cplx18_t result;
    result.re = MANT_W'((j * longint'(older.re) + (4 - j) * longint'(newer.re) + 2) >>> 2);
    result.im = MANT_W'((j * longint'(older.im) + (4 - j) * longint'(newer.im) + 2) >>> 2);
    return result;
  endfunction

  function void write_entry(int index, int grid, bit valid, cplx18_t value);
    slot[index][grid].valid   = valid;
    slot[index][grid].written = 1'b1;
    slot[index][grid].value   = valid ? value : '0;
  endfunction

  // Store job of symbol m with its pilots in grid order
  function void store(sym_desc_t symbol, grid_pilot_t pilots[$]);
    int written[$];
    int own;
    int grid;
    int distance;
    latest_t older;
    cplx18_t rotated;
    bit partner;

    // Slots whose writer is m, walking back in store order to the first one
    // that is empty or has the pilot phase of m
    for (int k = 1; k < SLOTS; k++) begin
      int s = (wr_slot - k + SLOTS) % SLOTS;
      if (!present[s] || desc[s].pilot_phase == symbol.pilot_phase) break;
      written.push_back(s);
    end
    own = wr_slot;
    present[own] = 1'b1;
    desc[own] = symbol;
    wr_slot = (wr_slot + 1) % SLOTS;

    foreach (pilots[n]) begin
      grid = int'(pilots[n].grid);
      write_entry(own, grid, 1'b1, pilots[n].value);
      if (!pilots[n].scattered) continue;

      older = latest[grid];
      latest[grid] = '{
          1'b1,
          int'(symbol.tag),
          int'(symbol.epoch),
          int'(symbol.win_offset),
          pilots[n].value
      };
      if (pilots[n].continual) continue;

      if (older.valid) begin
        rotated = rotator.rotate(
            older.value, rotation_index(symbol.mode, grid, int'(symbol.win_offset) - older.win));
      end
      partner = older.valid && older.epoch == int'(symbol.epoch) &&
          older.tag == int'(TAG_W'(symbol.tag - 4));
      foreach (written[i]) begin
        int s = written[i];
        distance = int'(TAG_W'(symbol.tag - desc[s].tag));
        if (distance inside {[1 : 3]} && partner)
          write_entry(s, grid, 1'b1, blend(rotated, pilots[n].value, distance));
        else if (distance inside {[1 : 3]} && desc[s].epoch == symbol.epoch)
          write_entry(s, grid, 1'b1, pilots[n].value);
        else if (older.valid && int'(desc[s].epoch) == older.epoch)
          write_entry(s, grid, 1'b1, rotated);
        else write_entry(s, grid, 1'b0, '0);
      end
    end
  endfunction

  // Grid values of the target; known is clear where a stale slot entry would be read
  function void interpolate(sym_desc_t target, est_mode_e est_mode, int continual_table[$],
                            output grid_value_t values[$], output bit known[$]);
    int target_slot;
    int writer_win[4];
    bit writer[4];
    bit on_continual[GRID_8K];
    int grids;
    int offset;
    int delay;
    grid_value_t value;
    bit value_known;

    target_slot = -1;
    foreach (writer[r]) writer[r] = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (present[s] && desc[s].tag == target.tag) target_slot = s;
    end
    target_missing = (target_slot < 0);

    // Writer of each phase offset: the first symbol stored after the target
    // with that pilot phase, among the slots up to the newest
    if (!target_missing) begin
      for (int k = 1; k <= (wr_slot - target_slot - 1 + 2 * SLOTS) % SLOTS; k++) begin
        int s = (target_slot + k) % SLOTS;
        int r = (int'(desc[s].pilot_phase) - int'(target.pilot_phase) + 4) % 4;
        if (!present[s] || r == 0 || writer[r]) continue;
        writer[r] = 1'b1;
        writer_win[r] = int'(desc[s].win_offset);
      end
    end
    foreach (on_continual[g]) on_continual[g] = 1'b0;
    foreach (continual_table[n]) begin
      if (continual_table[n] / GRID_STEP < GRID_8K)
        on_continual[continual_table[n]/GRID_STEP] = 1'b1;
    end

    values.delete();
    known.delete();
    grids = (target.mode == MODE_8K) ? GRID_8K : GRID_2K;
    for (int g = 0; g < grids; g++) begin
      value = '0;
      value.grid = GRID_W'(g);
      value_known = 1'b1;
      delay = 0;
      offset = (g - int'(target.pilot_phase) + 4) % 4;
      value.own_pilot = (g % 4 == int'(target.pilot_phase)) || on_continual[g];
      if (target_missing) begin
        value_known = 1'b0;
      end else if (value.own_pilot || (est_mode == EST_2D && writer[offset])) begin
        value_known = slot[target_slot][g].written;
        value.valid = slot[target_slot][g].valid;
        value.value = slot[target_slot][g].value;
        delay = value.own_pilot ? 0 : int'(target.win_offset) - writer_win[offset];
      end else if (est_mode == EST_2D && latest[g].valid &&
                   latest[g].epoch == int'(target.epoch)) begin
        value.valid = 1'b1;
        value.value = latest[g].value;
        delay = int'(target.win_offset) - latest[g].win;
      end
      value.value = rotator.rotate(value.value, rotation_index(target.mode, g, delay));
      values.push_back(value);
      known.push_back(value_known);
    end
  endfunction

endclass
