// Transform-memory client mux of one branch, owner chosen per step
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

  // AND-OR select of the owning clients. Client requests leave registers, and
  // the select is two gate levels, so the mux adds no cycle and every client
  // sees read data exactly TM_RD_LAT cycles after its request.
  always_comb begin
    o_tm_req = '0;
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      if (i_owner[client]) begin
        o_tm_req = o_tm_req | i_client_req[client];
      end
    end
  end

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
