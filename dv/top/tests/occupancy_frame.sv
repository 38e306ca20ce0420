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

// occupancy_frame_8k with CTRL.EST_MODE written inside the run. The run starts
// in two dimensions and asks for one once an output early in a frame has left,
// so the new mode takes over at the next frame start and both job lists and
// the change between them count in the peak. The run ends once a whole frame
// of indices has been seen and EXTRA_SYMBOLS outputs have left in the new mode.
// The one-dimensional part sweeps 12 times, as occupancy_frame_8k_1d does.
class occupancy_frame_mode_test extends occupancy_frame_test;
  localparam int WRITE_FROM = 3;
  localparam int WRITE_TO = 10;

  longint write_cycle = -1;
  int first_new = -1;

  function new(vb_env env);
    super.new(env, 1'b0);
    sweeps = 12;
    signal_symbols = 30 + 3 * SYMBOLS_PER_FRAME + 2 * EXTRA_SYMBOLS;
    cycle_limit = longint'(real'(signal_symbols + 6) * 8448.0 * real'(rate_den) / real'(rate_num));
  endfunction

  virtual function string name();
    return {super.name(), ", estimation mode changed"};
  endfunction

  // First output that starts a frame after the write
  function int first_in_new_mode();
    if (write_cycle < 0) return -1;
    foreach (board.items[i]) begin
      if (board.items[i].user[16] && board.items[i].user[23:17] == '0 &&
          board.item_cycle[i] > write_cycle)
        return i;
    end
    return -1;
  endfunction

  virtual function bit enough();
    int first = first_in_new_mode();
    return indices_seen() == SYMBOLS_PER_FRAME && first >= 0 &&
        board.items.size() >= first + EXTRA_SYMBOLS;
  endfunction

  task maybe_write(string what);
    logic [31:0] user;
    if (write_cycle >= 0 || board.items.size() == 0) return;
    user = board.items[board.items.size()-1].user;
    if (!user[16] || int'(user[23:17]) < WRITE_FROM || int'(user[23:17]) > WRITE_TO) return;
    est_1d = 1'b1;
    enable(tap_ctrl_value());
    write_cycle = longint'(env.vif.cycle);
    $display(
        "%s: CTRL.EST_MODE 1 written at cycle %0d after output tag %0d (symbol %0d of its frame)",
        what, write_cycle, tag_of(board.items.size() - 1), user[23:17]);
  endtask

  // Outputs with a one-dimensional interpolation job, which the values step of
  // the tap path runs only in one-dimensional mode
  function bit one_dimensional(int i);
    foreach (vb_model_pkg::vb_probes::jobs[n]) begin
      if (vb_model_pkg::vb_probes::jobs[n].kind == vb_model_pkg::JOB_INTERP &&
          vb_model_pkg::vb_probes::jobs[n].desc.tag == board.items[i].tag() &&
          vb_model_pkg::vb_probes::jobs[n].est_mode == EST_1D)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  virtual task body();
    string what = name();
    acquire_with_estimator();
    while (!enough()) begin
      poll_step(what);
      maybe_write(what);
      report_progress(what);
    end
    judge_run(what);
  endtask

  // The old mode up to the frame start after the write, the new one after it
  virtual function void check_passes(string what);
    int after = 0;
    super.check_passes(what);
    first_new = first_in_new_mode();
    foreach (board.items[i]) begin
      if (i < first_new && one_dimensional(i))
        $fatal(
            1,
            "%s: output tag %0d before the frame start of tag %0d ran one-dimensional",
            what,
            tag_of(
                i
            ),
            tag_of(
                first_new
            )
        );
      if (i >= first_new) after += int'(one_dimensional(i));
    end
    $display("%s: %0d of %0d outputs from tag %0d on ran one-dimensional values", what, after,
             board.items.size() - first_new, tag_of(first_new));
    if (after == 0) $fatal(1, "%s: no output ran one-dimensional after the change", what);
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
  occupancy_frame_mode_test mode_change;
  case (name)
    "occupancy_frame_8k": begin
      occupancy = new(env, 1'b0);
      return occupancy;
    end
    "occupancy_frame_8k_1d": begin
      occupancy = new(env, 1'b1);
      return occupancy;
    end
    "occupancy_frame_8k_mode_change": begin
      mode_change = new(env);
      return mode_change;
    end
    "float_occupancy_8k": begin
      recorded = new(env, name);
      return recorded;
    end
    default: return null;
  endcase
endfunction
