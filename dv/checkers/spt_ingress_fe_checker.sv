module spt_ingress_fe_checker
  import spt_pkg::*;
  import spt_ingress_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input logic           [NumTenants-1:0]              flush_i,
    input logic           [NumTenants-1:0][CreditW-1:0] credit_q,
    input logic           [NumTenants-1:0]              record_pend_q,
    input logic           [NumTenants-1:0]              release_pend_q,
    input logic           [NumTenants-1:0]              room_q,
    input logic                                         vec_write,
    input logic                                         row_write,
    input spt_tenant_t                                  beat_tenant,
    input logic                                         ing_sto_vec_valid_o,
    // verilator lint_off UNUSEDSIGNAL
    // only the kind and identity of an entry are checked
    input spt_tenant_t                                  ing_sto_vec_tenant_o,
    input spt_vec_entry_t                               ing_sto_vec_entry_o
    // verilator lint_on UNUSEDSIGNAL
);

  for (genvar t = 0; t < NumTenants; t++) begin : gen_tenant
    // vector credits never wrap
    assert property (@(posedge clk) disable iff (!rst_n) credit_q[t] <= CreditW'(VecFifoDepth));

    // no unit is offered while a record or a release is outstanding
    assert property (@(posedge clk) disable iff (!rst_n)
        record_pend_q[t] || release_pend_q[t] |=> !room_q[t] || flush_i[t] ||
        !(record_pend_q[t] || release_pend_q[t]));
  end

  // a vector is written only after its record was committed
  assert property (@(posedge clk) disable iff (!rst_n)
      vec_write |-> !record_pend_q[beat_tenant] && credit_q[beat_tenant] != '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_sto_vec_valid_o && ing_sto_vec_entry_o.kind == VecKindRelease |->
      ing_sto_vec_entry_o.elem == '0);
  assert property (@(posedge clk) disable iff (!rst_n) !(vec_write && row_write));

endmodule

bind spt_ingress_fe spt_ingress_fe_checker u_spt_ingress_fe_checker (.*);
