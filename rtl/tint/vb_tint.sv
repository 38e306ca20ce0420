// Pilot store, time interpolation and data delay of one branch
//
// Pilots of each newly stored symbol fill a four-slot store on the
// third-carrier grid, and each scattered pilot fills in the three symbols
// between it and its predecessor at the same position. The interpolation job
// then streams the output symbol's grid in grid order to frequency
// interpolation, while the data delay keeps three symbols of data carriers for
// the equalizer.
module vb_tint
  import vb_pkg::*;
  import vb_tint_pkg::*;
(
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    // Pilot store
    input  logic                                        i_start_store,
    input  sym_desc_t                                   i_store_desc,
    input  logic                                        i_pilot_valid,
    output logic                                        o_pilot_ready,
    input  grid_pilot_t                                 i_pilot,
    output logic                                        o_store_idle,
    output logic                                        o_init_busy,
    // Interpolation job
    input  logic                                        i_start_interp,
    input  sym_desc_t                                   i_target_desc,
    input  est_mode_e                                   i_est_mode,
    input  logic        [    CP_MAX-1:0][CARRIER_W-1:0] i_cp_table,
    input  logic        [CP_COUNT_W-1:0]                i_cp_count,
    output logic                                        o_interp_busy,
    output logic                                        o_interp_done,
    output logic                                        o_target_missing,
    output logic                                        o_grid_valid,
    input  logic                                        i_grid_ready,
    output grid_value_t                                 o_grid,
    // Data delay
    input  fft_mode_e                                   i_mode,
    input  logic                                        i_start_write,
    input  logic        [           1:0]                i_wr_slot,
    input  logic                                        i_data_valid,
    output logic                                        o_data_ready,
    input  cplx18_t                                     i_data,
    output logic                                        o_write_busy,
    output logic                                        o_write_done,
    input  logic                                        i_start_read,
    input  logic        [           1:0]                i_rd_slot,
    output logic                                        o_rd_valid,
    input  logic                                        i_rd_ready,
    output cplx18_t                                     o_rd_data,
    output logic                                        o_read_busy,
    output logic                                        o_read_done
);

  // Store and interpolation share the RAMs and never run together. Every RAM
  // enable is held off in reset, because the control state is not yet known in
  // the first reset cycle.
  slot_desc_t [SLOT_COUNT-1:0] desc;
  logic [SLOT_W-1:0] next_slot;
  logic latest_en;
  logic latest_we;
  logic [GRID_W-1:0] latest_addr;
  logic [LATEST_W-1:0] latest_wdata;
  logic [LATEST_W-1:0] latest_rdata;
  logic [SLOT_COUNT-1:0] slot_we;
  logic [GRID_W-1:0] slot_addr;
  logic [SLOT_COUNT-1:0][SLOT_ENTRY_W-1:0] slot_wdata;
  logic [SLOT_COUNT-1:0][SLOT_ENTRY_W-1:0] slot_rdata;
  logic read_en;
  logic [SLOT_W-1:0] read_slot;
  logic [GRID_W-1:0] read_addr;

  vb_tint_store u_store (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start_store (i_start_store),
      .i_store_desc  (i_store_desc),
      .i_stop_store  (i_start_interp),
      .i_pilot_valid (i_pilot_valid),
      .o_pilot_ready (o_pilot_ready),
      .i_pilot       (i_pilot),
      .o_desc        (desc),
      .o_next_slot   (next_slot),
      .o_idle        (o_store_idle),
      .o_init_busy   (o_init_busy),
      .o_latest_en   (latest_en),
      .o_latest_we   (latest_we),
      .o_latest_addr (latest_addr),
      .o_latest_wdata(latest_wdata),
      .i_latest_rdata(latest_rdata),
      .o_slot_we     (slot_we),
      .o_slot_addr   (slot_addr),
      .o_slot_wdata  (slot_wdata)
  );

  vb_tint_interp u_interp (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (i_start_interp),
      .i_target_desc   (i_target_desc),
      .i_est_mode      (i_est_mode),
      .i_cp_table      (i_cp_table),
      .i_cp_count      (i_cp_count),
      .i_desc          (desc),
      .i_next_slot     (next_slot),
      .i_store_idle    (o_store_idle),
      .o_busy          (o_interp_busy),
      .o_done          (o_interp_done),
      .o_target_missing(o_target_missing),
      .o_read_en       (read_en),
      .o_read_slot     (read_slot),
      .o_read_addr     (read_addr),
      .i_slot_rdata    (slot_rdata[read_slot]),
      .i_latest_rdata  (latest_rdata),
      .o_grid_valid    (o_grid_valid),
      .i_grid_ready    (i_grid_ready),
      .o_grid          (o_grid)
  );

  // Latest scattered pilot per grid position, as two half records placed end
  // to end in one pool, so 2,273 positions take three macros instead of four
  localparam int LATEST_HALF_W = (LATEST_W + 1) / 2;

  logic [1:0][LATEST_HALF_W-1:0] latest_halves_wdata;
  logic [1:0][LATEST_HALF_W-1:0] latest_halves_rdata;
  logic latest_port_en;

  // The enables of both pools are not gated with the reset. An access in a
  // reset cycle comes from a stage that is reset at that edge, the latest
  // pilots are all cleared after reset, and every slot entry that the reader
  // trusts is rewritten before it is read.
  assign latest_port_en = latest_en || read_en;
  assign latest_halves_wdata = (2 * LATEST_HALF_W)'(latest_wdata);
  assign latest_rdata = LATEST_W'(latest_halves_rdata);

  vb_ram_pool #(
      .PORTS  (2),
      .REGIONS(2),
      .DEPTH  (GRID_8K),
      .WIDTH  (LATEST_HALF_W)
  ) u_latest_ram (
      .i_clk   (i_clk),
      .i_en    ({2{latest_port_en}}),
      .i_we    ({2{latest_we}}),
      .i_region({1'b1, 1'b0}),
      .i_addr  ({2{latest_en ? latest_addr : read_addr}}),
      .i_wdata (latest_halves_wdata),
      .o_rdata (latest_halves_rdata),
      /* verilator lint_off PINCONNECTEMPTY */
      // Both halves share an address, so they never meet in a bank
      .o_bank  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Slot entries, one pool port per slot. A scattered pilot writes every slot
  // at one grid position, and the slots lie 2,273 words apart in the pool, more
  // than a bank, so the four writes always fall in four different banks.
  logic [SLOT_COUNT-1:0] slot_en;
  logic [SLOT_COUNT-1:0][SLOT_W-1:0] slot_region;
  logic [SLOT_COUNT-1:0][GRID_W-1:0] slot_port_addr;

  always_comb begin
    for (int slot = 0; slot < SLOT_COUNT; slot++) begin
      slot_en[slot] = slot_we[slot] || (read_en && (read_slot == SLOT_W'(slot)));
      slot_region[slot] = SLOT_W'(slot);
      slot_port_addr[slot] = slot_we[slot] ? slot_addr : read_addr;
    end
  end

  vb_ram_pool #(
      .PORTS  (SLOT_COUNT),
      .REGIONS(SLOT_COUNT),
      .DEPTH  (GRID_8K),
      .WIDTH  (SLOT_ENTRY_W)
  ) u_slot_ram (
      .i_clk   (i_clk),
      .i_en    (slot_en),
      .i_we    (slot_we),
      .i_region(slot_region),
      .i_addr  (slot_port_addr),
      .i_wdata (slot_wdata),
      .o_rdata (slot_rdata),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_bank  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  vb_tint_delay u_delay (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_mode       (i_mode),
      .i_start_write(i_start_write),
      .i_wr_slot    (i_wr_slot),
      .i_data_valid (i_data_valid),
      .o_data_ready (o_data_ready),
      .i_data       (i_data),
      .o_write_busy (o_write_busy),
      .o_write_done (o_write_done),
      .i_start_read (i_start_read),
      .i_rd_slot    (i_rd_slot),
      .o_rd_valid   (o_rd_valid),
      .i_rd_ready   (i_rd_ready),
      .o_rd_data    (o_rd_data),
      .o_read_busy  (o_read_busy),
      .o_read_done  (o_read_done)
  );

  // Checks
`ifndef SYNTHESIS
  ap_latest_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(latest_en && read_en))
  else $error("vb_tint: store and interpolation met on the latest-pilot RAM");

  ap_slot_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !((slot_we != '0) && read_en))
  else $error("vb_tint: store and interpolation met on a slot RAM");

  ap_no_interp_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start_interp |-> !o_init_busy)
  else $error("vb_tint: interpolation started during the clear after reset");

  ap_no_store_in_interp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start_store |-> !o_interp_busy)
  else $error("vb_tint: store started during an interpolation job");
`endif

endmodule
