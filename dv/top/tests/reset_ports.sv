// Ports around a reset, against the interface chapter's reset rules

class reset_ports_test extends vb_test;
  // Cycles after i_rst_n rises until the logic leaves reset and the ports open
  localparam int RESET_CYCLES = 2;

  int cycles_checked = 0;
  int closed_checked = 0;
  int violations = 0;

  function new(vb_env env);
    super.new(env);
    cycle_limit = 200_000;
  endfunction

  local function void violation(string what);
    violations++;
    if (violations <= 10) $display("ERROR cycle %0d: %s", env.vif.cycle, what);
  endfunction

  // Every cycle with i_rst_n low and the RESET_CYCLES after it must close the
  // ports. From the cycle after i_rst_n is first low until the ports open,
  // the status outputs read their reset values.
  task check_ports();
    int closed_left = 0;
    bit reset_before = 1'b0;
    forever begin
      @(posedge env.vif.clk);
      cycles_checked++;
      if (!env.vif.rst_n || closed_left > 0) begin
        closed_checked++;
        if (env.vif.pready) violation("pready high while the ports are closed");
        if (env.vif.s_tready != '0) violation("input tready high while the ports are closed");
        if (env.vif.m_tvalid) violation("output tvalid high while the ports are closed");
        if (reset_before && (env.vif.lock || env.vif.mode || env.vif.guard != '0 || env.vif.irq))
          violation($sformatf(
                    "status lock %b mode %b guard %0d irq %b in reset",
                    env.vif.lock,
                    env.vif.mode,
                    env.vif.guard,
                    env.vif.irq
                    ));
      end
      reset_before = !env.vif.rst_n || (reset_before && closed_left > 0);
      if (!env.vif.rst_n) closed_left = RESET_CYCLES;
      else if (closed_left > 0) closed_left--;
    end
  endtask

  // A write whose setup phase lies offset cycles after reset waits for the
  // ports to open, and then lands
  task write_after_reset(logic [15:0] addr, int offset);
    vb_apb_result_t result;
    logic [31:0] value = 32'($urandom_range(1, 7));
    int expected = (RESET_CYCLES - offset > 1) ? RESET_CYCLES - offset : 1;
    repeat (offset) @(posedge env.vif.clk);
    env.apb.access(1'b1, addr, value, 4'hF, result);
    if (result.aborted || result.error) violation("write after reset refused");
    if (result.waits != expected)
      violation($sformatf(
                "write %0d cycles after reset took %0d wait states, expected %0d",
                offset,
                result.waits,
                expected
                ));
    env.expect_reg(addr, value, $sformatf("write %0d cycles after reset", offset));
    env.write(addr, 32'h0);
  endtask

  // Setup phase in the last cycle before reset, then the access phase held
  // through length reset cycles. With keep the master holds it after reset
  // too, and it is served once the ports open; otherwise the master gives up
  // in reset and nothing may change.
  task write_across_reset(logic [15:0] addr, logic [31:0] value, int length, bit keep,
                          output int waits);
    env.vif.psel <= 1'b1;
    env.vif.penable <= 1'b0;
    env.vif.pwrite <= 1'b1;
    env.vif.paddr <= addr;
    env.vif.pwdata <= value;
    env.vif.pstrb <= 4'hF;
    env.vif.pprot <= 3'($urandom());
    @(posedge env.vif.clk);

    env.vif.rst_n   <= 1'b0;
    env.vif.penable <= 1'b1;
    repeat (length) @(posedge env.vif.clk);
    if (!keep) env.apb.release_bus();
    env.vif.rst_n <= 1'b1;

    waits = 0;
    if (!keep) return;
    forever begin
      @(posedge env.vif.clk);
      if (env.vif.pready) break;
      waits++;
      if (waits > 16) $fatal(1, "write held across reset never served");
    end
    if (env.vif.pslverr) violation("write held across reset refused");
    env.apb.release_bus();
  endtask

  task table_across_reset(bit keep);
    logic [15:0] addr = TBL_SIGN_BASE + 16'(4 * $urandom_range(0, TBL_SIGN_WORDS - 2));
    logic [31:0] old_value = $urandom();
    logic [31:0] new_value = ~old_value;
    int waits;
    env.write(addr, old_value);
    write_across_reset(addr, new_value, $urandom_range(1, 6), keep, waits);
    if (keep && waits != RESET_CYCLES + 1)
      violation($sformatf(
                "table write held across reset took %0d wait states after reset, expected %0d",
                waits,
                RESET_CYCLES + 1
                ));
    env.expect_reg(addr, keep ? new_value : old_value,
                   keep ? "table write served after reset" : "table write given up in reset");
  endtask

  task register_across_reset(bit keep);
    logic [31:0] value = 32'($urandom_range(1, 7));
    int waits;
    env.write(REG_IRQ_ENABLE, 32'h0);
    write_across_reset(REG_IRQ_ENABLE, value, $urandom_range(1, 6), keep, waits);
    if (keep && waits != RESET_CYCLES + 1)
      violation($sformatf(
                "register write held across reset took %0d wait states after reset, expected %0d",
                waits,
                RESET_CYCLES + 1
                ));
    env.expect_reg(REG_IRQ_ENABLE, keep ? value : 32'h0,
                   keep ? "IRQ_ENABLE served after reset" : "IRQ_ENABLE given up in reset");
    env.write(REG_IRQ_ENABLE, 32'h0);
  endtask

  // A table read whose access phase is held across reset is served once the
  // ports open, from its own word
  task read_across_reset();
    logic [15:0] addr = TBL_SIGN_BASE + 16'(4 * $urandom_range(0, TBL_SIGN_WORDS - 1));
    logic [31:0] value = $urandom();
    int waits = 0;
    env.write(addr, value);
    env.vif.psel <= 1'b1;
    env.vif.penable <= 1'b0;
    env.vif.pwrite <= 1'b0;
    env.vif.paddr <= addr;
    env.vif.pwdata <= $urandom();
    env.vif.pstrb <= 4'h0;
    @(posedge env.vif.clk);

    env.vif.rst_n   <= 1'b0;
    env.vif.penable <= 1'b1;
    repeat ($urandom_range(1, 6)) @(posedge env.vif.clk);
    env.vif.rst_n <= 1'b1;
    forever begin
      @(posedge env.vif.clk);
      if (env.vif.pready) break;
      waits++;
      if (waits > 16) $fatal(1, "read held across reset never served");
    end
    if (env.vif.pslverr) violation("table read held across reset refused");
    if (env.vif.prdata != value)
      violation($sformatf(
                "table read held across reset returned %08h, expected %08h", env.vif.prdata, value
                ));
    env.apb.release_bus();
  endtask

  virtual task body();
    cold_start();
    fork
      check_ports();
    join_none

    // Input offered in every cycle, also across every reset
    env.ddc.source = SRC_NOISE;
    env.ddc.set_rate(1, 1);
    env.ddc.on = 1'b1;

    for (int round = 0; round < 24; round++) begin
      case (round % 4)
        0: begin
          env.reset($urandom_range(1, 6));
          write_after_reset((round % 8 == 0) ? REG_IRQ_ENABLE : REG_SCALE, (round / 4) % 4);
        end
        1: begin
          table_across_reset(1'b1);
          read_across_reset();
        end
        2: table_across_reset(1'b0);
        default: register_across_reset(round % 8 == 3);
      endcase
      env.cycles($urandom_range(0, 40));
    end

    env.ddc.on = 1'b0;
    env.cycles(20);
    $display("reset ports: %0d cycles checked, %0d with the ports closed, %0d violations",
             cycles_checked, closed_checked, violations);
    if (violations != 0) $fatal(1, "%0d port violations around reset", violations);
    env.finish();
  endtask
endclass
