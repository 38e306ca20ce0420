// APB4 master with random protection bits, read noise, idle gaps and reset awareness

typedef struct {
  logic [31:0] rdata;
  bit          error;
  int          waits;
  bit          aborted;
} vb_apb_result_t;

class vb_apb_driver;
  virtual vb_top_if vif;

  // Longest access phase with pready low that the specification allows
  int max_waits = 2;
  int max_idle = 2;
  int fixed_prot = -1;

  int accesses = 0;
  int last_waits = 0;
  int errors_seen = 0;
  int wait_histogram[4];

  function new(virtual vb_top_if vif);
    this.vif = vif;
  endfunction

  task automatic release_bus();
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite <= 1'b0;
    vif.pstrb <= 4'b0;
    vif.pprot <= 3'b0;
  endtask

  // Call right after a rising edge. The setup phase is driven in the same
  // time step, so a caller that releases reset here gets a setup phase in the
  // first cycle after reset. A read drives new noise on pwdata in every
  // cycle, which APB allows because pwdata only counts in write transfers.
  task automatic access (input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                         input logic [3:0] strb, output vb_apb_result_t result);
    int gap;
    logic [31:0] noise = $urandom();

    result.rdata   = '0;
    result.error   = 1'b0;
    result.waits   = 0;
    result.aborted = 1'b0;

    // Setup phase
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= write ? wdata : noise;
    vif.pstrb <= write ? strb : 4'b0;
    vif.pprot <= (fixed_prot >= 0) ? 3'(fixed_prot) : 3'($urandom());
    @(posedge vif.clk);
    if (!vif.rst_n) begin
      result.aborted = 1'b1;
      release_bus();
      return;
    end

    // Access phase
    vif.penable <= 1'b1;
    forever begin
      if (!write) begin
        noise ^= $urandom() | 32'h1;
        vif.pwdata <= noise;
      end
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        result.aborted = 1'b1;
        release_bus();
        return;
      end
      if (vif.pready) break;
      result.waits++;
      if (result.waits > max_waits)
        $fatal(
            1,
            "apb: %s 0x%04h held pready low for %0d cycles",
            write ? "write" : "read",
            addr,
            result.waits
        );
    end
    result.rdata = vif.prdata;
    result.error = vif.pslverr;
    accesses++;
    last_waits = result.waits;
    if (result.error) errors_seen++;
    wait_histogram[result.waits]++;

    // A following call in this time step overrides the release, which gives
    // a back-to-back setup phase.
    release_bus();
    gap = $urandom_range(0, max_idle);
    repeat (gap) @(posedge vif.clk);
  endtask

  // Setup phase of a write, then reset with its access phase. The master is
  // not reset with the block, so it keeps the access phase open for held
  // reset cycles before it gives up. Returns in reset with the bus idle.
  task automatic write_into_reset(input logic [15:0] addr, input logic [31:0] wdata,
                                  input int held);
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= 1'b1;
    vif.paddr <= addr;
    vif.pwdata <= wdata;
    vif.pstrb <= 4'hF;
    vif.pprot <= 3'($urandom());
    @(posedge vif.clk);

    vif.rst_n   <= 1'b0;
    vif.penable <= 1'b1;
    repeat (held) @(posedge vif.clk);
    release_bus();
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data, output bit error);
    vb_apb_result_t result;
    access (1'b0, addr, '0, 4'b0, result);
    if (result.aborted) $fatal(1, "apb: read 0x%04h cut by reset", addr);
    data  = result.rdata;
    error = result.error;
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       output bit error);
    vb_apb_result_t result;
    access (1'b1, addr, data, strb, result);
    if (result.aborted) $fatal(1, "apb: write 0x%04h cut by reset", addr);
    error = result.error;
  endtask

  function void report();
    $display("apb: %0d accesses, %0d with pslverr, wait states 0/1/2: %0d/%0d/%0d", accesses,
             errors_seen, wait_histogram[0], wait_histogram[1], wait_histogram[2]);
  endfunction

endclass
