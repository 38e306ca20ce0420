// Pooled RAM in the shapes of the previous-symbol store, the data delay and the pilot-store slots
module tb_ram_pool;

  localparam int WATCHDOG_CYCLES = 100_000;

  logic clk = 1'b0;
  logic [2:0] done;
  int errors[3];

  always #1 clk = !clk;

  pool_harness #(
      .PORTS  (2),
      .REGIONS(2),
      .DEPTH  (3077),
      .SPACING(3072),
      .WIDTH  (36),
      .SEED   (5)
  ) u_spill (
      .i_clk   (clk),
      .o_done  (done[0]),
      .o_errors(errors[0])
  );

  pool_harness #(
      .PORTS  (2),
      .REGIONS(3),
      .DEPTH  (6817),
      .WIDTH  (36),
      .CYCLES (80_000),
      .SEED   (7)
  ) u_slots (
      .i_clk   (clk),
      .o_done  (done[1]),
      .o_errors(errors[1])
  );

  pool_harness #(
      .PORTS  (4),
      .REGIONS(4),
      .DEPTH  (2273),
      .WIDTH  (37),
      .SEED   (9)
  ) u_four (
      .i_clk   (clk),
      .o_done  (done[2]),
      .o_errors(errors[2])
  );

  initial begin
    int cycles = 0;
    while (done !== 3'b111) begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG_CYCLES) begin
        $fatal(1, "watchdog: %0d cycles", cycles);
      end
    end
    if (errors[0] + errors[1] + errors[2] != 0) begin
      $fatal(1, "TEST FAILED: %0d errors", errors[0] + errors[1] + errors[2]);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
