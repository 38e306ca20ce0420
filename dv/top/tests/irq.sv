// Interrupt enable and clear logic, with window drops provoked by a held output

class irq_test extends vb_datapath_test;
  localparam logic [31:0] DROP = 32'(1 << IRQ_SYM_DROP);
  int outputs_wanted;

  function new(vb_env env);
    super.new(env);
    salt = 3;
    first_symbol = 48;
    signal_symbols = 36;
    cycle_limit = longint'(real'(signal_symbols + 8) * real'(2560 * rate_den));
  endfunction

  // One poll of the datapath, with o_irq low while nothing is enabled
  task step(string what);
    if (!signal_left()) begin
      report_state(what);
      $fatal(1, "irq: signal ran out during %s with %0d symbols out", what, board.items.size());
    end
    env.cycles(poll_cycles);
    if (env.vif.irq) $fatal(1, "o_irq high with IRQ_ENABLE 0");
    poll();
  endtask

  // o_irq is the OR of the enabled status bits; allow two cycles for it to
  // follow a register write
  task expect_irq(logic [31:0] status, logic [31:0] enable, string what);
    env.cycles(2);
    if (env.vif.irq !== |(status & enable))
      $fatal(
          1,
          "%s: o_irq %b with IRQ_STATUS 0x%0h and IRQ_ENABLE 0x%0h",
          what,
          env.vif.irq,
          status,
          enable
      );
  endtask

  virtual task body();
    logic [31:0] status;
    logic [31:0] drops;
    longint took;
    longint start_cycle;

    cold_start();

    // Enable bits with nothing pending
    for (int mask = 0; mask < 8; mask++) begin
      env.write(REG_IRQ_ENABLE, 32'(mask));
      env.expect_reg(REG_IRQ_ENABLE, 32'(mask), "IRQ_ENABLE");
      expect_irq(32'h0, 32'(mask), "nothing pending");
    end
    env.write(REG_IRQ_ENABLE, 32'h0);
    env.write(REG_IRQ_STATUS, 32'h7);
    env.expect_reg(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS with nothing pending");

    // A DVB-T signal with the output held once symbols leave. Windows then
    // find both sample-buffer halves owned and drop, and every carrier that
    // does leave is judged against the transmitted symbols.
    build_signal();
    check_comparison();
    load_tables();
    start_watch();
    enable(ctrl_value());
    start_signal();
    while (board.items.size() < 4) step("acquisition");

    drops_allowed = 1'b1;
    env.monitor.ready_percent = 0;
    start_cycle = longint'(env.vif.cycle);
    drops = 0;
    while (drops == 0 && longint'(env.vif.cycle) - start_cycle < longint'(4.0 * period_cycles()))
    begin
      step("output held");
      env.read(REG_CNT_DROP, drops);
    end
    if (drops == 0)
      $fatal(
          1,
          "no window dropped in %0d cycles with the output held, SYM_DROP could not be checked",
          longint'(env.vif.cycle) - start_cycle
      );
    env.read(REG_IRQ_STATUS, status);
    if (!status[IRQ_SYM_DROP]) $fatal(1, "CNT_DROP is %0d but IRQ_STATUS.SYM_DROP is clear", drops);

    // Stopping with the output held waits for the open symbol, so we release
    // the sink and let the output drain first
    env.monitor.ready_percent = 70;
    outputs_wanted = board.items.size() + 2;
    while (board.items.size() < outputs_wanted) step("release");
    drops_allowed = 1'b0;

    // Enough symbols after the drop for it to show as a gap in the output
    outputs_wanted = board.items.size() + 4;
    while (board.items.size() < outputs_wanted) step("after the release");
    settle();
    if (env.vif.irq) $fatal(1, "o_irq high with IRQ_ENABLE 0");
    env.read(REG_CNT_DROP, drops);
    check_outputs(int'(drops), "irq");

    // Quiet receiver, so the status can only change by our writes
    env.ddc.on = 1'b0;
    env.cycles(20);
    disable_and_wait(2000, took);
    env.read(REG_IRQ_STATUS, status);
    if (!status[IRQ_SYM_DROP]) $fatal(1, "SYM_DROP lost by the stop");
    expect_irq(status, 32'h0, "all disabled");

    // Each enable pattern against the pending bits
    for (int mask = 0; mask < 8; mask++) begin
      env.write(REG_IRQ_ENABLE, 32'(mask));
      expect_irq(status, 32'(mask), "pending drop");
    end

    // Clearing writes: zero and other bits keep SYM_DROP, one clears it
    env.write(REG_IRQ_ENABLE, DROP);
    env.write(REG_IRQ_STATUS, 32'h0);
    env.expect_reg(REG_IRQ_STATUS, status, "IRQ_STATUS after writing zero");
    env.write(REG_IRQ_STATUS, ~DROP);
    env.expect_reg(REG_IRQ_STATUS, status & DROP, "IRQ_STATUS after clearing other bits");
    expect_irq(DROP, DROP, "drop enabled");
    env.write(REG_IRQ_STATUS, DROP);
    env.expect_reg(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after clearing SYM_DROP");
    expect_irq(32'h0, DROP, "drop cleared");

    // Counters keep their value through the stop and clear together
    env.expect_reg(REG_CNT_DROP, drops, "CNT_DROP after the stop");
    env.write(REG_CNT_CLEAR, 32'h1);
    foreach (env.map.regs[i]) begin
      vb_reg_spec spec = env.map.regs[i];
      if (spec.name.substr(0, 3) == "CNT_" && spec.access == ACC_RO)
        env.expect_reg(spec.addr, 32'h0, {spec.name, " after CNT_CLEAR"});
    end
    env.expect_reg(REG_OCC_PEAK, 32'h0, "OCC_PEAK after CNT_CLEAR");

    $display("irq: SYM_DROP raised by %0d drops, LOCK_LOSS and TPS_READY not provoked", drops);
    env.finish();
  endtask
endclass
