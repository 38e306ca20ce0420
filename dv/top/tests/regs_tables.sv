// Table loads, refused table accesses, snapshot windows and reset

class regs_tables_test extends vb_test;
  logic [31:0] shadow[logic [15:0]];

  function new(vb_env env);
    super.new(env);
    cycle_limit = 400_000;
  endfunction

  task load_table(vb_table_spec table_spec);
    logic [31:0] value;
    for (int index = 0; index < table_spec.words; index++) begin
      value = table_spec.random_entry();

      // Upper bits outside the entry are written as noise and must read zero
      env.write(table_spec.base + 16'(4 * index), value | (~table_spec.mask & $urandom()));
      shadow[table_spec.base+16'(4*index)] = value;
    end
  endtask

  task check_word(vb_table_spec table_spec, int index, string what);
    logic [15:0] addr = table_spec.base + 16'(4 * index);
    logic [31:0] data;
    logic [31:0] defined = table_spec.defined_bits(index);
    env.read(addr, data);
    if (env.apb.last_waits != 1)
      $fatal(
          1,
          "%s: %s word %0d read with %0d wait states, one expected",
          what,
          table_spec.name,
          index,
          env.apb.last_waits
      );
    if ((data & defined) !== (shadow[addr] & defined) || (data & ~table_spec.mask) != 0)
      $fatal(
          1,
          "%s: %s word %0d reads 0x%08h, expected 0x%08h",
          what,
          table_spec.name,
          index,
          data,
          shadow[addr]
      );
  endtask

  task check_tables(string what);
    foreach (env.map.tables[i]) begin
      vb_table_spec table_spec = env.map.tables[i];
      if (table_spec.snapshot) continue;
      for (int index = 0; index < table_spec.words; index++) check_word(table_spec, index, what);
    end
  endtask

  // A refused write leaves the word as it was
  task refuse_and_check(vb_table_spec table_spec, int index, logic [31:0] value, logic [3:0] strb,
                        string why);
    env.write_refused(table_spec.base + 16'(4 * index), value, strb, why);
    check_word(table_spec, index, {"after ", why});
  endtask

  task refuse_all_tables(string why);
    foreach (env.map.tables[i]) begin
      vb_table_spec table_spec = env.map.tables[i];
      int index;
      if (table_spec.snapshot) continue;
      for (int n = 0; n < 3; n++) begin
        index = table_spec.pick(n);
        env.read_refused(table_spec.base + 16'(4 * index), 1'b1, why);
        env.write_refused(table_spec.base + 16'(4 * index), table_spec.random_entry(), 4'hF, why);
      end
    end
  endtask

  task snapshot_windows(string when);
    logic [31:0] value_before;
    logic [31:0] value_after;
    foreach (env.map.tables[i]) begin
      vb_table_spec table_spec = env.map.tables[i];
      logic [15:0] addr;
      int index;
      if (!table_spec.snapshot) continue;
      for (int n = 0; n < 6; n++) begin
        index = table_spec.pick(n);
        addr  = table_spec.base + 16'(4 * index);
        env.read(addr, value_before);
        env.write_refused(addr, ~value_before, 4'hF, {"snapshot write ", when});
        env.read(addr, value_after);
        if (value_after !== value_before)
          $fatal(
              1,
              "snapshot word 0x%04h changed from 0x%08h to 0x%08h by a refused write",
              addr,
              value_before,
              value_after
          );
      end
    end
  endtask

  virtual task body();
    vb_table_spec cp = null;
    int index;
    logic [31:0] value;
    longint took;

    cold_start();

    // Every table word while stopped, read back whole
    foreach (env.map.tables[i]) if (!env.map.tables[i].snapshot) load_table(env.map.tables[i]);
    foreach (env.map.tables[i]) if (env.map.tables[i].base == TBL_CP_BASE) cp = env.map.tables[i];
    check_tables("after load");

    // Random rewrites, first and last words included
    repeat (200) begin
      vb_table_spec table_spec = env.map.tables[$urandom_range(0, 5)];
      index = $urandom_range(0, 3) == 0 ? table_spec.words - 1 :
          $urandom_range(0, table_spec.words - 1);
      value = table_spec.random_entry();
      env.write(table_spec.base + 16'(4 * index), value);
      shadow[table_spec.base+16'(4*index)] = value;
      if ($urandom_range(0, 1) == 1) check_word(table_spec, index, "after rewrite");
    end
    check_tables("after rewrites");

    // Partial strobes and off-grid continual pilots
    foreach (env.map.tables[i]) begin
      vb_table_spec table_spec = env.map.tables[i];
      logic [3:0] strb;
      if (table_spec.snapshot) continue;
      repeat (4) begin
        do strb = 4'($urandom()); while (strb == 4'hF);
        index = $urandom_range(0, table_spec.words - 1);
        refuse_and_check(table_spec, index, table_spec.random_entry(), strb, "partial strobe");
      end
    end
    refuse_and_check(cp, 0, 32'd1, 4'hF, "continual pilot off the grid");
    refuse_and_check(cp, cp.words - 1, 32'd6815, 4'hF, "continual pilot off the grid");
    repeat (8) begin
      do value = $urandom_range(0, CARRIERS_8K - 1); while (value % 3 == 0);
      refuse_and_check(cp, $urandom_range(0, cp.words - 1), value, 4'hF,
                       "continual pilot off the grid");
    end

    // Positions past the last 8K carrier, with noise in the bits above the entry
    foreach (env.map.tables[i]) begin
      vb_table_spec table_spec = env.map.tables[i];
      bit on_grid = (table_spec.base == TBL_CP_BASE);
      if (table_spec.base != TBL_CP_BASE && table_spec.base != TBL_TPS_BASE) continue;
      for (int n = 0; n < 10; n++) begin
        case (n)
          0: value = on_grid ? 32'd6819 : 32'(CARRIERS_8K);
          1: value = on_grid ? 32'd8190 : 32'd8191;
          default:
          value = on_grid ? 3 * $urandom_range(CARRIERS_8K / 3 + 1, 8190 / 3) :
              $urandom_range(CARRIERS_8K, 8191);
        endcase
        if (n >= 5) value |= ~table_spec.mask & $urandom();
        refuse_and_check(table_spec, table_spec.pick(n), value, 4'hF, "position above 6,816");
      end

      // The last carrier itself is a legal entry
      index = table_spec.pick(2);
      env.write(table_spec.base + 16'(4 * index), 32'(CARRIERS_8K - 1));
      shadow[table_spec.base+16'(4*index)] = 32'(CARRIERS_8K - 1);
      check_word(table_spec, index, "after writing position 6,816");
    end

    // Snapshot windows while stopped
    snapshot_windows("while stopped");

    // Running receiver refuses every table access, snapshots stay readable
    enable(32'h0);
    refuse_all_tables("table access while running");
    snapshot_windows("while running");
    disable_and_wait(2000, took);
    check_tables("after refused accesses while running");

    // Table contents survive reset
    env.reset($urandom_range(1, 20));
    @(posedge env.vif.clk);
    check_tables("after reset");

    env.finish();
  endtask
endclass
