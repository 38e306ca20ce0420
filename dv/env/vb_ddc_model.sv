// Down-converter model feeding every branch at a programmable rate

typedef enum {
  SRC_ZERO,
  SRC_NOISE,
  SRC_GUARD,
  SRC_FILE,
  SRC_QUEUE
} vb_source_e;

class vb_ddc_model;
  virtual vb_top_if vif;
  int branches;

  // Front-end slot spacing of the specification
  localparam int SLOT = 4;

  // Samples per cycle is rate_num / rate_den (10 Msps at 533 MHz is 10/533)
  bit on = 1'b0;
  local int rate_num = 10;
  local int rate_den = 533;
  int skew_max = 0;

  // A nonzero limit skips samples while that many wait, which keeps tvalid
  // high without a growing queue
  int backlog_limit = 0;
  vb_source_e source = SRC_ZERO;

  // Noise amplitude (LSB) of the noise and guard sources
  int noise_amp = 400;

  // Guard source: random useful part of guard_fft samples behind a cyclic prefix
  int guard_fft = 2048;
  int guard_len = 512;

  // Sample queues for the transmitter and channel classes
  cplx12_t queued[MAX_BRANCHES][$];
  bit queue_repeat = 1'b1;

  string file_name;
  local int file;

  local int phase = 0;
  local cplx12_t pending[MAX_BRANCHES][$];
  local bit presented[MAX_BRANCHES];
  local int delay[MAX_BRANCHES];
  local cplx12_t useful[MAX_BRANCHES][];
  local int symbol_pos = 0;
  local int queue_pos = 0;
  local int all_valid_wait = 0;
  local longint last_ready_cycle = -1;

  // Statistics read by the tests
  longint produced = 0;
  longint accepted = 0;
  longint accepted_branch[MAX_BRANCHES];
  int backlog_peak = 0;
  int wait_peak = 0;
  longint ready_gap_min = 64'h7FFF_FFFF;
  longint ready_cycles = 0;

  function new(virtual vb_top_if vif, int branches);
    this.vif = vif;
    this.branches = branches;
  endfunction

  // Restarting the phase keeps a rate change from releasing a burst
  function void set_rate(int num, int den);
    rate_num = num;
    rate_den = den;
    phase = 0;
  endfunction

  function void clear_stats();
    produced = 0;
    accepted = 0;
    foreach (accepted_branch[b]) accepted_branch[b] = 0;
    backlog_peak = 0;
    wait_peak = 0;
    ready_gap_min = 64'h7FFF_FFFF;
    ready_cycles = 0;
  endfunction

  function int backlog();
    return pending[0].size();
  endfunction

  // Sources
  static function logic signed [SAMPLE_W-1:0] saturate(int value);
    if (value > 2047) return 12'sd2047;
    if (value < -2047) return -12'sd2047;
    return SAMPLE_W'(value);
  endfunction

  function int noise_value();
    int sum = 0;
    repeat (4) sum += $urandom_range(0, 2 * noise_amp) - noise_amp;
    return sum / 2;
  endfunction

  function void open_file();
    file = $fopen(file_name, "r");
    if (file == 0) $fatal(1, "ddc: cannot open %s", file_name);
  endfunction

  function void file_sample(output cplx12_t sample[MAX_BRANCHES]);
    string line;
    int values[4];
    int count;
    forever begin
      if ($fgets(line, file) == 0) begin
        void'($fseek(file, 0, 0));
        if ($fgets(line, file) == 0) $fatal(1, "ddc: %s is empty", file_name);
      end
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      count = $sscanf(line, "%d %d %d %d", values[0], values[1], values[2], values[3]);
      if (count < 2 * branches) $fatal(1, "ddc: short line in %s: %s", file_name, line);
      break;
    end
    for (int b = 0; b < branches; b++) begin
      sample[b].re = saturate(values[2*b]);
      sample[b].im = saturate(values[2*b+1]);
    end
  endfunction

  function void next_sample(output cplx12_t sample[MAX_BRANCHES]);
    int position;
    foreach (sample[b]) sample[b] = '0;
    case (source)
      SRC_ZERO: ;
      SRC_NOISE: begin
        for (int b = 0; b < branches; b++) begin
          sample[b].re = saturate(noise_value());
          sample[b].im = saturate(noise_value());
        end
      end
      SRC_GUARD: begin
        if (symbol_pos == 0) begin
          for (int b = 0; b < branches; b++) begin
            useful[b] = new[guard_fft];
            foreach (useful[b][n]) begin
              useful[b][n].re = saturate(noise_value());
              useful[b][n].im = saturate(noise_value());
            end
          end
        end
        position = (symbol_pos < guard_len) ? guard_fft - guard_len + symbol_pos
                                             : symbol_pos - guard_len;
        for (int b = 0; b < branches; b++) sample[b] = useful[b][position];
        symbol_pos = (symbol_pos + 1) % (guard_fft + guard_len);
      end
      SRC_FILE: begin
        if (file == 0) open_file();
        file_sample(sample);
      end
      SRC_QUEUE: begin
        if (queue_pos >= queued[0].size()) begin
          if (!queue_repeat || queued[0].size() == 0) $fatal(1, "ddc: sample queue ran dry");
          queue_pos = 0;
        end
        for (int b = 0; b < branches; b++) sample[b] = queued[b][queue_pos];
        queue_pos++;
      end
      default:  ;
    endcase
  endfunction

  // Checks on the sampled handshake, then new samples, then drive
  task run();
    forever begin
      @(posedge vif.clk);
      observe();
      produce();
      drive();
    end
  endtask

  local function void observe();
    bit any_transfer = 1'b0;
    bit all_transfer = 1'b1;
    bit all_valid = 1'b1;
    bit any_ready = 1'b0;
    longint now = longint'(vif.cycle);

    for (int b = 0; b < branches; b++) begin
      any_transfer |= vif.s_tvalid[b] && vif.s_tready[b];
      all_transfer &= vif.s_tvalid[b] && vif.s_tready[b];
      all_valid &= vif.s_tvalid[b];
      any_ready |= vif.s_tready[b];
    end

    if (!vif.rst_n) begin
      if (any_ready) $fatal(1, "ddc: tready high in reset at cycle %0d", vif.cycle);
      all_valid_wait   = 0;
      last_ready_cycle = -1;
      return;
    end

    // At most one open slot in four cycles
    if (any_ready) begin
      ready_cycles++;
      if (last_ready_cycle >= 0) begin
        if (now - last_ready_cycle < ready_gap_min) ready_gap_min = now - last_ready_cycle;
        if (now - last_ready_cycle < longint'(SLOT))
          $fatal(
              1,
              "ddc: tready high %0d cycles after the previous one at cycle %0d",
              now - last_ready_cycle,
              vif.cycle
          );
      end
      last_ready_cycle = now;
    end

    // Branches are accepted together
    if (any_transfer && !all_transfer)
      $fatal(
          1,
          "ddc: only some branches accepted at cycle %0d (tvalid %b tready %b)",
          vif.cycle,
          vif.s_tvalid,
          vif.s_tready
      );

    // An offered sample waits for one slot, or two when the slot after an
    // input that the resampler turned into two samples stays closed
    if (all_valid && !any_transfer) begin
      all_valid_wait++;
      if (all_valid_wait > wait_peak) wait_peak = all_valid_wait;
      if (all_valid_wait >= 2 * SLOT)
        $fatal(
            1,
            "ddc: every branch valid for %0d cycles without a transfer at cycle %0d",
            all_valid_wait,
            vif.cycle
        );
    end else begin
      all_valid_wait = 0;
    end

    if (any_transfer) begin
      accepted++;
      for (int b = 0; b < branches; b++) begin
        accepted_branch[b]++;
        void'(pending[b].pop_front());
        presented[b] = 1'b0;
        delay[b] = $urandom_range(0, skew_max);
      end
    end
  endfunction

  local function void produce();
    cplx12_t sample[MAX_BRANCHES];
    phase += rate_num;
    if (phase < rate_den) return;
    phase -= rate_den;
    if (!on) return;
    if (backlog_limit > 0 && pending[0].size() >= backlog_limit) return;
    next_sample(sample);
    produced++;
    for (int b = 0; b < branches; b++) pending[b].push_back(sample[b]);
    if (pending[0].size() > backlog_peak) backlog_peak = pending[0].size();
  endfunction

  local function void drive();
    for (int b = 0; b < branches; b++) begin
      if (!presented[b] && pending[b].size() > 0 && delay[b] == 0) presented[b] = 1'b1;
      else if (!presented[b] && pending[b].size() > 0) delay[b]--;

      // Bits outside I and Q carry noise, which the receiver must ignore
      if (presented[b]) begin
        vif.s_tvalid[b] <= 1'b1;
        vif.s_tdata[b]  <= {4'($urandom()), pending[b][0].im, 4'($urandom()), pending[b][0].re};
      end else begin
        vif.s_tvalid[b] <= 1'b0;
        vif.s_tdata[b]  <= $urandom();
      end
    end
  endfunction

endclass
