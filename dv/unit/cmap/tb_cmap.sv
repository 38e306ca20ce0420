// Carrier-map walker against vectors computed directly from the numbering rules
module tb_cmap;

  import vb_pkg::*;

  localparam int WATCHDOG_CYCLES = 400_000;

  logic                                                   clk = 1'b0;
  logic                                                   rst_n;
  logic                                                   start;
  fft_mode_e                                              mode;
  logic          [                    1:0]                phase;
  logic          [             CP_MAX-1:0][CARRIER_W-1:0] cp_table;
  logic          [ $clog2(CP_MAX + 1)-1:0]                cp_count;
  logic          [            TPS_MAX-1:0][CARRIER_W-1:0] tps_table;
  logic          [$clog2(TPS_MAX + 1)-1:0]                tps_count;
  logic                                                   busy;
  logic                                                   valid;
  logic                                                   ready;
  logic          [          CARRIER_W-1:0]                carrier;
  carrier_kind_e                                          kind;
  logic                                                   scattered;
  logic          [             GRID_W-1:0]                grid;
  logic                                                   on_grid;
  logic          [       FFT_LOG2_MAX-1:0]                bin;
  logic                                                   last;

  always #1 clk = !clk;

  // Both walks, one driven at a time
  logic                                  grid_walk = 1'b0;
  logic          [1:0]                   start_walk;
  logic          [1:0]                   busy_walk;
  logic          [1:0]                   valid_walk;
  logic          [1:0][   CARRIER_W-1:0] carrier_walk;
  carrier_kind_e [1:0]                   kind_walk;
  logic          [1:0]                   scattered_walk;
  logic          [1:0][      GRID_W-1:0] grid_pos_walk;
  logic          [1:0]                   on_grid_walk;
  logic          [1:0][FFT_LOG2_MAX-1:0] bin_walk;
  logic          [1:0]                   last_walk;

  for (genvar walk = 0; walk < 2; walk++) begin : g_walk
    assign start_walk[walk] = start && (grid_walk == walk[0]);

    vb_cmap #(
        .GRID_ONLY(walk == 1)
    ) dut (
        .i_clk      (clk),
        .i_rst_n    (rst_n),
        .i_start    (start_walk[walk]),
        .i_mode     (mode),
        .i_phase    (phase),
        .i_cp_table (cp_table),
        .i_cp_count (cp_count),
        .i_tps_table(tps_table),
        .i_tps_count(tps_count),
        .o_busy     (busy_walk[walk]),
        .o_valid    (valid_walk[walk]),
        .i_ready    (ready),
        .o_carrier  (carrier_walk[walk]),
        .o_kind     (kind_walk[walk]),
        .o_scattered(scattered_walk[walk]),
        .o_grid     (grid_pos_walk[walk]),
        .o_on_grid  (on_grid_walk[walk]),
        .o_bin      (bin_walk[walk]),
        .o_last     (last_walk[walk])
    );
  end

  assign busy      = |busy_walk;
  assign valid     = valid_walk[grid_walk];
  assign carrier   = carrier_walk[grid_walk];
  assign kind      = kind_walk[grid_walk];
  assign scattered = scattered_walk[grid_walk];
  assign grid      = grid_pos_walk[grid_walk];
  assign on_grid   = on_grid_walk[grid_walk];
  assign bin       = bin_walk[grid_walk];
  assign last      = last_walk[grid_walk];

  // One expected carrier
  class carrier_row;
    int carrier;
    int kind;
    int scattered;
    int grid;
    int on_grid;
    int bin;
    int last;

    function string text();
      return $sformatf(
          "carrier %0d kind %0d sp %0d grid %0d on_grid %0d bin %0d last %0d",
          carrier,
          kind,
          scattered,
          grid,
          on_grid,
          bin,
          last
      );
    endfunction
  endclass

  // Ready pattern: long runs of both polarities and single-cycle toggles
  class ready_source;
    rand int unsigned percent;
    constraint c_percent {percent inside {[20 : 100]};}

    function logic next();
      return ($urandom_range(99) < percent);
    endfunction
  endclass

  int seed;
  int errors = 0;
  int checked = 0;
  int cycles = 0;
  logic [CARRIER_W-1:0] cp_words[CP_MAX];
  logic [CARRIER_W-1:0] tps_words[TPS_MAX];

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycles);
    end
  end

  // Reads count integers from the vector file
  function automatic void read_fields(int file, int count, string what, ref int fields[$]);
    fields.delete();
    repeat (count) begin
      int value;
      if ($fscanf(file, "%d", value) != 1) $fatal(1, "vector file ends inside a %s", what);
      fields.push_back(value);
    end
  endfunction

  task automatic check_row(carrier_row row);
    if (carrier !== row.carrier[CARRIER_W-1:0] || int'(kind) != row.kind ||
        scattered !== row.scattered[0] || grid !== row.grid[GRID_W-1:0] ||
        on_grid !== row.on_grid[0] || bin !== row.bin[FFT_LOG2_MAX-1:0] ||
        last !== row.last[0]) begin
      errors++;
      if (errors < 10) begin
        $display("MISMATCH expected %s", row.text());
        $display(
            "         got      carrier %0d kind %0d sp %0d grid %0d on_grid %0d bin %0d last %0d",
            carrier, kind, scattered, grid, on_grid, bin, last);
      end
    end
    checked++;
  endtask

  // Walk one job; stop after reset_after carriers and reset when it is set
  task automatic run_job(carrier_row rows[$], int reset_after, ready_source source);
    int index = 0;
    int idle = 0;
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    while (index < rows.size()) begin
      ready = source.next();
      @(posedge clk);
      if (valid && ready) begin
        check_row(rows[index]);
        index++;
        idle = 0;
        if (reset_after != 0 && index == reset_after) begin
          break;
        end
      end else begin
        idle++;
        if (idle > 1000) begin
          $fatal(1, "no carrier for 1000 cycles at index %0d", index);
        end
      end
      @(negedge clk);
    end
    if (reset_after != 0) begin
      @(negedge clk);
      rst_n = 1'b0;
      ready = source.next();
      @(negedge clk);
      rst_n = 1'b1;
      if (valid || busy) begin
        errors++;
        $display("MISMATCH walker still active in the first cycle after reset");
      end
      return;
    end
    @(negedge clk);
    ready = 1'b1;
    repeat (3) @(negedge clk);
    if (valid || busy) begin
      errors++;
      $display("MISMATCH walker active after the last carrier");
    end
  endtask

  initial begin
    int file;
    int jobs;
    int mode_value;
    int phase_value;
    int cp_value;
    int tps_value;
    int reset_after;
    int grid_value;
    int count;
    int fields[$];
    ready_source source;
    string out_dir;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    void'($urandom(seed));
    source = new();

    $readmemh({out_dir, "/cp_table.hex"}, cp_words);
    $readmemh({out_dir, "/tps_table.hex"}, tps_words);
    for (int entry = 0; entry < CP_MAX; entry++) cp_table[entry] = cp_words[entry];
    for (int entry = 0; entry < TPS_MAX; entry++) tps_table[entry] = tps_words[entry];

    file = $fopen({out_dir, "/cmap_expected.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open cmap_expected.txt");
    if ($fscanf(file, "%d", jobs) != 1) $fatal(1, "bad job count");

    rst_n = 1'b0;
    start = 1'b0;
    ready = 1'b0;
    mode = MODE_2K;
    phase = '0;
    cp_count = '0;
    tps_count = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int job = 0; job < jobs; job++) begin
      carrier_row rows[$];
      rows.delete();
      read_fields(file, 7, "job header", fields);
      mode_value = fields[0];
      phase_value = fields[1];
      cp_value = fields[2];
      tps_value = fields[3];
      reset_after = fields[4];
      grid_value = fields[5];
      count = fields[6];
      for (int index = 0; index < count; index++) begin
        carrier_row row;
        row = new();
        read_fields(file, 7, "carrier row", fields);
        row.carrier = fields[0];
        row.kind = fields[1];
        row.scattered = fields[2];
        row.grid = fields[3];
        row.on_grid = fields[4];
        row.bin = fields[5];
        row.last = fields[6];
        rows.push_back(row);
      end
      if (!source.randomize()) $fatal(1, "randomize failed");
      if (job == 0) source.percent = 100;
      grid_walk = grid_value[0];
      mode = fft_mode_e'(mode_value);
      phase = 2'(phase_value);
      cp_count = 8'(cp_value);
      tps_count = 7'(tps_value);
      $display("job %0d: mode %0d phase %0d cp %0d tps %0d reset after %0d grid %0d ready %0d%%",
               job, mode_value, phase_value, cp_value, tps_value, reset_after, grid_value,
               source.percent);
      run_job(rows, reset_after, source);
    end
    $fclose(file);

    if (errors != 0 || checked == 0) begin
      $fatal(1, "%0d mismatches in %0d carriers", errors, checked);
    end
    $display("TEST PASSED: %0d carriers in %0d jobs", checked, jobs);
    $finish;
  end

endmodule
