// Behavioural core of the ASAP7 single-port fakeram7 macros for netlist simulation
`timescale 1ns / 10ps

module fakeram7_sp_core #(
    parameter WORDS      = 256,
    parameter WIDTH      = 32,
    parameter ADDR_WIDTH = 8
) (
    input                   clk,
    input                   ce_in,
    input                   we_in,
    input  [ADDR_WIDTH-1:0] addr_in,
    input  [     WIDTH-1:0] wd_in,
    output [     WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] mem[0:WORDS-1];
  reg [WIDTH-1:0] rdata;

  // Same behaviour as the project's single-port model: a write leaves the read data as it was
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      else rdata <= mem[addr_in];
    end
  end

  assign rd_out = rdata;

endmodule
