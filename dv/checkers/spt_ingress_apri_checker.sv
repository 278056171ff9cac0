module spt_ingress_apri_checker
  import spt_pkg::*;
  import spt_ingress_pkg::*;
#(
    parameter bit Reduced = 1'b0
) (
    input logic                                                         clk,
    input logic                                                         rst_n,
    input logic               [       NumTenants-1:0]                   flush_i,
    input logic               [       NumTenants-1:0]                   room_o,
    input logic               [       NumTenants-1:0][    ApriOccW-1:0] held_q,
    input logic               [       NumTenants-1:0][    ApriOccW-1:0] pend_q,
    input logic               [       NumTenants-1:0][   ApriSlotW-1:0] cons_slot_q,
    input logic               [       NumTenants-1:0][   ApriSlotW-1:0] head_slot_q,
    input logic               [       NumTenants-1:0][   ApriSlotW-1:0] wr_slot_q,
    input spt_ing_apri_meta_t [       NumTenants-1:0][ApriBufElems-1:0] meta_q,
    input spt_tag_t           [       NumTenants-1:0]                   cons_tag_i,
    input logic               [       NumTenants-1:0][  ElemCountW-1:0] cons_index_i,
    input logic               [       NumTenants-1:0]                   consume_i,
    input logic               [       NumTenants-1:0]                   release_o,
    input logic               [       NumTenants-1:0]                   take_o,
    input logic               [       NumTenants-1:0]                   drop_o,
    input spt_tenant_t                                                  beat_tenant,
    input logic                                                         beat_room,
    input logic                                                         handle,
    input logic                                                         complete,
    input logic                                                         rd_en_i,
    input logic                                                         rd_keep_i,
    input logic               [TenantW+ApriSlotW-1:0]                   rd_addr,
    input logic                                                         write_valid_q,
    input spt_tenant_t                                                  write_tenant_q,
    input logic               [        ApriSlotW-1:0]                   write_slot_q
);

  for (genvar t = 0; t < NumTenants; t++) begin : gen_tenant
    logic [ApriOccW-1:0] surplus;

    always_comb begin
      surplus = '0;
      for (int unsigned k = 0; k < ApriBufElems; k++) begin
        logic [ApriSlotW-1:0] offset;
        offset = ApriSlotW'(k) - cons_slot_q[t];
        if (ApriOccW'(offset) < pend_q[t] && (tag_older(
                meta_q[t][k].tag, cons_tag_i[t]
            ) || (meta_q[t][k].tag == cons_tag_i[t] && meta_q[t][k].index < cons_index_i[t]))) begin
          surplus += 1'b1;
        end
      end
    end

    // pointers and counts of the unit buffer agree, and it never overflows or underflows
    assert property (@(posedge clk) disable iff (!rst_n)
        held_q[t] <= ApriOccW'(ApriBufElems) && pend_q[t] <= held_q[t]);
    assert property (@(posedge clk) disable iff (!rst_n)
        ApriOccW'(ApriSlotW'(wr_slot_q[t] - cons_slot_q[t])) == pend_q[t] ||
        pend_q[t] == ApriOccW'(ApriBufElems));
    assert property (@(posedge clk) disable iff (!rst_n)
        ApriOccW'(ApriSlotW'(wr_slot_q[t] - head_slot_q[t])) == held_q[t] ||
        held_q[t] == ApriOccW'(ApriBufElems));
    assert property (@(posedge clk) disable iff (!rst_n)
        complete && beat_tenant == spt_tenant_t'(t) && !flush_i[t] |->
        held_q[t] < ApriOccW'(ApriBufElems));
    assert property (@(posedge clk) disable iff (!rst_n)
        room_o[t] |-> held_q[t] < ApriOccW'(ApriBufElems));
    assert property (@(posedge clk) disable iff (!rst_n)
        consume_i[t] && !flush_i[t] |-> pend_q[t] != '0);
    assert property (@(posedge clk) disable iff (!rst_n) release_o[t] |-> held_q[t] != '0);

    // a unit is either paired or passed over, never both in one cycle
    assert property (@(posedge clk) disable iff (!rst_n)
        consume_i[t] && !flush_i[t] |-> surplus == '0);

    // a release comes only from a unit read or passed over, and no release during a reset
    assert property (@(posedge clk) disable iff (!rst_n)
        release_o[t] |-> !flush_i[t] && (held_q[t] != pend_q[t] || consume_i[t]));
  end

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(take_o | drop_o));
  assert property (@(posedge clk) disable iff (!rst_n) (take_o & drop_o) == '0);

  if (!Reduced) begin : gen_array
    logic [NumTenants-1:0] room_prev_q;

    always_ff @(posedge clk) begin
      room_prev_q <= room_o;
    end

    // A unit is read only after its write, where the reduced build bypasses the write. Every
    // beat-0 read of the rotation also reads the RAM, and an unflagged element's block is dropped
    // by keep_q, so only a kept read must miss the slot being written.
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_en_i && rd_keep_i && write_valid_q |-> rd_addr != {write_tenant_q, write_slot_q});

    // a registered beat is judged on the bit of its arrival cycle
    assert property (@(posedge clk) disable iff (!rst_n)
        handle |-> beat_room == room_prev_q[beat_tenant]);
  end

endmodule

bind spt_ingress_apri spt_ingress_apri_checker #(.Reduced(Reduced)) u_spt_ingress_apri_checker (.*);
