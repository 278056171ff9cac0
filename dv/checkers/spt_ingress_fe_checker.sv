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
    input spt_vec_entry_t                               ing_sto_vec_entry_o,
    // verilator lint_on UNUSEDSIGNAL
    input logic           [NumTenants-1:0]              sto_vec_pop_i
);

  // store queue entries as the ingress fills them
  localparam int unsigned ReadAfterPop = int'(load_beats(LayerCountW'(MaxLayers)));
  localparam int unsigned AgeW = 5;
  localparam logic [AgeW-1:0] AgeMax = '1;

  logic [NumTenants-1:0][VecFifoW-1:0] wptr_q;
  logic [NumTenants-1:0][VecFifoW-1:0] rptr_q;
  logic [NumTenants-1:0][VecFifoDepth-1:0][AgeW-1:0] since_pop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wptr_q      <= '0;
      rptr_q      <= '0;
      since_pop_q <= '1;
    end else begin
      for (int unsigned t = 0; t < NumTenants; t++) begin
        if (flush_i[t]) begin
          wptr_q[t]      <= '0;
          rptr_q[t]      <= '0;
          since_pop_q[t] <= '1;
        end else begin
          if (ing_sto_vec_valid_o && ing_sto_vec_tenant_o == spt_tenant_t'(t)) begin
            wptr_q[t] <= wptr_q[t] + 1'b1;
          end
          if (sto_vec_pop_i[t]) begin
            rptr_q[t] <= rptr_q[t] + 1'b1;
          end
          for (int unsigned e = 0; e < VecFifoDepth; e++) begin
            if (sto_vec_pop_i[t] && rptr_q[t] == VecFifoW'(e)) begin
              since_pop_q[t][e] <= '0;
            end else if (since_pop_q[t][e] != AgeMax) begin
              since_pop_q[t][e] <= since_pop_q[t][e] + 1'b1;
            end
          end
        end
      end
    end
  end

  // an entry is rewritten only after the store has read its popped vector
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_sto_vec_valid_o |->
      since_pop_q[ing_sto_vec_tenant_o][wptr_q[ing_sto_vec_tenant_o]] >= AgeW'(ReadAfterPop));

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
