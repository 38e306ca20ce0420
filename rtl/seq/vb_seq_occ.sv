// Job-list occupancy of the last symbol and its peak
module vb_seq_occ
  import vb_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_start,
    input  logic             i_abandon,
    input  logic             i_end,
    input  logic             i_clear,
    output logic             o_valid,
    output logic [OCC_W-1:0] o_last,
    output logic [OCC_W-1:0] o_peak
);

  localparam logic [OCC_W-1:0] OCC_MAX = '1;

  logic active_r, active_nxt;
  logic [OCC_W-1:0] count_r, count_nxt;
  logic [OCC_W-1:0] last_r, last_nxt;
  logic [OCC_W-1:0] peak_r, peak_nxt;
  logic valid_r;

  always_comb begin
    active_nxt = active_r;
    count_nxt  = (active_r && (count_r != OCC_MAX)) ? count_r + 1'b1 : count_r;
    last_nxt   = last_r;
    peak_nxt   = i_clear ? '0 : peak_r;

    // The start cycle counts as the first
    if (i_start) begin
      active_nxt = 1'b1;
      count_nxt  = OCC_W'(1);
    end

    if (i_end) begin
      active_nxt = 1'b0;
      last_nxt   = count_r;
      if (i_clear || (count_r > peak_r)) begin
        peak_nxt = count_r;
      end
    end

    if (i_abandon) begin
      active_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      count_r  <= '0;
      last_r   <= '0;
      peak_r   <= '0;
      valid_r  <= 1'b0;
    end else begin
      active_r <= active_nxt;
      count_r  <= count_nxt;
      last_r   <= last_nxt;
      peak_r   <= peak_nxt;
      valid_r  <= i_end;
    end
  end

  assign o_valid = valid_r;
  assign o_last  = last_r;
  assign o_peak  = peak_r;

  // Checks
`ifndef SYNTHESIS
  ap_end_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_end |-> active_r)
  else $error("vb_seq_occ: symbol ended without a start");

  ap_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !active_r)
  else $error("vb_seq_occ: symbol started while one is counted");
`endif

endmodule
