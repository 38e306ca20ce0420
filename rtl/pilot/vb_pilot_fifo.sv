// Small show-ahead FIFO in flops
module vb_pilot_fifo #(
    parameter  int WIDTH   = 64,
    parameter  int DEPTH   = 16,
    localparam int PTR_W   = $clog2(DEPTH),
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_data,
    input  logic               i_pop,
    output logic [  WIDTH-1:0] o_data,
    output logic               o_empty,
    output logic [COUNT_W-1:0] o_count
);

  logic [  WIDTH-1:0] entries_r[DEPTH];
  logic [  PTR_W-1:0] head_r;
  logic [  PTR_W-1:0] tail_r;
  logic [COUNT_W-1:0] count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      if (i_push) begin
        tail_r <= tail_r + 1'b1;
      end
      if (i_pop) begin
        head_r <= head_r + 1'b1;
      end
      count_r <= count_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      entries_r[tail_r] <= i_data;
    end
  end

  assign o_data  = entries_r[head_r];
  assign o_empty = (count_r == '0);
  assign o_count = count_r;

`ifndef SYNTHESIS
  default clocking checks_clock @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Checks
  ap_no_overflow :
  assert property (i_push && !i_pop |-> int'(count_r) < DEPTH)
  else $error("vb_pilot_fifo: push into a full FIFO");

  ap_no_underflow :
  assert property (i_pop |-> !o_empty)
  else $error("vb_pilot_fifo: pop from an empty FIFO");
`endif

endmodule
