// Data delay with a read and a write job on neighbouring slots, started apart so
// that both reach the bank that holds the slot boundary
module tb_tint_delay;
  import vb_pkg::*;

  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int K = CARRIERS_8K;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  logic start_write;
  logic [1:0] wr_slot;
  logic data_valid;
  logic data_ready;
  cplx18_t data;
  logic write_busy;
  logic write_done;
  logic start_read;
  logic [1:0] rd_slot;
  logic rd_valid;
  logic rd_ready;
  cplx18_t rd_data;
  logic read_busy;
  logic read_done;

  vb_tint_delay dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_mode       (MODE_8K),
      .i_start_write(start_write),
      .i_wr_slot    (wr_slot),
      .i_data_valid (data_valid),
      .o_data_ready (data_ready),
      .i_data       (data),
      .o_write_busy (write_busy),
      .o_write_done (write_done),
      .i_start_read (start_read),
      .i_rd_slot    (rd_slot),
      .o_rd_valid   (rd_valid),
      .i_rd_ready   (rd_ready),
      .o_rd_data    (rd_data),
      .o_read_busy  (read_busy),
      .o_read_done  (read_done)
  );

  cplx18_t stored[3][K];
  int errors = 0;
  int waits = 0;
  int cycles = 0;
  int read_count = 0;
  int write_count = 0;

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycles);
    end
    if (rst_n && dut.bank_busy && dut.read_active_r) begin
      waits++;
    end
  end

  function automatic cplx18_t value_of(input int slot, input int pass, input int carrier);
    return '{re: MANT_W'(carrier * 7 + pass * 131 + slot), im: MANT_W'(carrier ^ (pass << 9))};
  endfunction

  // Write job: carriers in order with random gaps
  task automatic write_slot(input int slot, input int pass);
    wr_slot <= 2'(slot);
    start_write <= 1'b1;
    @(posedge clk);
    start_write <= 1'b0;
    write_count = 0;
    while (write_count < K) begin
      data_valid <= $urandom_range(4) != 0;
      data <= value_of(slot, pass, write_count);
      @(posedge clk);
      if (data_valid && data_ready) begin
        stored[slot][write_count] = data;
        write_count++;
      end
    end
    data_valid <= 1'b0;
    while (!write_done) @(posedge clk);
  endtask

  // Read job: every carrier against what was stored, with random backpressure
  task automatic read_slot(input int slot);
    rd_slot <= 2'(slot);
    start_read <= 1'b1;
    @(posedge clk);
    start_read <= 1'b0;
    read_count = 0;
    while (read_count < K) begin
      rd_ready <= $urandom_range(3) != 0;
      @(posedge clk);
      if (rd_valid && rd_ready) begin
        if (rd_data !== stored[slot][read_count]) begin
          errors++;
          if (errors < 10) begin
            $display("ERROR slot %0d carrier %0d: read %h, expected %h", slot, read_count, rd_data,
                     stored[slot][read_count]);
          end
        end
        read_count++;
      end
    end
    rd_ready <= 1'b0;
    while (!read_done) @(posedge clk);
  endtask

  initial begin
    void'($urandom(3));
    start_write = 1'b0;
    start_read = 1'b0;
    wr_slot = '0;
    rd_slot = '0;
    data_valid = 1'b0;
    data = '0;
    rd_ready = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int slot = 0; slot < 3; slot++) begin
      write_slot(slot, 0);
    end

    // Slot n + 1 starts in the bank where slot n ends, so the write of n + 1
    // starts once the read of n is that far in
    for (int slot = 0; slot < 2; slot++) begin
      fork
        read_slot(slot);
        begin
          while (read_count < K - 700) @(posedge clk);
          write_slot(slot + 1, 1);
        end
      join
    end
    read_slot(1);
    read_slot(2);

    $display("%0d cycles in which the read waited for the write's bank", waits);
    if (waits == 0) begin
      errors++;
      $display("ERROR no read met the write in a bank");
    end
    if (errors != 0) begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
