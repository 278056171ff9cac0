module spt_ingress_fe_checker
  import spt_pkg::*;
  import spt_ingress_pkg::*;
(
    input logic                                              clk,
    input logic                                              rst_n,
    input logic               [NumTenants-1:0]               flush_i,
    input logic               [NumTenants-1:0][ CreditW-1:0] credit_q,
    input logic               [NumTenants-1:0]               record_pend_q,
    input logic               [NumTenants-1:0]               release_pend_q,
    input logic               [NumTenants-1:0]               room_q,
    input spt_fe_state_t      [NumTenants-1:0]               state_q,
    input logic               [NumTenants-1:0]               sto_slot_avail_i,
    input logic                                              vec_write,
    input logic                                              row_write,
    input spt_tenant_t                                       beat_tenant,
    input logic                                              cut,
    input logic                                              cut_open,
    input logic                                              drop,
    input logic                                              closing,
    input spt_fault_e                                        close_fault,
    input logic                                              ing_sto_vec_valid_o,
    // verilator lint_off UNUSEDSIGNAL
    // only the kind and identity of an entry are checked
    input spt_tenant_t                                       ing_sto_vec_tenant_o,
    input spt_vec_entry_t                                    ing_sto_vec_entry_o,
    // verilator lint_on UNUSEDSIGNAL
    input logic               [NumTenants-1:0]               sto_vec_pop_i,
    // verilator lint_off UNUSEDSIGNAL
    // only the flag of the job and the close order are read
    input spt_job_t                                          job,
    input spt_tag_t                                          job_tag,
    input spt_tag_t           [NumTenants-1:0]               apri_pos_i,
    input spt_tag_t           [NumTenants-1:0]               cur_tag_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic               [NumTenants-1:0][ApriOccW-1:0] apri_pend_i,
    input spt_ing_apri_meta_t [NumTenants-1:0]               apri_head_meta_i,
    input logic               [NumTenants-1:0]               apri_consume_o,
    input logic                                              vec_discard,
    input logic                                              vec_paired
);

  // store places written and not yet given back
  logic [NumTenants-1:0][VecFifoW:0] held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NumTenants; t++) begin
        logic write;
        write = ing_sto_vec_valid_o && ing_sto_vec_tenant_o == spt_tenant_t'(t);
        if (flush_i[t]) begin
          held_q[t] <= '0;
        end else begin
          held_q[t] <= held_q[t] + (VecFifoW + 1)'(write) - (VecFifoW + 1)'(sto_vec_pop_i[t]);
        end
      end
    end
  end

  // inputs of the last ready-bit update
  logic [NumTenants-1:0] slot_avail_q;
  logic [NumTenants-1:0] settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_avail_q <= '0;
      settled_q <= '0;
    end else begin
      slot_avail_q <= sto_slot_avail_i;
      settled_q <= ~flush_i;
    end
  end

  // an entry is written only into a place that the store has given back
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_sto_vec_valid_o |-> held_q[ing_sto_vec_tenant_o] < (VecFifoW + 1)'(VecFifoDepth));

  for (genvar t = 0; t < NumTenants; t++) begin : gen_tenant
    // vector credits never wrap
    assert property (@(posedge clk) disable iff (!rst_n) credit_q[t] <= CreditW'(VecFifoDepth));
    assert property (@(posedge clk) disable iff (!rst_n)
        sto_vec_pop_i[t] && !flush_i[t] |-> held_q[t] != '0);

    // no unit is offered while a record or a release is outstanding
    assert property (@(posedge clk) disable iff (!rst_n)
        record_pend_q[t] || release_pend_q[t] |=> !room_q[t] || flush_i[t] ||
        !(record_pend_q[t] || release_pend_q[t]));

    // between vectors the bit offers exactly one group record
    assert property (@(posedge clk) disable iff (!rst_n)
        settled_q[t] && state_q[t].phase != PhaseVector |-> room_q[t] == (slot_avail_q[t] &&
        !record_pend_q[t] && !release_pend_q[t] && credit_q[t] != '0));
  end

  // a beat of the next job is judged by the bit alone, also while a group is open
  a_cut_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      cut && room_q[beat_tenant] |-> !drop && !(closing && close_fault == FaultOverrun));
  a_cut_all_slots_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      cut && cut_open && room_q[beat_tenant] && !sto_slot_avail_i[beat_tenant] |-> !drop);
  a_cut_last_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      cut && cut_open && room_q[beat_tenant] && credit_q[beat_tenant] == CreditW'(1) |-> !drop);

  for (genvar t = 0; t < NumTenants; t++) begin : gen_commit
    // an open group keeps one credit for its release entry
    assert property (@(posedge clk) disable iff (!rst_n)
        settled_q[t] && state_q[t].phase == PhaseVector && !record_pend_q[t] |->
        credit_q[t] != '0);

    // a record waiting for its commit keeps its rows in the row RAM
    assert property (@(posedge clk) disable iff (!rst_n)
        row_write && beat_tenant == spt_tenant_t'(t) |-> !record_pend_q[t]);
  end

  // a vector is written only after its record was committed
  assert property (@(posedge clk) disable iff (!rst_n)
      vec_write |-> !record_pend_q[beat_tenant] && credit_q[beat_tenant] != '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_sto_vec_valid_o && ing_sto_vec_entry_o.kind == VecKindRelease |->
      ing_sto_vec_entry_o.elem == '0);
  assert property (@(posedge clk) disable iff (!rst_n) !(vec_write && row_write));

  // a vector of a flagged job takes the unit of its own index, or is discarded after the job
  // closed short on the a-priori stream
  assert property (@(posedge clk) disable iff (!rst_n)
      vec_write && job.desc.apri |-> vec_paired && apri_consume_o[beat_tenant]);
  assert property (@(posedge clk) disable iff (!rst_n) vec_discard |-> !vec_write && tag_older(
      job_tag, apri_pos_i[beat_tenant]
  ));
  for (genvar t = 0; t < NumTenants; t++) begin : gen_pair
    assert property (@(posedge clk) disable iff (!rst_n)
        apri_consume_o[t] |-> apri_pend_i[t] != '0 && apri_head_meta_i[t].tag == cur_tag_i[t] &&
        apri_head_meta_i[t].index == state_q[t].elem);
  end

endmodule

bind spt_ingress_fe spt_ingress_fe_checker u_spt_ingress_fe_checker (.*);
