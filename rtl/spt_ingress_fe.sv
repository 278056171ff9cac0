module spt_ingress_fe
  import spt_pkg::*;
  import spt_ingress_pkg::*;
(
    input  logic                                                            clk,
    input  logic                                                            rst_n,
    input  logic               [NumTenants-1:0]                             en_i,
    input  logic               [NumTenants-1:0]                             flush_i,
    input  logic               [   FeDataW-1:0]                             s_axis_fe_tdata_i,
    input  logic               [   InUserW-1:0]                             s_axis_fe_tuser_i,
    input  logic                                                            s_axis_fe_tlast_i,
    input  logic                                                            s_axis_fe_tvalid_i,
    output logic               [NumTenants-1:0]                             room_o,
    input  logic               [NumTenants-1:0]                             cur_valid_i,
    input  spt_tag_t           [NumTenants-1:0]                             cur_tag_i,
    input  spt_job_t           [NumTenants-1:0]                             cur_job_i,
    input  logic               [NumTenants-1:0]                             nxt_valid_i,
    input  spt_tag_t           [NumTenants-1:0]                             nxt_tag_i,
    input  spt_job_t           [NumTenants-1:0]                             nxt_job_i,
    output logic               [NumTenants-1:0]                             close_o,
    output logic               [NumTenants-1:0]                             close_next_o,
    output logic               [           1:0]                             rec_valid_o,
    output spt_ing_rec_t       [           1:0]                             rec_o,
    output logic               [NumTenants-1:0]                             drop_o,
    output logic               [NumTenants-1:0]                             elem_in_o,
    output logic                                                            row_wr_en_o,
    output spt_tenant_t                                                     row_wr_tenant_o,
    output logic               [    LayerW-1:0]                             row_wr_row_o,
    output logic               [   FeDataW-1:0]                             row_wr_data_o,
    output logic               [NumTenants-1:0]                             record_req_o,
    output logic               [NumTenants-1:0]                             record_cancel_o,
    output logic               [NumTenants-1:0][ MaxLayers-1:0][LayerW-1:0] record_perm_o,
    output logic               [NumTenants-1:0][     NvarW-1:0]             record_weight_o,
    input  logic               [NumTenants-1:0]                             record_done_i,
    input  logic               [    RSlotW-1:0]                             record_slot_i,
    input  logic               [NumTenants-1:0]                             sto_slot_avail_i,
    output logic                                                            ing_sto_vec_valid_o,
    output spt_tenant_t                                                     ing_sto_vec_tenant_o,
    output spt_vec_entry_t                                                  ing_sto_vec_entry_o,
    input  logic               [NumTenants-1:0]                             sto_vec_pop_i,
    input  spt_tag_t           [NumTenants-1:0]                             apri_pos_i,
    input  logic               [NumTenants-1:0]                             apri_closed_next_i,
    input  logic               [NumTenants-1:0][    CountW-1:0]             apri_units_next_i,
    input  logic               [NumTenants-1:0][  ApriOccW-1:0]             apri_pend_i,
    input  spt_ing_apri_meta_t [NumTenants-1:0]                             apri_head_meta_i,
    output logic               [NumTenants-1:0][ElemCountW-1:0]             apri_cons_index_o,
    output logic               [NumTenants-1:0]                             apri_consume_o,
    output logic                                                            apri_rd_en_o,
    output spt_tenant_t                                                     apri_rd_tenant_o,
    output logic               [NumTenants-1:0]                             idle_o
);

  localparam spt_fe_state_t Fresh = '{
      discard: 1'b0,
      phase: PhaseRecord,
      row: '0,
      elem: '0,
      elem_p1: 1,
      group_p1: 1
  };
  localparam logic [CreditW-1:0] CreditsAtReset = CreditW'(VecFifoDepth);

  spt_fe_state_t [NumTenants-1:0]                            state_q;
  logic          [NumTenants-1:0]                            room_q;
  logic          [NumTenants-1:0]                            record_pend_q;
  logic          [NumTenants-1:0]                            cancel_q;
  logic          [NumTenants-1:0][   RSlotW-1:0]             group_slot_q;
  logic          [NumTenants-1:0]                            release_pend_q;
  logic          [NumTenants-1:0][   RSlotW-1:0]             release_slot_q;
  logic          [NumTenants-1:0][  CreditW-1:0]             credit_q;
  logic          [NumTenants-1:0][MaxLayers-1:0][LayerW-1:0] perm_q;
  logic          [NumTenants-1:0][    NvarW-1:0]             weight_q;

  // record order must be a permutation of the layers
  function automatic logic perm_ok(logic [MaxLayers-1:0][LayerW-1:0] perm,
                                   logic [LayerCountW-1:0] layers);
    logic [MaxLayers-1:0] seen;
    logic [MaxLayers-1:0] want;
    seen = '0;
    want = '0;
    for (int unsigned k = 0; k < MaxLayers; k++) begin
      if (LayerCountW'(k) < layers) begin
        seen[perm[k]] = 1'b1;
        want[k] = 1'b1;
      end
    end
    return seen == want;
  endfunction

  // beat classification
  spt_tenant_t beat_tenant;
  spt_tag_t beat_tag;
  spt_ing_judge_t verdict;
  spt_fe_state_t state;
  spt_fe_state_t state_next;
  // verilator lint_off UNUSEDSIGNAL
  // the stream reads only the counts of its job
  spt_job_t job;
  // verilator lint_on UNUSEDSIGNAL
  spt_tag_t job_tag;
  logic handle;
  logic cut;
  logic cut_open;
  logic drop;
  logic unit_start;
  logic room_ok;
  logic row_write;
  logic record_complete;
  logic vec_write;
  logic vec_discard;
  logic vec_paired;
  logic last_of_job;
  logic last_of_group;
  logic closing;
  spt_fault_e close_fault;
  logic signed [SampleW-1:0] diagonal;
  logic capture;
  logic open_after;
  spt_vec_entry_t vec_entry;

  assign beat_tenant = s_axis_fe_tuser_i[InUserW-1:TagW];
  assign beat_tag = s_axis_fe_tuser_i[TagW-1:0];
  assign verdict = judge_beat(
      s_axis_fe_tvalid_i,
      en_i[beat_tenant] && !flush_i[beat_tenant],
      flush_i[beat_tenant],
      beat_tag,
      cur_valid_i[beat_tenant],
      cur_tag_i[beat_tenant],
      nxt_valid_i[beat_tenant],
      nxt_tag_i[beat_tenant]
  );

  always_comb begin
    state = state_q[beat_tenant];
    job = cur_job_i[beat_tenant];
    job_tag = cur_tag_i[beat_tenant];
    handle = verdict.handle;
    cut = verdict.cut;
    cut_open = 1'b0;
    drop = verdict.drop;
    rec_valid_o = '0;
    rec_o = '0;

    if (cut) begin
      cut_open = state.phase == PhaseVector;
      rec_valid_o[0] = 1'b1;
      rec_o[0] = '{
          tenant: beat_tenant,
          tag: job_tag,
          fault: FaultCut,
          rank: close_rank(job_tag, apri_pos_i[beat_tenant], '0, 1'b0),
          count: CountW'(state.elem)
      };
      state = Fresh;
      job = nxt_job_i[beat_tenant];
      job_tag = nxt_tag_i[beat_tenant];
    end

    // a cut is judged by the bit alone, its record waits for room at the commit
    unit_start = state.phase != PhaseRow;
    room_ok = room_q[beat_tenant];
    diagonal = s_axis_fe_tdata_i[32*state.row+:SampleW];
    last_of_job = state.elem_p1 == job.desc.elems;
    last_of_group = state.group_p1 == job.desc.group || last_of_job;

    // a vector of a flagged job reads the unit that waits first, or is discarded once the job has
    // closed on the a-priori stream without it
    vec_paired = apri_pend_i[beat_tenant] != '0 && apri_head_meta_i[beat_tenant].tag == job_tag;

    row_write = 1'b0;
    record_complete = 1'b0;
    vec_write = 1'b0;
    vec_discard = 1'b0;
    capture = 1'b0;
    closing = 1'b0;
    close_fault = FaultNone;
    state_next = state;
    if (handle) begin
      if (state.discard) begin
        if (s_axis_fe_tlast_i) begin
          closing = 1'b1;
        end
      end else if (unit_start && !room_ok) begin
        drop = 1'b1;
        closing = 1'b1;
        close_fault = FaultOverrun;
      end else begin
        unique case (state.phase)
          PhaseRecord: begin
            if (!perm_ok(s_axis_fe_tdata_i[MaxLayers*LayerW-1:0], job.desc.layers)) begin
              closing = 1'b1;
              close_fault = FaultFormat;
            end else if (s_axis_fe_tlast_i) begin
              closing = 1'b1;
              close_fault = FaultEarlyLast;
            end else begin
              capture = 1'b1;
              state_next.phase = PhaseRow;
              state_next.row = '0;
            end
          end
          PhaseRow: begin
            if (diagonal <= 0) begin
              closing = 1'b1;
              close_fault = FaultFormat;
            end else begin
              row_write = 1'b1;
              if (s_axis_fe_tlast_i) begin
                closing = 1'b1;
                close_fault = FaultEarlyLast;
              end else if ({1'b0, state.row} + 1'b1 == job.desc.layers) begin
                record_complete = 1'b1;
                state_next.phase = PhaseVector;
                state_next.group_p1 = ElemCountW'(1);
              end else begin
                state_next.row = state.row + 1'b1;
              end
            end
          end
          default: begin
            vec_discard = job.desc.apri && tag_older(job_tag, apri_pos_i[beat_tenant]) &&
                !vec_paired;
            vec_write = !vec_discard;
            state_next.elem = state.elem_p1;
            state_next.elem_p1 = state.elem_p1 + 1'b1;
            if (last_of_group) begin
              state_next.phase = PhaseRecord;
            end else begin
              state_next.group_p1 = state.group_p1 + 1'b1;
            end
            if (last_of_job) begin
              closing = 1'b1;
              close_fault = s_axis_fe_tlast_i ? FaultNone : FaultLateLast;
            end else if (s_axis_fe_tlast_i) begin
              closing = 1'b1;
              close_fault = FaultEarlyLast;
            end
            if (vec_discard) begin
              state_next.phase   = PhaseRecord;
              state_next.discard = 1'b1;
            end
          end
        endcase
      end
    end

    open_after = closing && state_next.phase == PhaseVector;
    if (closing) begin
      rec_valid_o[cut] = 1'b1;
      rec_o[cut] = '{
          tenant: beat_tenant,
          tag: job_tag,
          fault: close_fault,
          rank: close_rank(job_tag, apri_pos_i[beat_tenant], '0, 1'b0),
          count: CountW'(state_next.elem)
      };
      state_next = Fresh;
    end

    vec_entry = '0;
    vec_entry.kind = VecKindVector;
    vec_entry.slot = group_slot_q[beat_tenant];
    vec_entry.slot_last_use = last_of_group;
    vec_entry.elem = '{tag: job_tag, index: state.elem, last_of_job: last_of_job};
    for (int unsigned k = 0; k < MaxLayers; k++) begin
      if (LayerCountW'(k) < job.desc.layers) begin
        vec_entry.vec[k] = {
          VecW'($signed(s_axis_fe_tdata_i[32*k+16+:SampleW])) <<< 4,
          VecW'($signed(s_axis_fe_tdata_i[32*k+:SampleW])) <<< 4
        };
      end
    end
  end

  always_comb begin
    close_o = '0;
    close_next_o = '0;
    drop_o = '0;
    close_o[beat_tenant] = cut || closing;
    close_next_o[beat_tenant] = cut && closing;
    drop_o[beat_tenant] = drop;
  end

  assign apri_rd_en_o = vec_write && job.desc.apri && vec_paired;
  assign apri_rd_tenant_o = beat_tenant;

  assign row_wr_en_o = row_write;
  assign row_wr_tenant_o = beat_tenant;
  assign row_wr_row_o = state.row;
  assign row_wr_data_o = s_axis_fe_tdata_i;

  // vector queue writes, releases fill the idle cycles
  logic release_found;
  spt_tenant_t release_tenant;
  logic vec_valid_q;
  spt_tenant_t vec_tenant_q;
  spt_vec_entry_t vec_entry_q;

  always_comb begin
    release_found  = 1'b0;
    release_tenant = '0;
    for (int t = NumTenants - 1; t >= 0; t--) begin
      if (release_pend_q[t] && !flush_i[t]) begin
        release_found  = 1'b1;
        release_tenant = spt_tenant_t'(t);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_valid_q <= 1'b0;
    end else begin
      vec_valid_q <= vec_write || release_found;
    end
  end

  always_ff @(posedge clk) begin
    if (vec_write) begin
      vec_tenant_q <= beat_tenant;
      vec_entry_q  <= vec_entry;
    end else if (release_found) begin
      vec_tenant_q <= release_tenant;
      vec_entry_q <= '{
          kind: VecKindRelease,
          slot: release_slot_q[release_tenant],
          slot_last_use: 1'b0,
          elem: '0,
          vec: '0
      };
    end
  end

  assign ing_sto_vec_valid_o  = vec_valid_q && !flush_i[vec_tenant_q];
  assign ing_sto_vec_tenant_o = vec_tenant_q;
  assign ing_sto_vec_entry_o  = vec_entry_q;

  for (genvar t = 0; t < NumTenants; t++) begin : gen_tenant

    logic                        here;
    logic                        release_write;
    logic                        release_set;
    logic                        cancel_set;
    spt_fe_state_t               after;
    logic                        record_pend_next;
    logic                        release_pend_next;
    logic          [CreditW-1:0] credit_next;
    logic                        next_last;
    logic                        room_next;
    logic                        commit_ok;
    logic                        apri_ok;

    assign here = beat_tenant == spt_tenant_t'(t);
    assign release_write = release_found && !vec_write && release_tenant == spt_tenant_t'(t);

    // A closed group gives back its slot, or drops its record before the commit. A record done in
    // the cycle of the close has already committed, so its slot is released.
    assign release_set = here && ((cut && cut_open) || open_after || vec_discard) &&
        (!record_pend_q[t] || record_done_i[t]);
    assign cancel_set = here && ((cut && cut_open) || open_after || vec_discard) &&
        record_pend_q[t] && !record_done_i[t];

    assign after = here && handle ? state_next : state_q[t];
    assign record_pend_next = (record_pend_q[t] && !record_done_i[t]) || (here && record_complete);
    assign release_pend_next = (release_pend_q[t] && !release_write) || release_set;
    assign credit_next = credit_q[t] - CreditW'(here && vec_write) - CreditW'(release_write) +
        CreditW'(sto_vec_pop_i[t]);
    assign next_last = after.group_p1 == cur_job_i[t].desc.group ||
        after.elem_p1 == cur_job_i[t].desc.elems;

    // a vector of a flagged job open on the a-priori stream waits for its unit
    assign apri_ok = !cur_job_i[t].desc.apri || apri_closed_next_i[t] ||
        apri_units_next_i[t] > CountW'(after.elem);

    always_comb begin
      room_next = 1'b0;
      if (!record_pend_next && !release_pend_next) begin
        unique case (after.phase)
          PhaseVector:
          room_next = credit_next >= (next_last ? CreditW'(1) : CreditW'(2)) && apri_ok;
          // in a record's rows only a beat of the next job can start a unit, and it drops the rows
          default: room_next = sto_slot_avail_i[t] && credit_next != '0;
        endcase
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[t]        <= Fresh;
        room_q[t]         <= 1'b0;
        record_pend_q[t]  <= 1'b0;
        cancel_q[t]       <= 1'b0;
        group_slot_q[t]   <= '0;
        release_pend_q[t] <= 1'b0;
        release_slot_q[t] <= '0;
        credit_q[t]       <= CreditsAtReset;
      end else if (flush_i[t]) begin
        state_q[t]        <= Fresh;
        room_q[t]         <= 1'b0;
        record_pend_q[t]  <= 1'b0;
        cancel_q[t]       <= 1'b0;
        release_pend_q[t] <= 1'b0;
        credit_q[t]       <= CreditsAtReset;
      end else begin
        state_q[t] <= after;
        room_q[t] <= room_next;
        record_pend_q[t] <= record_pend_next;
        release_pend_q[t] <= release_pend_next;
        credit_q[t] <= credit_next;
        if (record_done_i[t]) begin
          cancel_q[t] <= 1'b0;
          group_slot_q[t] <= record_slot_i;
        end else if (cancel_set) begin
          cancel_q[t] <= 1'b1;
        end
        if (release_set) begin
          release_slot_q[t] <= record_done_i[t] ? record_slot_i : group_slot_q[t];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (here && capture) begin
        perm_q[t]   <= s_axis_fe_tdata_i[MaxLayers*LayerW-1:0];
        weight_q[t] <= s_axis_fe_tdata_i[32+:NvarW];
      end
    end

    // a record commits only with a free slot and the reserve credit of its group's release
    assign commit_ok = sto_slot_avail_i[t] && credit_q[t] != '0 && !release_pend_q[t];
    assign record_req_o[t] = record_pend_q[t] && (commit_ok || cancel_q[t]) && !flush_i[t];
    assign record_cancel_o[t] = cancel_q[t] || cancel_set || flush_i[t];
    assign record_perm_o[t] = perm_q[t];
    assign record_weight_o[t] = weight_q[t];
    assign elem_in_o[t] = here && vec_write;
    assign apri_cons_index_o[t] = state_q[t].elem;
    assign apri_consume_o[t] = here && vec_write && job.desc.apri && vec_paired;
    assign idle_o[t] = !record_pend_q[t] && !release_pend_q[t] &&
        !(vec_valid_q && vec_tenant_q == spt_tenant_t'(t));

  end

  assign room_o = room_q;

endmodule
