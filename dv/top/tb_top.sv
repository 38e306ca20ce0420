// Top-level testbench of both builds, test chosen by +test=NAME
module tb_top;
  import vb_pkg::*;
  import vb_env_pkg::*;
  import vb_top_test_pkg::*;

  logic clk = 1'b0;
  bit run_one = 1'b0;
  bit run_two = 1'b0;
  longint watchdog_limit = 64'd1_000_000;

  always #1 clk = ~clk;

  // Only the build under test gets a clock, so the other one costs nothing
  wire clk_one = clk & run_one;
  wire clk_two = clk & run_two;

  vb_top_if if_one (.clk(clk_one));
  vb_top_if if_two (.clk(clk_two));

  // One-branch build
  logic [0:0] tready_one;
  assign if_one.s_tready = {1'b0, tready_one};

  vb_top #(
      .NUM_BRANCHES(1)
  ) u_top_one (
      .i_clk(clk_one),
      .i_rst_n(if_one.rst_n),
      .i_s_axis_tvalid(if_one.s_tvalid[0:0]),
      .o_s_axis_tready(tready_one),
      .i_s_axis_tdata(if_one.s_tdata[0:0]),
      .o_m_axis_tvalid(if_one.m_tvalid),
      .i_m_axis_tready(if_one.m_tready),
      .o_m_axis_tdata(if_one.m_tdata),
      .o_m_axis_tuser(if_one.m_tuser),
      .o_m_axis_tlast(if_one.m_tlast),
      .i_psel(if_one.psel),
      .i_penable(if_one.penable),
      .i_pwrite(if_one.pwrite),
      .i_paddr(if_one.paddr),
      .i_pwdata(if_one.pwdata),
      .i_pstrb(if_one.pstrb),
      .i_pprot(if_one.pprot),
      .o_prdata(if_one.prdata),
      .o_pready(if_one.pready),
      .o_pslverr(if_one.pslverr),
      .o_lock(if_one.lock),
      .o_mode(if_one.mode),
      .o_guard(if_one.guard),
      .o_irq(if_one.irq)
  );

  // Two-branch build
  vb_top #(
      .NUM_BRANCHES(2)
  ) u_top_two (
      .i_clk(clk_two),
      .i_rst_n(if_two.rst_n),
      .i_s_axis_tvalid(if_two.s_tvalid),
      .o_s_axis_tready(if_two.s_tready),
      .i_s_axis_tdata(if_two.s_tdata),
      .o_m_axis_tvalid(if_two.m_tvalid),
      .i_m_axis_tready(if_two.m_tready),
      .o_m_axis_tdata(if_two.m_tdata),
      .o_m_axis_tuser(if_two.m_tuser),
      .o_m_axis_tlast(if_two.m_tlast),
      .i_psel(if_two.psel),
      .i_penable(if_two.penable),
      .i_pwrite(if_two.pwrite),
      .i_paddr(if_two.paddr),
      .i_pwdata(if_two.pwdata),
      .i_pstrb(if_two.pstrb),
      .i_pprot(if_two.pprot),
      .o_prdata(if_two.prdata),
      .o_pready(if_two.pready),
      .o_pslverr(if_two.pslverr),
      .o_lock(if_two.lock),
      .o_mode(if_two.mode),
      .o_guard(if_two.guard),
      .o_irq(if_two.irq)
  );

  vb_probe_binds u_probe_binds ();
  vb_alias_binds u_alias_binds ();
  vb_restart_binds u_restart_binds ();

  // Cycle watchdog
  always @(posedge clk) begin
    if ((run_one && if_one.cycle > watchdog_limit) || (run_two && if_two.cycle > watchdog_limit))
      $fatal(1, "watchdog: test still running after %0d cycles", watchdog_limit);
  end

  // The reset pipeline of vb_top starts in an unknown state, so for two
  // cycles the units would run on random state before the reset reaches them.
  // Hardware is reset right after, but the probes would take those cycles for
  // jobs, so the units are held in reset until the pipeline has filled.
  initial begin
    force u_top_one.unit_rst_n = '0;
    force u_top_one.glue_rst_n = 1'b0;
    force u_top_two.unit_rst_n = '0;
    force u_top_two.glue_rst_n = 1'b0;
    repeat (3) @(posedge clk);
    release u_top_one.unit_rst_n;
    release u_top_one.glue_rst_n;
    release u_top_two.unit_rst_n;
    release u_top_two.glue_rst_n;
  end

  initial begin
    string name;
    string base;
    int seed;
    int branches;
    virtual vb_top_if vif;
    vb_env env;
    vb_test test;

    if (!$value$plusargs("test=%s", name)) $fatal(1, "no +test=NAME given");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;

    // Names ending in _2b run on the two-branch build
    branches = 1;
    base = name;
    if (name.len() > 3 && name.substr(name.len() - 3, name.len() - 1) == "_2b") begin
      branches = 2;
      base = name.substr(0, name.len() - 4);
    end
    if (branches == 2) begin
      vif = if_two;
      run_two = 1'b1;
    end else begin
      vif = if_one;
      run_one = 1'b1;
    end

    env  = new(vif, branches);
    test = create_test(base, env);
    if (test == null) $fatal(1, "unknown test %s", name);
    watchdog_limit = test.cycle_limit;
    $display("test %s, %0d branch build, seed %0d", name, branches, seed);

    vb_restart_pkg::restart_check::on = test.check_restarts;

    env.start();
    test.body();
    if (test.check_restarts) vb_restart_pkg::restart_check::finish(test.restarts_min);
    $display("TEST PASSED: %s after %0d cycles", name, vif.cycle);
    $finish;
  end

endmodule
