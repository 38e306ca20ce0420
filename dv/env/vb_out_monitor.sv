// Output stream sink with random backpressure, collecting symbols

class vb_out_monitor;
  virtual vb_top_if vif;
  vb_scoreboard scoreboard;

  int ready_percent = 70;

  // Above 0, ready is high in exactly one cycle of every ready_period instead
  int ready_period = 0;
  local int ready_count = 0;

  longint carriers = 0;
  int symbols = 0;

  local vb_sym_item current;
  local bit holding = 1'b0;
  local logic [31:0] held_data;
  local logic [31:0] held_user;
  local logic held_last;

  function new(virtual vb_top_if vif, vb_scoreboard scoreboard);
    this.vif = vif;
    this.scoreboard = scoreboard;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      observe();
      if (ready_period > 0) begin
        ready_count = (ready_count + 1) % ready_period;
        vif.m_tready <= (ready_count == 0);
      end else begin
        vif.m_tready <= ($urandom_range(0, 99) < ready_percent);
      end
    end
  endtask

  local function void observe();
    int expected_count;

    // Reset ends a symbol without completing it
    if (!vif.rst_n) begin
      if (vif.m_tvalid) $fatal(1, "out: tvalid high in reset at cycle %0d", vif.cycle);
      if (current != null) scoreboard.restart();
      current = null;
      holding = 1'b0;
      return;
    end

    // Payload holds until the transfer
    if (holding) begin
      if (!vif.m_tvalid)
        $fatal(1, "out: tvalid dropped before the transfer at cycle %0d", vif.cycle);
      if (vif.m_tdata !== held_data || vif.m_tuser !== held_user || vif.m_tlast !== held_last)
        $fatal(1, "out: payload changed while stalled at cycle %0d", vif.cycle);
    end
    holding   = vif.m_tvalid && !vif.m_tready;
    held_data = vif.m_tdata;
    held_user = vif.m_tuser;
    held_last = vif.m_tlast;

    if (!(vif.m_tvalid && vif.m_tready)) return;
    if (current == null) begin
      current = new();
      current.user = vif.m_tuser;
      current.mode = vif.mode;
      if (!vif.m_tuser[16] && vif.m_tuser[31:17] != 0)
        $fatal(1, "out: frame fields 0x%04h without frame sync", vif.m_tuser[31:17]);
      if (int'(vif.m_tuser[23:17]) >= SYMBOLS_PER_FRAME)
        $fatal(1, "out: symbol index %0d in frame", vif.m_tuser[23:17]);
    end else if (vif.m_tuser !== current.user) begin
      $fatal(1, "out: tuser changed inside symbol tag %0d at cycle %0d", current.tag(), vif.cycle);
    end
    current.carriers.push_back(vif.m_tdata);
    carriers++;

    expected_count = current.mode ? DATA_CARRIERS_8K : DATA_CARRIERS_2K;
    if (vif.m_tlast) begin
      if (current.carriers.size() != expected_count)
        $fatal(
            1,
            "out: symbol tag %0d ended after %0d carriers, %0d expected",
            current.tag(),
            current.carriers.size(),
            expected_count
        );
      symbols++;
      scoreboard.observe(current);
      current = null;
    end else if (current.carriers.size() >= expected_count) begin
      $fatal(1, "out: symbol tag %0d has no tlast after %0d carriers", current.tag(),
             expected_count);
    end
  endfunction

endclass
