// Flop FIFO with first-word fall-through
module vb_eq_fifo #(
    parameter  int DEPTH   = 8,
    parameter  int WIDTH   = 32,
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

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] count_r;

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      mem_r[wr_ptr_r] <= i_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (i_push) begin
        wr_ptr_r <= (wr_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_r + 1'b1;
      end
      if (i_pop) begin
        rd_ptr_r <= (rd_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;
      end
      count_r <= count_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
    end
  end

  assign o_data  = mem_r[rd_ptr_r];
  assign o_empty = (count_r == '0);
  assign o_count = count_r;

  // Checks
`ifndef SYNTHESIS
  ap_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (count_r != COUNT_W'(DEPTH)) || i_pop)
  else $error("vb_eq_fifo: push into a full FIFO");

  ap_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty)
  else $error("vb_eq_fifo: pop from an empty FIFO");
`endif

endmodule
