// Stop with an empty channel and with the down-converter switched off

class stop_no_signal_test extends vb_test;
  // A stop with nothing on the output happens at once. We allow 2,000 cycles
  // for the discard, less than 40 sample periods at 10 Msps, so a stop that
  // waits for a window to fill fails.
  localparam int STOP_LIMIT = 2000;

  function new(vb_env env);
    super.new(env);
    cycle_limit = 1_500_000;
  endfunction

  function logic [31:0] random_ctrl();
    logic [31:0] ctrl = $urandom() & 32'h0000_0F3E;
    return ctrl;
  endfunction

  task stop_without_samples(string what);
    longint accepted = env.ddc.accepted;
    longint took;
    disable_and_wait(STOP_LIMIT, took);
    if (env.ddc.accepted != accepted)
      $fatal(1, "%s: %0d samples arrived during the stop", what, env.ddc.accepted - accepted);
    $display("%s: stopped after %0d cycles", what, took);

    // A table write is taken once stopped
    env.write(TBL_KERNEL_BASE, $urandom() & 32'h3_FFFF);
  endtask

  virtual task body();
    longint took;

    cold_start();

    // No input at all
    for (int round = 0; round < 3; round++) begin
      enable(random_ctrl());
      env.cycles($urandom_range(10, 20_000));
      stop_without_samples($sformatf("empty channel %0d", round));
    end

    // Down-converter switched off in mid-stream
    env.ddc.source = SRC_GUARD;
    for (int round = 0; round < 4; round++) begin
      env.ddc.guard_fft = (round % 2 == 1) ? 8192 : 2048;
      env.ddc.guard_len = env.ddc.guard_fft >> (5 - round % 4);
      env.ddc.set_rate(1, 5);
      env.ddc.on = 1'b1;
      enable(forced(fft_mode_e'(round % 2), guard_e'(round % 4)));
      env.cycles($urandom_range(5_000, 5 * (env.ddc.guard_fft + env.ddc.guard_len) * 3 / 2));
      env.ddc.on = 1'b0;
      env.cycles(20 + $urandom_range(0, 3000));
      if (env.ddc.backlog() != 0) $fatal(1, "input not drained after the switch-off");
      stop_without_samples($sformatf("switched off %0d", round));
    end

    // Stop with zero samples still flowing
    env.ddc.source = SRC_ZERO;
    env.ddc.set_rate(10, 533);
    env.ddc.on = 1'b1;
    enable(random_ctrl());
    env.cycles($urandom_range(1000, 30_000));
    disable_and_wait(STOP_LIMIT, took);
    $display("zero input: stopped after %0d cycles", took);
    env.ddc.on = 1'b0;
    env.cycles(200);

    env.finish();
  endtask
endclass
