module spt_qrd_arb_checker
  import spt_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic        [          NumTenants-1:0] tenant_flush_i,
    input logic        [          NumTenants-1:0] matrix_valid_i,
    input logic        [          NumTenants-1:0] slot_avail_i,
    input logic        [          NumTenants-1:0] busy_i,
    input logic                                   load_idle_i,
    input logic        [          NumTenants-1:0] qbuf_free_i,
    input logic                                   decide,
    input spt_tenant_t                            pick,
    input logic        [          NumTenants-1:0] contend,
    input logic                                   grant_o,
    input spt_tenant_t                            grant_tenant_o,
    input logic        [$clog2(QBuffers + 1)-1:0] qbuf_count_q  [NumTenants]
);

  // a grant goes to a contending tenant while the load stage is idle, and the stage takes it
  assert property (@(posedge clk) disable iff (!rst_n)
      decide |-> contend[pick] && matrix_valid_i[pick] && slot_avail_i[pick] && !busy_i[pick] &&
      !tenant_flush_i[pick]);
  assert property (@(posedge clk) disable iff (!rst_n) grant_o |-> load_idle_i);
  assert property (@(posedge clk) disable iff (!rst_n) grant_o |=> !grant_o);
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_o |=> !load_idle_i || tenant_flush_i[$past(
      grant_tenant_o
  )]);

  // no grant beyond a tenant's q buffers, and a buffer is freed only after it was granted
  assert property (@(posedge clk) disable iff (!rst_n) decide |-> qbuf_count_q[pick] < QBuffers);
  for (genvar t = 0; t < NumTenants; t++) begin : gen_tenant
    assert property (@(posedge clk) disable iff (!rst_n)
        qbuf_free_i[t] && !tenant_flush_i[t] |-> qbuf_count_q[t] != '0);
  end

endmodule

bind spt_qrd_arb spt_qrd_arb_checker u_spt_qrd_arb_checker (.*);
