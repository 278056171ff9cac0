module spt_ingress_track_checker
  import spt_pkg::*;
  import spt_ingress_pkg::*;
#(
    parameter int unsigned ListW = QueueSlotW + 1
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic        [NumTenants-1:0]                  flush_i,
    input spt_tag_t    [NumTenants-1:0]                  next_tag_i,
    input logic                                          learn_valid_i,
    input spt_tenant_t                                   learn_tenant_i,
    input logic        [NumTenants-1:0]                  close_i,
    input logic        [NumTenants-1:0]                  close_next_i,
    input logic        [NumTenants-1:0]                  cur_valid_o,
    input spt_tag_t    [NumTenants-1:0]                  cur_tag_o,
    input logic        [NumTenants-1:0]                  nxt_valid_o,
    input spt_tag_t    [NumTenants-1:0]                  nxt_tag_o,
    input spt_tag_t    [NumTenants-1:0]                  pos_o,
    input logic        [NumTenants-1:0][TrackCountW-1:0] count_q,
    input logic        [NumTenants-1:0][      ListW-1:0] wr_q,
    input logic        [NumTenants-1:0][      ListW-1:0] rd_q,
    input spt_tag_t    [NumTenants-1:0]                  known_q,
    input logic        [NumTenants-1:0]                  list_empty,
    input logic        [NumTenants-1:0][            1:0] inflight
);

  // A submitted job is learnt at most 6 cycles after the next tag moves here: the request, a
  // grant that may wait one cycle for the other client, two read stages and the broadcast register.
  // Submits are much further apart than that.
  localparam int unsigned LearnLimit = 6;
  localparam int unsigned LagW = $clog2(LearnLimit + 2);

  for (genvar t = 0; t < NumTenants; t++) begin : gen_tenant
    logic [LagW-1:0] lag_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lag_q <= '0;
      end else if (flush_i[t] || known_q[t] == next_tag_i[t]) begin
        lag_q <= '0;
      end else if (lag_q != '1) begin
        lag_q <= lag_q + 1'b1;
      end
    end

    // every submitted job is known here from a fixed delay on, whatever closes happen
    a_learn_bound :
    assert property (@(posedge clk) disable iff (!rst_n) lag_q <= LagW'(LearnLimit));

    // learnt jobs fill the window before the list, and the refill keeps up with two closes a
    // cycle, so the ingest and next jobs are valid whenever two jobs are known and not closed here
    a_window_first :
    assert property (@(posedge clk) disable iff (!rst_n || flush_i[t])
        !list_empty[t] || inflight[t] != '0 |-> nxt_valid_o[t]);

    // the ingest job sits at the ingest position, the next job after it
    assert property (@(posedge clk) disable iff (!rst_n)
        cur_valid_o[t] |-> cur_tag_o[t] == pos_o[t]);
    assert property (@(posedge clk) disable iff (!rst_n)
        nxt_valid_o[t] |-> cur_valid_o[t] && nxt_tag_o[t] != cur_tag_o[t] &&
        TagW'(nxt_tag_o[t] - cur_tag_o[t]) <= TagW'(QueueDepth));

    // window and list bounds
    assert property (@(posedge clk) disable iff (!rst_n) count_q[t] <= TrackCountW'(TrackWindow));
    assert property (@(posedge clk) disable iff (!rst_n)
        ListW'(wr_q[t] - rd_q[t]) < ListW'(QueueDepth));

    // closes need an ingest job, and a second close a next job
    assert property (@(posedge clk) disable iff (!rst_n)
        close_i[t] && !flush_i[t] |-> cur_valid_o[t]);
    assert property (@(posedge clk) disable iff (!rst_n)
        close_next_i[t] |-> close_i[t] && nxt_valid_o[t]);

    assert property (@(posedge clk) disable iff (!rst_n)
        flush_i[t] |=> !cur_valid_o[t] && !nxt_valid_o[t]);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      learn_valid_i |-> TagW'(next_tag_i[learn_tenant_i] - known_q[learn_tenant_i]) != '0 ||
      flush_i[learn_tenant_i]);

endmodule

bind spt_ingress_track spt_ingress_track_checker u_spt_ingress_track_checker (.*);
