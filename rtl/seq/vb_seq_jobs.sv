// Jobs started by the current step and not yet done, one bit per unit and branch
module vb_seq_jobs #(
    parameter int WIDTH = 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_load,
    input  logic [WIDTH-1:0] i_start,
    input  logic [WIDTH-1:0] i_done,
    output logic             o_left,
    output logic             o_drained,
    output logic             o_drained_next
);

  logic [WIDTH-1:0] pend_r, pend_nxt;

  // A discarded step is not loaded, so its jobs already running drain
  always_comb begin
    pend_nxt = pend_r & ~i_done;
    if (i_load) begin
      pend_nxt = i_start;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= '0;
    end else begin
      pend_r <= pend_nxt;
    end
  end

  assign o_left = (pend_r & ~i_done) != '0;
  assign o_drained = (pend_r == '0);
  assign o_drained_next = (pend_nxt == '0);

  // Checks
`ifndef SYNTHESIS
  ap_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_done & ~pend_r) == '0)
  else $error("vb_seq_jobs: done from a unit that was not started (%b)", i_done & ~pend_r);

  ap_load_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> (pend_r == '0))
  else $error("vb_seq_jobs: step issued while the previous one still runs");
`endif

endmodule
