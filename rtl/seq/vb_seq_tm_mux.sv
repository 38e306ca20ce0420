// Transform-memory client mux of one branch, registered, owner chosen per step
module vb_seq_tm_mux
  import vb_pkg::*;
#(
    parameter int NUM_CLIENTS = 5
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic    [NUM_CLIENTS-1:0] i_owner,
    input  tm_req_t [NUM_CLIENTS-1:0] i_client_req,
    output tm_req_t                   o_tm_req
);

  tm_req_t req_nxt;
  tm_req_t req_r;

  // AND-OR select of the owning clients
  always_comb begin
    req_nxt = '0;
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      if (i_owner[client]) begin
        req_nxt = req_nxt | i_client_req[client];
      end
    end
  end

  // Only the valid bit is reset; the payload follows it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r.valid <= 1'b0;
    end else begin
      req_r.valid <= req_nxt.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    req_r.write <= req_nxt.write;
    req_r.set   <= req_nxt.set;
    req_r.group <= req_nxt.group;
    req_r.wdata <= req_nxt.wdata;
  end

  assign o_tm_req = req_r;

  // Checks
`ifndef SYNTHESIS
  logic [NUM_CLIENTS-1:0] client_valid;

  always_comb begin
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      client_valid[client] = i_client_req[client].valid;
    end
  end

  ap_owner_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (client_valid & ~i_owner) == '0)
  else
    $error(
        "vb_seq_tm_mux: request from a unit outside its step (%b, owner %b)", client_valid, i_owner
    );

  ap_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(client_valid))
  else $error("vb_seq_tm_mux: two owners requested in one cycle (%b)", client_valid);
`endif

endmodule
