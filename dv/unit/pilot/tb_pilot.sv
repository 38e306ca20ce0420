// Pilot unit against the NumPy model: measurement results and both output streams
module tb_pilot;

  import vb_pkg::*;
  import vb_pilot_pkg::*;

  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int JOB_TIMEOUT = 200_000;

  logic                                         clk = 1'b0;
  logic                                         rst_n;
  logic                                         start_meas;
  logic                                         start_ext;
  logic                                         meas_done;
  logic                                         ext_done;
  logic                                         busy;
  logic                                         set;
  logic signed [      EXP_W-1:0]                exponent;
  logic signed [    SCALE_W-1:0]                scale;
  sym_desc_t                                    desc;
  logic        [            1:0]                ext_phase;
  logic                                         ext_data;
  logic        [ CP_COUNT_W-1:0]                cp_count;
  logic        [TPS_COUNT_W-1:0]                tps_count;
  logic        [    ANGLE_W-1:0]                cpe;
  logic        [     RAMP_W-1:0]                ramp = '0;
  logic        [     CP_MAX-1:0][CARRIER_W-1:0] cp_table;
  logic        [    TPS_MAX-1:0][CARRIER_W-1:0] tps_table;
  logic        [SIGN_ADDR_W-1:0]                sign_addr;
  logic        [           31:0]                sign_word;
  tm_req_t                                      tm_req;
  tm_rsp_t                                      tm_rsp;
  logic        [            3:0][ ENERGY_W-1:0] phase_energy;
  coherent_t   [            3:0]                coherent;
  logic        [            1:0]                phase_best;
  logic                                         phase_mismatch;
  corr_t                                        cpe_corr;
  corr_t                                        slope_corr;
  logic signed [     CORR_W-1:0]                tps_metric;
  logic        [CFO_OFFSETS-1:0][ METRIC_W-1:0] cfo_metric;
  logic        [   METRIC_W-1:0]                quality;
  logic        [   METRIC_W-1:0]                power;
  logic        [ CP_COUNT_W-1:0]                votes;
  logic        [ CP_COUNT_W-1:0]                pilot_count;
  logic                                         prev_valid;
  logic                                         pilot_valid;
  logic                                         pilot_ready;
  grid_pilot_t                                  pilot;
  logic                                         data_valid;
  logic                                         data_ready;
  cplx18_t                                      data;
  logic        [SAT_COUNT_W-1:0]                sat_count;

  always #1 clk = !clk;

  vb_pilot dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_start_meas    (start_meas),
      .i_start_ext     (start_ext),
      .o_meas_done     (meas_done),
      .o_ext_done      (ext_done),
      .o_busy          (busy),
      .i_set           (set),
      .i_exp           (exponent),
      .i_ref_scale     (scale),
      .i_desc          (desc),
      .i_ext_phase     (ext_phase),
      .i_ext_data      (ext_data),
      .i_cpe           (cpe),
      .i_ramp          (ramp),
      .i_cp_table      (cp_table),
      .i_cp_count      (cp_count),
      .i_tps_table     (tps_table),
      .i_tps_count     (tps_count),
      .o_sign_addr     (sign_addr),
      .i_sign_word     (sign_word),
      .o_tm_req        (tm_req),
      .i_tm_rsp        (tm_rsp),
      .o_phase_energy  (phase_energy),
      .o_coherent      (coherent),
      .o_phase_best    (phase_best),
      .o_phase_mismatch(phase_mismatch),
      .o_cpe_corr      (cpe_corr),
      .o_slope_corr    (slope_corr),
      .o_tps_metric    (tps_metric),
      .o_cfo_metric    (cfo_metric),
      .o_quality       (quality),
      .o_power         (power),
      .o_votes         (votes),
      .o_pilots        (pilot_count),
      .o_prev_valid    (prev_valid),
      .o_pilot_valid   (pilot_valid),
      .i_pilot_ready   (pilot_ready),
      .o_pilot         (pilot),
      .o_data_valid    (data_valid),
      .i_data_ready    (data_ready),
      .o_data          (data),
      .o_sat_count     (sat_count)
  );

  // Transform memory and sign table models
  logic    [CPLX18_W-1:0] spectrum  [ FFT_N_MAX];
  logic    [        31:0] signs     [SIGN_WORDS];
  tm_req_t                req_pipe  [ TM_RD_LAT];
  int                     reads = 0;

  always_ff @(posedge clk) begin
    req_pipe[0] <= rst_n ? tm_req : '0;
    for (int stage = 1; stage < TM_RD_LAT; stage++) begin
      req_pipe[stage] <= rst_n ? req_pipe[stage-1] : '0;
    end
    sign_word <= signs[sign_addr];
    if (rst_n && tm_req.valid) begin
      reads <= reads + 1;
      if (tm_req.write || tm_req.set !== set) begin
        $fatal(1, "client request write %0b set %0b, expected a read of set %0b", tm_req.write,
               tm_req.set, set);
      end
    end
  end

  always_comb begin
    tm_rsp.valid = req_pipe[TM_RD_LAT-1].valid;
    for (int lane = 0; lane < 4; lane++) begin
      tm_rsp.rdata[lane] = spectrum[{req_pipe[TM_RD_LAT-1].group, 2'(lane)}];
    end
  end

  // Expected results of one symbol from the model
  class symbol_expect;
    longint meas[];
    int carriers;
    int pilots;
    int saturated;
    int grid_saturated;
    longint data_re[$];
    longint data_im[$];
    longint pilot_rows[$][5];

    function new();
      meas = new[25 + CFO_OFFSETS];
    endfunction

    function void load(string path, bit with_meas);
      int file = $fopen(path, "r");
      longint row[5];
      if (file == 0) $fatal(1, "cannot open %s", path);
      if (with_meas) begin
        foreach (meas[index]) begin
          if ($fscanf(file, "%d", meas[index]) != 1) $fatal(1, "%s: short measurement line", path);
        end
        if ($fscanf(file, "%d %d %d %d", carriers, pilots, saturated, grid_saturated) != 4)
          $fatal(1, "%s: counts", path);
        for (int index = 0; index < carriers; index++) begin
          longint re;
          longint im;
          if ($fscanf(file, "%d %d", re, im) != 2) $fatal(1, "%s: data row %0d", path, index);
          data_re.push_back(re);
          data_im.push_back(im);
        end
        for (int index = 0; index < pilots; index++) begin
          if ($fscanf(file, "%d %d %d %d %d", row[0], row[1], row[2], row[3], row[4]) != 5) begin
            $fatal(1, "%s: pilot row %0d", path, index);
          end
          pilot_rows.push_back(row);
        end
      end
      $fclose(file);
    endfunction
  endclass

  // Output ready patterns
  class ready_pattern;
    rand int unsigned data_percent;
    rand int unsigned pilot_percent;
    constraint c_range {
      data_percent inside {[15 : 100]};
      pilot_percent inside {[15 : 100]};
    }
  endclass

  int errors = 0;
  int cycles = 0;
  int data_seen = 0;
  int pilot_seen = 0;
  cplx18_t data_got[$];
  grid_pilot_t pilot_got[$];
  ready_pattern pattern;
  bit collect = 1'b0;

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycles);
    if (rst_n && collect && data_valid && data_ready) begin
      data_got.push_back(data);
      data_seen++;
    end
    if (rst_n && collect && pilot_valid && pilot_ready) begin
      pilot_got.push_back(pilot);
      pilot_seen++;
    end
  end

  always @(negedge clk) begin
    if (pattern != null) begin
      data_ready  <= ($urandom_range(99) < pattern.data_percent);
      pilot_ready <= ($urandom_range(99) < pattern.pilot_percent);
    end
  end

  task automatic compare(string what, longint got, longint expected);
    if (got != expected) begin
      errors++;
      if (errors < 20) $display("MISMATCH %s: got %0d expected %0d", what, got, expected);
    end
  endtask

  task automatic wait_for(ref logic signal, input string what);
    int waited = 0;
    while (signal !== 1'b1) begin
      @(posedge clk);
      waited++;
      if (waited > JOB_TIMEOUT) $fatal(1, "timeout waiting for %s", what);
    end
  endtask

  task automatic check_measurement(symbol_expect expected, int index);
    string tag = $sformatf("symbol %0d", index);
    for (int phase = 0; phase < 4; phase++) begin
      compare({tag, $sformatf(" energy %0d", phase)}, longint'(phase_energy[phase]),
              expected.meas[phase]);
    end
    for (int phase = 0; phase < 4; phase++) begin
      compare({tag, $sformatf(" coherent %0d re", phase)}, longint'(coherent[phase].re),
              expected.meas[17+CFO_OFFSETS+2*phase]);
      compare({tag, $sformatf(" coherent %0d im", phase)}, longint'(coherent[phase].im),
              expected.meas[18+CFO_OFFSETS+2*phase]);
    end
    compare({tag, " best"}, phase_best, expected.meas[4]);
    compare({tag, " mismatch"}, phase_mismatch, expected.meas[5]);
    compare({tag, " prev_valid"}, prev_valid, expected.meas[12]);
    compare({tag, " power"}, longint'(power), expected.meas[13+CFO_OFFSETS]);
    compare({tag, " pilots"}, longint'(pilot_count), expected.meas[15+CFO_OFFSETS]);
    if (expected.meas[16+CFO_OFFSETS] != 0)
      compare({tag, " votes"}, longint'(votes), expected.meas[14+CFO_OFFSETS]);
    if (expected.meas[12] == 0) return;
    compare({tag, " cpe re"}, cpe_corr.re, expected.meas[6]);
    compare({tag, " cpe im"}, cpe_corr.im, expected.meas[7]);
    compare({tag, " slope re"}, slope_corr.re, expected.meas[8]);
    compare({tag, " slope im"}, slope_corr.im, expected.meas[9]);
    compare({tag, " tps"}, tps_metric, expected.meas[10]);
    compare({tag, " quality"}, longint'(quality), expected.meas[11]);
    for (int shift = 0; shift < CFO_OFFSETS; shift++) begin
      compare({tag, $sformatf(" cfo %0d", shift - CFO_RANGE_MAX)}, longint'(cfo_metric[shift]),
              expected.meas[13+shift]);
    end
  endtask

  task automatic check_extraction(symbol_expect expected, int index, bit send_data);
    string tag = $sformatf("symbol %0d", index);
    compare({tag, " data count"}, data_got.size(), send_data ? expected.carriers : 0);
    compare({tag, " pilot count"}, pilot_got.size(), send_data ? 0 : expected.pilots);
    compare({tag, " saturations"}, sat_count,
            send_data ? expected.saturated : expected.grid_saturated);
    foreach (data_got[carrier]) begin
      if (carrier < expected.carriers) begin
        compare({tag, $sformatf(" data %0d re", carrier)}, data_got[carrier].re,
                expected.data_re[carrier]);
        compare({tag, $sformatf(" data %0d im", carrier)}, data_got[carrier].im,
                expected.data_im[carrier]);
      end
    end
    foreach (pilot_got[entry]) begin
      if (entry < expected.pilots) begin
        compare({tag, $sformatf(" pilot %0d grid", entry)}, pilot_got[entry].grid,
                expected.pilot_rows[entry][0]);
        compare({tag, $sformatf(" pilot %0d sp", entry)}, pilot_got[entry].scattered,
                expected.pilot_rows[entry][1]);
        compare({tag, $sformatf(" pilot %0d cp", entry)}, pilot_got[entry].continual,
                expected.pilot_rows[entry][2]);
        compare({tag, $sformatf(" pilot %0d re", entry)}, pilot_got[entry].value.re,
                expected.pilot_rows[entry][3]);
        compare({tag, $sformatf(" pilot %0d im", entry)}, pilot_got[entry].value.im,
                expected.pilot_rows[entry][4]);
      end
    end
  endtask

  // Reset in the middle of a job, then the unit must be idle in the first cycle after it
  task automatic reset_now(string where);
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    @(negedge clk);
    rst_n   = 1'b1;
    collect = 1'b0;
    #0;
    if (busy || data_valid || pilot_valid || tm_req.valid) begin
      errors++;
      $display("MISMATCH unit active in the first cycle after a reset %s", where);
    end
  endtask

  initial begin
    int file;
    int jobs;
    int values[12];
    string out_dir;
    int seed;
    int job_start;
    int meas_cycles;
    bit after_reset = 1'b0;
    logic [CARRIER_W-1:0] cp_words[CP_MAX];
    logic [CARRIER_W-1:0] tps_words[TPS_MAX];

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    void'($urandom(seed));

    $readmemh({out_dir, "/cp_table.hex"}, cp_words);
    $readmemh({out_dir, "/tps_table.hex"}, tps_words);
    $readmemh({out_dir, "/sign_table.hex"}, signs);
    foreach (cp_words[entry]) cp_table[entry] = cp_words[entry];
    foreach (tps_words[entry]) tps_table[entry] = tps_words[entry];

    file = $fopen({out_dir, "/jobs.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open jobs.txt");
    if ($fscanf(file, "%d", jobs) != 1) $fatal(1, "bad job count");

    rst_n = 1'b0;
    start_meas = 1'b0;
    start_ext = 1'b0;
    data_ready = 1'b0;
    pilot_ready = 1'b0;
    desc = '0;
    set = 1'b0;
    exponent = '0;
    scale = '0;
    cpe = '0;
    ext_phase = '0;
    ext_data = 1'b0;
    cp_count = CP_COUNT_W'(CP_MAX);
    tps_count = TPS_COUNT_W'(TPS_MAX);
    pattern = new();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int index = 0; index < jobs; index++) begin
      symbol_expect expected;
      expected = new();
      foreach (values[field]) begin
        if ($fscanf(file, "%d", values[field]) != 1) $fatal(1, "bad job line %0d", index);
      end
      $readmemh({out_dir, $sformatf("/spec_%0d.hex", index)}, spectrum);
      expected.load({out_dir, $sformatf("/expect_%0d.txt", index)}, values[8] != 1);
      if (!pattern.randomize()) $fatal(1, "randomize failed");
      // Full-rate symbols of each mode give the job cycle counts
      if (index == 0 || index == 4) begin
        pattern.data_percent  = 100;
        pattern.pilot_percent = 100;
      end

      // After a reset the next job starts in the first cycle out of reset
      if (!after_reset) @(negedge clk);
      after_reset = 1'b0;
      desc = '0;
      desc.mode = fft_mode_e'(values[0]);
      exponent = EXP_W'(values[1]);
      scale = SCALE_W'(values[2]);
      set = values[3][0];
      desc.win_offset = FFT_LOG2_MAX'(values[4]);
      desc.pilot_phase = 2'(values[5]);
      desc.tag = TAG_W'(index);
      ext_phase = 2'(values[6]);
      cpe = ANGLE_W'(values[7]);
      cp_count = CP_COUNT_W'(values[10]);
      tps_count = TPS_COUNT_W'(values[11]);
      $display("symbol %0d: mode %0d shift %0d win %0d ready %0d/%0d%% reset %0d at %0d", index,
               values[0], values[1] + values[2], values[4], pattern.data_percent,
               pattern.pilot_percent, values[8], values[9]);

      // Measurement
      start_meas = 1'b1;
      @(negedge clk);
      start_meas = 1'b0;
      if (values[8] == 1) begin
        repeat (values[9]) @(negedge clk);
        reset_now("in a measurement");
        after_reset = 1'b1;
        continue;
      end
      job_start = cycles;
      wait_for(meas_done, "measurement");
      meas_cycles = cycles - job_start + 1;
      check_measurement(expected, index);

      // Extraction of the pilots, then of the data carriers
      for (int send_data = 0; send_data < 2; send_data++) begin
        data_got.delete();
        pilot_got.delete();
        collect = 1'b1;
        @(negedge clk);
        ext_data  = send_data[0];
        start_ext = 1'b1;
        @(negedge clk);
        start_ext = 1'b0;
        if (send_data == 1 && values[8] == 2) begin
          while (data_got.size() < values[9]) @(negedge clk);
          reset_now("in an extraction");
          after_reset = 1'b1;
          break;
        end
        job_start = cycles;
        wait_for(ext_done, "extraction");
        collect = 1'b0;
        check_extraction(expected, index, send_data[0]);
        if (send_data == 0) begin
          $display("symbol %0d: measurement %0d cycles, pilot extraction %0d cycles", index,
                   meas_cycles, cycles - job_start + 1);
        end else begin
          $display("symbol %0d: data extraction %0d cycles for %0d carriers", index,
                   cycles - job_start + 1, expected.carriers);
        end
      end
    end
    $fclose(file);

    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    if (data_seen == 0 || pilot_seen == 0) $fatal(1, "no carrier was checked");
    $display("TEST PASSED: %0d data carriers, %0d pilots, %0d group reads in %0d symbols",
             data_seen, pilot_seen, reads, jobs);
    $finish;
  end

endmodule
