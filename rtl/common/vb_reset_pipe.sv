// Reset distribution of the block
//
// The reset pin is registered once near the pin, and that register feeds one
// register per unit, so every unit enters and leaves reset exactly two cycles
// after i_rst_n does. One more copy serves the glue of vb_top. The ports are
// closed while i_rst_n is low or a reset is still on its way to the units.
module vb_reset_pipe #(
    parameter int UNITS = 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    output logic [UNITS-1:0] o_unit_rst_n,
    output logic             o_glue_rst_n,
    output logic             o_settled,
    output logic             o_open
);

  logic             pin_rst_n_r;
  logic [UNITS-1:0] unit_rst_n_r;
  logic             glue_rst_n_r;

  // Pin stage
  always_ff @(posedge i_clk) begin
    pin_rst_n_r <= i_rst_n;
  end

  // Unit stage. Synthesis merges registers with the same input, which would
  // bring back one net from the pin stage to every flop, so each copy is kept.
  for (genvar unit = 0; unit < UNITS; unit++) begin : g_unit
    (* keep *)
    always_ff @(posedge i_clk) begin
      unit_rst_n_r[unit] <= pin_rst_n_r;
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    glue_rst_n_r <= pin_rst_n_r;
  end

  assign o_unit_rst_n = unit_rst_n_r;
  assign o_glue_rst_n = glue_rst_n_r;

  // Every unit copy equals the glue copy, so the glue copy stands for them all
  assign o_settled = pin_rst_n_r && glue_rst_n_r;
  assign o_open = i_rst_n && o_settled;

  // Checks
`ifndef SYNTHESIS
  ap_copies_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unit_rst_n_r == {UNITS{glue_rst_n_r}})
  else $error("vb_reset_pipe: unit reset copies disagree");

  ap_closed_in_reset :
  assert property (@(posedge i_clk) o_open |-> (&unit_rst_n_r))
  else $error("vb_reset_pipe: ports open while a unit is in reset");
`endif

endmodule
