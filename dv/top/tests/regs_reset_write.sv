// Writes whose access phase falls in reset

class regs_reset_write_test extends vb_test;
  int checked = 0;
  int wrong   = 0;

  function new(vb_env env);
    super.new(env);
    cycle_limit = 100_000;
  endfunction

  // Setup phase of the write in the last cycle before reset, the access phase
  // held for held reset cycles, then the bus idle for the rest of reset.
  // Returns on the edge that releases reset.
  task write_cut_by_reset(logic [15:0] addr, logic [31:0] value, int held);
    int idle = $urandom_range(0, 3);
    env.apb.write_into_reset(addr, value, held);
    repeat (idle) @(posedge env.vif.clk);
    env.vif.rst_n <= 1'b1;
  endtask

  // Read in the first cycle after reset, which waits until the logic leaves
  // reset two cycles after i_rst_n rises
  task read_after_reset(logic [15:0] addr, output logic [31:0] data);
    env.read(addr, data);
    if (env.apb.last_waits != 2)
      $fatal(1, "0x%04h read after reset with %0d wait states", addr, env.apb.last_waits);
  endtask

  task cut_table_write(vb_table_spec table_spec, int index, int held);
    logic [15:0] addr = table_spec.base + 16'(4 * index);
    logic [31:0] defined = table_spec.defined_bits(index);
    logic [31:0] old_value = table_spec.random_entry();
    logic [31:0] new_value;
    logic [31:0] data;

    env.write(addr, old_value);
    do begin
      new_value = table_spec.random_entry();
    end while ((new_value & defined) == (old_value & defined));
    write_cut_by_reset(addr, new_value, held);
    read_after_reset(addr, data);
    checked++;
    if ((data & defined) !== (old_value & defined)) begin
      wrong++;
      $display(
          "ERROR %s word %0d reads 0x%08h after a write of 0x%08h cut by reset, expected 0x%08h",
          table_spec.name, index, data, new_value, old_value);
    end
  endtask

  task cut_register_write(vb_reg_spec spec, int held);
    logic [31:0] value;
    logic [31:0] stored;
    logic [31:0] data;

    do begin
      value  = $urandom();
      stored = spec.after_write(spec.reset_value, value, 4'hF);
    end while (stored == spec.reset_value);
    env.write(spec.addr, ~value);
    write_cut_by_reset(spec.addr, value, held);
    read_after_reset(spec.addr, data);
    checked++;
    if (data !== spec.reset_value) begin
      wrong++;
      $display("ERROR %s reads 0x%08h after a write of 0x%08h cut by reset, expected 0x%08h",
               spec.name, data, value, spec.reset_value);
    end
  endtask

  virtual task body();
    cold_start();

    // First, last and a random word of every table, the first with the
    // access phase held for three reset cycles
    foreach (env.map.tables[i]) begin
      vb_table_spec table_spec = env.map.tables[i];
      if (table_spec.snapshot) continue;
      for (int n = 0; n < 3; n++) begin
        cut_table_write(table_spec, table_spec.pick(n), (n == 0) ? 3 : $urandom_range(1, 4));
      end
    end

    // Every read-write register
    foreach (env.map.regs[i]) begin
      vb_reg_spec spec = env.map.regs[i];
      if (spec.access != ACC_RW) continue;
      cut_register_write(spec, $urandom_range(1, 4));
    end

    $display("cut writes: %0d words and registers read back, %0d changed", checked, wrong);
    if (wrong != 0) $fatal(1, "%0d of %0d writes cut by reset landed", wrong, checked);
    env.check_reset_values("after the cut writes");
    env.finish();
  endtask
endclass
