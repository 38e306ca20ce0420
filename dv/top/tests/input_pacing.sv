// Input slot pacing at 10 Msps and at full rate, stopped and running

class input_pacing_test extends vb_test;
  function new(vb_env env);
    super.new(env);
    cycle_limit = 1_000_000;
  endfunction

  // The DDC model checks every cycle that tready opens at most one slot in
  // four, that an offered sample waits two slots at most and that branches
  // are accepted together. Here we also check the sample count, which at a
  // sampling offset of zero leaves no slot closed.
  task run_phase(string what, int rate_num, int rate_den, int length);
    longint produced;
    longint accepted;
    env.ddc.set_rate(rate_num, rate_den);
    env.ddc.clear_stats();
    env.ddc.on = 1'b1;
    env.cycles(length);
    env.ddc.on = 1'b0;
    env.cycles(16);
    produced = env.ddc.produced;
    accepted = env.ddc.accepted;
    if (accepted != produced)
      $fatal(1, "%s: %0d samples offered, %0d accepted", what, produced, accepted);
    foreach (env.ddc.accepted_branch[b])
      if (b < env.branches && env.ddc.accepted_branch[b] != accepted)
        $fatal(
            1, "%s: branch %0d accepted %0d of %0d", what, b, env.ddc.accepted_branch[b], accepted
        );
    $display("%s: %0d samples, backlog peak %0d, wait peak %0d, closest tready %0d cycles", what,
             produced, env.ddc.backlog_peak, env.ddc.wait_peak, env.ddc.ready_gap_min);
  endtask

  // At 10 Msps one sample is due every 53.3 cycles, so the upstream never
  // has a second sample waiting
  task paced(string what);
    run_phase(what, 10, 533, 60_000);
    if (env.ddc.backlog_peak > 1) $fatal(1, "%s: upstream held past its next sample", what);
  endtask

  // With tvalid held high, a slot opens exactly every four cycles
  task full_rate(string what);
    longint length = 4_000;
    int skew = env.ddc.skew_max;
    env.ddc.skew_max = 0;
    env.ddc.backlog_limit = 2;
    run_phase(what, 1, 1, int'(length));
    env.ddc.backlog_limit = 0;
    env.ddc.skew_max = skew;
    if (env.ddc.ready_gap_min != 4)
      $fatal(1, "%s: closest tready %0d cycles", what, env.ddc.ready_gap_min);
    if (env.ddc.accepted < length / 4 - 2)
      $fatal(1, "%s: %0d samples in %0d cycles", what, env.ddc.accepted, length);
  endtask

  virtual task body();
    cold_start();
    env.ddc.source   = SRC_NOISE;
    env.ddc.skew_max = (env.branches > 1) ? 3 : 0;

    paced("stopped, 10 Msps");
    full_rate("stopped, full rate");

    enable(forced(MODE_8K, GUARD_1_32));
    paced("running, 10 Msps");
    full_rate("running, full rate");

    env.ddc.source = SRC_GUARD;
    env.ddc.guard_fft = 8192;
    env.ddc.guard_len = 256;
    paced("running, guard-repeated input, 10 Msps");

    env.write(REG_CTRL, 32'h0);
    paced("stopping, 10 Msps");
    paced("stopped again, 10 Msps");

    env.finish();
  endtask
endclass
