module spt_ingress_ant_stream
  import spt_pkg::*;
  import spt_ingress_pkg::*;
(
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic               [NumTenants-1:0]                 en_i,
    input  logic               [NumTenants-1:0]                 flush_i,
    input  logic               [  AntDataW-1:0]                 s_axis_ant_tdata_i,
    input  logic               [   InUserW-1:0]                 s_axis_ant_tuser_i,
    input  logic                                                s_axis_ant_tlast_i,
    input  logic                                                s_axis_ant_tvalid_i,
    output logic               [NumTenants-1:0]                 room_o,
    input  logic               [NumTenants-1:0]                 cur_valid_i,
    input  spt_tag_t           [NumTenants-1:0]                 cur_tag_i,
    input  spt_job_t           [NumTenants-1:0]                 cur_job_i,
    input  logic               [NumTenants-1:0]                 nxt_valid_i,
    input  spt_tag_t           [NumTenants-1:0]                 nxt_tag_i,
    input  spt_job_t           [NumTenants-1:0]                 nxt_job_i,
    input  spt_tag_t           [NumTenants-1:0]                 pos_i,
    input  spt_tag_t           [           1:0][NumTenants-1:0] other_pos_i,
    output logic               [NumTenants-1:0]                 close_o,
    output logic               [NumTenants-1:0]                 close_next_o,
    output logic               [           1:0]                 rec_valid_o,
    output spt_ing_rec_t       [           1:0]                 rec_o,
    output logic               [NumTenants-1:0]                 drop_o,
    input  logic               [NumTenants-1:0]                 chan_live_valid_i,
    input  spt_tag_t           [NumTenants-1:0]                 chan_live_tag_i,
    input  logic               [NumTenants-1:0][    CountW-1:0] chan_live_count_i,
    input  spt_tag_t           [NumTenants-1:0]                 chan_closed_pos_i,
    input  logic                                                chan_rec_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // the table keeps only the tag and count of a channel close
    input  spt_ing_rec_t                                        chan_rec_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                                chan_cover_valid_i,
    input  spt_ing_cover_t                                      chan_cover_i,
    output logic               [NumTenants-1:0]                 lookup_req_o,
    output spt_tag_t           [NumTenants-1:0]                 lookup_tag_o,
    input  logic               [NumTenants-1:0]                 lookup_take_i,
    input  logic                                                lookup_valid_i,
    input  spt_tenant_t                                         lookup_tenant_i,
    input  spt_tag_t                                            lookup_tag_i,
    input  logic               [    CountW-1:0]                 lookup_count_i,
    output logic               [NumTenants-1:0]                 ing_rot_elem_valid_o,
    output spt_ing_elem_t      [NumTenants-1:0]                 ing_rot_elem_o,
    input  logic                                                rot_ing_ant_rd_en_i,
    input  spt_tenant_t                                         rot_ing_ant_rd_tenant_i,
    input  logic               [           1:0]                 rot_ing_ant_rd_beat_i,
    output logic               [  AntDataW-1:0]                 ing_rot_ant_rd_data_o,
    input  logic               [NumTenants-1:0]                 rot_ing_elem_pop_i,
    output spt_tag_t           [NumTenants-1:0]                 ing_rot_done_tag_o,
    output spt_elems_t         [NumTenants-1:0]                 elem_in_o,
    output logic               [NumTenants-1:0]                 discard_o,
    input  spt_tag_t           [NumTenants-1:0]                 apri_pos_i,
    input  logic               [NumTenants-1:0][  ApriOccW-1:0] apri_pend_i,
    input  spt_ing_apri_meta_t [NumTenants-1:0]                 apri_head_meta_i,
    input  spt_ing_apri_meta_t [NumTenants-1:0]                 apri_next_meta_i,
    output spt_tag_t           [NumTenants-1:0]                 apri_cons_tag_o,
    output logic               [NumTenants-1:0][ElemCountW-1:0] apri_cons_index_o,
    output logic               [NumTenants-1:0]                 apri_consume_o,
    output logic                                                apri_rd_en_o,
    output spt_tenant_t                                         apri_rd_tenant_o,
    output logic                                                apri_rd_keep_o,
    output logic               [NumTenants-1:0]                 idle_o,
    output logic                                                write_valid_o,
    output spt_tenant_t                                         write_tenant_o,
    output logic               [  AntSlotW-1:0]                 write_slot_o,
    output spt_ing_ant_meta_t                                   write_meta_o,
    output logic                                                write_uncovered_o,
    input  logic                                                write_cleared_i,
    output logic               [NumTenants-1:0][  AntSlotW-1:0] rd_slot_o,
    output logic               [NumTenants-1:0][   AntOccW-1:0] occ_o,
    output logic               [NumTenants-1:0]                 retire_o,
    output logic               [NumTenants-1:0][  AntSlotW-1:0] cand_slot_o,
    input  spt_ing_ant_meta_t  [NumTenants-1:0]                 cand_i,
    input  logic               [NumTenants-1:0]                 cand_staged_i,
    input  logic               [NumTenants-1:0]                 cand_unit_i,
    input  spt_elems_t                                          cover_waiting_i,
    input  spt_elems_t         [NumTenants-1:0]                 apri_accepted_i
);

  typedef struct packed {
    logic [1:0]            beat;
    logic [ElemCountW-1:0] elem;
    logic [ElemCountW-1:0] elem_p1;
    logic [ElemCountW-1:0] group_p1;
  } ant_state_t;

  localparam ant_state_t Fresh = '{beat: '0, elem: '0, elem_p1: 1, group_p1: 1};
  localparam int unsigned ClosedSlotW = $clog2(ClosedCoverDepth);

  typedef struct packed {
    logic              valid;
    spt_tag_t          tag;
    logic [CountW-1:0] count;
  } closed_cover_t;

  ant_state_t        [NumTenants-1:0]                       state_q;
  logic              [NumTenants-1:0][        AntSlotW-1:0] wr_slot_q;
  logic              [NumTenants-1:0][        AntSlotW-1:0] rd_slot_q;
  logic              [NumTenants-1:0][         AntOccW-1:0] occ_q;
  logic              [NumTenants-1:0]                       room_q;

  // channel counts of jobs that the channel stream closed ahead of the antenna stream
  closed_cover_t     [NumTenants-1:0][ClosedCoverDepth-1:0] closed_q;
  logic              [NumTenants-1:0]                       closed_insert;
  logic              [NumTenants-1:0]                       closed_found;

  // beat classification
  spt_tenant_t                                              beat_tenant;
  ant_state_t                                               state;
  ant_state_t                                               state_next;
  spt_ing_unit_t                                            outcome;
  logic                                                     unit_done;
  // verilator lint_off UNUSEDSIGNAL
  // the stream reads only the counts of its job
  spt_job_t                                                 job;
  // verilator lint_on UNUSEDSIGNAL
  spt_tag_t                                                 job_tag;
  logic                                                     handle;
  logic                                                     cut;
  logic                                                     drop;
  logic                                                     take;
  logic                                                     complete;
  logic                                                     last_elem;
  logic                                                     closing;
  spt_fault_e                                               close_fault;
  logic              [    CountW-1:0]                       close_count;
  spt_ing_ant_meta_t                                        meta_new;

  // input register and tag check
  logic              [NumTenants-1:0]                       in_start;
  // verilator lint_off UNUSEDSIGNAL
  // the tag and the enable are judged in the input stage
  spt_ing_beat_t                                            beat;
  // verilator lint_on UNUSEDSIGNAL
  logic              [  AntDataW-1:0]                       beat_data;
  logic                                                     beat_drop;
  spt_ing_rec_t                                             cut_rec;

  spt_ingress_input #(
      .DataW(AntDataW)
  ) u_input (
      .clk            (clk),
      .rst_n          (rst_n),
      .en_i           (en_i),
      .flush_i        (flush_i),
      .room_i         (room_q),
      .s_axis_tdata_i (s_axis_ant_tdata_i),
      .s_axis_tuser_i (s_axis_ant_tuser_i),
      .s_axis_tlast_i (s_axis_ant_tlast_i),
      .s_axis_tvalid_i(s_axis_ant_tvalid_i),
      .cur_valid_i    (cur_valid_i),
      .cur_tag_i      (cur_tag_i),
      .cur_job_i      (cur_job_i),
      .nxt_valid_i    (nxt_valid_i),
      .nxt_tag_i      (nxt_tag_i),
      .nxt_job_i      (nxt_job_i),
      .other_pos_i    (other_pos_i),
      .cut_count_i    (CountW'(state_q[beat_tenant].elem)),
      .start_o        (in_start),
      .beat_o         (beat),
      .beat_data_o    (beat_data),
      .handle_o       (handle),
      .cut_o          (cut),
      .drop_o         (beat_drop),
      .job_o          (job),
      .job_tag_o      (job_tag),
      .cut_rec_o      (cut_rec)
  );

  assign beat_tenant = beat.tenant;

  // other streams that had closed the job before this beat
  logic [RankW-1:0] job_rank;

  assign job_rank = close_rank(
      job_tag, other_pos_i[0][beat_tenant], other_pos_i[1][beat_tenant], 1'b1
  );

  always_comb begin
    state = state_q[beat_tenant];
    rec_valid_o = '0;
    rec_o = '0;
    if (cut) begin
      rec_valid_o[0] = 1'b1;
      rec_o[0] = cut_rec;
      state = Fresh;
    end

    last_elem = state.elem_p1 == job.desc.elems;
    unit_done = state.beat == 2'd3;
    outcome = unit_close(handle, state.beat == '0, beat.room, unit_done, last_elem, beat.last);
    drop = beat_drop || outcome.overrun;
    take = outcome.take;
    complete = take && unit_done;
    closing = outcome.closing;
    close_fault = outcome.fault;
    close_count = complete && last_elem ? CountW'(state.elem_p1) :
        CountW'(state.elem) + CountW'(complete);

    state_next = state;
    if (take) begin
      state_next.beat = state.beat + 1'b1;
      if (complete) begin
        state_next.elem = state.elem_p1;
        state_next.elem_p1 = state.elem_p1 + 1'b1;
        state_next.group_p1 = state.group_p1 == job.desc.group ? ElemCountW'(1) :
            state.group_p1 + 1'b1;
      end
    end

    if (closing) begin
      state_next = Fresh;
      rec_valid_o[cut] = 1'b1;
      rec_o[cut] = '{
          tenant: beat_tenant,
          tag: job_tag,
          fault: close_fault,
          rank: job_rank,
          count: close_count
      };
    end

    meta_new = '{
        apri: job.desc.apri,
        tag: job_tag,
        index: state.elem,
        last_of_group: state.group_p1 == job.desc.group || last_elem,
        last_of_job: last_elem
    };
  end

  // channel coverage of the element that this beat completes
  logic              closed_hit;
  logic [CountW-1:0] closed_count;
  logic [CountW-1:0] cover_count;
  logic              accept;

  always_comb begin
    closed_hit   = 1'b0;
    closed_count = '0;
    for (int unsigned k = 0; k < ClosedCoverDepth; k++) begin
      if (closed_q[beat_tenant][k].valid && closed_q[beat_tenant][k].tag == job_tag) begin
        closed_hit   = 1'b1;
        closed_count = closed_q[beat_tenant][k].count;
      end
    end
    if (chan_live_valid_i[beat_tenant] && chan_live_tag_i[beat_tenant] == job_tag) begin
      cover_count = chan_live_count_i[beat_tenant];
    end else if (closed_hit) begin
      cover_count = closed_count;
    end else begin
      cover_count = '0;
    end
    accept = complete && CountW'(state.elem) < cover_count;
  end

  // The metadata and flag of a completed element are written one cycle late, so that the decode of
  // the table starts from flops. The table reads the element through this register meanwhile.
  logic write_valid_q;
  spt_tenant_t write_tenant_q;
  logic [AntSlotW-1:0] write_slot_q;
  spt_ing_ant_meta_t write_meta_q;
  logic write_uncovered_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= complete;
    end
  end

  always_ff @(posedge clk) begin
    if (complete) begin
      write_tenant_q    <= beat_tenant;
      write_slot_q      <= wr_slot_q[beat_tenant];
      write_meta_q      <= meta_new;
      write_uncovered_q <= !accept;
    end
  end

  assign write_valid_o = write_valid_q;
  assign write_tenant_o = write_tenant_q;
  assign write_slot_o = write_slot_q;
  assign write_meta_o = write_meta_q;
  assign write_uncovered_o = write_uncovered_q;

  // a-priori block of the element whose beat 0 the rotation reads
  assign apri_rd_en_o = rot_ing_ant_rd_en_i && rot_ing_ant_rd_beat_i == '0;
  assign apri_rd_tenant_o = rot_ing_ant_rd_tenant_i;
  assign apri_rd_keep_o = ing_rot_elem_o[rot_ing_ant_rd_tenant_i].apri;

  // a completed matrix accepts the waiting elements of its job, in index order, up to its count
  logic cover_cross;
  logic write_cross;
  logic [CountW-1:0] cover_span;
  spt_elems_t cover_pending;
  spt_elems_t cover_elems;

  always_comb begin
    cover_cross = complete && !accept && beat_tenant == chan_cover_i.tenant &&
        job_tag == chan_cover_i.tag;
    write_cross = write_valid_q && write_uncovered_q && !write_cleared_i &&
        write_tenant_q == chan_cover_i.tenant && write_meta_q.tag == chan_cover_i.tag;
    cover_span = chan_cover_i.count_new - chan_cover_i.count_old;
    cover_pending = cover_waiting_i + spt_elems_t'(cover_cross) + spt_elems_t'(write_cross);
    if (!chan_cover_valid_i) begin
      cover_elems = '0;
    end else if (cover_span < CountW'(cover_pending)) begin
      cover_elems = spt_elems_t'(cover_span);
    end else begin
      cover_elems = cover_pending;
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

  // antenna buffer
  // The write port is registered, because the address pins of the 32 macros would load the beat
  // count of the classification. The rotation reads an element no earlier than two cycles after
  // its last beat is classified, so the late write is never seen.
  localparam int unsigned AntAddrW = $clog2(NumTenants * AntBufElems * AntBeatsPerElem);

  logic                ram_wen_q;
  logic [AntAddrW-1:0] ram_waddr_q;
  logic [AntDataW-1:0] ram_wdata_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_wen_q <= 1'b0;
    end else begin
      ram_wen_q <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      ram_waddr_q <= {beat_tenant, wr_slot_q[beat_tenant], state.beat};
      ram_wdata_q <= beat_data;
    end
  end

  spt_ram_1r1w #(
      .Depth(NumTenants * AntBufElems * AntBeatsPerElem),
      .Width(AntDataW)
  ) u_ant_ram (
      .clk(clk),
      .wen_i(ram_wen_q),
      .waddr_i(ram_waddr_q),
      .wdata_i(ram_wdata_q),
      .ren_i(rot_ing_ant_rd_en_i),
      .raddr_i({
        rot_ing_ant_rd_tenant_i, rd_slot_q[rot_ing_ant_rd_tenant_i], rot_ing_ant_rd_beat_i
      }),
      .rdata_o(ing_rot_ant_rd_data_o)
  );

  // per-tenant buffer state and hand-off
  for (genvar t = 0; t < NumTenants; t++) begin : gen_tenant

    logic                                 head_valid_q;
    logic                                 head_acc_q;
    logic                                 head_disc_q;
    spt_ing_ant_meta_t                    head_q;
    logic               [GroupCountW-1:0] head_group_q;
    logic               [GroupCountW-1:0] next_group_q;
    logic                                 cov_valid_q;
    spt_tag_t                             cov_tag_q;
    logic               [     CountW-1:0] cov_count_q;
    logic                                 lookup_pend_q;
    spt_tag_t                             done_tag_q;
    logic                                 head_apri_q;
    logic                                 head_adisc_q;
    spt_ing_apri_meta_t                   cons_pos_q;
    spt_tag_t                             apri_pos_late_q;

    logic                                 here;
    logic                                 retire;
    logic                                 pop;
    logic               [   AntSlotW-1:0] cand_slot;
    logic               [    AntOccW-1:0] occ_left;
    logic               [    AntOccW-1:0] occ_next;
    logic                                 cand_valid;
    spt_ing_ant_meta_t                    cand;
    logic                                 live_hit;
    logic                                 cov_hit;
    logic                                 cand_acc;
    logic                                 cand_disc;
    logic                                 cand_apri;
    logic                                 cand_adisc;
    logic                                 consume;
    logic                                 unit_avail;
    spt_ing_apri_meta_t                   unit_meta;
    logic               [GroupCountW-1:0] group_base;
    logic                                 partial_next;
    logic               [ClosedSlotW-1:0] closed_slot;

    assign here = beat_tenant == spt_tenant_t'(t);
    assign pop = head_acc_q && rot_ing_elem_pop_i[t];
    assign retire = !flush_i[t] && (pop || head_disc_q || head_adisc_q);
    assign cand_slot = rd_slot_q[t] + AntSlotW'(retire);
    assign occ_left = occ_q[t] - AntOccW'(retire);
    assign occ_next = occ_left + AntOccW'(here && complete);
    assign cand_valid = occ_left != '0;
    assign cand = cand_i[t];

    // a group becomes known once the channel stream has covered its elements
    assign live_hit = chan_live_valid_i[t] && chan_live_tag_i[t] == cand.tag;
    assign cov_hit = cov_valid_q && cov_tag_q == cand.tag;
    assign cand_acc = cand_valid && (live_hit ? CountW'(cand.index) < chan_live_count_i[t] :
                                                cov_hit && CountW'(cand.index) < cov_count_q);
    assign cand_disc = cand_valid && !live_hit && cov_hit && !(CountW'(cand.index) < cov_count_q);

    // An element of a flagged job waits for its a-priori unit, which is the waiting unit that the
    // pop of this cycle leaves first. Once the job has closed short on the a-priori stream an
    // element without a unit is discarded. That close is looked at a cycle late, because a unit
    // reaches the flags of the buffer a cycle after the stream position moves.
    assign consume = pop && head_q.apri && !flush_i[t];
    assign unit_avail = consume ? apri_pend_i[t] > ApriOccW'(1) : apri_pend_i[t] != '0;
    assign unit_meta = consume ? apri_next_meta_i[t] : apri_head_meta_i[t];
    assign cand_apri = !cand.apri ||
        (unit_avail && unit_meta.tag == cand.tag && unit_meta.index == cand.index);
    assign cand_adisc = cand_valid && cand.apri && !cand_staged_i[t] && !cand_unit_i[t] &&
        tag_older(
        cand.tag, apri_pos_late_q
    );
    assign group_base = retire ? head_group_q + GroupCountW'(head_q.last_of_group) : next_group_q;

    assign partial_next = here && handle ? state_next.beat != '0 : state_q[t].beat != '0;

    spt_ingress_room #(
        .OccW (AntOccW),
        .Depth(AntBufElems)
    ) u_room (
        .clk           (clk),
        .rst_n         (rst_n),
        .en_i          (en_i[t]),
        .flush_i       (flush_i[t]),
        .start_i       (in_start[t]),
        .occ_next_i    (occ_next),
        .partial_next_i(partial_next),
        .room_o        (room_q[t])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[t]      <= Fresh;
        wr_slot_q[t]    <= '0;
        rd_slot_q[t]    <= '0;
        occ_q[t]        <= '0;
        head_valid_q    <= 1'b0;
        head_acc_q      <= 1'b0;
        head_disc_q     <= 1'b0;
        head_group_q    <= '0;
        next_group_q    <= '0;
        cov_valid_q     <= 1'b0;
        lookup_pend_q   <= 1'b0;
        head_apri_q     <= 1'b0;
        head_adisc_q    <= 1'b0;
        cons_pos_q      <= '0;
        apri_pos_late_q <= '0;
      end else begin
        apri_pos_late_q <= apri_pos_i[t];
        if (lookup_take_i[t]) begin
          lookup_pend_q <= 1'b1;
        end else if (lookup_valid_i && lookup_tenant_i == spt_tenant_t'(t)) begin
          lookup_pend_q <= 1'b0;
        end
        if (flush_i[t]) begin
          state_q[t]   <= Fresh;
          wr_slot_q[t] <= '0;
          rd_slot_q[t] <= '0;
          occ_q[t]     <= '0;
          head_valid_q <= 1'b0;
          head_acc_q   <= 1'b0;
          head_disc_q  <= 1'b0;
          head_group_q <= '0;
          next_group_q <= '0;
          cov_valid_q  <= 1'b0;
          head_apri_q  <= 1'b0;
          head_adisc_q <= 1'b0;
          cons_pos_q   <= '0;
        end else begin
          if (here && handle) begin
            state_q[t] <= state_next;
          end
          if (here && complete) begin
            wr_slot_q[t] <= wr_slot_q[t] + 1'b1;
          end
          rd_slot_q[t] <= cand_slot;
          occ_q[t] <= occ_next;
          head_valid_q <= cand_valid;
          head_acc_q <= (head_acc_q && !retire) || cand_acc;
          head_disc_q <= cand_disc;
          head_apri_q <= cand_apri;
          head_adisc_q <= cand_adisc;
          // units before the oldest element, or before the next one to arrive, are never paired
          cons_pos_q <= cand_valid ?
          '{tag: cand.tag, index: cand.index}
          :
          '{tag: pos_i[t], index: state_q[t].elem};
          if (retire) begin
            next_group_q <= group_base;
          end
          head_group_q <= cand.index == '0 ? '0 : group_base;
          // the kept count ends with the last element of its tag in the buffer, so that a later
          // job with the same tag never sees it
          if (lookup_valid_i && lookup_tenant_i == spt_tenant_t'(t)) begin
            cov_valid_q <= 1'b1;
            cov_tag_q   <= lookup_tag_i;
            cov_count_q <= lookup_count_i;
          end else if (!cand_valid || cand.tag != cov_tag_q) begin
            cov_valid_q <= 1'b0;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      head_q <= cand;
    end

    // count of each channel close until the antenna stream closes the same job
    assign closed_insert[t] = chan_rec_valid_i && chan_rec_i.count != '0 &&
        chan_rec_i.tenant == spt_tenant_t'(t) &&
        !tag_older(
        chan_rec_i.tag, pos_i[t]
    ) && !flush_i[t];

    always_comb begin
      closed_found[t] = 1'b0;
      closed_slot = '0;
      for (int k = ClosedCoverDepth - 1; k >= 0; k--) begin
        if (!closed_q[t][k].valid) begin
          closed_found[t] = 1'b1;
          closed_slot = ClosedSlotW'(k);
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        closed_q[t] <= '0;
      end else begin
        for (int unsigned k = 0; k < ClosedCoverDepth; k++) begin
          if (flush_i[t] || (closed_q[t][k].valid && tag_older(closed_q[t][k].tag, pos_i[t]))) begin
            closed_q[t][k].valid <= 1'b0;
          end else if (closed_insert[t] && closed_found[t] && closed_slot == ClosedSlotW'(k)) begin
            closed_q[t][k] <= '{valid: 1'b1, tag: chan_rec_i.tag, count: chan_rec_i.count};
          end
        end
      end
    end

    // every job older than this tag has handed its last element to the rotation
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        done_tag_q <= '0;
      end else begin
        done_tag_q <= cand_valid ? cand.tag : pos_i[t];
      end
    end

    // An element completed in the last cycle is counted in occ_q but reaches head_q a cycle later,
    // so the request waits for head_valid_q to avoid a lookup of a stale or never-written tag.
    assign lookup_req_o[t] = head_valid_q && !head_acc_q && !head_disc_q && !lookup_pend_q &&
        !(chan_live_valid_i[t] && chan_live_tag_i[t] == head_q.tag) &&
        !(cov_valid_q && cov_tag_q == head_q.tag) &&
        tag_older(
        head_q.tag, chan_closed_pos_i[t]
    ) && !flush_i[t];
    assign lookup_tag_o[t] = head_q.tag;

    assign ing_rot_elem_valid_o[t] = head_acc_q && head_apri_q && !head_adisc_q && !flush_i[t];
    assign ing_rot_elem_o[t] = '{
            elem: '{tag: head_q.tag, index: head_q.index, last_of_job: head_q.last_of_job},
            group: head_group_q,
            last_of_group: head_q.last_of_group,
            apri: head_q.apri
        };
    assign ing_rot_done_tag_o[t] = done_tag_q;
    assign elem_in_o[t] = spt_elems_t'(here && accept && !job.desc.apri) +
        (chan_cover_i.tenant == spt_tenant_t'(t) && !chan_cover_i.apri ? cover_elems : '0) +
        apri_accepted_i[t];
    assign discard_o[t] = (head_disc_q || head_adisc_q) && !flush_i[t];
    assign apri_cons_tag_o[t] = cons_pos_q.tag;
    assign apri_cons_index_o[t] = cons_pos_q.index;
    assign apri_consume_o[t] = consume;
    assign idle_o[t] = occ_q[t] == '0 && state_q[t].beat == '0 && !lookup_pend_q;
    assign retire_o[t] = retire;
    assign cand_slot_o[t] = cand_slot;

  end

  assign room_o = room_q;
  assign rd_slot_o = rd_slot_q;
  assign occ_o = occ_q;

endmodule
