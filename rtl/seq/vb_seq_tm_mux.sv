// Transform-memory client port of one branch, owner chosen per step
module vb_seq_tm_mux
  import vb_pkg::*;
#(
    parameter int NUM_CLIENTS = 5
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic    [NUM_CLIENTS-1:0] i_owner,
    input  tm_req_t [NUM_CLIENTS-1:0] i_client_req,
    output tm_req_t                   o_tm_req,
    input  tm_rsp_t                   i_tm_rsp,
    output tm_rsp_t [NUM_CLIENTS-1:0] o_client_rsp
);

  logic [NUM_CLIENTS-1:0] client_valid;
  logic [NUM_CLIENTS-1:0] client_read;
  logic [TM_RD_LAT-1:0][NUM_CLIENTS-1:0] reader_r;

  always_comb begin
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      client_valid[client] = i_client_req[client].valid;
      client_read[client]  = i_owner[client] && i_client_req[client].valid &&
          !i_client_req[client].write;
    end
  end

  // AND-OR select of the owning clients. Client requests leave registers, and
  // the select is two gate levels, so the mux adds no cycle and every client
  // sees read data exactly TM_RD_LAT cycles after its request. The select
  // takes each request's own valid too, because two owners share the port in
  // EQ_FIRST and an idle client may leave its set, group and write bit
  // standing.
  always_comb begin
    o_tm_req = '0;
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      if (i_owner[client] && i_client_req[client].valid) begin
        o_tm_req = o_tm_req | i_client_req[client];
      end
    end
  end

  // Reader of each read in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reader_r <= '0;
    end else begin
      reader_r <= {reader_r[TM_RD_LAT-2:0], client_read};
    end
  end

  // Response to its reader only
  always_comb begin
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      o_client_rsp[client].valid = i_tm_rsp.valid && reader_r[TM_RD_LAT-1][client];
      o_client_rsp[client].rdata = i_tm_rsp.rdata;
    end
  end

  // Checks
`ifndef SYNTHESIS
  if (TM_RD_LAT < 2) begin : g_latency_check
    $error("vb_seq_tm_mux: the reader pipeline needs a read latency of 2 or more");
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

  ap_response_has_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_tm_rsp.valid == (reader_r[TM_RD_LAT-1] != '0))
  else $error("vb_seq_tm_mux: response and forwarded read out of step");
`endif

endmodule
