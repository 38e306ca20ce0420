// Top-level verification environment
package vb_env_pkg;
  import vb_pkg::*;

  typedef enum {
    ACC_RO,
    ACC_RW,
    ACC_W1C,
    ACC_WO
  } vb_access_e;

  // Register of the interface specification, with its write rule
  class vb_reg_spec;
    string name;
    logic [15:0] addr;
    vb_access_e access;
    logic [31:0] reset_value;
    logic [31:0] mask;

    function new(string name, logic [15:0] addr, vb_access_e access, logic [31:0] reset_value,
                 logic [31:0] mask);
      this.name = name;
      this.addr = addr;
      this.access = access;
      this.reset_value = reset_value;
      this.mask = mask;
    endfunction

    // Strobed bytes are merged first, then the limited fields are clamped
    function logic [31:0] after_write(logic [31:0] old, logic [31:0] wdata, logic [3:0] strb);
      logic [31:0] value = old;
      for (int i = 0; i < 4; i++) if (strb[i]) value[8*i+:8] = wdata[8*i+:8];
      value &= mask;
      case (addr)
        REG_EST_CTRL: begin
          if (value[5:0] > 6'(TAP_MAX)) value[5:0] = 6'(TAP_MAX);
          if (value[13:8] > 6'(ITER_MAX)) value[13:8] = 6'(ITER_MAX);
          if (value[29:16] > 14'(FFT_N_MAX)) value[29:16] = 14'(FFT_N_MAX);
        end
        REG_DD_CTRL:
          if (value[11:8] == 0) value[11:8] = 1;
          else if (value[11:8] > 12) value[11:8] = 12;
        REG_ACQ_CTRL: if (value[3:0] > 8) value[3:0] = 8;
        REG_TABLE_SIZE: begin
          if (value[7:0] > 8'(CP_MAX)) value[7:0] = 8'(CP_MAX);
          if (value[22:16] > 7'(TPS_MAX)) value[22:16] = 7'(TPS_MAX);
        end
        default: ;
      endcase
      return value;
    endfunction
  endclass

  // Table window of the interface specification
  class vb_table_spec;
    string name;
    logic [15:0] base;
    int words;
    logic [31:0] mask;
    bit snapshot;

    function new(string name, logic [15:0] base, int words, logic [31:0] mask, bit snapshot);
      this.name = name;
      this.base = base;
      this.words = words;
      this.mask = mask;
      this.snapshot = snapshot;
    endfunction

    function bit holds(logic [15:0] addr);
      return addr >= base && addr < base + 16'(4 * words);
    endfunction

    // Bits of a word that carry a defined value. The last sign word covers
    // carrier 6816 only.
    function logic [31:0] defined_bits(int index);
      if (base == TBL_SIGN_BASE && index == words - 1) return 32'h1;
      return mask;
    endfunction

    // First word, last word, then random words
    function int pick(int n);
      if (n == 0) return 0;
      if (n == 1) return words - 1;
      return $urandom_range(0, words - 1);
    endfunction

    // A legal random entry
    function logic [31:0] random_entry();
      logic [31:0] value = $urandom() & mask;
      if (base == TBL_CP_BASE) value = 3 * $urandom_range(0, (CARRIERS_8K - 1) / 3);
      if (base == TBL_TPS_BASE) value = $urandom_range(0, CARRIERS_8K - 1);
      return value;
    endfunction
  endclass

  class vb_reg_map;
    vb_reg_spec   regs  [$];
    vb_table_spec tables[$];

    function void add_reg(string name, logic [15:0] addr, vb_access_e access,
                          logic [31:0] reset_value, logic [31:0] mask);
      vb_reg_spec spec = new(name, addr, access, reset_value, mask);
      regs.push_back(spec);
    endfunction

    function void add_table(string name, logic [15:0] base, int words, logic [31:0] mask,
                            bit snapshot);
      vb_table_spec spec = new(name, base, words, mask, snapshot);
      tables.push_back(spec);
    endfunction

    function new(int branches);
      logic [31:0] build = {8'd0, 8'(ITER_MAX), 8'(TAP_MAX), 4'd0, 4'(branches)};
      add_reg("ID", REG_ID, ACC_RO, ID_VALUE, '0);
      add_reg("BUILD", REG_BUILD, ACC_RO, build, '0);
      add_reg("VERSION", REG_VERSION, ACC_RO, 32'h0000_0100, '0);
      add_reg("CTRL", REG_CTRL, ACC_RW, 32'h0, 32'h0000_0F3F);
      add_reg("STATUS", REG_STATUS, ACC_RO, 32'h1, '0);
      add_reg("IRQ_STATUS", REG_IRQ_STATUS, ACC_W1C, 32'h0, 32'h7);
      add_reg("IRQ_ENABLE", REG_IRQ_ENABLE, ACC_RW, 32'h0, 32'h7);
      add_reg("EST_CTRL", REG_EST_CTRL, ACC_RW, 32'h2000_3000, 32'h3FFF_3F3F);
      add_reg("TAP_THRESH", REG_TAP_THRESH, ACC_RW, 32'h0, 32'hFFFF_FFFF);
      add_reg("LSE_THRESH", REG_LSE_THRESH, ACC_RW, 32'h0, 32'hFFFF_FFFF);
      add_reg("DD_CTRL", REG_DD_CTRL, ACC_RW, 32'h0000_0100, 32'h0000_0FFF);
      add_reg("ACQ_CTRL", REG_ACQ_CTRL, ACC_RW, 32'h0000_0408, 32'h0000_FF0F);
      add_reg("LOCK_CTRL", REG_LOCK_CTRL, ACC_RW, 32'h0804_0A00, 32'hFFFF_FFFF);
      add_reg("CFO_LOOP", REG_CFO_LOOP, ACC_RW, 32'h0000_0804, 32'h0000_1F1F);
      add_reg("SFO_LOOP", REG_SFO_LOOP, ACC_RW, 32'h0000_0A06, 32'h0000_1F1F);
      add_reg("WIN_CTRL", REG_WIN_CTRL, ACC_RW, 32'h0010_0010, 32'h0FFF_0FFF);
      add_reg("SCALE", REG_SCALE, ACC_RW, 32'h0, 32'h0000_003F);
      add_reg("TPS_SYNC", REG_TPS_SYNC, ACC_RW, 32'h0000_35EE, 32'h0000_FFFF);
      add_reg("TABLE_SIZE", REG_TABLE_SIZE, ACC_RW, 32'h0, 32'h007F_00FF);
      add_reg("NOISE_CTRL", REG_NOISE_CTRL, ACC_RW, 32'h4, 32'h0000_000F);
      add_reg("DD_TAP_THRESH", REG_DD_TAP_THRESH, ACC_RW, 32'h0, 32'hFFFF_FFFF);
      add_reg("DD_LSE_THRESH", REG_DD_LSE_THRESH, ACC_RW, 32'h0, 32'hFFFF_FFFF);
      add_reg("FALLBACK", REG_FALLBACK, ACC_RW, 32'h0000_0000, 32'hFFFF_FFFF);
      add_reg("TPS_BITS0", REG_TPS_BITS0, ACC_RO, 32'h0, '0);
      add_reg("TPS_BITS1", REG_TPS_BITS1, ACC_RO, 32'h0, '0);
      add_reg("TPS_BITS2", REG_TPS_BITS2, ACC_RO, 32'h0, '0);
      add_reg("TPS_MASK0", REG_TPS_MASK0, ACC_RO, 32'h0, '0);
      add_reg("TPS_MASK1", REG_TPS_MASK1, ACC_RO, 32'h0, '0);
      add_reg("TPS_MASK2", REG_TPS_MASK2, ACC_RO, 32'h0, '0);
      add_reg("FRAME", REG_FRAME, ACC_RO, 32'h0, '0);
      add_reg("MER", REG_MER, ACC_RO, 32'h0, '0);
      add_reg("OCC_LAST", REG_OCC_LAST, ACC_RO, 32'h0, '0);
      add_reg("OCC_PEAK", REG_OCC_PEAK, ACC_RO, 32'h0, '0);
      add_reg("LOCK_VOTE", REG_LOCK_VOTE, ACC_RW, 32'h0000_0007, 32'h0000_000F);
      add_reg("CNT_SYMBOLS", REG_CNT_SYMBOLS, ACC_RO, 32'h0, '0);
      add_reg("CNT_DROP", REG_CNT_DROP, ACC_RO, 32'h0, '0);
      add_reg("CNT_SLIP", REG_CNT_SLIP, ACC_RO, 32'h0, '0);
      add_reg("CNT_SAT", REG_CNT_SAT, ACC_RO, 32'h0, '0);
      add_reg("CNT_LOSS", REG_CNT_LOSS, ACC_RO, 32'h0, '0);
      add_reg("CNT_CLEAR", REG_CNT_CLEAR, ACC_WO, 32'h0, 32'h1);
      add_reg("TAP_STAT0", REG_TAP_STAT0, ACC_RO, 32'h0, '0);
      add_reg("TAP_STAT1", REG_TAP_STAT1, ACC_RO, 32'h0, '0);
      add_reg("CFO", REG_CFO, ACC_RO, 32'h0, '0);
      add_reg("SFO", REG_SFO, ACC_RO, 32'h0, '0);
      add_reg("WINDOW", REG_WINDOW, ACC_RO, 32'h0, '0);
      add_reg("TAU_C", REG_TAU_C, ACC_RO, 32'h10, '0);
      add_reg("SNAP_CTRL", REG_SNAP_CTRL, ACC_RW, 32'h0, 32'h1);
      add_reg("SNAP_INFO0", REG_SNAP_INFO0, ACC_RO, 32'h0, '0);
      add_reg("SNAP_INFO1", REG_SNAP_INFO1, ACC_RO, 32'h0, '0);
      add_reg("CNT_FALLBACK", REG_CNT_FALLBACK, ACC_RO, 32'h0, '0);
      add_reg("CNT_ALIAS", REG_CNT_ALIAS, ACC_RO, 32'h0, '0);
      add_reg("CNT_ALIAS_WIN", REG_CNT_ALIAS_WIN, ACC_RO, 32'h0, '0);

      add_table("sign", TBL_SIGN_BASE, TBL_SIGN_WORDS, 32'hFFFF_FFFF, 1'b0);
      add_table("continual", TBL_CP_BASE, TBL_CP_WORDS, 32'h1FFF, 1'b0);
      add_table("tps", TBL_TPS_BASE, TBL_TPS_WORDS, 32'h1FFF, 1'b0);
      add_table("coefficient", TBL_COEF_BASE, TBL_COEF_WORDS, 32'hFFFF, 1'b0);
      add_table("kernel", TBL_KERNEL_BASE, TBL_KERNEL_WORDS, 32'h3_FFFF, 1'b0);
      add_table("gain", TBL_GAIN_BASE, TBL_GAIN_WORDS, 32'hFFFF, 1'b0);
      for (int b = 0; b < branches; b++) begin
        add_table($sformatf("snapshot%0d", b), TBL_SNAP_BASE + 16'(b * TBL_SNAP_STRIDE),
                  TBL_SNAP_WORDS, 32'hFFFF_FFFF, 1'b1);
      end
    endfunction

    function vb_reg_spec find(logic [15:0] addr);
      foreach (regs[i]) if (regs[i].addr == addr) return regs[i];
      return null;
    endfunction

    // The window of branch 1's snapshot counts as mapped in both builds,
    // because the specification does not say how a one-branch build answers.
    function bit mapped(logic [15:0] addr);
      if (find(addr) != null) return 1'b1;
      foreach (tables[i]) if (tables[i].holds(addr)) return 1'b1;
      return addr >= TBL_SNAP_BASE + 16'(TBL_SNAP_STRIDE)
          && addr < TBL_SNAP_BASE + 16'(2 * TBL_SNAP_STRIDE);
    endfunction
  endclass

  `include "vb_apb_driver.sv"
  `include "vb_ddc_model.sv"
  `include "vb_scoreboard.sv"
  `include "vb_out_monitor.sv"

  // Transmitter and channel classes of vb_tb_pkg feed the down-converter
  // through vb_ddc_model.queued with source SRC_QUEUE.

  class vb_env;
    virtual vb_top_if vif;
    int branches;
    vb_reg_map map;
    vb_apb_driver apb;
    vb_ddc_model ddc;
    vb_scoreboard scoreboard;
    vb_out_monitor monitor;

    function new(virtual vb_top_if vif, int branches);
      this.vif = vif;
      this.branches = branches;
      map = new(branches);
      apb = new(vif);
      ddc = new(vif, branches);
      scoreboard = new();
      monitor = new(vif, scoreboard);
    endfunction

    task start();
      vif.rst_n <= 1'b0;
      vif.s_tvalid <= '0;
      vif.s_tdata <= '0;
      vif.m_tready <= 1'b0;
      vif.paddr <= '0;
      vif.pwdata <= '0;
      apb.release_bus();
      fork
        ddc.run();
        monitor.run();
      join_none
    endtask

    task cycles(int count);
      repeat (count) @(posedge vif.clk);
    endtask

    // Returns on the edge at which reset is released, so the caller can
    // start an access in the first cycle after reset.
    task reset(int length);
      @(posedge vif.clk);
      vif.rst_n <= 1'b0;
      apb.release_bus();
      repeat (length) @(posedge vif.clk);
      vif.rst_n <= 1'b1;
    endtask

    task read(logic [15:0] addr, output logic [31:0] data);
      bit error;
      apb.read(addr, data, error);
      if (error) $fatal(1, "read 0x%04h: unexpected pslverr", addr);
    endtask

    task write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
      bit error;
      apb.write(addr, data, strb, error);
      if (error) $fatal(1, "write 0x%04h: unexpected pslverr", addr);
    endtask

    // Refused read, with its read data when the specification fixes it
    task read_refused(logic [15:0] addr, bit data_zero, string why);
      bit error;
      logic [31:0] data;
      apb.read(addr, data, error);
      if (!error) $fatal(1, "read 0x%04h (%s): no pslverr", addr, why);
      if (data_zero && data != 0) $fatal(1, "read 0x%04h (%s): data 0x%08h", addr, why, data);
    endtask

    task write_refused(logic [15:0] addr, logic [31:0] data, logic [3:0] strb, string why);
      bit error;
      apb.write(addr, data, strb, error);
      if (!error) $fatal(1, "write 0x%04h (%s): no pslverr", addr, why);
    endtask

    task expect_reg(logic [15:0] addr, logic [31:0] value, string what);
      logic [31:0] data;
      read(addr, data);
      if (data !== value)
        $fatal(1, "%s: 0x%04h reads 0x%08h, expected 0x%08h", what, addr, data, value);
    endtask

    task check_reset_values(string what);
      foreach (map.regs[i]) begin
        vb_reg_spec spec = map.regs[i];
        logic [31:0] value = (spec.access == ACC_WO) ? 32'h0 : spec.reset_value;
        expect_reg(spec.addr, value, {what, " ", spec.name});
      end
    endtask

    // Polls STATUS.STOPPED and returns the cycles it took
    task wait_stopped(int limit, output longint took);
      logic [31:0] value;
      longint start_cycle = longint'(vif.cycle);
      forever begin
        read(REG_STATUS, value);
        took = longint'(vif.cycle) - start_cycle;
        if (value[0]) return;
        if (took > longint'(limit))
          $fatal(1, "STATUS.STOPPED not set %0d cycles after the stop", took);
      end
    endtask

    function void finish(bit leftover_allowed = 1'b0);
      scoreboard.final_check(leftover_allowed);
      apb.report();
      $display(
          "ddc: %0d samples produced, %0d accepted, backlog peak %0d, wait peak %0d, closest tready %0d cycles",
          ddc.produced, ddc.accepted, ddc.backlog_peak, ddc.wait_peak, ddc.ready_gap_min);
      $display("out: %0d symbols, %0d carriers", monitor.symbols, monitor.carriers);
    endfunction
  endclass

endpackage
