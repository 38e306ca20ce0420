// Copies of the shadowed estimation fields and the interpolation centres
module vb_seq_shadow
  import vb_pkg::*;
  import vb_seq_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_copy,
    input  logic                                i_frame_sync,
    input  logic           [SYM_IN_FRAME_W-1:0] i_sym_in_frame,
    input  est_mode_e                           i_est_mode,
    input  logic                                i_dd_enable,
    input  constellation_e                      i_constellation,
    input  logic           [         TAP_W-1:0] i_tap_cap,
    input  logic           [        ITER_W-1:0] i_iter_cap,
    input  logic           [  SEARCH_WIN_W-1:0] i_search_win,
    input  logic           [              31:0] i_tap_thresh,
    input  logic           [              31:0] i_lse_thresh,
    input  logic           [              31:0] i_dd_tap_thresh,
    input  logic           [              31:0] i_dd_lse_thresh,
    input  logic           [     DD_CTRL_W-1:0] i_dd_ctrl,
    input  logic signed    [         TAU_W-1:0] i_tau_c,
    input  logic signed    [         TAU_W-1:0] i_tau_c_1d,
    output est_mode_e                           o_est_mode,
    output logic                                o_dd_enable,
    output constellation_e                      o_constellation,
    output logic           [         TAP_W-1:0] o_tap_cap,
    output logic           [        ITER_W-1:0] o_iter_cap,
    output logic           [  SEARCH_WIN_W-1:0] o_search_win,
    output logic           [              31:0] o_tap_thresh,
    output logic           [              31:0] o_lse_thresh,
    output logic           [              31:0] o_dd_tap_thresh,
    output logic           [              31:0] o_dd_lse_thresh,
    output logic           [     DD_CTRL_W-1:0] o_dd_ctrl,
    output logic signed    [         TAU_W-1:0] o_tau_c,
    output logic signed    [         TAU_W-1:0] o_tau_c_1d
);

  est_mode_e est_mode_r;
  logic dd_enable_r;
  constellation_e constellation_r;
  logic [TAP_W-1:0] tap_cap_r;
  logic [ITER_W-1:0] iter_cap_r;
  logic [SEARCH_WIN_W-1:0] search_win_r;
  logic [31:0] tap_thresh_r;
  logic [31:0] lse_thresh_r;
  logic [31:0] dd_tap_thresh_r;
  logic [31:0] dd_lse_thresh_r;
  logic [DD_CTRL_W-1:0] dd_ctrl_r;
  logic signed [TAU_W-1:0] tau_c_r;
  logic signed [TAU_W-1:0] tau_c_1d_r;
  logic apply;

  // Fields change at the first symbol of a frame, or at every output symbol
  // while frame sync is not established
  assign apply = i_copy && (!i_frame_sync || (i_sym_in_frame == '0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      est_mode_r <= EST_2D;
      dd_enable_r <= 1'b0;
      constellation_r <= CONST_QPSK;
      tap_cap_r <= '0;
      iter_cap_r <= '0;
      search_win_r <= '0;
      tap_thresh_r <= '0;
      lse_thresh_r <= '0;
      dd_tap_thresh_r <= '0;
      dd_lse_thresh_r <= '0;
      dd_ctrl_r <= '0;
      tau_c_r <= '0;
      tau_c_1d_r <= '0;
    end else begin
      if (apply) begin
        est_mode_r <= i_est_mode;
        dd_enable_r <= i_dd_enable;
        constellation_r <= i_constellation;
        tap_cap_r <= i_tap_cap;
        iter_cap_r <= i_iter_cap;
        search_win_r <= i_search_win;
        tap_thresh_r <= i_tap_thresh;
        lse_thresh_r <= i_lse_thresh;
        dd_tap_thresh_r <= i_dd_tap_thresh;
        dd_lse_thresh_r <= i_dd_lse_thresh;
        dd_ctrl_r <= i_dd_ctrl;
      end
      // The centres follow the channel, so they are copied for every
      // output symbol, inside a frame too
      if (i_copy) begin
        tau_c_r <= i_tau_c;
        tau_c_1d_r <= i_tau_c_1d;
      end
    end
  end

  assign o_est_mode = est_mode_r;
  assign o_dd_enable = dd_enable_r;
  assign o_constellation = constellation_r;
  assign o_tap_cap = tap_cap_r;
  assign o_iter_cap = iter_cap_r;
  assign o_search_win = search_win_r;
  assign o_tap_thresh = tap_thresh_r;
  assign o_lse_thresh = lse_thresh_r;
  assign o_dd_tap_thresh = dd_tap_thresh_r;
  assign o_dd_lse_thresh = dd_lse_thresh_r;
  assign o_dd_ctrl = dd_ctrl_r;
  assign o_tau_c = tau_c_r;
  assign o_tau_c_1d = tau_c_1d_r;

  // Checks
`ifndef SYNTHESIS
  ap_caps_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (int'(tap_cap_r) <= TAP_MAX) && (int'(iter_cap_r) <= ITER_MAX))
  else $error("vb_seq_shadow: copied cap above its limit");
`endif

endmodule
