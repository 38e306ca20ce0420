// Behavioural model of the ASAP7 fakeram7_2048x39 macro for netlist simulation
`timescale 1ns / 10ps

module fakeram7_2048x39 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [10:0] addr_in,
    input  [38:0] wd_in,
    output [38:0] rd_out
);

  reg [38:0] mem[0:2047];
  reg [38:0] rdata;

  // Same behaviour as the project's single-port model: a write leaves the read data as it was
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      else rdata <= mem[addr_in];
    end
  end

  assign rd_out = rdata;

endmodule
