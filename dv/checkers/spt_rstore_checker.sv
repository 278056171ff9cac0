module spt_rstore_checker
  import spt_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [NumTenants-1:0] flush,

    input logic                                        slot_wr_en,
    input spt_tenant_t                                 slot_wr_tenant,
    input logic           [    RSlotW-1:0]             slot_wr_slot,
    input logic           [           3:0]             slot_wr_beat,
    input logic                                        slot_commit_valid,
    input spt_tenant_t                                 slot_commit_tenant,
    input spt_slot_meta_t                              slot_commit_meta,
    input logic           [NumTenants-1:0][RSlotW-1:0] slot_wptr,
    input logic           [NumTenants-1:0][RSlotW-1:0] slot_rptr,
    input logic           [NumTenants-1:0][  RSlotW:0] slot_count,
    input logic           [NumTenants-1:0]             slot_free,
    input logic           [NumTenants-1:0]             slot_avail,

    input logic                                             vec_valid,
    input spt_tenant_t                                      vec_tenant,
    input logic        [      NumTenants-1:0][  VecFifoW:0] vq_count,
    input logic        [      NumTenants-1:0]               vq_pop,
    input logic        [      NumTenants-1:0][  RSlotW+1:0] head_side,
    input logic        [      NumTenants-1:0][VecFifoW-1:0] vq_wptr,
    input logic        [      NumTenants-1:0][VecFifoW-1:0] vq_rptr,
    input logic                                             vec_ren,
    input logic        [TenantW+VecFifoW-1:0]               vec_raddr,
    input logic        [      NumTenants-1:0]               vec_credit,

    input logic           [NumTenants-1:0] head_valid,
    input spt_slot_meta_t [NumTenants-1:0] head_meta,
    input logic           [NumTenants-1:0] release_take,
    input logic                            issue_valid,
    input spt_tenant_t                     issue_tenant,
    input logic                            issue_ready,
    input logic                            issue_take,
    input logic                            load_free_valid,
    input spt_tenant_t                     load_free_tenant,
    input logic           [NumTenants-1:0] load_busy,
    input logic           [NumTenants-1:0] flush_done
);

  // the directed credit test collects every rewrite of an issued entry
  import "DPI-C" function void spt_vec_entry_rewritten(
    input int tenant,
    input int read_wait,
    input int rewrite_gap,
    input bit writer_starved
  );

  // an issue can land a cycle before an 8-layer element starts its load, and waits for all its beats
  // and the gap cycle before an element for the same engine. A flagged element ahead adds its two
  // a-priori words.
  localparam int unsigned MaxReadWait = int'(elem_load_beats(LayerCountW'(MaxLayers), 1'b1)) + 2;
  localparam int unsigned UnflaggedReadWait = int'(load_beats(LayerCountW'(MaxLayers))) + 2;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // slot records written only into the free slot at the ring's write end
  a_slot_wr_target :
  assert property (slot_wr_en && !flush[slot_wr_tenant] |->
                   slot_wr_beat < 4'd11 && slot_wr_slot == slot_wptr[slot_wr_tenant] &&
                   slot_count[slot_wr_tenant] < (RSlotW + 1)'(RSlots))
  else
    $error(
        "slot write t%0d slot %0d beat %0d wptr %0d count %0d",
        slot_wr_tenant,
        slot_wr_slot,
        slot_wr_beat,
        slot_wptr[slot_wr_tenant],
        slot_count[slot_wr_tenant]
    );
  a_slot_commit_room :
  assert property (slot_commit_valid && !flush[slot_commit_tenant] |->
                   slot_count[slot_commit_tenant] < (RSlotW + 1)'(RSlots));

  // what each slot was committed with
  logic           [NumTenants-1:0][RSlots-1:0] committed_q;
  spt_slot_meta_t                              committed_meta_q[NumTenants][RSlots];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NumTenants; t++) begin
        if (flush[t]) begin
          committed_q[t] <= '0;
        end else if (slot_commit_valid && slot_commit_tenant == spt_tenant_t'(t)) begin
          committed_q[t][slot_wptr[t]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (slot_commit_valid && !flush[slot_commit_tenant]) begin
      committed_meta_q[slot_commit_tenant][slot_wptr[slot_commit_tenant]] <= slot_commit_meta;
    end
  end

  // vector queue
  a_vec_room :
  assert property (vec_valid && !flush[vec_tenant] |->
                   vq_count[vec_tenant] < (VecFifoW + 1)'(VecFifoDepth));

  // an issued entry is read before its place is written again
  logic [NumTenants-1:0][VecFifoDepth-1:0] unread_q;
  logic [NumTenants-1:0][VecFifoDepth-1:0] read_q;
  logic [NumTenants-1:0][VecFifoDepth-1:0] starved_q;
  longint unsigned cycle_q;
  longint unsigned issue_cycle_q[NumTenants][VecFifoDepth];
  longint unsigned read_cycle_q[NumTenants][VecFifoDepth];
  logic [NumTenants-1:0][VecFifoW:0] held_q;
  spt_tenant_t read_tenant;
  logic [VecFifoW-1:0] read_entry;

  assign read_tenant = spt_tenant_t'(vec_raddr[TenantW+VecFifoW-1-:TenantW]);
  assign read_entry  = vec_raddr[VecFifoW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unread_q  <= '0;
      read_q    <= '0;
      starved_q <= '0;
      held_q    <= '0;
      cycle_q   <= 0;
    end else begin
      cycle_q <= cycle_q + 1;
      for (int unsigned t = 0; t < NumTenants; t++) begin
        logic write;
        write = vec_valid && vec_tenant == spt_tenant_t'(t);
        if (flush[t]) begin
          held_q[t] <= '0;
        end else begin
          held_q[t] <= held_q[t] + (VecFifoW + 1)'(write) - (VecFifoW + 1)'(vec_credit[t]);
        end
        for (int unsigned e = 0; e < VecFifoDepth; e++) begin
          if (flush[t]) begin
            unread_q[t][e] <= 1'b0;
            read_q[t][e]   <= 1'b0;
          end else if (issue_take && issue_tenant == spt_tenant_t'(t) &&
                       vq_rptr[t] == VecFifoW'(e)) begin
            unread_q[t][e] <= 1'b1;
            read_q[t][e]   <= 1'b0;
          end else if (vec_ren && read_tenant == spt_tenant_t'(t) && read_entry == VecFifoW'(e)) begin
            unread_q[t][e]  <= 1'b0;
            read_q[t][e]    <= unread_q[t][e];
            starved_q[t][e] <= held_q[t] == (VecFifoW + 1)'(VecFifoDepth);
          end else if (write && vq_wptr[t] == VecFifoW'(e)) begin
            read_q[t][e] <= 1'b0;
          end
        end
      end
    end
  end

  // issue and read times of each entry, and the report of each rewrite after a read
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (issue_take) begin
        issue_cycle_q[issue_tenant][vq_rptr[issue_tenant]] <= cycle_q;
      end
      if (vec_ren) begin
        read_cycle_q[read_tenant][read_entry] <= cycle_q;
      end
      if (vec_valid && !flush[vec_tenant] && read_q[vec_tenant][vq_wptr[vec_tenant]]) begin
        spt_vec_entry_rewritten(int'(vec_tenant),
                                int'(read_cycle_q[vec_tenant][vq_wptr[vec_tenant]] -
                                     issue_cycle_q[vec_tenant][vq_wptr[vec_tenant]]),
                                int'(cycle_q - read_cycle_q[vec_tenant][vq_wptr[vec_tenant]]),
                                starved_q[vec_tenant][vq_wptr[vec_tenant]]);
      end
    end
  end

  a_vec_read_before_rewrite :
  assert property (vec_valid && !flush[vec_tenant] |-> !unread_q[vec_tenant][vq_wptr[vec_tenant]]);

  // a writer holds one credit for every place that it has not written or that came back
  a_vec_credit_room :
  assert property (vec_valid && !flush[vec_tenant] |->
                   held_q[vec_tenant] < (VecFifoW + 1)'(VecFifoDepth));

  // the load reads an issued entry within the longest element ahead of it
  a_vec_read_wait :
  assert property (vec_ren && unread_q[read_tenant][read_entry] |->
                   cycle_q - issue_cycle_q[read_tenant][read_entry] <= longint'(MaxReadWait));

  // scheduler handshake
  a_issue_head :
  assert property (issue_valid && issue_ready |-> issue_take);
  a_issue_valid_head :
  assert property (issue_valid |-> head_valid[issue_tenant]);

  for (genvar t = 0; t < NumTenants; t++) begin : gen_tenant
    logic [RSlotW-1:0] head_slot;
    logic [RSlotW-1:0] head_age;
    assign head_slot = head_side[t][RSlotW:1];
    assign head_age  = head_slot - slot_rptr[t];

    a_slot_count_range :
    assert property (slot_count[t] <= (RSlotW + 1)'(RSlots));
    a_vq_count_range :
    assert property (vq_count[t] <= (VecFifoW + 1)'(VecFifoDepth));
    a_pop_nonempty :
    assert property (vq_pop[t] |-> vq_count[t] != '0);
    a_credit_written :
    assert property (vec_credit[t] && !flush[t] |-> held_q[t] != '0);
    a_free_allocated :
    assert property (slot_free[t] && !flush[t] |-> slot_count[t] != '0);

    // every queued entry points into the allocated part of the ring
    a_head_slot_allocated :
    assert property (vq_count[t] != '0 && !flush[t] |-> (RSlotW + 1)'(head_age) < slot_count[t]);
    a_release_oldest :
    assert property (release_take[t] |-> head_slot == slot_rptr[t] && !load_busy[t]);
    a_release_not_loading :
    assert property (!(release_take[t] && load_free_valid && load_free_tenant == spt_tenant_t'(t)));
    a_head_release_hidden :
    assert property (release_take[t] |-> !head_valid[t]);

    // The head's slot bookkeeping, its a-priori bit among it, is also driven for an empty queue or
    // a release at the head, from an unwritten or freed entry. The scheduler and the load read it
    // only with head_valid, and then it is what the slot was committed with.
    a_head_meta_committed :
    assert property (head_valid[t] |-> committed_q[t][head_slot] &&
                     head_meta[t] == committed_meta_q[t][head_slot]);

    a_avail :
    assert property (slot_avail[t] |-> slot_count[t] < (RSlotW + 1)'(RSlots) && !flush[t]);
    a_done_after_flush :
    assert property (flush_done[t] |-> $past(flush[t]));
    a_no_head_in_flush :
    assert property (flush[t] |-> !head_valid[t] && !release_take[t]);
  end

  c_release_taken :
  cover property (|release_take);
  c_vec_read_held :
  cover property (vec_ren && unread_q[read_tenant][read_entry] &&
                  held_q[read_tenant] == (VecFifoW + 1)'(VecFifoDepth) &&
                  cycle_q - issue_cycle_q[read_tenant][read_entry] == longint'(UnflaggedReadWait));
  c_vec_read_held_flagged :
  cover property (vec_ren && unread_q[read_tenant][read_entry] &&
                  cycle_q - issue_cycle_q[read_tenant][read_entry] == longint'(MaxReadWait));
  c_slots_full :
  cover property (slot_count[0] == (RSlotW + 1)'(RSlots));

endmodule

bind spt_rstore spt_rstore_checker u_spt_rstore_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .flush             (cfg_i.tenant_flush),
    .slot_wr_en        (fe_sto_slot_wr_en_i),
    .slot_wr_tenant    (fe_sto_slot_wr_tenant_i),
    .slot_wr_slot      (fe_sto_slot_wr_slot_i),
    .slot_wr_beat      (fe_sto_slot_wr_beat_i),
    .slot_commit_valid (fe_sto_slot_commit_i),
    .slot_commit_tenant(fe_sto_slot_commit_tenant_i),
    .slot_commit_meta  (fe_sto_slot_commit_meta_i),
    .slot_wptr         (slot_wptr_q),
    .slot_rptr         (slot_rptr_q),
    .slot_count        (slot_count_q),
    .slot_free         (slot_free),
    .slot_avail        (sto_slot_avail_o),
    .vec_valid         (fe_sto_vec_valid_i),
    .vec_tenant        (fe_sto_vec_tenant_i),
    .vq_count          (vq_count_q),
    .vq_pop            (vq_pop),
    .head_side         (head_side),
    .vq_wptr           (vq_wptr_q),
    .vq_rptr           (vq_rptr_q),
    .vec_ren           (vec_ren),
    .vec_raddr         (vec_raddr),
    .vec_credit        (sto_vec_pop_o),
    .head_valid        (sto_sch_head_valid_o),
    .head_meta         (sto_sch_head_meta_o),
    .release_take      (release_take),
    .issue_valid       (sch_sto_issue_valid_i),
    .issue_tenant      (sch_sto_issue_tenant_i),
    .issue_ready       (sto_sch_issue_ready_o),
    .issue_take        (issue_take),
    .load_free_valid   (load_free_valid),
    .load_free_tenant  (load_free_tenant),
    .load_busy         (load_busy),
    .flush_done        (sto_csr_flush_done_o)
);
