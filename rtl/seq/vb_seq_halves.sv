// Grants, drops and capture order of the sample-buffer halves
//
// A window that starts while no capture is open and a half is free gets the
// lower free half; otherwise it is dropped whole. A half stays owned from its
// grant to its release by the job list, and captured halves are handed to the
// job list in grant order.
module vb_seq_halves
  import vb_pkg::*;
#(
    parameter int NUM_BRANCHES = 1
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_win_start,
    input  sym_desc_t                    i_win_desc,
    input  logic                         i_accept,
    input  logic      [NUM_BRANCHES-1:0] i_cap_done,
    input  logic                         i_abort,
    input  logic                         i_clear,
    input  logic                         i_take,
    input  logic                         i_release,
    input  logic                         i_release_half,
    output logic                         o_cap_start,
    output logic                         o_cap_half,
    output logic                         o_cap_abort,
    output logic                         o_drop,
    output logic                         o_head_ready,
    output logic                         o_head_half,
    output sym_desc_t                    o_head_desc,
    output logic      [             1:0] o_owned
);

  localparam logic [NUM_BRANCHES-1:0] ALL_BRANCHES = '1;

  logic [1:0] owned_r, owned_nxt;
  logic [1:0] ready_r, ready_nxt;
  sym_desc_t [1:0] desc_r, desc_nxt;
  logic capturing_r, capturing_nxt;
  logic cap_half_r, cap_half_nxt;
  logic [NUM_BRANCHES-1:0] cap_done_r, cap_done_nxt;
  logic [1:0] queue_half_r, queue_half_nxt;
  logic [1:0] queue_count_r, queue_count_nxt;
  logic drop_r, drop_nxt;
  logic abort_r, abort_nxt;
  logic grant;
  logic grant_half;

  assign grant_half = owned_r[0];
  assign grant = i_win_start && i_accept && !capturing_r && !(&owned_r);

  always_comb begin
    owned_nxt = owned_r;
    ready_nxt = ready_r;
    desc_nxt = desc_r;
    capturing_nxt = capturing_r;
    cap_half_nxt = cap_half_r;
    cap_done_nxt = cap_done_r;
    queue_half_nxt = queue_half_r;
    queue_count_nxt = queue_count_r;
    drop_nxt = i_win_start && i_accept && !grant;
    abort_nxt = 1'b0;

    // Grant into the free half
    if (grant) begin
      owned_nxt[grant_half] = 1'b1;
      ready_nxt[grant_half] = 1'b0;
      desc_nxt[grant_half] = i_win_desc;
      capturing_nxt = 1'b1;
      cap_half_nxt = grant_half;
      cap_done_nxt = '0;
    end

    // Capture completion on every branch
    if (capturing_r) begin
      cap_done_nxt = cap_done_r | i_cap_done;
      if ((cap_done_r | i_cap_done) == ALL_BRANCHES) begin
        ready_nxt[cap_half_r] = 1'b1;
        capturing_nxt = 1'b0;
      end
    end

    // An open window is abandoned at once
    if (capturing_r && i_abort) begin
      abort_nxt = 1'b1;
      capturing_nxt = 1'b0;
    end

    // Grant order
    if (i_take) begin
      queue_half_nxt[0] = queue_half_r[1];
      queue_count_nxt   = queue_count_r - 1'b1;
    end
    if (grant) begin
      queue_half_nxt[queue_count_nxt[0]] = grant_half;
      queue_count_nxt = queue_count_nxt + 1'b1;
    end

    if (i_release) begin
      owned_nxt[i_release_half] = 1'b0;
      ready_nxt[i_release_half] = 1'b0;
    end

    if (i_clear) begin
      owned_nxt = '0;
      ready_nxt = '0;
      capturing_nxt = 1'b0;
      queue_count_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_r <= '0;
      ready_r <= '0;
      capturing_r <= 1'b0;
      cap_half_r <= 1'b0;
      cap_done_r <= '0;
      queue_half_r <= '0;
      queue_count_r <= '0;
      drop_r <= 1'b0;
      abort_r <= 1'b0;
    end else begin
      owned_r <= owned_nxt;
      ready_r <= ready_nxt;
      capturing_r <= capturing_nxt;
      cap_half_r <= cap_half_nxt;
      cap_done_r <= cap_done_nxt;
      queue_half_r <= queue_half_nxt;
      queue_count_r <= queue_count_nxt;
      drop_r <= drop_nxt;
      abort_r <= abort_nxt;
    end
  end

  // Descriptors are payload qualified by the ownership state
  always_ff @(posedge i_clk) begin
    desc_r <= desc_nxt;
  end

  assign o_cap_start = grant;
  assign o_cap_half = grant_half;
  assign o_cap_abort = abort_r;
  assign o_drop = drop_r;
  assign o_head_ready = (queue_count_r != '0) && ready_r[queue_half_r[0]];
  assign o_head_half = queue_half_r[0];
  assign o_head_desc = desc_r[queue_half_r[0]];
  assign o_owned = owned_r;

  // Checks
`ifndef SYNTHESIS
  ap_grant_free_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cap_start |-> !owned_r[o_cap_half])
  else $error("vb_seq_halves: capture granted into an owned half");

  ap_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_count_r <= 2'd2)
  else $error("vb_seq_halves: more than two captured halves queued");

  ap_queue_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (queue_count_r != '0) |-> owned_r[queue_half_r[0]])
  else $error("vb_seq_halves: queued half is not owned");

  ap_take_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_head_ready)
  else $error("vb_seq_halves: half taken before its capture ended");

  ap_release_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release |-> owned_r[i_release_half])
  else $error("vb_seq_halves: release of a free half");

  ap_clear_frees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_clear |=> (owned_r == '0) && (ready_r == '0) && !capturing_r &&
                   (queue_count_r == '0))
  else $error("vb_seq_halves: half owned, captured or queued after a clear");
`endif

endmodule
