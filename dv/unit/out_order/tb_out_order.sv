// Output-order proof harness in simulation, with random jobs, gaps and backpressure
module tb_out_order;
  import vb_pkg::*;

  localparam int SYMBOLS = 600;
  localparam int WATCHDOG_CYCLES = 400_000;

  logic clk = 1'b0;
  logic rst_n;
  logic start;
  sym_desc_t desc;
  logic [1:0] skipped;
  logic [5:0] watch;
  logic m_tready;
  logic rd_valid;
  logic dec_ready;
  cplx18_t [3:0] tm_rdata;
  cplx18_t rd_data;

  always #1 clk = !clk;

  out_order u_harness (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_start        (start),
      .i_desc         (desc),
      .i_constellation(CONST_QAM64),
      .i_h_set        (1'b0),
      .i_avg_shift    ('0),
      .i_noise_clear  (1'b0),
      .i_tm_rdata     (tm_rdata),
      .i_rd_valid     (rd_valid),
      .i_rd_data      (rd_data),
      .i_m_tready     (m_tready),
      .i_dec_ready    (dec_ready),
      .i_skipped      (skipped),
      .i_watch        (watch)
  );

  // Counts of the run
  int symbols = 0;
  int large_symbols = 0;
  int carriers = 0;
  int per_symbol = 0;
  int full_cycles = 0;
  int skips = 0;
  int resets = 0;
  int errors = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_harness.transfer) begin
        carriers++;
        per_symbol++;
      end
      if (u_harness.u_eq.u_out.count_r == 6'd32) begin
        full_cycles++;
      end
      if (u_harness.done) begin
        if (per_symbol != u_harness.data_carriers) begin
          errors++;
          $display("ERROR: symbol of tag %0d sent %0d carriers, expected %0d",
                   u_harness.desc_r.tag, per_symbol, u_harness.data_carriers);
        end
        symbols++;
        large_symbols += int'(u_harness.large_mode);
        per_symbol = 0;
      end
    end else begin
      per_symbol = 0;
    end
  end

  // Backpressure comes in bursts, so that the output FIFO fills up now and then.
  // Inputs change on the falling edge.
  int stall_left = 0;
  logic [TAG_W-1:0] tag = '0;

  task automatic drive();
    sym_desc_t next;
    int step;
    if (stall_left > 0) begin
      stall_left--;
      m_tready = 1'b0;
    end else begin
      m_tready = ($urandom_range(3) != 0);
      if ($urandom_range(40) == 0) begin
        stall_left = $urandom_range(80);
      end
    end
    rd_valid = ($urandom_range(4) != 0);
    dec_ready = 1'($urandom_range(1));
    tm_rdata = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
    rd_data = $urandom();
    start = 1'b0;
    if (!u_harness.busy && ($urandom_range(2) == 0)) begin
      step = $urandom_range(3);
      next = {$urandom(), $urandom()};
      next.mode = ($urandom_range(1) != 0) ? MODE_8K : MODE_2K;
      next.pilot_phase = 2'($urandom_range(3));
      next.tag = tag + TAG_W'(step) + 1'b1;
      tag = next.tag;
      skips += (step != 0) ? 1 : 0;
      skipped = 2'(step);
      desc = next;
      start = 1'b1;
    end
  endtask

  initial begin
    int cycles = 0;
    watch = 6'($urandom_range(u_harness.DATA_LARGE - 1));
    rst_n = 1'b0;
    start = 1'b0;
    desc = '0;
    skipped = '0;
    m_tready = 1'b0;
    rd_valid = 1'b0;
    dec_ready = 1'b0;
    tm_rdata = '0;
    rd_data = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while (symbols < SYMBOLS) begin
      @(negedge clk);
      cycles++;
      if (cycles > WATCHDOG_CYCLES) begin
        $fatal(1, "watchdog: %0d cycles, %0d symbols", cycles, symbols);
      end

      // A reset now and then, also in mid-job, and a start in the first cycle after it
      if ($urandom_range(20_000) == 0) begin
        resets++;
        rst_n = 1'b0;
        start = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
      drive();
    end

    $display("%0d symbols (%0d at 64 points), %0d carriers, %0d cycles with the FIFO full, %0d tag jumps, %0d resets",
             symbols, large_symbols, carriers, full_cycles, skips, resets);
    if ((errors != 0) || (full_cycles == 0) || (skips == 0) || (large_symbols == 0)) begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
