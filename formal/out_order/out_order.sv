// Output-order proof harness for the equalizer at 64 and 32 points
//
// The equalizer is built with 17 active carriers on a 64-point and on a
// 32-point transform, with fixed pilot tables that leave 13 data carriers at
// every pilot phase. Every final pass must send each data carrier of its symbol
// exactly once, in carrier order, with tlast on the last one and the tag of its
// own symbol. With ORDER defined the harness asserts order, last flag and
// completion, which are proved to a bound, and otherwise the properties that
// are proved without one.
module out_order
  import vb_pkg::*;
#(
    parameter int LARGE_LOG2 = 6,
    parameter int SMALL_LOG2 = 5
) (
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic                             i_start,
    input sym_desc_t                        i_desc,
    input constellation_e                   i_constellation,
    input logic                             i_h_set,
    input logic           [AVG_SHIFT_W-1:0] i_avg_shift,
    input logic                             i_noise_clear,
    input cplx18_t        [            3:0] i_tm_rdata,
    input logic                             i_rd_valid,
    input cplx18_t                          i_rd_data,
    input logic                             i_m_tready,
    input logic                             i_dec_ready
);

  typedef logic [CARRIER_W-1:0] carrier_t;

  // Carriers and pilot tables. Phases 0 and 1 have two scattered pilots and
  // phases 2 and 3 one, and a continual pilot sits on one scattered position
  // of each of phases 0 and 1, so every phase has 4 pilot and TPS carriers.
  localparam int ACTIVE = 17;
  localparam int CP_USED = 2;
  localparam int TPS_USED = 1;
  localparam int DATA = 13;
  localparam carrier_t [CP_USED-1:0] CP = '{15, 0};
  localparam carrier_t [TPS_USED-1:0] TPS = '{5};
  localparam carrier_t NONE = carrier_t'(ACTIVE);

  function automatic logic is_data(input logic [1:0] phase, input int c);
    logic pilot;
    pilot = (c % SP_SPACING) == SP_STEP * int'(phase);
    for (int entry = 0; entry < CP_USED; entry++) begin
      pilot = pilot || (c == int'(CP[entry]));
    end
    for (int entry = 0; entry < TPS_USED; entry++) begin
      pilot = pilot || (c == int'(TPS[entry]));
    end
    return !pilot;
  endfunction

  // First data carrier at or after c, or NONE when none is left
  function automatic carrier_t data_from(input logic [1:0] phase, input carrier_t c);
    carrier_t found;
    found = NONE;
    for (int k = ACTIVE - 1; k >= 0; k--) begin
      if (carrier_t'(k) >= c && is_data(phase, k)) begin
        found = carrier_t'(k);
      end
    end
    return found;
  endfunction

  // Tables as the register file presents them
  logic started_r = 1'b0;
  logic [CP_MAX-1:0][CARRIER_W-1:0] cp_table;
  logic [TPS_MAX-1:0][CARRIER_W-1:0] tps_table;

  always_comb begin
    cp_table  = '0;
    tps_table = '0;
    for (int entry = 0; entry < CP_USED; entry++) begin
      cp_table[entry] = CP[entry];
    end
    for (int entry = 0; entry < TPS_USED; entry++) begin
      tps_table[entry] = TPS[entry];
    end
  end

  // Transform memory with its fixed read latency
  tm_req_t tm_req;
  tm_rsp_t tm_rsp;
  logic [TM_RD_LAT-1:0] tm_pipe_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tm_pipe_r <= '0;
    end else begin
      tm_pipe_r <= {tm_pipe_r[TM_RD_LAT-2:0], tm_req.valid && !tm_req.write};
    end
  end

  assign tm_rsp.valid = tm_pipe_r[TM_RD_LAT-1];
  assign tm_rsp.rdata = i_tm_rdata;

  // Equalizer under proof
  logic busy;
  logic done;
  logic m_tvalid;
  logic [31:0] m_tdata;
  logic [31:0] m_tuser;
  logic m_tlast;
  logic rd_ready;
  logic dec_valid;
  out_carrier_t dec_data;
  carrier_t dec_carrier;
  logic dec_last;
  logic [MER_W-1:0] mer;
  logic [TAG_W-1:0] mer_tag;
  logic mer_valid;

  vb_eq #(
      .NUM_BRANCHES(1),
      .LOG2_8K     (LARGE_LOG2),
      .LOG2_2K     (SMALL_LOG2),
      .ACTIVE_8K   (ACTIVE),
      .ACTIVE_2K   (ACTIVE),
      .DATA_8K     (DATA),
      .DATA_2K     (DATA)
  ) u_eq (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (i_start),
      .i_final        (1'b1),
      .i_trial        (1'b0),
      .i_desc         (i_desc),
      .i_constellation(i_constellation),
      .i_h_set        (i_h_set),
      .i_avg_shift    (i_avg_shift),
      .i_noise_clear  (i_noise_clear),
      .o_busy         (busy),
      .o_done         (done),
      .i_cp_table     (cp_table),
      .i_cp_count     (CP_COUNT_W'(CP_USED)),
      .i_tps_table    (tps_table),
      .i_tps_count    (TPS_COUNT_W'(TPS_USED)),
      .o_tm_req       (tm_req),
      .i_tm_rsp       (tm_rsp),
      .i_rd_valid     (i_rd_valid),
      .o_rd_ready     (rd_ready),
      .i_rd_data      (i_rd_data),
      .o_m_tvalid     (m_tvalid),
      .i_m_tready     (i_m_tready),
      .o_m_tdata      (m_tdata),
      .o_m_tuser      (m_tuser),
      .o_m_tlast      (m_tlast),
      .o_dec_valid    (dec_valid),
      .i_dec_ready    (i_dec_ready),
      .o_dec_data     (dec_data),
      .o_dec_carrier  (dec_carrier),
      .o_dec_last     (dec_last),
      .o_dec_err      (),
      .o_mer          (mer),
      .o_mer_valid    (mer_valid),
      .o_mer_tag      (mer_tag)
  );

  // Expected carrier of every transfer. The index of the carrier at the head of
  // the output FIFO is visible on o_dec_carrier in both passes.
  logic job_r;
  logic [1:0] phase_r;
  logic [TAG_W-1:0] tag_r;
  sym_desc_t desc_r;
  carrier_t expect_r;
  carrier_t following;
  carrier_t sent_r;
  logic sent_any_r;
  logic transfer;

  assign transfer  = m_tvalid && i_m_tready;
  assign following = data_from(phase_r, expect_r + 1'b1);

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!i_rst_n) begin
      job_r <= 1'b0;
      phase_r <= '0;
      tag_r <= '0;
      desc_r <= '0;
      expect_r <= '0;
      sent_r <= '0;
      sent_any_r <= 1'b0;
    end else if (i_start) begin
      job_r <= 1'b1;
      phase_r <= i_desc.pilot_phase;
      tag_r <= i_desc.tag;
      desc_r <= i_desc;
      expect_r <= data_from(i_desc.pilot_phase, '0);
      sent_any_r <= 1'b0;
    end else begin
      if (done) begin
        job_r <= 1'b0;
      end
      if (transfer) begin
        expect_r <= following;
        sent_r <= dec_carrier;
        sent_any_r <= 1'b1;
      end
    end
  end

  logic checking;

  assign checking = started_r && i_rst_n;

  // Environment
  am_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // The sequencer holds the descriptor for the whole job, because the carrier
  // map reads mode and pilot phase from it while it walks.
  am_desc_held :
  assume property (@(posedge i_clk) !job_r || i_start || (i_desc == desc_r));

  am_start_idle :
  assume property (@(posedge i_clk) !i_start || !busy);

  // Properties
`ifdef ORDER
  ap_transfer_expected :
  assert property (@(posedge i_clk) !checking || !transfer ||
      ((expect_r != NONE) && (dec_carrier == expect_r)));

  ap_transfer_ascending :
  assert property (@(posedge i_clk) !checking || !transfer || !sent_any_r ||
      (dec_carrier > sent_r));

  ap_last_flag :
  assert property (@(posedge i_clk) !checking || !transfer || (m_tlast == (following == NONE)));

  ap_symbol_complete :
  assert property (@(posedge i_clk) !checking || !done || (expect_r == NONE));
`else
  ap_transfer_in_job :
  assert property (@(posedge i_clk) !checking || !transfer || job_r);

  ap_tag :
  assert property (@(posedge i_clk) !checking || !transfer || (m_tuser[TAG_W-1:0] == tag_r));

  ap_no_decisions :
  assert property (@(posedge i_clk) !checking || !dec_valid);
`endif

endmodule
