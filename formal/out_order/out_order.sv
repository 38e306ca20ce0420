// Output-order proof harness for the equalizer at 64 and 32 points
//
// The equalizer is built with 49 active carriers on a 64-point transform and
// 25 on a 32-point transform, with fixed pilot tables that leave 41 and 21
// data carriers at every pilot phase, and runs final passes back to back under
// free output backpressure. A 64-point symbol has more data carriers than the
// 32-entry output FIFO, so its room check is exercised. Every final pass must send each data carrier of its symbol
// exactly once, in carrier order, with tlast on the last one and the tag of its
// own symbol. The lemmas below describe the carrier map, the counts of
// carriers in flight and one watched carrier, and make the properties
// inductive, so k-induction proves them without a bound.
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
    input logic                             i_dec_ready,
    input logic           [            1:0] i_skipped,
    input logic           [            5:0] i_watch
);

  typedef logic [CARRIER_W-1:0] carrier_t;
  typedef logic [5:0] count_t;

  // Carriers and pilot tables. At 64 points phase 0 has five scattered
  // pilots and the others four, and the continual pilot at carrier 0 sits on
  // one of phase 0. With the continual pilot at 29 and the TPS carriers at 5
  // and 40, which are no scattered positions, every phase has 8 pilot and TPS
  // carriers. At 32 points the same tables give 4 in every phase.
  localparam int ACTIVE_LARGE = 49;
  localparam int ACTIVE_SMALL = 25;
  localparam int CP_USED = 2;
  localparam int TPS_USED = 2;
  localparam carrier_t [CP_USED-1:0] CP = '{29, 0};
  localparam carrier_t [TPS_USED-1:0] TPS = '{40, 5};
  localparam carrier_t NONE = carrier_t'(ACTIVE_LARGE);

  // Equalizer internals named by the lemmas
  localparam int OUT_DEPTH = 32;
  localparam int OUT_PTR_W = 5;
  localparam int DP_LAT = vb_eq_pkg::DP_OUT_LAT;
  localparam int DRAIN_LAST = vb_eq_pkg::DP_STAT_LAT + 3;
  localparam logic [2:0] EQ_IDLE = 3'd0;
  localparam logic [2:0] EQ_PREP = 3'd1;
  localparam logic [2:0] EQ_RUN = 3'd2;
  localparam logic [2:0] EQ_DRAIN = 3'd3;
  localparam logic [2:0] EQ_FINAL = 3'd4;
  localparam logic [2:0] EQ_FLUSH = 3'd5;

  function automatic logic is_continual(input int c);
    logic found;
    found = 1'b0;
    for (int entry = 0; entry < CP_USED; entry++) begin
      found = found || (c == int'(CP[entry]));
    end
    return found;
  endfunction

  function automatic logic is_tps(input int c);
    logic found;
    found = 1'b0;
    for (int entry = 0; entry < TPS_USED; entry++) begin
      found = found || (c == int'(TPS[entry]));
    end
    return found;
  endfunction

  function automatic logic is_data(input logic [1:0] phase, input int c);
    return !((c % SP_SPACING) == SP_STEP * int'(phase) || is_continual(c) || is_tps(c));
  endfunction

  function automatic int data_count(input logic [1:0] phase, input int active);
    int seen;
    seen = 0;
    for (int k = 0; k < active; k++) begin
      if (is_data(phase, k)) begin
        seen++;
      end
    end
    return seen;
  endfunction

  localparam int DATA_LARGE = data_count(2'd0, ACTIVE_LARGE);
  localparam int DATA_SMALL = data_count(2'd0, ACTIVE_SMALL);

  for (genvar phase = 1; phase < 4; phase++) begin : g_table_check
    if ((data_count(
            2'(phase), ACTIVE_LARGE
        ) != DATA_LARGE) || (data_count(
            2'(phase), ACTIVE_SMALL
        ) != DATA_SMALL)) begin : g_error
      $error("out_order: pilot tables leave phase %0d another data-carrier count", phase);
    end
  end

  // Data carrier number n of every mode and phase, the data carriers below
  // each carrier, and each carrier modulo the pilot spacing, as tables, so
  // that the lemmas index them instead of counting
  typedef carrier_t [1:0][3:0][63:0] data_table_t;
  typedef logic [1:0][3:0][63:0][5:0] rank_table_t;
  typedef logic [63:0][3:0] offset_table_t;

  function automatic data_table_t data_table();
    data_table_t table_out;
    int seen;
    table_out = '{default: NONE};
    for (int large_mode = 0; large_mode < 2; large_mode++) begin
      for (int phase = 0; phase < 4; phase++) begin
        seen = 0;
        for (int k = 0; k < (large_mode ? ACTIVE_LARGE : ACTIVE_SMALL); k++) begin
          if (is_data(2'(phase), k)) begin
            table_out[large_mode][phase][seen] = carrier_t'(k);
            seen++;
          end
        end
      end
    end
    return table_out;
  endfunction

  function automatic rank_table_t rank_table();
    rank_table_t table_out;
    int seen;
    for (int large_mode = 0; large_mode < 2; large_mode++) begin
      for (int phase = 0; phase < 4; phase++) begin
        seen = 0;
        for (int k = 0; k < 64; k++) begin
          table_out[large_mode][phase][k] = 6'(seen);
          if (k < (large_mode ? ACTIVE_LARGE : ACTIVE_SMALL) && is_data(2'(phase), k)) begin
            seen++;
          end
        end
      end
    end
    return table_out;
  endfunction

  function automatic offset_table_t offset_table();
    offset_table_t table_out;
    for (int k = 0; k < 64; k++) begin
      table_out[k] = 4'(k % SP_SPACING);
    end
    return table_out;
  endfunction

  localparam data_table_t DATA_TABLE = data_table();
  localparam rank_table_t RANK_TABLE = rank_table();
  localparam offset_table_t OFFSET_TABLE = offset_table();

  // Data carrier number n of the symbol, or NONE past the last one
  function automatic carrier_t data_at(input logic large_mode, input logic [1:0] phase,
                                       input logic [6:0] n);
    return (n < 7'(64)) ? DATA_TABLE[large_mode][phase][n[5:0]] : NONE;
  endfunction

  function automatic logic [5:0] rank(input logic large_mode, input logic [1:0] phase,
                                      input carrier_t c);
    return RANK_TABLE[large_mode][phase][c[5:0]];
  endfunction

  // Table entries below carrier c, the walker's pointer before it reaches c
  function automatic int cp_below(input carrier_t c);
    int seen;
    seen = 0;
    for (int entry = 0; entry < CP_USED; entry++) begin
      if (int'(CP[entry]) < int'(c)) begin
        seen++;
      end
    end
    return seen;
  endfunction

  function automatic int tps_below(input carrier_t c);
    int seen;
    seen = 0;
    for (int entry = 0; entry < TPS_USED; entry++) begin
      if (int'(TPS[entry]) < int'(c)) begin
        seen++;
      end
    end
    return seen;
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
      .ACTIVE_8K   (ACTIVE_LARGE),
      .ACTIVE_2K   (ACTIVE_SMALL),
      .DATA_8K     (DATA_LARGE),
      .DATA_2K     (DATA_SMALL)
  ) u_eq (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (i_start),
      .i_final        (1'b1),
      .i_trial        (1'b0),
      .i_desc         (i_desc),
      .i_constellation(i_constellation),
      .i_h_set        (i_h_set),
      .i_est_exp      ('0),
      .i_avg_shift    (i_avg_shift),
      .i_noise_clear  (i_noise_clear),
      .i_branch_ok    (1'b1),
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
      .o_dec_kind     (),
      .o_dec_last     (dec_last),
      .o_dec_y        (),
      .o_dec_h        (),
      .o_dec_err      (),
      .o_mer          (mer),
      .o_mer_valid    (mer_valid),
      .o_mer_tag      (mer_tag)
  );

  // Job and output count. The index of the carrier at the head of the output
  // FIFO is visible on o_dec_carrier in both passes.
  logic job_r;
  logic [1:0] phase_r;
  sym_desc_t desc_r;
  count_t sent_r;
  logic transfer;

  assign transfer = m_tvalid && i_m_tready;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!i_rst_n) begin
      job_r   <= 1'b0;
      phase_r <= '0;
      desc_r  <= '0;
      sent_r  <= '0;
    end else if (i_start) begin
      job_r   <= 1'b1;
      phase_r <= i_desc.pilot_phase;
      desc_r  <= i_desc;
      sent_r  <= '0;
    end else begin
      if (done) begin
        job_r <= 1'b0;
      end
      if (transfer) begin
        sent_r <= sent_r + 1'b1;
      end
    end
  end

  // Carrier counts of the job's mode
  logic large_mode;
  int   active_carriers;
  int   data_carriers;

  assign large_mode = (desc_r.mode == MODE_8K);
  assign active_carriers = large_mode ? ACTIVE_LARGE : ACTIVE_SMALL;
  assign data_carriers = large_mode ? DATA_LARGE : DATA_SMALL;

  // Tags of successive symbols. The sequencer starts one final pass per
  // stored symbol, and a window dropped since the last one (i_skipped, up to
  // three) moves the next tag on by the same count.
  logic [TAG_W-1:0] last_tag_r;
  logic [TAG_W-1:0] tag_step_r;
  logic tagged_r;
  logic [TAG_W-1:0] sent_tag_r;
  logic sent_tagged_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_tag_r    <= '0;
      tag_step_r    <= '0;
      tagged_r      <= 1'b0;
      sent_tag_r    <= '0;
      sent_tagged_r <= 1'b0;
    end else begin
      if (i_start) begin
        last_tag_r <= i_desc.tag;
        tag_step_r <= TAG_W'(i_skipped) + 1'b1;
        tagged_r   <= 1'b1;
      end
      if (transfer) begin
        sent_tag_r    <= m_tuser[TAG_W-1:0];
        sent_tagged_r <= 1'b1;
      end
    end
  end

  logic checking;

  assign checking = started_r && i_rst_n;

  // Lemmas on the carrier map. The walker's next carrier, its table pointers
  // and the presented carrier agree with the tables, and every data carrier
  // before the presented one has entered the datapath.
  logic [2:0] state;
  logic map_run;
  logic map_valid;
  carrier_t walk;
  carrier_t shown;
  logic [DP_LAT:1] dp_valid;
  logic map_ok;

  assign state     = u_eq.state_r;
  assign map_run   = u_eq.u_cmap.run_r;
  assign map_valid = u_eq.u_cmap.valid_r;
  assign walk      = u_eq.u_cmap.carrier_r;
  assign shown     = u_eq.u_cmap.out_carrier_r;
  assign dp_valid  = u_eq.u_dp.valid_r[DP_LAT:1];

  always_comb begin
    map_ok = 1'b1;
    begin
      map_ok &= (state <= EQ_FLUSH);
      map_ok &= (phase_r == desc_r.pilot_phase);
      map_ok &= (job_r == ((state != EQ_IDLE) || u_eq.done_r));
      map_ok &= (!u_eq.done_r || (state == EQ_IDLE));
      map_ok &= (!u_eq.done_r || (int'(sent_r) == data_carriers));
      map_ok &= (int'(sent_r) <= data_carriers);
      if ((state == EQ_PREP) || (state == EQ_RUN)) begin
        map_ok &= (u_eq.final_r && !u_eq.trial_r);
        map_ok &= (u_eq.mode_r == desc_r.mode);
        map_ok &= (u_eq.user_r.tag == desc_r.tag);
        map_ok &= (map_run || map_valid);
        map_ok &= (int'(walk) <= active_carriers);
        map_ok &= (u_eq.u_cmap.offset_r == OFFSET_TABLE[walk[5:0]]);
        map_ok &= (int'(u_eq.u_cmap.cp_ptr_r) == cp_below(walk));
        map_ok &= (u_eq.u_cmap.cp_left_r == (cp_below(walk) < CP_USED));
        map_ok &= (!u_eq.u_cmap.cp_left_r || (u_eq.u_cmap.cp_entry_r == CP[cp_below(walk)]));
        map_ok &= (int'(u_eq.u_cmap.tps_ptr_r) == tps_below(walk));
        map_ok &= (u_eq.u_cmap.tps_left_r == (tps_below(walk) < TPS_USED));
        map_ok &= (!u_eq.u_cmap.tps_left_r || (u_eq.u_cmap.tps_entry_r == TPS[tps_below(walk)]));
        if (map_valid) begin
          map_ok &= (int'(walk) == int'(shown) + 1);
          map_ok &= (map_run == (int'(shown) != active_carriers - 1));
          map_ok &= (u_eq.u_cmap.out_last_r == (int'(shown) == active_carriers - 1));
          map_ok &= ((u_eq.u_cmap.out_kind_r == CARRIER_DATA) == is_data(phase_r, int'(shown)));
          map_ok &= ((u_eq.data_count_r == rank(
              large_mode, phase_r, shown
          )) && (int'(shown) < active_carriers));
        end else begin
          map_ok &= (walk == '0);
          map_ok &= (u_eq.data_count_r == '0);
        end
      end else begin
        map_ok &= (!map_run && !map_valid);
      end
      if (state == EQ_DRAIN) begin
        map_ok &= (int'(u_eq.drain_r) <= DRAIN_LAST);
      end
      if ((state == EQ_DRAIN) || (state == EQ_FINAL) || (state == EQ_FLUSH)) begin
        map_ok &= (u_eq.final_r && !u_eq.trial_r);
        map_ok &= (u_eq.user_r.tag == desc_r.tag);
        map_ok &= (int'(u_eq.data_count_r) == data_carriers);
      end
      if (state == EQ_IDLE) begin
        map_ok &= (u_eq.u_out.count_r == '0);
      end
    end
  end

  // Watched carrier. Any data-carrier number may be watched, and it stays
  // fixed for the whole run, so a property shown for the watched number holds
  // for every number. The harness follows that carrier from the cycle it
  // enters the join register through the scaling stage and the datapath
  // (stage 0 is the join register, 1 the scaling stage and 2 to 16 the
  // datapath) into its FIFO slot.
  localparam int STAGES = DP_LAT + 2;

  logic [5:0] watch_r;
  logic [4:0] watch_stage_r;
  logic watch_in_pipe_r;
  logic watch_in_fifo_r;
  logic [OUT_PTR_W-1:0] watch_slot_r;
  logic watch_enter;
  logic watch_push;
  carrier_t watch_carrier;
  logic watch_last;

  assign watch_enter   = u_eq.enter && (u_eq.data_count_r == 6'(watch_r));
  assign watch_push    = watch_in_pipe_r && (int'(watch_stage_r) == STAGES - 1);
  assign watch_carrier = data_at(large_mode, phase_r, 7'(watch_r));
  assign watch_last    = (int'(watch_r) == data_carriers - 1);

  always_ff @(posedge i_clk) begin
    watch_r <= i_watch;
    if (!i_rst_n || i_start) begin
      watch_in_pipe_r <= 1'b0;
      watch_in_fifo_r <= 1'b0;
      watch_stage_r   <= '0;
      watch_slot_r    <= '0;
    end else begin
      if (watch_enter) begin
        watch_in_pipe_r <= 1'b1;
        watch_stage_r   <= '0;
      end else if (watch_push) begin
        watch_in_pipe_r <= 1'b0;
        watch_in_fifo_r <= 1'b1;
        watch_slot_r    <= u_eq.u_out.wr_ptr_r;
      end else if (watch_in_pipe_r) begin
        watch_stage_r <= watch_stage_r + 1'b1;
      end
      if (watch_in_fifo_r && transfer && (sent_r == 6'(watch_r))) begin
        watch_in_fifo_r <= 1'b0;
      end
    end
  end

  // Valid bit, carrier and last flag of every stage, oldest last
  logic [STAGES-1:0] stage_valid;
  carrier_t [STAGES-1:0] stage_carrier;
  logic [STAGES-1:0] stage_last;

  always_comb begin
    stage_valid[0]   = u_eq.enter_r;
    stage_carrier[0] = u_eq.entry_carrier_r;
    stage_last[0]    = u_eq.entry_last_r;
    stage_valid[1]   = u_eq.scaled_valid_r;
    stage_carrier[1] = u_eq.scaled_carrier_r;
    stage_last[1]    = u_eq.scaled_last_r;
    for (int stage = 1; stage <= DP_LAT; stage++) begin
      stage_valid[stage+1]   = dp_valid[stage];
      stage_carrier[stage+1] = u_eq.u_dp.tag_r[stage].carrier;
      stage_last[stage+1]    = u_eq.u_dp.tag_r[stage].last;
    end
  end

  // Lemmas on the carriers in flight. The FIFO holds the carriers from the
  // next one to leave, the stages the ones after them up to the data count.
  // The watched carrier sits in its own stage or slot, and as many carriers
  // are older than it there as its number is ahead of the FIFO head.
  logic [6:0] in_stages;
  logic [6:0] older;
  logic [OUT_PTR_W-1:0] watch_offset;
  logic flight_ok;

  always_comb begin
    in_stages = '0;
    older = '0;
    flight_ok = 1'b1;
    for (int stage = 0; stage < STAGES; stage++) begin
      in_stages = in_stages + 7'(stage_valid[stage]);
      if (watch_in_pipe_r && (stage > int'(watch_stage_r))) begin
        older = older + 7'(stage_valid[stage]);
      end
      if ((state == EQ_DRAIN) && stage_valid[stage]) begin
        flight_ok &= (int'(u_eq.drain_r) <= stage);
      end
    end
    watch_offset = watch_slot_r - u_eq.u_out.rd_ptr_r;

    flight_ok &= (int'(u_eq.u_out.count_r) <= OUT_DEPTH);
    flight_ok &= (u_eq.u_out.wr_ptr_r ==
        OUT_PTR_W'(u_eq.u_out.rd_ptr_r + OUT_PTR_W'(u_eq.u_out.count_r)));
    flight_ok &= (!job_r || (u_eq.u_out.count_r == '0) || u_eq.final_r);
    flight_ok &= (7'(u_eq.in_flight_r) == in_stages);
    flight_ok &= ((state == EQ_IDLE) ||
        (7'(u_eq.data_count_r) == 7'(sent_r) + 7'(u_eq.u_out.count_r) + in_stages));
    flight_ok &= ((state != EQ_IDLE) || ((u_eq.u_out.count_r == '0) && (in_stages == '0)));
    flight_ok &= (int'(u_eq.u_out.count_r) + int'(u_eq.in_flight_r) <= OUT_DEPTH);
    flight_ok &= (((state != EQ_FINAL) && (state != EQ_FLUSH) && (state != EQ_IDLE)) ||
        (in_stages == '0));
    flight_ok &= (job_r || (sent_r == '0) || (int'(sent_r) == data_carriers));

    // Watched carrier
    flight_ok &= (int'(watch_r) < DATA_LARGE);
    flight_ok &= !(watch_in_pipe_r && watch_in_fifo_r);
    if (job_r && (state != EQ_IDLE)) begin
      flight_ok &= (watch_in_pipe_r == ((7'(watch_r) < u_eq.data_count_r) &&
          (7'(watch_r) >= 7'(sent_r) + 7'(u_eq.u_out.count_r))));
      flight_ok &= (watch_in_fifo_r == ((7'(watch_r) >= sent_r) &&
          (7'(watch_r) < 7'(sent_r) + 7'(u_eq.u_out.count_r))));
    end
    if (watch_in_pipe_r) begin
      flight_ok &= (int'(watch_stage_r) < STAGES);
      flight_ok &= stage_valid[watch_stage_r];
      flight_ok &= (stage_carrier[watch_stage_r] == watch_carrier);
      flight_ok &= (stage_last[watch_stage_r] == watch_last);
      flight_ok &= (7'(watch_r) == 7'(sent_r) + 7'(u_eq.u_out.count_r) + older);
    end
    if (watch_in_fifo_r) begin
      flight_ok &= (u_eq.u_out.entries_r[watch_slot_r][CARRIER_W+2:3] == watch_carrier);
      flight_ok &= (u_eq.u_out.entries_r[watch_slot_r][0] == watch_last);
      flight_ok &= (7'(watch_offset) == 7'(watch_r) - 7'(sent_r));
    end

    // Tags
    if (sent_tagged_r && job_r) begin
      flight_ok &= ((sent_r == '0) ?
          ((desc_r.tag == sent_tag_r + tag_step_r) && tagged_r && (last_tag_r == desc_r.tag)) :
          (sent_tag_r == desc_r.tag));
    end
    if (job_r) begin
      flight_ok &= (tagged_r && (last_tag_r == desc_r.tag));
    end else if (sent_tagged_r) begin
      flight_ok &= (tagged_r && (sent_tag_r == last_tag_r));
    end
  end

  // Environment
  logic lemmas;

  assign lemmas = map_ok && flight_ok;

`ifdef SYNTHESIS
  // SymbiYosys reads the harness with SYNTHESIS defined. The assumptions and
  // assertions are immediate there, so that they hold in the cycle they name,
  // because a clocked assertion samples the cycle before and would leave the
  // induction step one cycle without its lemmas. Each property is asserted
  // together with the lemmas, so that it is inductive on its own.
  always_comb begin
    am_reset_first : assume (started_r || !i_rst_n);

    // The sequencer holds the descriptor for the whole job, because the carrier
    // map reads mode and pilot phase from it while it walks.
    am_desc_held : assume (!job_r || i_start || (i_desc == desc_r));

    am_start_idle : assume (!i_start || !busy);

    am_tag_sequence :
    assume (!i_start || !tagged_r || (i_desc.tag == last_tag_r + TAG_W'(i_skipped) + 1'b1));

    am_watch_fixed : assume (!started_r || (i_watch == watch_r));

    am_watch_data : assume (int'(i_watch) < DATA_LARGE);
  end

  always_comb begin
    if (checking) begin
      ap_transfer_in_job : assert (lemmas && (!transfer || job_r));

      ap_transfer_expected :
      assert (lemmas && (!transfer || ((int'(sent_r) < data_carriers) &&
          ((sent_r != 6'(watch_r)) || (dec_carrier == watch_carrier)))));

      ap_last_flag :
      assert (lemmas && (!transfer || (sent_r != 6'(watch_r)) || (m_tlast == watch_last)));

      ap_symbol_complete : assert (lemmas && (!done || (int'(sent_r) == data_carriers)));

      ap_tag : assert (lemmas && (!transfer || (m_tuser[TAG_W-1:0] == desc_r.tag)));

      ap_tag_consecutive :
      assert (lemmas && (!transfer || !sent_tagged_r || (m_tuser[TAG_W-1:0] == sent_tag_r) ||
          ((sent_r == '0) && (m_tuser[TAG_W-1:0] == sent_tag_r + tag_step_r))));

      ap_no_decisions : assert (lemmas && !dec_valid);
    end
  end
`else
  // In simulation the same properties are concurrent and check every carrier,
  // not only the watched one, and the lemmas are checked on their own
  default clocking checks_clock @(posedge i_clk);
  endclocking
  default disable iff (!checking); am_desc_held :
  assume property (job_r && !i_start |-> (i_desc == desc_r));

  am_start_idle :
  assume property (i_start |-> !busy);

  am_tag_sequence :
  assume property (i_start && tagged_r |-> (i_desc.tag == last_tag_r + TAG_W'(i_skipped) + 1'b1));

  ap_lemmas :
  assert property (lemmas);

  ap_transfer_in_job :
  assert property (transfer |-> job_r);

  ap_transfer_expected :
  assert property (transfer |-> (int'(sent_r) < data_carriers) && (dec_carrier == data_at(
      large_mode, phase_r, 7'(sent_r)
  )));

  ap_last_flag :
  assert property (transfer |-> (m_tlast == (int'(sent_r) == data_carriers - 1)));

  ap_symbol_complete :
  assert property (done |-> (int'(sent_r) == data_carriers));

  ap_tag :
  assert property (transfer |-> (m_tuser[TAG_W-1:0] == desc_r.tag));

  ap_tag_consecutive :
  assert property (transfer && (sent_r == '0) && sent_tagged_r |->
                   (m_tuser[TAG_W-1:0] == sent_tag_r + tag_step_r));

  ap_no_decisions :
  assert property (!dec_valid);
`endif

endmodule
