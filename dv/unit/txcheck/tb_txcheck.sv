// SystemVerilog transmitter and channel against dv/py/dvbt.py
module tb_txcheck;
  import vb_pkg::*;
  import vb_tb_pkg::*;

  // Both sides compute in double precision and differ only in operation order and libm, which
  // stays far below 1e-6 LSB at the ADC. An ADC code may differ by one only on a rounding tie.
  localparam real TOLERANCE_LSB = 1e-6;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int RANDOM_RUNS = 20;

  logic clk;
  int   cycles;
  int   errors = 0;
  int   checked = 0;

  initial begin
    clk = 1'b0;
    cycles = 0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycles);
  end

  function automatic void expect_key(int fd, string name);
    string key;
    if ($fscanf(fd, "%s", key) != 1 || key != name)
      $fatal(1, "params: expected %s, read %s", name, key);
  endfunction

  function automatic int read_int(int fd, string name);
    int value;
    expect_key(fd, name);
    if ($fscanf(fd, "%d", value) != 1) $fatal(1, "params: no value for %s", name);
    return value;
  endfunction

  function automatic real read_real(int fd, string name);
    real value;
    expect_key(fd, name);
    if ($fscanf(fd, "%f", value) != 1) $fatal(1, "params: no value for %s", name);
    return value;
  endfunction

  // One case from params_<n>.txt, compared against ref_<n>.txt
  task automatic run_case(int number);
    vb_tx tx;
    vb_channel channel;
    vb_source source;
    int fd;
    int taps;
    int sinusoids;
    int symbols;
    int dropped;
    int repeated;
    logic [31:0] tps_word;
    int start;
    int count;
    real rx_re[];
    real rx_im[];
    cplx12_t codes[];
    real ref_re;
    real ref_im;
    int code_re;
    int code_im;
    real error;
    real worst;

    tx = new();
    channel = new();
    fd = $fopen($sformatf("params_%0d.txt", number), "r");
    if (fd == 0) $fatal(1, "missing params_%0d.txt", number);
    tx.mode = fft_mode_e'(read_int(fd, "mode"));
    tx.guard = guard_e'(read_int(fd, "guard"));
    tx.constellation = constellation_e'(read_int(fd, "constellation"));
    tx.first_symbol = read_int(fd, "first");
    symbols = read_int(fd, "symbols");
    tx.pattern_seed = read_int(fd, "pattern");
    dropped = read_int(fd, "dropped");
    repeated = read_int(fd, "repeated");
    tx.pattern_data = 1'b1;
    tx.configure();

    taps = read_int(fd, "taps");
    sinusoids = read_int(fd, "sinusoids");
    channel.fft_size = tx.fft_size;
    channel.delays = new[taps];
    channel.gain_re = new[taps];
    channel.gain_im = new[taps];
    channel.angles = new[taps];
    channel.phases = new[taps];
    for (int t = 0; t < taps; t++) begin
      expect_key(fd, "tap");
      void'($fscanf(fd, "%d %f %f", channel.delays[t], channel.gain_re[t], channel.gain_im[t]));
      channel.angles[t] = new[sinusoids];
      channel.phases[t] = new[sinusoids];
      for (int m = 0; m < sinusoids; m++) begin
        expect_key(fd, "path");
        void'($fscanf(fd, "%f %f", channel.angles[t][m], channel.phases[t][m]));
      end
    end
    channel.doppler = read_real(fd, "doppler");
    channel.cfo = read_real(fd, "cfo");
    channel.cfo_phase = read_real(fd, "cfo_phase");
    channel.ppm = read_real(fd, "ppm");
    channel.start_time = read_real(fd, "start");
    channel.adc_gain = read_real(fd, "adc_gain");
    channel.noise = 1'b0;
    if (channel.ref_scale() != read_int(fd, "ref_scale")) begin
      errors++;
      $display("MISMATCH case %0d: REF_SCALE %0d", number, channel.ref_scale());
    end
    for (int frame = 0; frame < FRAMES_PER_SUPERFRAME; frame++) begin
      expect_key(fd, "tps");
      for (int word = 0; word < 3; word++) begin
        void'($fscanf(fd, "%h", tps_word));
        if (tx.tps_register_word(frame, word) != tps_word) begin
          errors++;
          $display("MISMATCH case %0d: TPS frame %0d word %0d %h against %h", number, frame, word,
                   tx.tps_register_word(frame, word), tps_word);
        end
      end
    end
    $fclose(fd);

    source = new(tx, channel);
    if (dropped >= 0) source.dropped.push_back(dropped);
    if (repeated >= 0) source.repeated.push_back(repeated);
    source.run(symbols);
    rx_re = source.received_re;
    rx_im = source.received_im;
    codes = source.samples;
    start = 0;
    foreach (source.truth[s]) begin
      if (source.truth[s].start_sample != start ||
          source.truth[s].index != int'(tx.first_symbol) + s ||
          source.truth[s].copies != ((s == dropped) ? 0 : (s == repeated) ? 2 : 1)) begin
        errors++;
        $display("MISMATCH case %0d: symbol %0d truth at sample %0d", number, s,
                 source.truth[s].start_sample);
      end
      start += source.truth[s].copies * (tx.fft_size + tx.guard_length);
    end
    @(posedge clk);

    fd = $fopen($sformatf("ref_%0d.txt", number), "r");
    if (fd == 0) $fatal(1, "missing ref_%0d.txt", number);
    count = read_int(fd, "samples");
    if (count != rx_re.size()) begin
      $fatal(1, "case %0d: %0d samples, reference has %0d", number, rx_re.size(), count);
    end
    worst = 0.0;
    for (int n = 0; n < count; n++) begin
      if ($fscanf(fd, "%f %f %d %d", ref_re, ref_im, code_re, code_im) != 4) begin
        $fatal(1, "case %0d: reference line %0d unreadable", number, n);
      end
      error = absolute(rx_re[n] * channel.adc_gain - ref_re);
      if (absolute(rx_im[n] * channel.adc_gain - ref_im) > error) begin
        error = absolute(rx_im[n] * channel.adc_gain - ref_im);
      end
      if (error > worst) worst = error;
      if (error > TOLERANCE_LSB) begin
        errors++;
        if (errors < 10) begin
          $display("MISMATCH case %0d sample %0d: (%f, %f) against (%f, %f)", number, n,
                   rx_re[n] * channel.adc_gain, rx_im[n] * channel.adc_gain, ref_re, ref_im);
        end
      end
      if (!code_matches(
              int'(codes[n].re), code_re, ref_re
          ) || !code_matches(
              int'(codes[n].im), code_im, ref_im
          )) begin
        errors++;
        if (errors < 10) begin
          $display("MISMATCH case %0d sample %0d: ADC (%0d, %0d) against (%0d, %0d)", number, n,
                   codes[n].re, codes[n].im, code_re, code_im);
        end
      end
      checked++;
    end
    $fclose(fd);
    $display("case %0d: %0d samples, worst difference %e LSB", number, count, worst);
  endtask

  function automatic bit code_matches(int code, int reference, real value);
    real fraction;
    if (code == reference) return 1'b1;
    fraction = value - $floor(value);
    return (absolute(
        fraction - 0.5
    ) < TOLERANCE_LSB) && (code - reference <= 1) && (reference - code <= 1);
  endfunction

  // Corner channels and their response against the NumPy channel
  task automatic check_corners();
    vb_channel channel;
    int fd;
    int count;
    string name;
    int mode;
    int taps;
    int paths;
    int points;
    int delay;
    int bin;
    real value_re;
    real value_im;
    real response_re[];
    real response_im[];
    fd = $fopen("corners.txt", "r");
    if (fd == 0 || $fscanf(fd, "%d", count) != 1) $fatal(1, "missing corners.txt");
    for (int c = 0; c < count; c++) begin
      if ($fscanf(fd, "%s %d %d %d %d", name, mode, taps, paths, points) != 5) begin
        $fatal(1, "corners.txt: bad header %0d", c);
      end
      channel = new();
      channel.set_corner(name, fft_mode_e'(mode));
      if (channel.delays.size() != taps) begin
        errors++;
        $display("MISMATCH corner %s: %0d taps, expected %0d", name, channel.delays.size(), taps);
        continue;
      end
      for (int t = 0; t < taps; t++) begin
        void'($fscanf(fd, "%d %f %f", delay, value_re, value_im));
        if (delay != channel.delays[t] || absolute(
                value_re - channel.gain_re[t]
            ) > 1e-12 || absolute(
                value_im - channel.gain_im[t]
            ) > 1e-12) begin
          errors++;
          $display("MISMATCH corner %s tap %0d", name, t);
        end
        for (int m = 0; m < paths; m++) begin
          void'($fscanf(fd, "%f %f", value_re, value_im));
          if (absolute(
                  value_re - channel.angles[t][m]
              ) > 1e-12 || absolute(
                  value_im - channel.phases[t][m]
              ) > 1e-12) begin
            errors++;
            $display("MISMATCH corner %s tap %0d path %0d", name, t, m);
          end
        end
      end
      channel.response(1000.5, response_re, response_im);
      for (int p = 0; p < points; p++) begin
        void'($fscanf(fd, "%d %f %f", bin, value_re, value_im));
        if (absolute(
                value_re - response_re[bin]
            ) > 1e-9 || absolute(
                value_im - response_im[bin]
            ) > 1e-9) begin
          errors++;
          $display("MISMATCH corner %s response bin %0d: (%f, %f) against (%f, %f)", name, bin,
                   response_re[bin], response_im[bin], value_re, value_im);
        end
      end
      @(posedge clk);
    end
    $fclose(fd);
  endtask

  // Branches share offsets, and a branch with the same channel gives the same samples
  task automatic check_branches();
    vb_tx tx;
    vb_channel first;
    vb_channel same;
    vb_channel other;
    vb_source source;
    cplx12_t queue[$];
    int differences;
    tx = new();
    tx.mode = MODE_2K;
    tx.guard = GUARD_1_8;
    tx.constellation = CONST_64QAM;
    tx.first_symbol = 10;
    tx.pattern_data = 1'b1;
    tx.pattern_seed = 77;
    tx.configure();
    first = new();
    same  = new();
    other = new();
    first.set_corner("close_echoes", MODE_2K);
    same.set_corner("close_echoes", MODE_2K);
    other.set_corner("long_echo", MODE_2K);
    first.cfo = 1.5;
    first.ppm = 20.0;
    first.start_time = 0.25;
    source = new(tx, first);
    source.add_branch(same);
    source.add_branch(other);
    if (other.cfo != 1.5 || other.ppm != 20.0 || other.start_time != 0.25) begin
      errors++;
      $display("MISMATCH branch offsets not shared");
    end
    source.run(2);
    source.append_to(2, queue);
    differences = 0;
    foreach (source.samples[n]) begin
      if (source.branch_samples[1][n] != source.samples[n]) begin
        errors++;
        $display("MISMATCH branch 1 sample %0d differs from branch 0", n);
        break;
      end
      if (queue[n] != source.samples[n]) differences++;
    end
    if (source.branch_samples.size() != 3 || queue.size() != source.samples.size() ||
        differences < source.samples.size() / 2) begin
      errors++;
      $display("MISMATCH branches: %0d branches, %0d queued, %0d differences",
               source.branch_samples.size(), queue.size(), differences);
    end
    @(posedge clk);
  endtask

  // Per-symbol carrier counts of randomized transmitters
  task automatic check_random_transmitters();
    vb_tx tx;
    int   data;
    int   pilots;
    int   tps;
    int   data_expected;
    for (int run = 0; run < RANDOM_RUNS; run++) begin
      tx = new();
      if (tx.randomize() == 0) $fatal(1, "vb_tx randomize failed");
      data_expected = (tx.mode == MODE_8K) ? DATA_CARRIERS_8K : DATA_CARRIERS_2K;
      for (int s = 0; s < 5; s++) begin
        tx.build_symbol(int'(tx.first_symbol) + s);
        data = 0;
        pilots = 0;
        tps = 0;
        foreach (tx.kind[k]) begin
          case (tx.kind[k])
            CARRIER_DATA: data++;
            CARRIER_TPS: tps++;
            default: pilots++;
          endcase
        end
        if (data != data_expected || tps != (tx.mode == MODE_8K ? TPS_MAX : 17)) begin
          errors++;
          $display("MISMATCH random transmitter %0d symbol %0d: %0d data and %0d TPS carriers",
                   run, s, data, tps);
        end
      end
      @(posedge clk);
    end
  endtask

  // Randomized channels: limits hold and the noise power meets the SNR
  task automatic check_random_channels();
    vb_channel channel;
    real zeros_re[$];
    real zeros_im[$];
    real noise_re[];
    real noise_im[];
    real power;
    real measured_db;
    for (int n = 0; n < 100000; n++) begin
      zeros_re.push_back(0.0);
      zeros_im.push_back(0.0);
    end
    for (int run = 0; run < RANDOM_RUNS; run++) begin
      channel = new();
      channel.max_delay = 512;
      if (channel.randomize() == 0) $fatal(1, "vb_channel randomize failed");
      if (channel.delays.size() != int'(channel.tap_count)) begin
        errors++;
        $display("MISMATCH random channel %0d: %0d delays for %0d taps", run,
                 channel.delays.size(), channel.tap_count);
      end
      foreach (channel.delays[t]) begin
        if (channel.delays[t] < 0 || channel.delays[t] >= 512 + 512 / 4) begin
          errors++;
          $display("MISMATCH random channel %0d: delay %0d", run, channel.delays[t]);
        end
      end
      if (run < 4) begin
        channel.noise = 1'b1;
        channel.ppm = 0.0;
        channel.start_time = 0.0;
        channel.propagate(zeros_re, zeros_im, noise_re, noise_im);
        power = 0.0;
        foreach (noise_re[m]) power += noise_re[m] * noise_re[m] + noise_im[m] * noise_im[m];
        measured_db = 10.0 * $log10(power / real'(noise_re.size()) * real'(channel.fft_size));
        // 100,000 complex samples give a power within 0.07 dB, five standard deviations
        if (absolute(measured_db + channel.snr_db) > 0.07) begin
          errors++;
          $display("MISMATCH random channel %0d: noise %f dB against SNR %f dB", run, measured_db,
                   channel.snr_db);
        end
      end
      @(posedge clk);
    end
  endtask

  initial begin
    int fd;
    int count;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    fd = $fopen("cases.txt", "r");
    if (fd == 0) $fatal(1, "missing cases.txt");
    void'($fscanf(fd, "%d", count));
    $fclose(fd);
    if (count < 1) $fatal(1, "no cases");

    for (int number = 0; number < count; number++) run_case(number);
    check_corners();
    check_branches();
    check_random_transmitters();
    check_random_channels();

    if (errors != 0) $fatal(1, "%0d mismatches over %0d samples", errors, checked);
    $display("TEST PASSED: %0d cases, %0d samples within %e LSB", count, checked, TOLERANCE_LSB);
    $finish;
  end

endmodule
