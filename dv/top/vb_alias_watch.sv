// Alias-trial counts of the sequencer, for the top-level tests

package vb_alias_pkg;
  class alias_count;
    static int trials = 0;
    static int results = 0;
    static int wins = 0;
  endclass
endpackage

module vb_alias_probe
  import vb_seq_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    input seq_step_e step_r,
    input logic      issue_r,
    input logic      o_alias_done,
    input logic      o_alias_wins
);
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (issue_r && step_r == STEP_TRIAL_WRITE) vb_alias_pkg::alias_count::trials++;
      if (o_alias_done) begin
        vb_alias_pkg::alias_count::results++;
        if (o_alias_wins) vb_alias_pkg::alias_count::wins++;
      end
    end
  end

  final
    $display(
        "alias trials: %0d taken, %0d results, %0d moved the list",
        vb_alias_pkg::alias_count::trials,
        vb_alias_pkg::alias_count::results,
        vb_alias_pkg::alias_count::wins
    );
endmodule

module vb_alias_binds;
  bind vb_seq vb_alias_probe u_alias_probe (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .step_r(step_r),
      .issue_r(issue_r),
      .o_alias_done(o_alias_done),
      .o_alias_wins(o_alias_wins)
  );
endmodule
