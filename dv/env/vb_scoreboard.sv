// Output symbols against the expected queue

class vb_sym_item;
  logic [31:0] user;
  bit mode;
  logic [31:0] carriers[$];

  function logic [TAG_W-1:0] tag();
    return user[TAG_W-1:0];
  endfunction

  function string describe();
    return $sformatf(
        "tag %0d sync %0d index %0d frame %0d, %0d carriers",
        user[15:0],
        user[16],
        user[23:17],
        user[31:24],
        carriers.size()
    );
  endfunction
endclass

class vb_scoreboard;
  // The transaction-level model pushes its prediction of every output
  // symbol here, in output order. With nothing queued, any symbol on the
  // output is unexpected.
  vb_sym_item expected[$];

  int observed = 0;
  int matched = 0;
  local bit have_tag = 1'b0;
  local logic [TAG_W-1:0] last_tag;

  function void expect_symbol(vb_sym_item item);
    expected.push_back(item);
  endfunction

  // Tags restart from acquisition after a reset
  virtual function void restart();
    have_tag = 1'b0;
  endfunction

  virtual function void observe(vb_sym_item item);
    vb_sym_item want;
    logic [TAG_W-1:0] step;
    observed++;

    // Tags never move backwards
    if (have_tag) begin
      step = item.tag() - last_tag;
      if (step == 0 || step[TAG_W-1])
        $fatal(1, "scoreboard: tag %0d follows tag %0d", item.tag(), last_tag);
    end
    have_tag = 1'b1;
    last_tag = item.tag();

    if (expected.size() == 0) $fatal(1, "scoreboard: unexpected symbol (%s)", item.describe());
    want = expected.pop_front();
    if (item.user !== want.user)
      $fatal(1, "scoreboard: got %s, expected %s", item.describe(), want.describe());
    if (item.carriers.size() != want.carriers.size())
      $fatal(1, "scoreboard: got %s, expected %s", item.describe(), want.describe());
    foreach (item.carriers[n]) begin
      if (item.carriers[n] !== want.carriers[n])
        $fatal(
            1,
            "scoreboard: tag %0d data carrier %0d is 0x%08h, expected 0x%08h",
            item.tag(),
            n,
            item.carriers[n],
            want.carriers[n]
        );
    end
    matched++;
  endfunction

  virtual function void final_check(bit leftover_allowed);
    if (!leftover_allowed && expected.size() != 0)
      $fatal(1, "scoreboard: %0d expected symbols never came out", expected.size());
    $display("scoreboard: %0d symbols out, %0d matched, %0d still expected", observed, matched,
             expected.size());
  endfunction

endclass
