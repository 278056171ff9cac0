module spt_ingress_track_checker
  import spt_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic     [NumTenants-1:0] flush_i,
    input logic     [NumTenants-1:0] fetch_req_o,
    input logic     [NumTenants-1:0] fetch_take_i,
    input logic     [NumTenants-1:0] close_i,
    input logic     [NumTenants-1:0] close_next_i,
    input logic     [NumTenants-1:0] cur_valid_o,
    input spt_tag_t [NumTenants-1:0] cur_tag_o,
    input logic     [NumTenants-1:0] nxt_valid_o,
    input spt_tag_t [NumTenants-1:0] nxt_tag_o,
    input spt_tag_t [NumTenants-1:0] pos_o
);

  for (genvar t = 0; t < NumTenants; t++) begin : gen_tenant
    // the ingest job sits at the ingest position, the next job after it
    assert property (@(posedge clk) disable iff (!rst_n)
        cur_valid_o[t] |-> cur_tag_o[t] == pos_o[t]);
    assert property (@(posedge clk) disable iff (!rst_n)
        nxt_valid_o[t] |-> cur_valid_o[t] && nxt_tag_o[t] != cur_tag_o[t] &&
        TagW'(nxt_tag_o[t] - cur_tag_o[t]) <= TagW'(QueueDepth));

    // closes need an ingest job, and a second close a next job
    assert property (@(posedge clk) disable iff (!rst_n)
        close_i[t] && !flush_i[t] |-> cur_valid_o[t]);
    assert property (@(posedge clk) disable iff (!rst_n)
        close_next_i[t] |-> close_i[t] && nxt_valid_o[t]);

    assert property (@(posedge clk) disable iff (!rst_n) fetch_take_i[t] |-> fetch_req_o[t]);
    assert property (@(posedge clk) disable iff (!rst_n)
        flush_i[t] |=> !cur_valid_o[t] && !nxt_valid_o[t]);
  end

endmodule

bind spt_ingress_track spt_ingress_track_checker u_spt_ingress_track_checker (.*);
