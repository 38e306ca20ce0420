// Slot ring of the three-symbol data delay and the output descriptor
//
// The delay is a ring of three descriptor slots. A symbol whose data pass ends
// is written at head plus count, the output pass always reads the head, and
// the head moves on when that pass ends. The output descriptor is copied from
// the head when the job list decides that an output is due.
module vb_seq_delay
  import vb_pkg::*;
  import vb_seq_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_clear,
    input  logic                   i_push,
    input  sym_desc_t              i_push_desc,
    input  logic                   i_pop,
    input  logic                   i_select,
    output logic                   o_full,
    output logic      [SLOT_W-1:0] o_wr_slot,
    output logic      [SLOT_W-1:0] o_rd_slot,
    output sym_desc_t              o_head_desc,
    output sym_desc_t              o_out_desc,
    output logic                   o_out_symbol
);

  localparam logic [SLOT_W-1:0] DELAY_FULL = SLOT_W'(DELAY_SLOTS);
  localparam logic [SLOT_W:0] DELAY_WRAP = (SLOT_W + 1)'(DELAY_SLOTS);

  sym_desc_t [DELAY_SLOTS-1:0] slot_desc_r;
  sym_desc_t out_desc_r;
  logic [SLOT_W-1:0] head_r, head_nxt;
  logic [SLOT_W-1:0] count_r, count_nxt;
  logic [SLOT_W-1:0] write_slot;
  logic out_symbol_r;

  function automatic logic [SLOT_W-1:0] slot_add(input logic [SLOT_W-1:0] slot,
                                                 input logic [SLOT_W-1:0] offset);
    logic [SLOT_W:0] sum;
    sum = {1'b0, slot} + {1'b0, offset};
    return (sum >= DELAY_WRAP) ? SLOT_W'(sum - DELAY_WRAP) : SLOT_W'(sum);
  endfunction

  assign write_slot = slot_add(head_r, count_r);

  // Slot 3 does not exist, so the head read falls back to slot 0 there
  always_comb begin
    case (head_r)
      2'd1: o_head_desc = slot_desc_r[1];
      2'd2: o_head_desc = slot_desc_r[2];
      default: o_head_desc = slot_desc_r[0];
    endcase
  end

  // Head and fill count
  always_comb begin
    head_nxt  = head_r;
    count_nxt = count_r;
    if (i_pop) begin
      head_nxt  = slot_add(head_r, SLOT_W'(1));
      count_nxt = count_r - 1'b1;
    end
    if (i_push) begin
      count_nxt = count_r + 1'b1;
    end
    if (i_clear) begin
      count_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      count_r <= '0;
      out_symbol_r <= 1'b0;
    end else begin
      head_r <= head_nxt;
      count_r <= count_nxt;
      out_symbol_r <= i_pop;
    end
  end

  // Descriptors are payload qualified by the count
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      slot_desc_r[write_slot] <= i_push_desc;
    end
    if (i_select) begin
      out_desc_r <= o_head_desc;
    end
  end

  assign o_full = (count_r == DELAY_FULL);
  assign o_wr_slot = write_slot;
  assign o_rd_slot = head_r;
  assign o_out_desc = out_desc_r;
  assign o_out_symbol = out_symbol_r;

  // Checks
`ifndef SYNTHESIS
  ap_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full)
  else $error("vb_seq_delay: data delay written while full");

  ap_pop_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_full && !i_push)
  else $error("vb_seq_delay: output pass without three stored symbols");

  ap_clear_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |=> (count_r == '0))
  else $error("vb_seq_delay: data delay not emptied by a clear");
`endif

endmodule
