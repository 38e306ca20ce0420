// Interrupt enable and clear logic, with window drops provoked by overload

class irq_test extends vb_test;
  localparam logic [31:0] DROP = 32'(1 << IRQ_SYM_DROP);

  function new(vb_env env);
    super.new(env);
    cycle_limit = 1_000_000;
  endfunction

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

    // Guard-repeated noise in forced 2K, 1/4 guard, at one sample per slot.
    // A window then starts every 10,240 cycles, which we expect to be shorter
    // than the job list of a 2K symbol, so windows find no free sample-buffer
    // half and drop. If none drops, the test fails, because SYM_DROP could not
    // be checked.
    env.ddc.source = SRC_GUARD;
    env.ddc.guard_fft = 2048;
    env.ddc.guard_len = 512;
    env.ddc.set_rate(1, 4);
    env.ddc.backlog_limit = 2;
    env.ddc.on = 1'b1;
    enable(forced(MODE_2K, GUARD_1_4));
    start_cycle = longint'(env.vif.cycle);
    drops = 0;
    while (drops == 0 && longint'(env.vif.cycle) - start_cycle < 600_000) begin
      env.cycles(4000);
      if (env.vif.irq) $fatal(1, "o_irq high with IRQ_ENABLE 0");
      env.read(REG_CNT_DROP, drops);
    end
    if (drops == 0)
      $fatal(
          1,
          "no window dropped in %0d cycles of overload, SYM_DROP could not be checked",
          longint'(env.vif.cycle) - start_cycle
      );
    env.read(REG_IRQ_STATUS, status);
    if (!status[IRQ_SYM_DROP]) $fatal(1, "CNT_DROP is %0d but IRQ_STATUS.SYM_DROP is clear", drops);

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
