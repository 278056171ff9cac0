module spt_egress_rob_checker
  import spt_pkg::*;
#(
    parameter int unsigned Entries = RobDepth,
    parameter int unsigned IndexW  = $clog2(Entries)
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic        [NumTenants-1:0]              flush,
    input logic                                      set,
    input spt_tenant_t                               set_tenant,
    input logic        [    IndexW-1:0]              set_index,
    input logic                                      retire,
    input spt_tenant_t                               retire_tenant,
    input logic                                      clear,
    input spt_tenant_t                               clear_tenant,
    input logic        [    IndexW-1:0]              clear_index,
    input logic        [NumTenants-1:0][Entries-1:0] complete,
    input logic        [NumTenants-1:0][ IndexW-1:0] head,
    input logic        [NumTenants-1:0]              head_done
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // each entry completes once and retires once, in order
  a_set_fresh :
  assert property (set && !flush[set_tenant] |-> !complete[set_tenant][set_index]);
  a_retire_complete :
  assert property (retire |-> head_done[retire_tenant] && !flush[retire_tenant]);
  a_retire_not_set :
  assert property (!(set && retire && set_tenant == retire_tenant && set_index == head[retire_tenant]));
  a_clear_not_set :
  assert property (!(set && clear && set_tenant == clear_tenant && set_index == clear_index));

  for (genvar t = 0; t < NumTenants; t++) begin : g_tenant
    // the head moves at once and its flag is cleared one cycle later
    a_retire_advance :
    assert property (retire && retire_tenant == spt_tenant_t'(t) && !flush[t] |=> head[t] == $past(
        head[t]
    ) + 1'b1 && clear && clear_tenant == spt_tenant_t'(t) && clear_index == $past(
        head[t]
    ));
    a_clear_flag :
    assert property (clear && clear_tenant == spt_tenant_t'(t) |=> !complete[t][$past(
        clear_index
    )]);
    a_head_hold :
    assert property (!(retire && retire_tenant == spt_tenant_t'(t)) && !flush[t] |=>
                     head[t] == $past(
        head[t]
    ));
    a_flush_clear :
    assert property (flush[t] |=> complete[t] == '0 && head[t] == '0);
    a_done_flag :
    assert property (head_done[t] == complete[t][head[t]]);
  end

  c_wrap :
  cover property (retire && head[retire_tenant] == '1);

endmodule

bind spt_egress_rob spt_egress_rob_checker #(
    .Entries(Entries),
    .IndexW (IndexW)
) u_spt_egress_rob_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush_i),
    .set          (set_i),
    .set_tenant   (set_tenant_i),
    .set_index    (set_index_i),
    .retire       (retire_i),
    .retire_tenant(retire_tenant_i),
    .clear        (clear_q),
    .clear_tenant (clear_tenant_q),
    .clear_index  (clear_index_q),
    .complete     (complete_q),
    .head         (head_q),
    .head_done    (head_done_o)
);
