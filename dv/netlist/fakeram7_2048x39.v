// Model of the ASAP7 fakeram7_2048x39 macro for netlist simulation
`timescale 1ns / 10ps

module fakeram7_2048x39 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [10:0] addr_in,
    input  [38:0] wd_in,
    output [38:0] rd_out
);

  fakeram7_sp_core #(
      .WORDS     (2048),
      .WIDTH     (39),
      .ADDR_WIDTH(11)
  ) core (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
