// Shared FIFO at a power-of-two depth and at a depth of six
module tb_fifo;

  localparam int WATCHDOG_CYCLES = 200_000;

  logic clk = 1'b0;
  logic [1:0] done;
  int errors[2];

  always #1 clk = !clk;

  fifo_harness #(
      .DEPTH(4),
      .WIDTH(16),
      .SEED (11)
  ) u_depth_4 (
      .i_clk   (clk),
      .o_done  (done[0]),
      .o_errors(errors[0])
  );

  fifo_harness #(
      .DEPTH(6),
      .WIDTH(9),
      .SEED (23)
  ) u_depth_6 (
      .i_clk   (clk),
      .o_done  (done[1]),
      .o_errors(errors[1])
  );

  initial begin
    int cycles = 0;
    while (done !== 2'b11) begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG_CYCLES) begin
        $fatal(1, "watchdog: %0d cycles", cycles);
      end
    end
    if (errors[0] + errors[1] != 0) begin
      $fatal(1, "TEST FAILED: %0d errors", errors[0] + errors[1]);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
