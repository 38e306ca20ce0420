// Output carrier beats and the ordering rules of the output stream
class vb_out_beat;

  logic signed [OUT_W-1:0] i;
  logic signed [OUT_W-1:0] q;
  logic [REL_W-1:0] reliability;
  logic [TAG_W-1:0] tag;
  logic frame_sync;
  logic [SYM_IN_FRAME_W-1:0] sym_in_frame;
  logic [FRAME_CNT_W-1:0] frame_cnt;
  logic last;

  function logic [31:0] tdata();
    return {reliability, q, i};
  endfunction

  function logic [31:0] tuser();
    return {frame_cnt, sym_in_frame, frame_sync, tag};
  endfunction

  function void unpack(logic [31:0] data, logic [31:0] user, logic tlast);
    {reliability, q, i} = data;
    {frame_cnt, sym_in_frame, frame_sync, tag} = user;
    last = tlast;
  endfunction

  function string describe();
    return $sformatf(
        "I %0d Q %0d rel %0d tag %0d sync %0b sym %0d frame %0d last %0b",
        i,
        q,
        reliability,
        tag,
        frame_sync,
        sym_in_frame,
        frame_cnt,
        last
    );
  endfunction

endclass

// Checks count, tlast, constant tuser, tag order and frame fields per output symbol
class vb_stream_checker;

  int data_count = DATA_CARRIERS_8K;
  int errors;
  int symbols;
  int beats;
  int expected_gap = 1;
  bit have_previous;
  string last_error;

  logic [31:0] symbol_user;
  logic [31:0] previous_user;

  function void fail(string message);
    errors++;
    last_error = message;
    $display("STREAM ERROR: %s", message);
  endfunction

  function void set_mode(fft_mode_e mode);
    data_count = (mode == MODE_8K) ? DATA_CARRIERS_8K : DATA_CARRIERS_2K;
  endfunction

  // Tag gap the next symbol must show (1 unless a drop or slip is expected)
  function void expect_gap(int gap);
    expected_gap = gap;
  endfunction

  function void beat(logic [31:0] data, logic [31:0] user, logic tlast);
    vb_out_beat current;
    current = new();
    current.unpack(data, user, tlast);
    if (beats == 0) begin
      symbol_user = user;
      check_frame_fields(current);
    end else if (user != symbol_user) begin
      fail($sformatf(
           "tuser changed within symbol at carrier %0d: %h then %h", beats, symbol_user, user));
    end
    beats++;
    if (tlast != (beats == data_count)) begin
      fail($sformatf("tlast %0b on data carrier %0d of %0d", tlast, beats - 1, data_count));
    end
    if (tlast || beats == data_count) end_symbol();
  endfunction

  function void check_frame_fields(vb_out_beat current);
    logic [TAG_W-1:0] gap;
    logic [SYM_IN_FRAME_W-1:0] previous_sym;
    logic [FRAME_CNT_W-1:0] previous_frame;
    if (!current.frame_sync && (current.sym_in_frame != 0 || current.frame_cnt != 0)) begin
      fail($sformatf("frame fields set without frame sync: %s", current.describe()));
    end
    if (current.sym_in_frame >= SYMBOLS_PER_FRAME) begin
      fail($sformatf("symbol index in frame out of range: %s", current.describe()));
    end
    if (!have_previous) return;
    gap = current.tag - previous_user[TAG_W-1:0];
    if (int'(gap) != expected_gap) begin
      fail($sformatf(
           "tag %0d after %0d, expected a step of %0d",
           current.tag,
           previous_user[TAG_W-1:0],
           expected_gap
           ));
    end

    // frame position follows the tag while sync holds on both symbols
    if (current.frame_sync && previous_user[TAG_W] && int'(gap) == 1) begin
      previous_sym   = previous_user[TAG_W+SYM_IN_FRAME_W:TAG_W+1];
      previous_frame = previous_user[31:TAG_W+SYM_IN_FRAME_W+1];
      if (previous_sym == SYMBOLS_PER_FRAME - 1) begin
        if (current.sym_in_frame != 0 || current.frame_cnt != previous_frame + 1'b1) begin
          fail($sformatf("frame position does not advance: %s", current.describe()));
        end
      end else if (current.sym_in_frame != previous_sym + 1'b1 ||
                   current.frame_cnt != previous_frame) begin
        fail($sformatf("frame position does not advance: %s", current.describe()));
      end
    end
  endfunction

  function void end_symbol();
    if (beats != data_count) fail($sformatf("symbol with %0d data carriers", beats));
    previous_user = symbol_user;
    have_previous = 1'b1;
    expected_gap  = 1;
    symbols++;
    beats = 0;
  endfunction

  // A symbol left unfinished at the end of a test
  function void finish();
    if (beats != 0) fail($sformatf("partial symbol of %0d carriers at the end", beats));
  endfunction

endclass
