// Base of the datapath tests: a DVB-T signal from cold, checked against the transmitted data

class vb_datapath_test extends vb_test;
  // Output I and Q of a unit-amplitude point
  localparam real OUT_UNIT = 512.0;
  localparam real BUDGET_SHARE = 0.85;
  localparam real CYCLES_PER_SAMPLE_10MSPS = 53.3;

  // Every output symbol must reach this MER against the transmitted points.
  // At 25 dB SNR a two-path channel with the echo at -3 dB or weaker costs at
  // most 4.8 dB of noise enhancement in zero forcing, and we allow about 5 dB
  // more for the pilot-based estimate, so a symbol below 15 dB is wrong.
  real mer_min_db = 15.0;

  // Signal
  fft_mode_e mode = MODE_2K;
  guard_e guard = GUARD_1_4;
  int first_symbol = 48;
  int signal_symbols = 50;
  real echo_db_max = -3.0;
  int paths = 2;
  int echo_delay_max = 0;
  bit zero_ppm = 1'b0;
  bit echo_fixed = 1'b0;
  real echo_db = -3.0;
  // A fixed echo delay in samples after the main path, 0 to draw one
  int echo_delay = 0;
  real echo_step_degrees = 0.0;
  int snr_centi = 2500;
  int dropped[$];
  int repeated[$];

  // Receiver and its surroundings
  bit est_1d = 1'b0;
  int rate_num = 1;
  int rate_den = 10;

  // Each test draws its own channel from the common seed
  int salt = 0;
  int poll_cycles = 2000;

  vb_tx tx;
  vb_channel channel;
  vb_source source;
  vb_truth_board board;
  int period_samples;
  int ref_scale;

  // Bit-accurate model of the chain and the output symbols compared with it
  vb_model_pkg::vb_top_model model;
  int model_compared = 0;
  int model_differ = 0;

  // Truth record and MER of every output symbol
  int out_record[$];
  real out_mer[$];
  int analysed = 0;

  // Events seen at the ports
  longint first_out_cycle = -1;
  longint first_out_accepted = -1;
  longint lock_cycle = -1;
  longint lock_accepted = -1;
  longint lock_falls = 0;
  int open_carriers = 0;
  logic [31:0] irq_seen = '0;
  logic [31:0] last_status = '0;

  // Windows dropped after lock are an error unless the test holds the output
  bit drops_allowed = 1'b0;
  longint drops_at_lock = -1;

  // Set by check_outputs when an output symbol without frame sync is followed by one with it
  bit sync_seen = 1'b0;

  // Latched TPS frames
  logic [SYMBOLS_PER_FRAME-1:0] tps_bits[$];
  logic [SYMBOLS_PER_FRAME-1:0] tps_mask[$];

  function new(vb_env env);
    super.new(env);
    board = new(env.vif);
    env.scoreboard = board;
    env.monitor.scoreboard = board;
  endfunction

  // CTRL for acquisition from cold with 64-QAM
  function logic [31:0] ctrl_value();
    logic [31:0] ctrl = '0;
    ctrl[8] = est_1d;
    ctrl[11:10] = CONST_64QAM;
    return ctrl;
  endfunction

  function real period_cycles();
    return real'(period_samples) * real'(rate_den) / real'(rate_num);
  endfunction

  // Stimulus

  // Two paths, offsets within the specification's acquisition range, and a
  // 12-bit ADC whose gain puts a unit carrier at a power of two
  function void build_signal();
    real drawn_db;
    real scale;
    tx = new();
    tx.mode = mode;
    tx.guard = guard;
    tx.constellation = CONST_64QAM;
    tx.first_symbol = first_symbol;
    tx.pattern_data = 1'b0;
    tx.pattern_seed = 1;
    tx.configure();
    period_samples = tx.fft_size + tx.guard_length;

    repeat (salt) void'($urandom());
    channel = new();
    channel.fft_size = tx.fft_size;
    channel.max_delay = (tx.guard_length / 4 > 2) ? tx.guard_length / 4 : 2;
    if (echo_delay_max > 0) channel.max_delay = echo_delay_max + 1;
    channel.tap_count = paths;
    channel.doppler_micro = 0;
    channel.cfo_micro = int'($urandom_range(0, 16_000_000)) - 8_000_000;
    channel.ppm_milli = int'($urandom_range(0, 200_000)) - 100_000;
    if (zero_ppm) begin
      channel.ppm_milli   = 0;
      channel.start_micro = 0;
    end
    channel.start_micro = $urandom_range(0, 999_999);
    channel.snr_centi = snr_centi;
    channel.noise_on = 1'b1;
    channel.pre_echo = 1'b0;
    drawn_db = -100.0;
    do begin
      channel.post_randomize();
      if (paths > 1)
        drawn_db = 10.0 * $log10(
            (channel.gain_re[1] ** 2 + channel.gain_im[1] ** 2) /
                                 (channel.gain_re[0] ** 2 + channel.gain_im[0] ** 2)
        );
    end while (paths > 1 && !echo_fixed && drawn_db > echo_db_max);

    if (paths > 1 && echo_delay > 0) channel.delays[paths-1] = channel.delays[0] + echo_delay;

    // A fixed echo keeps its drawn phase and the total power stays one
    if (paths > 1 && echo_fixed) begin
      scale = $sqrt(10.0 ** ((echo_db - drawn_db) / 10.0));
      channel.gain_re[1] *= scale;
      channel.gain_im[1] *= scale;
      scale = 1.0 / $sqrt(channel.gain_re[0] ** 2 + channel.gain_im[0] ** 2 +
                          channel.gain_re[1] ** 2 + channel.gain_im[1] ** 2);
      foreach (channel.gain_re[t]) begin
        channel.gain_re[t] *= scale;
        channel.gain_im[t] *= scale;
      end
      drawn_db = echo_db;
    end
    if (echo_step_degrees != 0.0) begin
      channel.step_degrees = new[paths];
      foreach (channel.step_degrees[t]) channel.step_degrees[t] = 0.0;
      channel.step_degrees[paths-1] = echo_step_degrees;
      channel.symbol_period = period_samples;
    end
    channel.adc_gain = (mode == MODE_8K) ? 32768.0 : 16384.0;
    ref_scale = channel.ref_scale();

    source = new(tx, channel);

    // The second branch has its own paths at the same delays limit
    for (int b = 1; b < env.branches; b++) begin
      vb_channel other = new();
      other.fft_size = tx.fft_size;
      other.max_delay = channel.max_delay;
      other.tap_count = paths;
      other.doppler_micro = 0;
      other.snr_centi = snr_centi;
      other.noise_on = 1'b1;
      other.pre_echo = 1'b0;
      other.post_randomize();
      other.adc_gain = channel.adc_gain;
      source.add_branch(other);
      $display("signal: branch %0d has its main path at %0d and %0d paths", b, other.delays[0],
               paths);
    end

    shape_signal();
    source.dropped  = dropped;
    source.repeated = repeated;
    source.run(signal_symbols);
    for (int b = 0; b < env.branches; b++) begin
      env.ddc.queued[b].delete();
      source.append_to(b, env.ddc.queued[b]);
    end
    shape_input();

    $display(
        "signal: %s guard 1/%0d, %0d symbols from symbol %0d, echo %.1f dB at %0d samples, carrier offset %.3f carriers, %.1f ppm, SNR %.1f dB, %0d ADC clips, REF_SCALE %0d",
        mode == MODE_8K ? "8K" : "2K", tx.guard_divisor(), signal_symbols, first_symbol, drawn_db,
        channel.delays[paths-1] - channel.delays[0], channel.cfo, channel.ppm, channel.snr_db,
        channel.clip_count, ref_scale);
    if (echo_step_degrees != 0.0)
      $display(
          "signal: the echo turns by %.1f degrees from each symbol to the next", echo_step_degrees
      );
    foreach (dropped[i]) $display("signal: symbol %0d of the run is lost upstream", dropped[i]);
    foreach (repeated[i]) $display("signal: symbol %0d of the run is sent twice", repeated[i]);
  endfunction

  // Changes to the transmitter or the channels before the signal is made
  virtual function void shape_signal();
  endfunction

  // Changes to the sampled input of every branch, after the ADC
  virtual function void shape_input();
  endfunction

  // Firmware setup

  function void read_positions(ref int continual[$], ref int tps[$]);
    int fd;
    string line;
    string key;
    int value;
    fd = $fopen("dvbt_positions.txt", "r");
    if (fd == 0) $fatal(1, "cannot open dvbt_positions.txt in the run folder");
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(line, "%s %d", key, value) != 2) $fatal(1, "bad position line '%s'", line);
      if (key == "cp") continual.push_back(value);
      else if (key == "tps") tps.push_back(value);
      else $fatal(1, "bad position line '%s'", line);
    end
    $fclose(fd);
  endfunction

  // Cubic Lagrange weights of one coefficient row, Q2.14
  static function void lagrange_row(int row, output logic signed [COEF_W-1:0] coef[4]);
    real nodes[4];
    real x;
    real weight;
    int spacing;
    int set;
    int phase;
    foreach (coef[t]) coef[t] = '0;
    if (row < 9) begin
      spacing = 3;
      set = row / 3;
      phase = row % 3;
    end else if (row < 45) begin
      spacing = 12;
      set = (row - 9) / 12;
      phase = (row - 9) % 12;
    end else begin
      return;
    end
    x = real'(phase) / real'(spacing);
    foreach (nodes[t]) nodes[t] = real'(t);
    if (set == 1) foreach (nodes[t]) nodes[t] = real'(t - 1);
    if (set == 2) x = x + 2.0;
    foreach (coef[t]) begin
      weight = 1.0;
      foreach (nodes[m]) if (m != t) weight = weight * (x - nodes[m]) / (nodes[t] - nodes[m]);
      coef[t] = COEF_W'($rtoi($floor(weight * 16384.0 + 0.5)));
    end
  endfunction

  task load_tables();
    int continual[$];
    int tps[$];
    bit sign[CARRIERS_8K];
    logic [31:0] word;
    logic signed [COEF_W-1:0] coef[4];
    logic [31:0] coefficient_words[$];
    vb_model_pkg::vb_tables tables;

    read_positions(continual, tps);

    // Reference signs, x^11 + x^2 + 1 from all ones
    foreach (sign[k]) sign[k] = (k < 11) ? 1'b1 : sign[k-11] ^ sign[k-9];
    for (int i = 0; i < TBL_SIGN_WORDS; i++) begin
      word = '0;
      for (int j = 0; j < 32; j++) if (32 * i + j < CARRIERS_8K) word[j] = sign[32*i+j];
      env.write(TBL_SIGN_BASE + 16'(4 * i), word);
    end

    foreach (continual[n]) env.write(TBL_CP_BASE + 16'(4 * n), 32'(continual[n]));
    foreach (tps[n]) env.write(TBL_TPS_BASE + 16'(4 * n), 32'(tps[n]));
    for (int row = 0; row < TBL_COEF_WORDS / 4; row++) begin
      lagrange_row(row, coef);
      for (int t = 0; t < 4; t++) begin
        env.write(TBL_COEF_BASE + 16'(4 * (4 * row + t)), 32'(unsigned'(coef[t])));
        coefficient_words.push_back(32'(unsigned'(coef[t])));
      end
    end
    for (int word = coefficient_words.size(); word < TBL_COEF_WORDS; word++)
      coefficient_words.push_back(32'h0);

    // The model reads the same tables as firmware loads
    tables = new();
    tables.load_positions("dvbt_positions.txt");
    tables.build_reference();
    foreach (sign[k]) begin
      if (tables.reference[k] != sign[k]) $fatal(1, "model reference sign %0d differs", k);
    end
    model = new(env.branches, tables, coefficient_words);

    // Row 4 as given in the frequency-interpolation chapter
    lagrange_row(4, coef);
    if (coef[0] != -1011 || coef[1] != 12136 || coef[2] != 6068 || coef[3] != -809)
      $fatal(1, "row 4 computed as %0d %0d %0d %0d", coef[0], coef[1], coef[2], coef[3]);
    env.expect_reg(TBL_COEF_BASE + 16'(4 * 19), {16'h0, 16'(-809)}, "last tap of row 4");

    env.write(REG_TABLE_SIZE, {9'b0, 7'(tps.size()), 8'b0, 8'(continual.size())});
    env.write(REG_SCALE, 32'(ref_scale) & 32'h3F);
  endtask

  // Running

  task start_watch();
    fork
      forever begin
        @(posedge env.vif.clk);
        if (env.vif.rst_n && env.vif.m_tvalid && env.vif.m_tready) begin
          if (first_out_cycle < 0) begin
            first_out_cycle = longint'(env.vif.cycle);
            first_out_accepted = env.ddc.accepted;
          end
          open_carriers = env.vif.m_tlast ? 0 : open_carriers + 1;
        end
        if (env.vif.lock && lock_cycle < 0) begin
          lock_cycle = longint'(env.vif.cycle);
          lock_accepted = env.ddc.accepted;
        end
      end
    join_none
  endtask

  // Path p at the given magnitude, with its drawn phase
  function void set_path_magnitude(int p, real magnitude);
    real scale = magnitude / $sqrt(channel.gain_re[p] ** 2 + channel.gain_im[p] ** 2);
    channel.gain_re[p] *= scale;
    channel.gain_im[p] *= scale;
  endfunction

  // Falls of o_lock after the first lock
  task watch_lock();
    fork
      begin
        wait (env.vif.lock === 1'b1);
        forever begin
          @(posedge env.vif.clk);
          if (env.vif.rst_n && env.vif.lock !== 1'b1) begin
            lock_falls++;
            wait (env.vif.lock === 1'b1);
          end
        end
      end
    join_none
  endtask

  task start_signal();
    if ($value$plusargs("rate_den=%d", rate_den))
      $display("input rate 1/%0d from the command line", rate_den);
    env.ddc.source = SRC_QUEUE;
    env.ddc.queue_repeat = 1'b0;
    env.ddc.set_rate(rate_num, rate_den);
    env.ddc.clear_stats();
    env.ddc.on = 1'b1;
  endtask

  // Grid searches that ran to the end, and how many of them committed a tap
  function void count_searches(output int searches, output int with_taps);
    searches  = 0;
    with_taps = 0;
    foreach (vb_model_pkg::vb_probes::jobs[n]) begin
      vb_model_pkg::vb_unit_job job = vb_model_pkg::vb_probes::jobs[n];
      if (job.kind != vb_model_pkg::JOB_TAPEST || job.aborted || !job.closed) continue;
      if (job.tap_op != int'(vb_seq_pkg::TAP_OP_SEARCH_GRID)) continue;
      searches++;
      if (job.search_taps != 0) with_taps++;
    end
  endfunction

  function int segment_outputs(int segment);
    int count = 0;
    foreach (board.item_segment[i]) if (board.item_segment[i] == segment) count++;
    return count;
  endfunction

  // Symbols left in the queue, with two periods kept back so the queue never runs dry
  function bit signal_left();
    return env.ddc.produced + 2 * period_samples < env.ddc.queued[0].size();
  endfunction

  virtual function bit enough();
    return 1'b0;
  endfunction

  // One poll interval of a wait, which fails once the signal runs out
  task poll_step(string what);
    if (!signal_left()) begin
      report_state(what);
      $fatal(1, "%s: the signal ran out with %0d symbols out (%0d input symbols sent)", what,
             board.items.size(), env.ddc.produced / period_samples);
    end
    env.cycles(poll_cycles);
    poll();
  endtask

  task run_until_enough(string what);
    while (!enough()) poll_step(what);
  endtask

  task run_until_outputs(int count, string what);
    while (board.items.size() < count) poll_step(what);
  endtask

  // Waits until the output has been quiet for two symbol periods of the input rate
  task settle();
    longint quiet = 0;
    longint limit = longint'(2.0 * period_cycles());
    env.ddc.on = 1'b0;
    while (quiet < limit) begin
      @(posedge env.vif.clk);
      quiet = (env.vif.m_tvalid || open_carriers != 0) ? 0 : quiet + 1;
    end
    poll();
  endtask

  // Status and counters for the log of a failing run
  task report_state(string what);
    logic [31:0] value[6];
    env.read(REG_STATUS, value[0]);
    env.read(REG_CNT_SYMBOLS, value[1]);
    env.read(REG_CNT_DROP, value[2]);
    env.read(REG_CNT_SLIP, value[3]);
    env.read(REG_OCC_LAST, value[4]);
    env.read(REG_OCC_PEAK, value[5]);
    $display(
        "%s: STATUS 0x%08h, CNT_SYMBOLS %0d, CNT_DROP %0d, CNT_SLIP %0d, OCC_LAST %0d, OCC_PEAK %0d, %0d carriers of an open symbol",
        what, value[0], value[1], value[2], value[3], value[4], value[5], open_carriers);
  endtask

  task poll();
    logic [31:0] irq;
    logic [31:0] status;
    env.read(REG_STATUS, status);
    if (status[11:9] != last_status[11:9] || status[1] != last_status[1] || status[6] != last_status[6])
      $display(
          "status: cycle %0d, %0d samples in, acquisition state %0d, lock %0d, frame sync %0d",
          env.vif.cycle,
          env.ddc.accepted,
          status[11:9],
          status[1],
          status[6]
      );
    last_status = status;
    check_drops();
    env.read(REG_IRQ_STATUS, irq);
    irq_seen |= irq;
    if (irq[IRQ_TPS_READY]) begin
      read_tps();
      env.write(REG_IRQ_STATUS, 32'(1 << IRQ_TPS_READY));
    end
    analyse();
  endtask

  // Stops the run at the first window dropped after lock at a steady input
  // rate, so the log ends near the cause
  task check_drops();
    logic [31:0] count;
    if (lock_cycle < 0) return;
    env.read(REG_CNT_DROP, count);
    if (drops_at_lock < 0) drops_at_lock = longint'(count);
    if (drops_allowed) begin
      drops_at_lock = longint'(count);
      return;
    end
    if (longint'(count) != drops_at_lock) begin
      report_state("drop after lock");
      $fatal(1, "%0d windows dropped after lock at a steady input rate (cycle %0d)",
             longint'(count) - drops_at_lock, env.vif.cycle);
    end
  endtask

  task read_tps();
    logic [31:0] bits[3];
    logic [31:0] mask[3];
    for (int w = 0; w < 3; w++) begin
      env.read(REG_TPS_BITS0 + 16'(4 * w), bits[w]);
      env.read(REG_TPS_MASK0 + 16'(4 * w), mask[w]);
    end
    tps_bits.push_back(SYMBOLS_PER_FRAME'({bits[2], bits[1], bits[0]}));
    tps_mask.push_back(SYMBOLS_PER_FRAME'({mask[2], mask[1], mask[0]}));
    $display("tps: frame latched at cycle %0d, bits %h mask %h", env.vif.cycle, tps_bits[$],
             tps_mask[$]);
  endtask

  // Output against the truth

  // MER of one output symbol against the data of transmitted record s, -100 if
  // the counts differ
  function real data_mer(vb_sym_item item, int s);
    vb_symbol_truth truth = source.truth[s];
    real signal_power = 0.0;
    real error_power = 0.0;
    real want_i;
    real want_q;
    real got_i;
    real got_q;
    if (truth.level_i.size() != item.carriers.size()) return -100.0;
    foreach (item.carriers[c]) begin
      got_i  = real'(int'($signed(item.carriers[c][11:0])));
      got_q  = real'(int'($signed(item.carriers[c][23:12])));
      want_i = OUT_UNIT * real'(truth.level_i[c]) / tx.divisor;
      want_q = OUT_UNIT * real'(truth.level_q[c]) / tx.divisor;
      signal_power += want_i * want_i + want_q * want_q;
      error_power += (got_i - want_i) ** 2 + (got_q - want_q) ** 2;
    end
    if (error_power == 0.0) return 99.0;
    return 10.0 * $log10(signal_power / error_power);
  endfunction

  // Complex gain that best maps the sent points onto the output, and the MER
  // left after it, printed to tell a scale or phase error from wrong data
  function void fitted_gain(vb_sym_item item, int s, output real gain, output real degrees,
                            output real mer);
    vb_symbol_truth truth = source.truth[s];
    real cross_re = 0.0;
    real cross_im = 0.0;
    real power = 0.0;
    real total = 0.0;
    real got_i;
    real got_q;
    real want_i;
    real want_q;
    gain = 0.0;
    degrees = 0.0;
    mer = -100.0;
    if (truth.level_i.size() != item.carriers.size()) return;
    foreach (item.carriers[c]) begin
      got_i  = real'(int'($signed(item.carriers[c][11:0])));
      got_q  = real'(int'($signed(item.carriers[c][23:12])));
      want_i = OUT_UNIT * real'(truth.level_i[c]) / tx.divisor;
      want_q = OUT_UNIT * real'(truth.level_q[c]) / tx.divisor;
      cross_re += got_i * want_i + got_q * want_q;
      cross_im += got_q * want_i - got_i * want_q;
      power += want_i * want_i + want_q * want_q;
      total += got_i * got_i + got_q * got_q;
    end
    gain = $sqrt(cross_re * cross_re + cross_im * cross_im) / power;
    degrees = $atan2(cross_im, cross_re) * 180.0 / PI;
    if (total - gain * gain * power > 0.0)
      mer = 10.0 * $log10(gain * gain * power / (total - gain * gain * power));
  endfunction

  // Finds the transmitted record of every new output symbol. The first
  // symbol of a segment is searched over the whole signal, later ones from the
  // record before on (a record sent twice matches twice).
  function void analyse();
    string report;
    if (model != null) begin
      model.process();
      while (model_compared < board.items.size() && model.expected.size() > 0) begin
        if (!model.compare(
                board.items[model_compared].user, board.items[model_compared].carriers, report
            )) begin
          model_differ++;
          if (model_differ <= 4)
            $display("MODEL MISMATCH: output tag %0d: %s", tag_of(model_compared), report);
        end
        model_compared++;
      end
    end
    while (analysed < board.items.size()) begin
      vb_sym_item item = board.items[analysed];
      // A tag that does not follow the last one by one (a drop, slip or
      // restart) can stand for any number of input symbols, so its record is
      // searched over the whole signal too
      bit first = analysed == 0 || board.item_segment[analysed-1] != board.item_segment[analysed] ||
          16'(tag_of(analysed) - tag_of(analysed - 1)) != 16'd1;
      int low = first ? 0 : out_record[analysed-1];
      int high = first ? source.truth.size() - 1 : out_record[analysed-1] + 8;
      int best = -1;
      real best_mer = -1000.0;
      real mer;
      real gain = 0.0;
      real degrees = 0.0;
      real fitted = -100.0;
      for (int s = low; s <= high && s < source.truth.size(); s++) begin
        if (source.truth[s].copies == 0) continue;
        mer = data_mer(item, s);
        if (mer > best_mer) begin
          best_mer = mer;
          best = s;
        end
      end
      out_record.push_back(best);
      out_mer.push_back(best_mer);
      if (best >= 0) fitted_gain(item, best, gain, degrees, fitted);
      $display(
          "out: %s, cycle %0d, matches sent symbol %0d (in frame %0d) at %.2f dB, best gain %.3f at %.1f degrees leaves %.2f dB",
          item.describe(), board.item_cycle[analysed], best,
          best >= 0 ? source.truth[best].symbol_in_frame : -1, best_mer, gain, degrees, fitted);
      analysed++;
    end
  endfunction

  function int tag_of(int i);
    return int'(board.items[i].tag());
  endfunction

  // Record of the newest sent symbol whose measurement the status can show
  function int measured_record();
    int record = 0;
    foreach (source.truth[s])
    if (longint'(source.truth[s].start_sample) + longint'(period_samples) <= env.ddc.accepted)
      record = s;
    return record;
  endfunction

  // The model comparison of a run with tap jobs, which the model must have
  // predicted every one of
  task check_model_taps(string what);
    check_model(what);
    if (model.tap_jobs == 0 || model.unknown_jobs != 0)
      $fatal(
          1,
          "%s: the model predicted %0d tap jobs and missed %0d",
          what,
          model.tap_jobs,
          model.unknown_jobs
      );
  endtask

  // Every output symbol bit for bit against the model, and the MER register
  // against the model's MER of the last symbol
  task check_model(string what);
    logic [31:0] value;
    model.finish();
    analyse();
    $display("%s: model %s; %0d of %0d output symbols compared, %0d differ", what, model.summary(),
             model_compared, board.items.size(), model_differ);
    if (model_compared != board.items.size() || model.expected.size() != 0)
      $fatal(
          1,
          "%s: %0d output symbols, the model expected %0d",
          what,
          board.items.size(),
          model_compared + model.expected.size()
      );
    if (model_differ != 0 || model.errors() != 0)
      $fatal(1, "%s: the output or a unit job differs from the model", what);
    env.read(REG_MER, value);
    if (model.last_mer_tag >= 0 && value != {16'(model.last_mer_tag), 16'(model.last_mer)})
      $fatal(
          1,
          "%s: MER register 0x%08h, model MER %0d for tag %0d",
          what,
          value,
          model.last_mer,
          model.last_mer_tag
      );
  endtask

  // Every output symbol at the MER bound, tags stepping exactly as the symbols
  // received, every received symbol out once unless its window was dropped,
  // and frame fields that follow the transmitted frame
  task check_outputs(int drops_expected, string what);
    int step;
    int records;
    int missing = 0;
    int twice = 0;
    int synced = 0;
    bit sync_rise = 1'b0;
    real mer_sum = 0.0;
    real mer_low = 1000.0;
    logic [31:0] user;
    vb_symbol_truth truth;

    if (board.items.size() == 0) $fatal(1, "%s: no symbol out", what);
    check_model(what);
    foreach (board.items[i]) begin
      user = board.items[i].user;
      if (out_record[i] < 0 || out_mer[i] < mer_min_db)
        $fatal(
            1,
            "%s: output tag %0d matches no sent symbol at %.1f dB or better (best %.2f dB)",
            what,
            tag_of(
                i
            ),
            mer_min_db,
            out_mer[i]
        );
      mer_sum += out_mer[i];
      if (out_mer[i] < mer_low) mer_low = out_mer[i];
      truth = source.truth[out_record[i]];

      if (user[16]) begin
        synced++;
        if (int'(user[23:17]) != truth.symbol_in_frame)
          $fatal(
              1,
              "%s: tag %0d has symbol index %0d, sent symbol has %0d",
              what,
              tag_of(
                  i
              ),
              user[23:17],
              truth.symbol_in_frame
          );
        if (int'(user[24]) != (truth.index / SYMBOLS_PER_FRAME) % 2)
          $fatal(
              1,
              "%s: tag %0d has frame counter %0d, sent frame %0d has the other sync polarity",
              what,
              tag_of(
                  i
              ),
              user[31:24],
              truth.index / SYMBOLS_PER_FRAME
          );
      end

      if (i == 0 || board.item_segment[i] != board.item_segment[i-1]) continue;
      if (user[16] && !board.items[i-1].user[16]) sync_rise = 1'b1;
      step = int'(16'(board.items[i].tag() - board.items[i-1].tag()));
      records = out_record[i] - out_record[i-1];
      if (records < 0)
        $fatal(
            1,
            "%s: tag %0d holds sent symbol %0d, after sent symbol %0d",
            what,
            tag_of(
                i
            ),
            out_record[i],
            out_record[i-1]
        );

      // A symbol sent twice reads as a slip of three
      if (records == 0) begin
        if (source.truth[out_record[i]].copies != 2)
          $fatal(
              1,
              "%s: sent symbol %0d left twice (tags %0d and %0d)",
              what,
              out_record[i],
              tag_of(
                  i - 1
              ),
              tag_of(
                  i
              )
          );
        twice++;
        if (step != 4)
          $fatal(1, "%s: tag steps by %0d at a repeated symbol, 4 expected", what, step);
        continue;
      end
      if (step != records)
        $fatal(
            1,
            "%s: tag steps by %0d from tag %0d while the sent symbols step by %0d",
            what,
            step,
            tag_of(
                i - 1
            ),
            records
        );
      for (int s = out_record[i-1] + 1; s < out_record[i]; s++)
      if (source.truth[s].copies != 0) missing++;
    end

    if (missing != drops_expected)
      $fatal(
          1,
          "%s: %0d received symbols never left, %0d windows dropped",
          what,
          missing,
          drops_expected
      );
    $display(
        "%s: %0d symbols out, MER %.2f dB lowest, %.2f dB mean (bound %.1f dB), %0d with frame sync, %0d repeated, %0d missing",
        what, board.items.size(), mer_low, mer_sum / real'(board.items.size()), mer_min_db, synced,
        twice, missing);
    sync_seen = sync_rise;
  endtask

  // Output record of sent absolute symbol index, -1 if it never left
  function bit left(int index);
    foreach (out_record[i]) if (source.truth[out_record[i]].index == index) return 1'b1;
    return 1'b0;
  endfunction

  // TPS carrier sign of a sent symbol, 1 where the transmitter has inverted
  // the frame's reference. The transmitter restarts the differential chain at
  // symbol 0 of every frame, so the received bit 0 is the parity of bits 1 to
  // 67 of the frame before, not the initialization bit.
  function bit tps_sign(int index);
    int frame = (index / SYMBOLS_PER_FRAME) % FRAMES_PER_SUPERFRAME;
    bit sign = 1'b0;
    for (int n = 1; n <= index % SYMBOLS_PER_FRAME; n++) sign ^= tx.tps_frame_bits[frame][n];
    return sign;
  endfunction

  // TPS bit of a sent symbol by the interface's differential rule
  function bit sent_tps_bit(int index);
    return tps_sign(index) ^ tps_sign(index - 1);
  endfunction

  // Every latched TPS frame against the sent frame. A bit is valid when its
  // symbol and the symbol before it were received; in the frame where sync is
  // found only bits 1 to 16 and later ones are.
  task check_tps(string what);
    int sync_frames[$];
    int frame;
    bit found;
    logic [SYMBOLS_PER_FRAME-1:0] want_mask;
    logic [SYMBOLS_PER_FRAME-1:0] want_bits;
    foreach (board.items[i]) begin
      if (board.items[i].user[16] && (i == 0 || !board.items[i-1].user[16]))
        sync_frames.push_back(source.truth[out_record[i]].index / SYMBOLS_PER_FRAME);
    end
    foreach (tps_bits[n]) begin
      found = 1'b0;
      for (int f = 0; f <= (first_symbol + signal_symbols) / SYMBOLS_PER_FRAME; f++) begin
        int base = f * SYMBOLS_PER_FRAME;
        for (int i = 0; i < SYMBOLS_PER_FRAME; i++) begin
          want_bits[i] = sent_tps_bit(base + i);
          want_mask[i] = left(base + i) && left(base + i - 1) &&
              !(f inside {sync_frames} && i == 0);
        end
        if (tps_mask[n] == want_mask && ((tps_bits[n] ^ want_bits) & want_mask) == 0) begin
          found = 1'b1;
          frame = f;
        end
      end
      if (!found)
        $fatal(
            1,
            "%s: latched TPS bits %h mask %h match no sent frame with the symbols received",
            what,
            tps_bits[n],
            tps_mask[n]
        );
      $display("%s: TPS frame %0d latched with the expected bits and mask", what, frame);
    end
  endtask

  // Counters, lock and occupancy at the end of a run
  task check_counters(int slips_expected, string what, output int drops);
    logic [31:0] value;
    logic [31:0] status;
    real budget;
    env.read(REG_CNT_DROP, value);
    drops = int'(value);
    env.expect_reg(REG_CNT_SLIP, 32'(slips_expected), {what, " CNT_SLIP"});
    env.expect_reg(REG_CNT_LOSS, 32'h0, {what, " CNT_LOSS"});
    env.expect_reg(REG_CNT_SYMBOLS, 32'(board.items.size()), {what, " CNT_SYMBOLS"});
    if (drops != 0 && !irq_seen[IRQ_SYM_DROP]) begin
      env.read(REG_IRQ_STATUS, value);
      if (!value[IRQ_SYM_DROP]) $fatal(1, "%s: %0d windows dropped without SYM_DROP", what, drops);
    end
    env.read(REG_STATUS, status);
    if (lock_cycle < 0 || !status[1])
      $fatal(1, "%s: STATUS.LOCK is %0d at the end", what, status[1]);
    if (status[2] != mode || status[4:3] != guard || !status[5])
      $fatal(
          1,
          "%s: STATUS 0x%08h does not show the sent mode %0d and guard %0d",
          what,
          status,
          mode,
          guard
      );
    if (status[7] != est_1d) $fatal(1, "%s: STATUS.EST_MODE is %0d", what, status[7]);
    if (env.vif.mode !== mode || env.vif.guard !== guard)
      $fatal(1, "%s: o_mode %0d o_guard %0d", what, env.vif.mode, env.vif.guard);

    env.read(REG_OCC_PEAK, value);
    budget = BUDGET_SHARE * real'(period_samples) * CYCLES_PER_SAMPLE_10MSPS;
    $display(
        "%s: OCC_PEAK %0d cycles, %.1f%% of the symbol period at the input rate used (%.0f cycles), %.1f%% at 10 Msps (budget %.0f)",
        what, value, 100.0 * real'(value) / period_cycles(), period_cycles(),
        100.0 * real'(value) / (real'(period_samples) * CYCLES_PER_SAMPLE_10MSPS), budget);
    env.read(REG_MER, value);
    $display("%s: MER register %.2f dB for tag %0d", what, real'(value[15:0]) / 16.0, value[31:16]);
    $display("%s: lock after %.2f input symbols, first carrier out after %.2f input symbols", what,
             real'(lock_accepted) / real'(period_samples),
             real'(first_out_accepted) / real'(period_samples));
  endtask

  // The comparison must tell the right symbol from its neighbour, so we try
  // it on ideal output words first
  function void check_comparison();
    vb_sym_item ideal = new();
    vb_symbol_truth truth = source.truth[2];
    real own;
    real other;
    foreach (truth.level_i[c]) begin
      int i = $rtoi($floor(OUT_UNIT * real'(truth.level_i[c]) / tx.divisor + 0.5));
      int q = $rtoi($floor(OUT_UNIT * real'(truth.level_q[c]) / tx.divisor + 0.5));
      ideal.carriers.push_back({8'd255, 12'(q), 12'(i)});
    end
    own   = data_mer(ideal, 2);
    other = data_mer(ideal, 3);
    if (own < 40.0 || other > 3.0)
      $fatal(1, "comparison gives %.1f dB on the right symbol and %.1f dB on the next", own, other);
  endfunction

  // Acquisition from cold up to the first output symbol
  task acquire();
    build_signal();
    check_comparison();

    // Reset values are the register tests' job, so one known register is enough here
    env.reset($urandom_range(1, 12));
    @(posedge env.vif.clk);
    env.expect_reg(REG_ID, ID_VALUE, "ID after reset");
    load_tables();
    start_watch();
    enable(ctrl_value());
    start_signal();
  endtask

  // Lock and interrupt events, watched by the status tests
  virtual task start_events();
  endtask

  // Register checks between the tables and the enable
  virtual task after_tables();
  endtask

  // Cold start on the built signal without the model, for runs judged on
  // lock and MER alone
  task start_without_model();
    build_signal();
    model = null;
    check_comparison();
    env.reset($urandom_range(1, 12));
    @(posedge env.vif.clk);
    load_tables();
    after_tables();
    env.write(REG_IRQ_ENABLE, 32'(1 << IRQ_LOCK_LOSS));
    start_watch();
    start_events();
    enable(ctrl_value());
    start_signal();
  endtask

  // SNAP_CTRL polled until READY after a request. With outputs polled, the run
  // also fails when the signal ends first.
  task wait_snapshot(string what, longint limit, bit with_outputs, output logic [31:0] ctrl,
                     output longint waited);
    waited = 0;
    do begin
      if (waited > limit || (with_outputs && !signal_left())) begin
        if (with_outputs) report_state(what);
        $fatal(1, "%s: no snapshot within %0d cycles of the request", what, waited);
      end
      env.cycles(poll_cycles);
      waited += poll_cycles;
      if (with_outputs) poll();
      env.read(REG_SNAP_CTRL, ctrl);
    end while (!ctrl[1]);
  endtask

  // Kernel, gain table and search settings of the tap estimator. The gain
  // words are those of scripts/gen_tapest_gain.py unless one unit gain is given.
  task load_estimator_tables(int search_win, int iter_cap, int tap_cap, logic [15:0] thresh_start,
                             logic [15:0] thresh_fall, int unit_gain = -1);
    logic [15:0] gain_words[TBL_GAIN_WORDS];
    if (unit_gain >= 0) begin
      foreach (gain_words[k]) gain_words[k] = 16'(unit_gain);
    end else begin
      gain_words[TBL_GAIN_WORDS-1] = 'x;
      $readmemh("tapest_gain.txt", gain_words);
      if ($isunknown(gain_words[TBL_GAIN_WORDS-1])) $fatal(1, "tapest_gain.txt is short or missing");
    end
    for (int j = -KERNEL_HALF; j <= KERNEL_HALF; j++)
      env.write(TBL_KERNEL_BASE + 16'(4 * (j + KERNEL_HALF)), 32'(kernel_word(j)) & 32'h3_FFFF);
    for (int k = 0; k < TBL_GAIN_WORDS; k++) env.write(TBL_GAIN_BASE + 16'(4 * k), 32'(gain_words[k]));
    env.write(REG_EST_CTRL, {2'b0, 14'(search_win), 2'b0, 6'(iter_cap), 2'b0, 6'(tap_cap)});
    env.write(REG_TAP_THRESH, {thresh_fall, thresh_start});
    env.write(REG_LSE_THRESH, 32'h0);
  endtask

  // Unit tap through the guard-band null over N, in 2^16 units, for the tap
  // estimator's kernel table
  function int kernel_word(int j);
    real value;
    if (j == 0) value = real'(tx.carrier_count) / real'(tx.fft_size);
    else
      value = $sin(
          PI * real'(tx.carrier_count) * real'(j) / real'(tx.fft_size)
      ) / (real'(tx.fft_size) * $sin(
          PI * real'(j) / real'(tx.fft_size)
      ));
    return $rtoi($floor(value * 65536.0 + 0.5));
  endfunction

endclass
