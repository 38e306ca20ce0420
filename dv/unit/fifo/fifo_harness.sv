// Random push and pop on one FIFO, checked against a queue
module fifo_harness #(
    parameter int DEPTH  = 4,
    parameter int WIDTH  = 16,
    parameter int CYCLES = 20_000,
    parameter int SEED   = 1
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic               rst_n;
  logic               push;
  logic [  WIDTH-1:0] push_data;
  logic               pop;
  logic [  WIDTH-1:0] head;
  logic               empty;
  logic [COUNT_W-1:0] count;

  vb_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_push (push),
      .i_data (push_data),
      .i_pop  (pop),
      .o_data (head),
      .o_empty(empty),
      .o_count(count)
  );

  logic [WIDTH-1:0] expected[$];
  int errors = 0;

  // Cover counts
  int full_cycles = 0;
  int full_push_pop = 0;
  int first_cycle_pushes = 0;
  int resets_with_data = 0;
  int pops = 0;

  task automatic fail(input string what);
    errors++;
    if (errors < 10) begin
      $display("ERROR fifo depth %0d: %s", DEPTH, what);
    end
  endtask

  // Outputs against the queue, between clock edges
  task automatic compare();
    if (int'(count) != expected.size()) begin
      fail($sformatf("count %0d, expected %0d", count, expected.size()));
    end
    if (empty != (expected.size() == 0)) begin
      fail($sformatf("empty %0b with %0d entries", empty, expected.size()));
    end
    if (expected.size() != 0 && head !== expected[0]) begin
      fail($sformatf("head %h, expected %h", head, expected[0]));
    end
  endtask

  // One cycle of legal traffic, push and pop each with its own percentage
  task automatic step(input int push_percent, input int pop_percent);
    logic do_push;
    logic do_pop;
    logic [WIDTH-1:0] value;

    compare();
    do_pop  = (expected.size() != 0) && ($urandom_range(99) < pop_percent);
    do_push = ((expected.size() < DEPTH) || do_pop) && ($urandom_range(99) < push_percent);
    value   = WIDTH'($urandom());

    if (expected.size() == DEPTH) begin
      full_cycles++;
      if (do_push && do_pop) begin
        full_push_pop++;
      end
    end
    if (do_pop) begin
      void'(expected.pop_front());
      pops++;
    end
    if (do_push) begin
      expected.push_back(value);
    end

    push <= do_push;
    push_data <= value;
    pop <= do_pop;
    @(negedge i_clk);
  endtask

  task automatic reset(input int length);
    if (expected.size() != 0) begin
      resets_with_data++;
    end
    rst_n <= 1'b0;
    push <= 1'b0;
    pop <= 1'b0;
    push_data <= 'x;
    repeat (length) @(negedge i_clk);
    expected.delete();
    rst_n <= 1'b1;
    compare();

    // Push in the first cycle after reset
    step(100, 0);
    first_cycle_pushes++;
  endtask

  initial begin
    process::self().srandom(SEED);
    o_done = 1'b0;
    o_errors = 0;
    rst_n = 1'b0;
    push = 1'b0;
    pop = 1'b0;
    push_data = '0;
    @(negedge i_clk);
    reset(3);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Traffic phases: filling, draining, balanced, bursty
      case ((cycle / 500) % 4)
        0: step(80, 30);
        1: step(30, 80);
        2: step(60, 60);
        default: step($urandom_range(1) * 100, $urandom_range(1) * 100);
      endcase

      // Reset in mid-traffic
      if (cycle % 3001 == 3000) begin
        reset($urandom_range(1, 3));
      end
    end
    compare();

    $display(
        "fifo depth %0d: %0d pops, %0d full cycles, %0d push-pop when full, %0d resets with data",
        DEPTH, pops, full_cycles, full_push_pop, resets_with_data);
    if (full_push_pop == 0 || resets_with_data == 0 || first_cycle_pushes == 0) begin
      fail("a cover point was never reached");
    end
    o_errors = errors;
    o_done   = 1'b1;
  end

endmodule
