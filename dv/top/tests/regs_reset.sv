// Reset values, access types, strobes, clamps and refused accesses

class regs_reset_test extends vb_test;
  logic [31:0] shadow[logic [15:0]];

  function new(vb_env env);
    super.new(env);
    cycle_limit = 200_000;
  endfunction

  // TAU_C follows WIN_CTRL.BACKOFF while there is no tap list
  task check_all(string what);
    if (shadow.exists(REG_TAU_C) && shadow.exists(REG_WIN_CTRL))
      shadow[REG_TAU_C] = 32'(shadow[REG_WIN_CTRL][27:16]);
    foreach (env.map.regs[i]) begin
      vb_reg_spec spec = env.map.regs[i];
      if (shadow.exists(spec.addr))
        env.expect_reg(spec.addr, shadow[spec.addr], {what, " ", spec.name});
    end
  endtask

  // Registers whose reads are fixed while the receiver is stopped. STATUS
  // is left out once CTRL has been written, because MODE and GUARD may
  // follow the forced fields.
  function void load_shadow();
    shadow.delete();
    foreach (env.map.regs[i]) begin
      vb_reg_spec spec = env.map.regs[i];
      if (spec.addr == REG_STATUS) continue;
      shadow[spec.addr] = spec.access == ACC_WO ? 32'h0 : spec.reset_value;
    end
  endfunction

  task write_and_track(vb_reg_spec spec, logic [31:0] data, logic [3:0] strb);
    env.write(spec.addr, data, strb);
    shadow[spec.addr] = spec.after_write(shadow[spec.addr], data, strb);
    env.expect_reg(spec.addr, shadow[spec.addr], $sformatf(
                   "%s after write 0x%08h strobe %b", spec.name, data, strb));
  endtask

  virtual task body();
    logic [31:0] value_before;
    logic [15:0] addr;
    int holes;

    cold_start();
    load_shadow();

    // Read-write registers, ENABLE held at 0 and SNAP_CTRL on its own below
    foreach (env.map.regs[i]) begin
      vb_reg_spec spec = env.map.regs[i];
      logic [31:0] keep = (spec.addr == REG_CTRL) ? ~32'h1 : 32'hFFFF_FFFF;
      if (spec.access != ACC_RW || spec.addr == REG_SNAP_CTRL) continue;
      write_and_track(spec, 32'hFFFF_FFFF & keep, 4'hF);
      write_and_track(spec, 32'h0, 4'hF);
      write_and_track(spec, 32'hFFFF_FFFF & keep, 4'hF);
      for (int byte_index = 0; byte_index < 4; byte_index++) begin
        write_and_track(spec, 32'h0, 4'(1 << byte_index));
      end
      repeat (12) write_and_track(spec, $urandom() & keep, 4'($urandom()));
    end
    check_all("after read-write pass");

    // Limited fields at and just past their limits
    begin
      vb_reg_spec est = env.map.find(REG_EST_CTRL);
      vb_reg_spec dd = env.map.find(REG_DD_CTRL);
      vb_reg_spec acq = env.map.find(REG_ACQ_CTRL);
      vb_reg_spec size = env.map.find(REG_TABLE_SIZE);
      write_and_track(est, {2'b0, 14'(FFT_N_MAX), 2'b0, 6'(ITER_MAX), 2'b0, 6'(TAP_MAX)}, 4'hF);
      write_and_track(est, {2'b0, 14'(FFT_N_MAX + 1), 2'b0, 6'(ITER_MAX + 1), 2'b0, 6'(TAP_MAX + 1)
                      }, 4'hF);
      write_and_track(est, 32'h0, 4'hF);
      write_and_track(est, {2'b0, 14'h3FFF, 2'b0, 6'h3F, 2'b0, 6'h3F}, 4'b0100);
      write_and_track(est, 32'h0, 4'hF);
      write_and_track(est, {2'b0, 14'h3FFF, 16'h0}, 4'b1000);
      write_and_track(dd, 32'h0000_00A5, 4'hF);
      write_and_track(dd, 32'h0000_0F00, 4'b0010);
      write_and_track(acq, 32'h0000_0009, 4'hF);
      write_and_track(acq, 32'h0000_0008, 4'hF);
      write_and_track(acq, 32'h0000_000F, 4'h1);
      write_and_track(size, {9'b0, 7'(TPS_MAX + 1), 8'b0, 8'(CP_MAX + 1)}, 4'hF);
      write_and_track(size, {9'b0, 7'(TPS_MAX), 8'b0, 8'(CP_MAX)}, 4'hF);
      write_and_track(size, 32'hFFFF_FFFF, 4'b0100);
    end

    // Read-only registers refuse writes and keep their value
    foreach (env.map.regs[i]) begin
      vb_reg_spec spec = env.map.regs[i];
      if (spec.access != ACC_RO) continue;
      repeat (3) begin
        env.read(spec.addr, value_before);
        env.write_refused(spec.addr, $urandom(), 4'($urandom()), {spec.name, " is read-only"});
        env.expect_reg(spec.addr, value_before, {spec.name, " after a refused write"});
      end
    end

    // Write-one-to-clear with no event pending stays clear
    env.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    env.expect_reg(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after clearing writes");

    // Write-only counter clear reads zero
    env.write(REG_CNT_CLEAR, 32'h1);
    env.write(REG_CNT_CLEAR, $urandom());
    env.expect_reg(REG_CNT_CLEAR, 32'h0, "CNT_CLEAR read");

    // Snapshot request stays pending while stopped, READY ignores writes
    env.write(REG_SNAP_CTRL, 32'hFFFF_FFFE);
    env.expect_reg(REG_SNAP_CTRL, 32'h0, "SNAP_CTRL after writing READY");
    env.write(REG_SNAP_CTRL, 32'h1);
    env.expect_reg(REG_SNAP_CTRL, 32'h1, "SNAP_CTRL with a request pending");
    shadow[REG_SNAP_CTRL] = 32'h1;

    // Unaligned addresses of mapped registers
    foreach (env.map.regs[i]) begin
      vb_reg_spec spec = env.map.regs[i];
      addr = spec.addr | 16'($urandom_range(1, 3));
      env.read_refused(addr, 1'b0, "unaligned");
      env.write_refused(addr, $urandom(), 4'hF, "unaligned");
    end
    check_all("after unaligned accesses");

    // Unmapped addresses, the holes of the map and random ones
    foreach (env.map.regs[i]) begin
      addr = env.map.regs[i].addr + 16'h4;
      if (env.map.mapped(addr)) continue;
      env.read_refused(addr, 1'b1, "unmapped");
      env.write_refused(addr, 32'hFFFF_FFFF, 4'hF, "unmapped");
    end
    holes = 0;
    while (holes < 64) begin
      addr = 16'($urandom()) & 16'hFFFC;
      if (env.map.mapped(addr)) continue;
      holes++;
      env.read_refused(addr, 1'b1, "unmapped");
      env.write_refused(addr, $urandom(), 4'($urandom()), "unmapped");
    end
    check_all("after unmapped accesses");

    // Every protection value is accepted
    env.apb.max_idle = 0;
    for (int prot = 0; prot < 8; prot++) begin
      env.apb.fixed_prot = prot;
      write_and_track(env.map.find(REG_TAP_THRESH), $urandom(), 4'hF);
      env.expect_reg(REG_ID, ID_VALUE, $sformatf("ID with pprot %0d", prot));
      env.expect_reg(REG_VERSION, 32'h0000_0100, $sformatf("VERSION with pprot %0d", prot));
    end
    env.apb.fixed_prot = -1;
    env.apb.max_idle   = 2;

    // Reset returns everything, the pending snapshot request included
    env.reset($urandom_range(1, 6));
    @(posedge env.vif.clk);
    env.check_reset_values("after second reset");

    env.finish();
  endtask
endclass
