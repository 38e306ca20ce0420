// Port bundle of vb_top, sized for the widest build
interface vb_top_if (
    input logic clk
);
  import vb_pkg::*;

  logic rst_n;

  logic [MAX_BRANCHES-1:0] s_tvalid;
  logic [MAX_BRANCHES-1:0] s_tready;
  logic [MAX_BRANCHES-1:0][31:0] s_tdata;

  logic m_tvalid;
  logic m_tready;
  logic [31:0] m_tdata;
  logic [31:0] m_tuser;
  logic m_tlast;

  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;

  logic lock;
  logic mode;
  logic [1:0] guard;
  logic irq;

  // Cycle count, for messages and time limits
  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Nothing is accepted or offered in reset
  assert property (@(posedge clk) !rst_n |-> !pready)
  else $fatal(1, "pready high in reset at cycle %0d", cycle);
  assert property (@(posedge clk) !rst_n |-> s_tready == '0)
  else $fatal(1, "tready high in reset at cycle %0d", cycle);
  assert property (@(posedge clk) !rst_n |-> !m_tvalid)
  else $fatal(1, "output tvalid high in reset at cycle %0d", cycle);

endinterface
