module spt_rot_checker
  import spt_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [NumTenants-1:0] flush,

    input logic                                               q_wr_en,
    input spt_tenant_t                                        q_wr_tenant,
    input logic           [     QBufW-1:0]                    q_wr_buf,
    input logic                                               q_commit,
    input spt_tenant_t                                        q_commit_tenant,
    input spt_qbuf_meta_t                                     q_commit_meta,
    input logic           [NumTenants-1:0]                    qbuf_free,
    input logic           [NumTenants-1:0][QBuffers-1:0][1:0] qbuf_state,
    input logic           [NumTenants-1:0][   QBufW-1:0]      qbuf_wptr,
    input logic           [NumTenants-1:0][   QBufW-1:0]      qbuf_dptr,
    input logic           [NumTenants-1:0][   QBufW-1:0]      qbuf_fptr,
    input logic           [NumTenants-1:0][  VecFifoW:0]      credit,
    input logic           [NumTenants-1:0][         3:0]      inflight,

    input logic          [NumTenants-1:0] elem_valid,
    input spt_ing_elem_t [NumTenants-1:0] elem,
    input logic          [NumTenants-1:0] head_stale,
    input logic          [NumTenants-1:0] head_done,
    input logic          [NumTenants-1:0] head_match,
    input logic          [NumTenants-1:0] want_release,
    input logic          [NumTenants-1:0] want_load,
    input logic                           gnt_valid,
    input spt_tenant_t                    gnt_tenant,
    input logic                           decide_load,
    input logic                           load_active,
    input spt_tenant_t                    load_tenant,

    input logic                         ant_rd_en,
    input spt_tenant_t                  ant_rd_tenant,
    input logic        [           1:0] ant_rd_beat,
    input logic        [NumTenants-1:0] elem_pop,
    input logic                         ybuf_free,

    input logic        [           2:0] token_count,
    input logic                         token_pop,
    input logic                         step_free,
    input spt_tenant_t                  step_tenant,
    input logic        [     QBufW-1:0] step_qbuf,
    input logic        [NumTenants-1:0] retire,

    input logic                            vec_valid,
    input spt_tenant_t                     vec_tenant,
    input spt_vec_entry_t                  vec_entry,
    input logic           [NumTenants-1:0] vec_pop,
    input logic           [NumTenants-1:0] flush_done
);

  localparam logic [1:0] StateEmpty = 2'd0;
  localparam logic [1:0] StateFull = 2'd1;
  localparam logic [1:0] StateConsumed = 2'd2;
  localparam int unsigned TokenDepth = 4;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // store places written and not yet given back
  logic [NumTenants-1:0][VecFifoW:0] held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NumTenants; t++) begin
        logic write;
        write = vec_valid && vec_tenant == spt_tenant_t'(t);
        if (flush[t]) begin
          held_q[t] <= '0;
        end else begin
          held_q[t] <= held_q[t] + (VecFifoW + 1)'(write) - (VecFifoW + 1)'(vec_pop[t]);
        end
      end
    end
  end

  a_vec_place_free :
  assert property (vec_valid && !flush[vec_tenant] |->
                   held_q[vec_tenant] < (VecFifoW + 1)'(VecFifoDepth));

  // q buffer ring
  a_commit_into_empty :
  assert property (q_commit && !flush[q_commit_tenant] |->
                   qbuf_state[q_commit_tenant][qbuf_wptr[q_commit_tenant]] == StateEmpty);
  a_write_at_wptr :
  assert property (q_wr_en && !flush[q_wr_tenant] |->
                   q_wr_buf == qbuf_wptr[q_wr_tenant] &&
                   qbuf_state[q_wr_tenant][q_wr_buf] == StateEmpty)
  else
    $error(
        "q write t%0d buf %0d wptr %0d state %0d",
        q_wr_tenant,
        q_wr_buf,
        qbuf_wptr[q_wr_tenant],
        qbuf_state[q_wr_tenant][q_wr_buf]
    );
  a_commit_layers :
  assert property (q_commit |-> q_commit_meta.layers inside {[1 : MaxLayers]});
  a_free_consumed :
  assert property (step_free && !flush[step_tenant] |->
                   step_qbuf == qbuf_fptr[step_tenant] &&
                   qbuf_state[step_tenant][qbuf_fptr[step_tenant]] == StateConsumed);
  a_free_pulse_follows :
  assert property (step_free && !flush[step_tenant] |=> qbuf_free[$past(step_tenant)]);

  for (genvar t = 0; t < NumTenants; t++) begin : gen_tenant
    logic head_full;
    assign head_full = qbuf_state[t][qbuf_dptr[t]] == StateFull;

    // an accepted element never finds a q buffer of a later group
    a_no_newer_buffer :
    assert property (elem_valid[t] && head_full && !flush[t] &&
                     !(load_active && load_tenant == spt_tenant_t'(t)) |->
                     head_stale[t] || head_match[t])
    else
      $error(
          "t%0d element tag %0d group %0d meets buffer %0d",
          t,
          elem[t].elem.tag,
          elem[t].group,
          qbuf_dptr[t]
      );
    // the ingress never reports a job done while one of its elements is offered
    a_done_not_offered :
    assert property (elem_valid[t] && !flush[t] |-> !head_done[t] || !head_match[t]);

    // head_stale and head_match compare the ingress element even while it is not offered, and
    // then its fields are unwritten or stale. A grant and its charge may rest on them only while
    // the element is offered.
    a_grant_offered :
    assert property (gnt_valid && gnt_tenant == spt_tenant_t'(t) && !head_done[t] |->
                     elem_valid[t]);
    for (genvar b = 0; b < QBuffers; b++) begin : gen_buffer
      a_buffer_state_known :
      assert property (qbuf_state[t][b] != 2'd3);
    end

    // with a full ring every pointer value names a buffer
    if (QBuffers < (1 << QBufW)) begin : gen_pointer_range
      a_pointer_range :
      assert property (qbuf_wptr[t] < QBufW'(QBuffers) && qbuf_dptr[t] < QBufW'(QBuffers) &&
                       qbuf_fptr[t] < QBufW'(QBuffers));
    end

    // head element held until popped
    a_head_stable :
    assert property (elem_valid[t] && !elem_pop[t] && !flush[t] |=>
                     flush[t] || (elem_valid[t] && $stable(
        elem[t]
    )));
    a_pop_valid :
    assert property (elem_pop[t] |-> elem_valid[t]);

    // vector credits
    a_credit_range :
    assert property (credit[t] <= (VecFifoW + 1)'(VecFifoDepth));
    a_credit_return :
    assert property (vec_pop[t] && !flush[t] |-> credit[t] < (VecFifoW + 1)'(VecFifoDepth));
    a_inflight_retire :
    assert property (retire[t] |-> inflight[t] != '0);

    // flush
    a_done_after_flush :
    assert property (flush_done[t] |-> $past(flush[t]));
    a_done_idle :
    assert property (flush_done[t] && flush[t] |-> inflight[t] == '0);
    a_no_pop_in_flush :
    assert property (flush[t] && $past(flush[t]) |-> !elem_pop[t] && !qbuf_free[t]);
  end

  // arbitration and load stage
  a_grant_requested :
  assert property (gnt_valid |-> want_release[gnt_tenant] || want_load[gnt_tenant]);
  a_grant_exclusive :
  assert property ((want_release & want_load) == '0);
  a_ybuf_free :
  assert property (decide_load |-> ybuf_free);
  // a grant to the tenant whose beat 0 is read ahead takes that read, any other starts next cycle
  a_beat0_ahead :
  assert property (decide_load && !load_active && gnt_tenant == load_tenant |->
                   ant_rd_en && ant_rd_beat == 2'd0 && ant_rd_tenant == gnt_tenant);
  a_beat0_after_decide :
  assert property (decide_load && (load_active || gnt_tenant != load_tenant) |=>
                   load_active && ant_rd_beat == 2'd0 && ant_rd_tenant == $past(
      gnt_tenant
  ));
  a_beats_consecutive :
  assert property (load_active && ant_rd_beat != 2'd3 |=> load_active && ant_rd_beat == $past(
      ant_rd_beat
  ) + 2'd1 && ant_rd_tenant == $past(
      ant_rd_tenant
  ) && (ant_rd_en || flush[ant_rd_tenant]));
  a_read_ahead_beat0 :
  assert property (ant_rd_en && !load_active |-> ant_rd_beat == 2'd0);
  a_read_shown :
  assert property (ant_rd_en |-> elem_valid[ant_rd_tenant] && !flush[ant_rd_tenant]);
  a_load_no_overlap :
  assert property (decide_load |-> !load_active || ant_rd_beat == 2'd3);
  a_pop_with_last_beat :
  assert property (|elem_pop |-> $onehot(
      elem_pop
  ) && ant_rd_en && ant_rd_beat == 2'd3 && elem_pop[ant_rd_tenant]);

  // token queue
  a_token_no_overflow :
  assert property (gnt_valid |-> token_count < 3'(TokenDepth));
  a_token_no_underflow :
  assert property (token_pop |-> token_count != '0);

  // vector entries
  a_vec_release_empty :
  assert property (vec_valid && vec_entry.kind == VecKindRelease |-> vec_entry.vec == '0 &&
                   vec_entry.slot_last_use);

  c_last_buffer :
  cover property (q_commit && !flush[q_commit_tenant] &&
                  qbuf_wptr[q_commit_tenant] == QBufW'(QBuffers - 1));
  c_release :
  cover property (vec_valid && vec_entry.kind == VecKindRelease);
  c_release_done :
  cover property (gnt_valid && head_done[gnt_tenant] && !elem_valid[gnt_tenant]);
  c_last_use :
  cover property (vec_valid && vec_entry.kind == VecKindVector && vec_entry.slot_last_use);
  c_back_to_back_loads :
  cover property (decide_load ##4 decide_load);
  c_load_ahead :
  cover property (decide_load && !load_active && gnt_tenant == load_tenant);
  c_load_on_pop :
  cover property (decide_load && load_active);
  c_read_ahead_dropped :
  cover property (ant_rd_en && !load_active && !(decide_load && gnt_tenant == load_tenant));

endmodule

bind spt_rot spt_rot_checker u_spt_rot_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .flush          (cfg_i.tenant_flush),
    .q_wr_en        (qrd_rot_q_wr_en_i),
    .q_wr_tenant    (qrd_rot_q_wr_tenant_i),
    .q_wr_buf       (qrd_rot_q_wr_buf_i),
    .q_commit       (qrd_rot_q_commit_i),
    .q_commit_tenant(qrd_rot_q_commit_tenant_i),
    .q_commit_meta  (qrd_rot_q_commit_meta_i),
    .qbuf_free      (rot_qrd_qbuf_free_o),
    .qbuf_state     (qbuf_state_q),
    .qbuf_wptr      (qbuf_wptr_q),
    .qbuf_dptr      (qbuf_dptr_q),
    .qbuf_fptr      (qbuf_fptr_q),
    .credit         (credit_q),
    .inflight       (inflight_q),
    .elem_valid     (ing_rot_elem_valid_i),
    .elem           (ing_rot_elem_i),
    .head_stale     (head_stale),
    .head_done      (head_done),
    .head_match     (head_match),
    .want_release   (want_release),
    .want_load      (want_load),
    .gnt_valid      (gnt_valid),
    .gnt_tenant     (gnt_tenant),
    .decide_load    (decide_load),
    .load_active    (load_active_q),
    .load_tenant    (load_tenant_q),
    .ant_rd_en      (rot_ing_ant_rd_en_o),
    .ant_rd_tenant  (rot_ing_ant_rd_tenant_o),
    .ant_rd_beat    (rot_ing_ant_rd_beat_o),
    .elem_pop       (rot_ing_elem_pop_o),
    .ybuf_free      (ybuf_free),
    .token_count    (token_count_q),
    .token_pop      (token_pop),
    .step_free      (step_free),
    .step_tenant    (step_token_q.tenant),
    .step_qbuf      (step_token_q.qbuf),
    .retire         (retire),
    .vec_valid      (rot_sto_vec_valid_o),
    .vec_tenant     (rot_sto_vec_tenant_o),
    .vec_entry      (rot_sto_vec_entry_o),
    .vec_pop        (sto_vec_pop_i),
    .flush_done     (rot_csr_flush_done_o)
);
