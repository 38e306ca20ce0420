// Unit testbench of vb_tapest_pilot_ls against cases from the model
module tb_pilot_ls;
  import vb_pkg::*;
  import vb_tapest_pkg::TAP_INDEX_W;
  import vb_tapest_pkg::DELAY_W;

  localparam int SWEEP_LIMIT = 12;
  localparam int WATCHDOG_CYCLES = 4_000_000;
  localparam int GAP_PERCENT = 20;
  localparam int PILOT_COUNT_W = $clog2((GRID_8K + SP_PHASES - 1) / SP_PHASES + CP_MAX + 1);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic start;
  fft_mode_e mode;
  logic [3:0] sweeps;
  logic signed [EXP_W-1:0] cir_exp;
  logic [TAP_W-1:0] tap_count;
  logic busy;
  logic done;
  logic [TAP_INDEX_W-1:0] tap_index;
  logic [DELAY_W-1:0] tap_delay;
  logic grid_valid;
  logic grid_ready;
  grid_value_t grid;
  logic value_wr;
  logic [TAP_INDEX_W-1:0] value_index;
  cplx18_t value;
  logic [PILOT_COUNT_W-1:0] pilot_count;

  always #1 clk = !clk;

  vb_tapest_pilot_ls #(
      .SWEEP_LIMIT(SWEEP_LIMIT)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_start      (start),
      .i_mode       (mode),
      .i_sweeps     (sweeps),
      .i_cir_exp    (cir_exp),
      .i_tap_count  (tap_count),
      .o_busy       (busy),
      .o_done       (done),
      .o_tap_index  (tap_index),
      .i_tap_delay  (tap_delay),
      .i_grid_valid (grid_valid),
      .o_grid_ready (grid_ready),
      .i_grid       (grid),
      .o_value_wr   (value_wr),
      .o_value_index(value_index),
      .o_value      (value),
      .o_pilot_count(pilot_count)
  );

  // Held list of the tap estimator: registered read, written by the job
  logic [TAP_MAX-1:0][DELAY_W-1:0] list_delay;
  cplx18_t list_value[TAP_MAX];

  always_ff @(posedge clk) begin
    tap_delay <= list_delay[tap_index];
    if (value_wr) list_value[value_index] <= value;
  end

  // Case data
  typedef struct {
    string name;
    fft_mode_e mode;
    int sweeps;
    int cir_exp;
    int delays[$];
    grid_value_t stream[$];
    int count;
    int write_index[$];
    int write_re[$];
    int write_im[$];
    int tail;
  } case_t;

  case_t cases[$];
  int write_seen[$];
  cplx18_t write_got[$];
  longint cycle = 0;
  longint last_take_cycle;
  longint checked_writes = 0;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (value_wr) begin
      write_seen.push_back(int'(value_index));
      write_got.push_back(value);
    end
    if (grid_valid && grid_ready) last_take_cycle <= cycle;
  end

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $fatal(1, "tb_pilot_ls: watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

  task automatic read_cases(string path);
    int fd;
    int total;
    int is_8k;
    int ntaps;
    int ngrid;
    int nwrites;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    void'($fscanf(fd, "%d\n", total));
    for (int c = 0; c < total; c++) begin
      case_t item;
      int d;
      int g;
      int own;
      int valid;
      int re;
      int im;
      int index;
      if ($fscanf(
              fd,
              "%s %d %d %d %d %d %d %d %d\n",
              item.name,
              is_8k,
              item.sweeps,
              item.cir_exp,
              ntaps,
              ngrid,
              item.count,
              nwrites,
              item.tail
          ) != 9)
        $fatal(1, "case %0d: bad header", c);
      item.mode = is_8k ? MODE_8K : MODE_2K;
      for (int t = 0; t < ntaps; t++) begin
        void'($fscanf(fd, "%d", d));
        item.delays.push_back(d);
      end
      for (int k = 0; k < ngrid; k++) begin
        grid_value_t entry;
        if ($fscanf(fd, "%d %d %d %d %d\n", g, own, valid, re, im) != 5)
          $fatal(1, "case %s: bad grid line %0d", item.name, k);
        entry.grid = GRID_W'(g);
        entry.own_pilot = own[0];
        entry.valid = valid[0];
        entry.value.re = MANT_W'(re);
        entry.value.im = MANT_W'(im);
        item.stream.push_back(entry);
      end
      for (int w = 0; w < nwrites; w++) begin
        if ($fscanf(fd, "%d %d %d\n", index, re, im) != 3)
          $fatal(1, "case %s: bad write line %0d", item.name, w);
        item.write_index.push_back(index);
        item.write_re.push_back(re);
        item.write_im.push_back(im);
      end
      cases.push_back(item);
    end
    $fclose(fd);
  endtask

  // Grid stream with random gaps, the payload held while not taken
  task automatic drive_stream(input int c);
    foreach (cases[c].stream[k]) begin
      while ($urandom_range(
          99
      ) < GAP_PERCENT) begin
        grid_valid <= 1'b0;
        grid <= grid_value_t'($urandom);
        @(posedge clk);
      end
      grid_valid <= 1'b1;
      grid <= cases[c].stream[k];
      @(posedge clk);
      while (!grid_ready) @(posedge clk);
    end
    grid_valid <= 1'b0;
  endtask

  task automatic do_reset(int cycles);
    rst_n <= 1'b0;
    start <= 1'b0;
    grid_valid <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic setup(input int c);
    case_t item;
    item = cases[c];
    mode <= item.mode;
    sweeps <= 4'(item.sweeps);
    cir_exp <= EXP_W'(item.cir_exp);
    tap_count <= TAP_W'(item.delays.size());
    for (int t = 0; t < TAP_MAX; t++) begin
      list_delay[t] = (t < item.delays.size()) ? DELAY_W'(item.delays[t]) : DELAY_W'($urandom);
      list_value[t] = cplx18_t'($urandom);
    end
  endtask

  task automatic run_case(input int c);
    case_t item;
    longint start_cycle;
    longint tail;
    cplx18_t kept[TAP_MAX];
    item = cases[c];
    setup(c);
    foreach (kept[t]) kept[t] = list_value[t];
    write_seen.delete();
    write_got.delete();
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    start_cycle = cycle;
    fork
      drive_stream(c);
    join_none
    while (!done) @(posedge clk);
    tail = cycle - last_take_cycle;
    wait fork;
    @(posedge clk);
    if (busy) $fatal(1, "%s: busy after done", item.name);

    if (int'(pilot_count) != item.count)
      $fatal(1, "%s: %0d pilots, expected %0d", item.name, pilot_count, item.count);
    if (write_seen.size() != item.write_index.size())
      $fatal(
          1,
          "%s: %0d list writes, expected %0d",
          item.name,
          write_seen.size(),
          item.write_index.size()
      );
    foreach (write_seen[w]) begin
      if (write_seen[w] != item.write_index[w] || int'(write_got[w].re) != item.write_re[w] ||
          int'(write_got[w].im) != item.write_im[w])
        $fatal(
            1,
            "%s: write %0d is tap %0d (%0d, %0d), expected tap %0d (%0d, %0d)",
            item.name,
            w,
            write_seen[w],
            int'(write_got[w].re),
            int'(write_got[w].im),
            item.write_index[w],
            item.write_re[w],
            item.write_im[w]
        );
      checked_writes++;
    end

    // Entries the job did not write keep their values
    for (int t = item.write_index.size(); t < TAP_MAX; t++) begin
      if (list_value[t] != kept[t]) $fatal(1, "%s: list entry %0d changed", item.name, t);
    end

    if (tail != longint'(item.tail))
      $fatal(
          1,
          "%s: %0d cycles from the last grid value to done, expected %0d",
          item.name,
          tail,
          item.tail
      );
    $display("%s: %0d pilots, %0d writes, %0d cycles from start, %0d after the stream", item.name,
             pilot_count, write_seen.size(), cycle - start_cycle, tail);
  endtask

  // Reset part way through a job, then a case from the first cycle after it
  task automatic cut_by_reset(input int c, input int after);
    setup(c);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    fork
      drive_stream(c);
    join_none
    repeat (after) @(posedge clk);
    disable fork;
    do_reset($urandom_range(1, 4));
    @(posedge clk);
    if (busy || value_wr || grid_ready)
      $fatal(1, "%s: job state survived the reset", cases[c].name);
  endtask

  initial begin
    string out;
    start = 1'b0;
    grid_valid = 1'b0;
    grid = '0;
    mode = MODE_8K;
    sweeps = '0;
    cir_exp = '0;
    tap_count = '0;
    if (!$value$plusargs("out=%s", out)) out = ".";
    read_cases({out, "/cases.txt"});
    do_reset(3);
    @(posedge clk);

    foreach (cases[c]) begin
      if (c == 2) cut_by_reset(c, 2500 + 300);
      if (c == 6) cut_by_reset(c, 200);
      run_case(c);
    end

    // Assertions on the ports during and right after reset
    $display("%0d cases, %0d list writes checked", cases.size(), checked_writes);
    $display("TEST PASSED");
    $finish;
  end

  // No job activity in reset
  ap_quiet_in_reset :
  assert property (@(posedge clk) !rst_n && (cycle > 2) |-> !grid_ready && !(value_wr && $past(
      !rst_n
  )))
  else $error("tb_pilot_ls: port active in reset");

  ap_write_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) value_wr |-> (TAP_W'(value_index) < tap_count))
  else $error("tb_pilot_ls: write beyond the list");

endmodule
