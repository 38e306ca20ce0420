// Show-ahead FIFO in flops
//
// The head entry is on o_data whenever the FIFO is not empty, and a pop takes
// it in the same cycle. A push into a full FIFO is legal only together with a
// pop. Misuse is not masked in the logic, so the checks below must catch it.
module vb_fifo #(
    parameter  int DEPTH   = 16,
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

  localparam logic [PTR_W-1:0] LAST_SLOT = PTR_W'(DEPTH - 1);

  if (DEPTH < 2) begin : g_depth_check
    $error("vb_fifo: DEPTH must be at least 2");
  end

  logic [  WIDTH-1:0] entries_r[DEPTH];
  logic [  PTR_W-1:0] wr_ptr_r;
  logic [  PTR_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] count_r;

  // Storage
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      entries_r[wr_ptr_r] <= i_data;
    end
  end

  // Pointers and count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (i_push) begin
        wr_ptr_r <= (wr_ptr_r == LAST_SLOT) ? '0 : wr_ptr_r + 1'b1;
      end
      if (i_pop) begin
        rd_ptr_r <= (rd_ptr_r == LAST_SLOT) ? '0 : rd_ptr_r + 1'b1;
      end
      count_r <= count_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
    end
  end

  assign o_data  = entries_r[rd_ptr_r];
  assign o_empty = (count_r == '0);
  assign o_count = count_r;

`ifndef SYNTHESIS
  // We tag every slot with the sequence number of the push that wrote it, and
  // a pop must find the number of pops so far there. The numbers are counted
  // apart from the pointers, so a pointer fault shows up as a wrong number.
  logic [31:0] slot_seq_r [DEPTH];
  logic [31:0] push_seq_r;
  logic [31:0] pop_seq_r;

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      slot_seq_r[wr_ptr_r] <= push_seq_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_seq_r <= '0;
      pop_seq_r  <= '0;
    end else begin
      push_seq_r <= push_seq_r + 32'(i_push);
      pop_seq_r  <= pop_seq_r + 32'(i_pop);
    end
  end

  default clocking checks_clock @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Checks
  ap_no_overflow :
  assert property (i_push && !i_pop |-> int'(count_r) < DEPTH)
  else $error("vb_fifo: push into a full FIFO");

  ap_no_underflow :
  assert property (i_pop |-> !o_empty)
  else $error("vb_fifo: pop from an empty FIFO");

  ap_count_range :
  assert property (int'(count_r) <= DEPTH)
  else $error("vb_fifo: count %0d beyond depth", count_r);

  ap_count_matches :
  assert property (push_seq_r - pop_seq_r == 32'(count_r))
  else $error("vb_fifo: count %0d after %0d pushes and %0d pops", count_r, push_seq_r, pop_seq_r);

  ap_order :
  assert property (i_pop |-> slot_seq_r[rd_ptr_r] == pop_seq_r)
  else $error("vb_fifo: pop %0d finds entry of push %0d", pop_seq_r, slot_seq_r[rd_ptr_r]);
`endif

endmodule
