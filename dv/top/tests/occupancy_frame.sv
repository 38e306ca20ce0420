// Occupancy over a full frame after lock, in either build

// The settings of occupancy_test, run until a whole frame of output symbols
// has left after lock. The worst symbol of the job list can depend on where
// the scattered pilots fall and on the TPS and frame state, so four symbols
// are not enough to show the peak. The run ends once every symbol index of a
// frame has been seen with frame sync, and no window may be dropped on the way.
// The signal allows two frames after acquisition, because a sync word missed
// at the first frame start is found only one frame later.
class occupancy_frame_test extends occupancy_test;
  localparam int EXTRA_SYMBOLS = 4;

  function new(vb_env env, bit est_1d);
    super.new(env, est_1d);
    outputs_wanted = SYMBOLS_PER_FRAME + EXTRA_SYMBOLS;
    signal_symbols = 30 + 2 * SYMBOLS_PER_FRAME + 2 * EXTRA_SYMBOLS;
    cycle_limit = longint'(real'(signal_symbols + 6) * 8448.0 * real'(rate_den) / real'(rate_num));
  endfunction

  virtual function string name();
    return {super.name(), $sformatf(" over a frame, %0d branch build", env.branches)};
  endfunction

  // Symbol indices seen with frame sync
  function int indices_seen();
    bit seen[SYMBOLS_PER_FRAME];
    int count = 0;
    foreach (board.items[i]) begin
      if (board.items[i].user[16] && int'(board.items[i].user[23:17]) < SYMBOLS_PER_FRAME)
        seen[int'(board.items[i].user[23:17])] = 1'b1;
    end
    foreach (seen[n]) count += int'(seen[n]);
    return count;
  endfunction

  virtual function bit enough();
    return board.items.size() >= outputs_wanted && indices_seen() == SYMBOLS_PER_FRAME;
  endfunction
endclass

// occupancy_8k with a record and more output symbols, so that
// dv/top/check.py runs the float model on the same received carriers.
// The tap path's float model needs three recorded symbols on each side of a
// target, so the first and last outputs are not judged.
class occupancy_float_test extends occupancy_test;
  localparam int FLOAT_OUTPUTS = 12;
  string test_name;
  float_record record;

  function new(vb_env env, string test_name);
    super.new(env, 1'b0);
    this.test_name = test_name;
    outputs_wanted = FLOAT_OUTPUTS;
    signal_symbols = 30 + FLOAT_OUTPUTS;
    cycle_limit = longint'(real'(signal_symbols + 6) * 8448.0 * real'(rate_den) / real'(rate_num));
  endfunction

  virtual task load_estimator();
    super.load_estimator();
    record = new(this);
    record.open(test_name, "occupancy", 0.0, CONST_64QAM, dd_enable);
  endtask

  virtual function void check_passes(string what);
    super.check_passes(what);
    record.close();
    $display("%s: float_record.txt written for dv/top/check.py", what);
  endfunction
endclass

function automatic vb_test create_occupancy_frame_test(string name, vb_env env);
  occupancy_frame_test occupancy;
  occupancy_float_test recorded;
  case (name)
    "occupancy_frame_8k": begin
      occupancy = new(env, 1'b0);
      return occupancy;
    end
    "occupancy_frame_8k_1d": begin
      occupancy = new(env, 1'b1);
      return occupancy;
    end
    "float_occupancy_8k": begin
      recorded = new(env, name);
      return recorded;
    end
    default: return null;
  endcase
endfunction
