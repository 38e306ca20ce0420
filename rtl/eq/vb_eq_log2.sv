// Table log2 of an unsigned value, 256 LSB per octave, two-cycle latency
//
// The result is 256 times the position of the leading one plus a table entry
// indexed by the seven bits below it, and zero for a zero input.
module vb_eq_log2
  import vb_eq_pkg::*;
  import vb_eq_tables_pkg::*;
#(
    parameter  int IN_W  = 48,
    localparam int EXP_W = $clog2(IN_W)
) (
    input  logic             i_clk,
    input  logic [ IN_W-1:0] i_value,
    output logic [LOG_W-1:0] o_log
);

  logic [       EXP_W-1:0] msb;
  // Only the seven bits under the leading one are kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic [        IN_W-1:0] normalized;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [       EXP_W-1:0] msb_r;
  logic [LOG2_INDEX_W-1:0] index_r;
  logic                    zero_r;

  // Leading one
  always_comb begin
    msb = '0;
    for (int bit_index = 0; bit_index < IN_W; bit_index++) begin
      if (i_value[bit_index]) begin
        msb = EXP_W'(bit_index);
      end
    end
  end

  assign normalized = i_value << (EXP_W'(IN_W - 1) - msb);

  always_ff @(posedge i_clk) begin
    msb_r   <= msb;
    index_r <= normalized[IN_W-2-:LOG2_INDEX_W];
    zero_r  <= (i_value == '0);
  end

  // Octave plus fraction
  always_ff @(posedge i_clk) begin
    o_log <= zero_r ? '0 : (LOG_W'(msb_r) << LOG2_FRAC_W) + LOG_W'(LOG2_FRAC[index_r]);
  end

  // Checks
`ifndef SYNTHESIS
  ap_log_range :
  assert property (@(posedge i_clk) 1'b1 |-> ##2 (o_log < LOG_W'(IN_W << LOG2_FRAC_W)))
  else $error("vb_eq_log2: log %0d above the input range", o_log);
`endif

endmodule
