// Three-slot data delay of one branch
//
// Each slot holds every active carrier of one symbol in carrier order. The
// three slots lie end to end in one pool of single-port banks, and a write job
// on one slot and a read job on another can run at the same time. The read
// side is credit paced into a small FIFO because the RAM cannot stall, and it
// also waits while the write takes the bank it wants.
module vb_tint_delay
  import vb_pkg::*;
(
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  fft_mode_e       i_mode,
    // Write job
    input  logic            i_start_write,
    input  logic      [1:0] i_wr_slot,
    input  logic            i_data_valid,
    output logic            o_data_ready,
    input  cplx18_t         i_data,
    output logic            o_write_busy,
    output logic            o_write_done,
    // Read job
    input  logic            i_start_read,
    input  logic      [1:0] i_rd_slot,
    output logic            o_rd_valid,
    input  logic            i_rd_ready,
    output cplx18_t         o_rd_data,
    output logic            o_read_busy,
    output logic            o_read_done
);

  localparam int SLOTS = 3;
  localparam int ADDR_W = $clog2(CARRIERS_8K);
  localparam int FIFO_DEPTH = 4;
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int BANKS = (SLOTS * CARRIERS_8K + 2047) / 2048;
  localparam int BANK_W = $clog2(BANKS);

  logic [ADDR_W-1:0] last_carrier;

  assign last_carrier = (i_mode == MODE_8K) ? ADDR_W'(CARRIERS_8K - 1) : ADDR_W'(CARRIERS_2K - 1);

  // Write side
  logic write_active_r;
  logic write_done_r;
  logic [1:0] wr_slot_r;
  logic [ADDR_W-1:0] wr_addr_r;
  logic wr_fire;

  // Carriers outside a write job are taken and dropped, because the extraction
  // pass always sends its data stream, also when only its pilots are wanted.
  assign o_data_ready = i_rst_n;
  assign wr_fire = write_active_r && i_data_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_active_r <= 1'b0;
      write_done_r <= 1'b0;
      wr_slot_r <= '0;
      wr_addr_r <= '0;
    end else begin
      write_done_r <= 1'b0;
      if (i_start_write) begin
        write_active_r <= 1'b1;
        wr_slot_r <= i_wr_slot;
        wr_addr_r <= '0;
      end else if (wr_fire) begin
        wr_addr_r <= wr_addr_r + 1'b1;
        if (wr_addr_r == last_carrier) begin
          write_active_r <= 1'b0;
          write_done_r   <= 1'b1;
        end
      end
    end
  end

  assign o_write_busy = write_active_r || write_done_r;
  assign o_write_done = write_done_r;

  // Read side
  logic read_active_r;
  logic read_done_r;
  logic [1:0] rd_slot_r;
  logic [ADDR_W-1:0] rd_addr_r;
  logic [ADDR_W-1:0] pop_count_r;
  logic issue_all_r;
  logic issue;
  logic issue_r;
  logic bank_busy;
  logic fifo_pop;
  logic [FIFO_COUNT_W-1:0] fifo_count;
  logic [CPLX18_W-1:0] fifo_data;
  logic fifo_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  // Port 0 only writes
  logic [1:0][CPLX18_W-1:0] pool_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0][BANK_W-1:0] pool_bank;

  assign bank_busy = wr_fire && (pool_bank[0] == pool_bank[1]);
  assign issue = read_active_r && !issue_all_r && !bank_busy
      && ((FIFO_COUNT_W + 1)'(fifo_count) + (FIFO_COUNT_W + 1)'(issue_r) < (FIFO_COUNT_W + 1)'(FIFO_DEPTH));
  assign fifo_pop = o_rd_valid && i_rd_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_active_r <= 1'b0;
      read_done_r <= 1'b0;
      issue_all_r <= 1'b0;
      rd_slot_r <= '0;
      rd_addr_r <= '0;
      pop_count_r <= '0;
      issue_r <= 1'b0;
    end else begin
      read_done_r <= 1'b0;
      issue_r <= issue;
      if (i_start_read) begin
        read_active_r <= 1'b1;
        issue_all_r <= 1'b0;
        rd_slot_r <= i_rd_slot;
        rd_addr_r <= '0;
        pop_count_r <= '0;
      end else begin
        if (issue) begin
          rd_addr_r <= rd_addr_r + 1'b1;
          if (rd_addr_r == last_carrier) begin
            issue_all_r <= 1'b1;
          end
        end
        if (fifo_pop) begin
          pop_count_r <= pop_count_r + 1'b1;
          if (pop_count_r == last_carrier) begin
            read_active_r <= 1'b0;
            read_done_r   <= 1'b1;
          end
        end
      end
    end
  end

  assign o_read_busy = read_active_r || read_done_r;
  assign o_read_done = read_done_r;

  // Slot pool, port 0 writes and port 1 reads
  vb_ram_pool #(
      .PORTS  (2),
      .REGIONS(SLOTS),
      .DEPTH  (CARRIERS_8K),
      .WIDTH  (CPLX18_W)
  ) u_pool (
      .i_clk   (i_clk),
      .i_en    ({issue, wr_fire}),
      .i_we    (2'b01),
      .i_region({rd_slot_r, wr_slot_r}),
      .i_addr  ({rd_addr_r, wr_addr_r}),
      .i_wdata ({CPLX18_W'(0), i_data}),
      .o_rdata (pool_rdata),
      .o_bank  (pool_bank)
  );

  // Output FIFO
  vb_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(CPLX18_W)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (issue_r),
      .i_data (pool_rdata[1]),
      .i_pop  (fifo_pop),
      .o_empty(fifo_empty),
      .o_data (fifo_data),
      .o_count(fifo_count)
  );

  assign o_rd_valid = !fifo_empty;
  assign o_rd_data  = fifo_data;

  // Checks
`ifndef SYNTHESIS
  ap_write_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start_write |-> i_wr_slot < 2'(SLOTS))
  else $error("vb_tint_delay: write slot out of range");

  ap_read_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start_read |-> i_rd_slot < 2'(SLOTS))
  else $error("vb_tint_delay: read slot out of range");

  ap_no_write_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start_write |-> !write_active_r)
  else $error("vb_tint_delay: write job started while one runs");

  ap_no_read_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start_read |-> !read_active_r)
  else $error("vb_tint_delay: read job started while one runs");

  ap_slot_conflict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (write_active_r && read_active_r) |-> (wr_slot_r != rd_slot_r))
  else $error("vb_tint_delay: read and write jobs on one slot");

  ap_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rd_valid && !i_rd_ready) |=> (o_rd_valid && $stable(
      o_rd_data
  )))
  else $error("vb_tint_delay: read payload changed while stalled");
`endif

endmodule
