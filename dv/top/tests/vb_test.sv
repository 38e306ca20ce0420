// Base of the top-level tests

virtual class vb_test;
  vb_env  env;
  longint cycle_limit = 1_000_000;

  // Every start and restart compared with a cold start, and the restarts the run must see
  bit check_restarts = 1'b0;
  int restarts_min = 0;

  function new(vb_env env);
    this.env = env;
  endfunction

  virtual task body();
    $fatal(1, "test has no body");
  endtask

  // Reset of random length, then the reset values of every register
  task cold_start();
    env.reset($urandom_range(1, 12));
    @(posedge env.vif.clk);
    env.check_reset_values("after reset");
  endtask

  // CTRL with mode and guard forced
  static function logic [31:0] forced(fft_mode_e mode, guard_e guard);
    logic [31:0] ctrl = '0;
    ctrl[1]   = 1'b1;
    ctrl[2]   = mode;
    ctrl[3]   = 1'b1;
    ctrl[5:4] = guard;
    return ctrl;
  endfunction

  // Writes CTRL with ENABLE and the detection fields, and checks that the
  // receiver leaves the stopped state in the next cycle
  task enable(logic [31:0] ctrl);
    logic [31:0] value;
    env.write(REG_CTRL, ctrl | 32'h1);
    env.read(REG_STATUS, value);
    if (value[0]) $fatal(1, "STATUS.STOPPED still set after CTRL.ENABLE");
  endtask

  task disable_and_wait(int limit, output longint took);
    logic [31:0] ctrl;
    env.read(REG_CTRL, ctrl);
    env.write(REG_CTRL, ctrl & ~32'h1);
    env.wait_stopped(limit, took);
  endtask
endclass
