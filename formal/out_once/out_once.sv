// Output-pass proof harness for the sequencer
//
// Every input of vb_seq is free: windows, drops, unit dones, measurement
// decisions, stops and flushes. The equalizer is modelled only by its busy
// span, so that its done comes once per start. We number the symbols as they
// enter the data delay. Every final pass must take the oldest symbol not yet
// sent, with its descriptor held for the whole pass, and never start on a
// busy equalizer. These are the promises that the output-order proof of vb_eq
// assumes.
module out_once
  import vb_pkg::*;
  import vb_seq_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_enable,
    input logic                      i_flush,
    input est_mode_e                 i_est_mode,
    input logic                      i_dd_enable,
    input logic      [    TAP_W-1:0] i_tap_cap,
    input logic                      i_win_start,
    input sym_desc_t                 i_win_desc,
    input logic                      i_cap_done,
    input logic                      i_meas_ack,
    input logic                      i_meas_keep,
    input sym_desc_t                 i_meas_desc,
    input logic                      i_fft_done,
    input logic                      i_fft_result_set,
    input logic                      i_pilot_meas_done,
    input logic                      i_pilot_ext_done,
    input logic                      i_tint_store_idle,
    input logic                      i_tint_interp_done,
    input logic                      i_tint_write_done,
    input logic                      i_tint_read_done,
    input logic                      i_fint_done,
    input logic                      i_tapest_done,
    input logic      [    TAP_W-1:0] i_tapest_taps,
    input logic      [    TAP_W-1:0] i_tapest_count,
    input logic                      i_dd_done,
    input logic                      i_eq_done,
    input logic      [DEC_ERR_W-1:0] i_eq_dec_err,
    input logic                      i_alias_pending,
    input logic                      i_alias_armed
);

  logic eq_start;
  logic eq_final;
  logic out_symbol;
  sym_desc_t out_desc;

  vb_seq #(
      .NUM_BRANCHES(1)
  ) u_seq (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_enable           (i_enable),
      .o_stopped          (),
      .i_flush            (i_flush),
      .i_est_mode         (i_est_mode),
      .i_dd_enable        (i_dd_enable),
      .i_constellation    (CONST_QPSK),
      .i_tap_cap          (i_tap_cap),
      .i_iter_cap         ('0),
      .i_search_win       ('0),
      .i_tap_thresh       ('0),
      .i_lse_thresh       ('0),
      .i_dd_tap_thresh    ('0),
      .i_dd_lse_thresh    ('0),
      .i_dd_ctrl          ('0),
      .o_est_mode         (),
      .o_dd_active        (),
      .o_constellation    (),
      .o_tap_cap          (),
      .o_iter_cap         (),
      .o_search_win       (),
      .o_tap_thresh       (),
      .o_lse_thresh       (),
      .o_dd_tap_thresh    (),
      .o_dd_lse_thresh    (),
      .o_dd_ctrl          (),
      .i_win_start        (i_win_start),
      .i_win_desc         (i_win_desc),
      .o_cap_start        (),
      .o_cap_half         (),
      .o_cap_abort        (),
      .i_cap_done         (i_cap_done),
      .o_drop             (),
      .o_meas_valid       (),
      .o_meas_desc        (),
      .i_meas_ack         (i_meas_ack),
      .i_meas_keep        (i_meas_keep),
      .i_meas_desc        (i_meas_desc),
      .i_tau_c            ('0),
      .i_tau_c_1d         ('0),
      .o_fint_tau_c       (),
      .o_fft_start        (),
      .o_fft_inverse      (),
      .o_fft_mode         (),
      .o_fft_src_sample   (),
      .o_fft_src_half     (),
      .o_fft_src_set      (),
      .i_fft_done         (i_fft_done),
      .i_fft_result_set   (i_fft_result_set),
      .i_fft_exp          ('0),
      .i_pilot_tm_req     ('0),
      .i_fint_tm_req      ('0),
      .i_tapest_tm_req    ('0),
      .i_dd_tm_req        ('0),
      .i_eq_tm_req        ('0),
      .o_fft_tm_req       (),
      .i_fft_tm_rsp       ('0),
      .o_pilot_tm_rsp     (),
      .o_tapest_tm_rsp    (),
      .o_dd_tm_rsp        (),
      .o_eq_tm_rsp        (),
      .o_tm_rd_set        (),
      .o_tm_wr_set        (),
      .o_est_exp          (),
      .o_pilot_meas_start (),
      .i_pilot_meas_done  (i_pilot_meas_done),
      .o_pilot_ext_start  (),
      .o_pilot_ext_data   (),
      .i_pilot_ext_done   (i_pilot_ext_done),
      .o_tint_store_start (),
      .i_tint_store_idle  (i_tint_store_idle),
      .o_tint_interp_start(),
      .i_tint_interp_done (i_tint_interp_done),
      .o_tint_write_start (),
      .i_tint_write_done  (i_tint_write_done),
      .o_tint_read_start  (),
      .i_tint_read_done   (i_tint_read_done),
      .o_tint_wr_slot     (),
      .o_tint_rd_slot     (),
      .o_fint_start       (),
      .i_fint_done        (i_fint_done),
      .o_tapest_start     (),
      .o_tapest_op        (),
      .i_tapest_done      (i_tapest_done),
      .i_tapest_taps      (i_tapest_taps),
      .i_tapest_fallback  ('0),
      .i_tapest_count     (i_tapest_count),
      .o_tapest_values_1d (),
      .o_values_sweeps    (),
      .o_tapest_trial     (),
      .o_grid_est_mode    (),
      .o_dd_start         (),
      .i_dd_done          (i_dd_done),
      .o_eq_start         (eq_start),
      .o_eq_final         (eq_final),
      .o_eq_trial         (),
      .i_eq_done          (i_eq_done),
      .i_eq_dec_err       (i_eq_dec_err),
      .i_alias_pending    (i_alias_pending),
      .i_alias_armed      (i_alias_armed),
      .o_alias_done       (),
      .o_alias_wins       (),
      .o_cur_desc         (),
      .o_out_desc         (out_desc),
      .o_out_symbol       (out_symbol),
      .i_occ_clear        (1'b0),
      .o_occ_valid        (),
      .o_occ_last         (),
      .o_occ_peak         ()
  );

  // Equalizer busy span, as o_busy of vb_eq: from the cycle after the start
  // through the cycle of the done
  logic started_r = 1'b0;
  logic eq_busy_r;
  logic eq_final_r;
  sym_desc_t eq_desc_r;
  logic final_open_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!i_rst_n) begin
      eq_busy_r    <= 1'b0;
      eq_final_r   <= 1'b0;
      eq_desc_r    <= '0;
      final_open_r <= 1'b0;
    end else begin
      if (eq_start) begin
        eq_busy_r  <= 1'b1;
        eq_final_r <= eq_final;
        eq_desc_r  <= out_desc;
      end else if (i_eq_done) begin
        eq_busy_r <= 1'b0;
      end
      if (eq_start && eq_final) begin
        final_open_r <= 1'b1;
      end else if (out_symbol) begin
        final_open_r <= 1'b0;
      end
    end
  end

  // Symbols of the data delay, numbered in push order. A discard empties the
  // delay, so the oldest unsent symbol is then the next one to be pushed.
  logic delay_push;
  logic delay_pop;
  logic out_select;
  logic discard;
  logic [2:0] pushed_r;
  logic [2:0] pushed_nxt;
  logic [2:0] head_r;
  logic [2:0] selected_r;
  logic selected_valid_r;

  assign delay_push = u_seq.delay_push;
  assign delay_pop  = u_seq.delay_pop;
  assign out_select = u_seq.out_select;
  assign discard    = u_seq.discard_now;
  assign pushed_nxt = pushed_r + 3'(delay_push);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pushed_r         <= '0;
      head_r           <= '0;
      selected_r       <= '0;
      selected_valid_r <= 1'b0;
    end else begin
      pushed_r <= pushed_nxt;
      if (discard) begin
        head_r <= pushed_nxt;
      end else if (delay_pop) begin
        head_r <= head_r + 1'b1;
      end
      if (discard) begin
        selected_valid_r <= 1'b0;
      end else if (out_select) begin
        selected_r       <= head_r;
        selected_valid_r <= 1'b1;
      end
    end
  end

  logic checking;

  assign checking = started_r && i_rst_n;

  // Environment
  am_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  am_eq_done :
  assume property (@(posedge i_clk) !i_eq_done || eq_busy_r);

  // Properties
  ap_eq_start_idle :
  assert property (@(posedge i_clk) !checking || !eq_start || !eq_busy_r);

  ap_final_once :
  assert property (@(posedge i_clk) !checking || !eq_start || !eq_final || !final_open_r);

  ap_out_after_final :
  assert property (@(posedge i_clk) !checking || !out_symbol || final_open_r);

  ap_final_oldest :
  assert property (@(posedge i_clk) !checking || !eq_start || !eq_final ||
      (selected_valid_r && (selected_r == head_r) && (head_r != pushed_r)));

  ap_out_desc_held :
  assert property (@(posedge i_clk) !checking || !eq_busy_r || !eq_final_r ||
      (out_desc == eq_desc_r));

endmodule
