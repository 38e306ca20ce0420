// Small flop FIFO for the credit-paced output streams
module vb_tint_fifo #(
    parameter  int DEPTH   = 16,
    parameter  int WIDTH   = 36,
    localparam int COUNT_W = $clog2(DEPTH + 1),
    localparam int PTR_W   = $clog2(DEPTH)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_data,
    input  logic               i_pop,
    output logic               o_valid,
    output logic [  WIDTH-1:0] o_data,
    output logic [COUNT_W-1:0] o_count
);

  logic [DEPTH-1:0][WIDTH-1:0] entries_r;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] count_r;
  logic pop;

  assign pop = i_pop && (count_r != '0);

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      entries_r[wr_ptr_r] <= i_data;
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
      if (pop) begin
        rd_ptr_r <= (rd_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;
      end
      count_r <= count_r + COUNT_W'(i_push) - COUNT_W'(pop);
    end
  end

  assign o_valid = (count_r != '0);
  assign o_data  = entries_r[rd_ptr_r];
  assign o_count = count_r;

  // Checks
`ifndef SYNTHESIS
  ap_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (count_r < COUNT_W'(DEPTH)) || pop)
  else $error("vb_tint_fifo: push into a full FIFO");

  ap_pop_only_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid)
  else $error("vb_tint_fifo: pop from an empty FIFO");
`endif

endmodule
