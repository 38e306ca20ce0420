// Behavioural model of the ASAP7 fakeregfile_128x64 macro for netlist simulation
`timescale 1ns / 10ps

module fakeregfile_128x64 (
    input         rclk,
    input         wclk,
    input         ren_in,
    input  [ 6:0] raddr_in,
    output [63:0] rdata_out,
    input         wen_in,
    input  [ 6:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in
);

  reg [63:0] mem[0:127];
  reg [63:0] rdata;

  // A read and a write of one address in the same cycle return the old contents
  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  always @(posedge rclk) begin
    if (ren_in) rdata <= mem[raddr_in];
  end

  assign rdata_out = rdata;

endmodule
