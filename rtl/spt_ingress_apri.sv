module spt_ingress_apri
  import spt_pkg::*;
  import spt_ingress_pkg::*;
#(
    parameter bit Reduced = 1'b0
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic               [NumTenants-1:0]                 en_i,
    input  logic               [NumTenants-1:0]                 flush_i,
    input  logic               [ ApriDataW-1:0]                 s_axis_apri_tdata_i,
    input  logic               [   InUserW-1:0]                 s_axis_apri_tuser_i,
    input  logic                                                s_axis_apri_tlast_i,
    input  logic                                                s_axis_apri_tvalid_i,
    output logic               [NumTenants-1:0]                 room_o,
    input  logic               [NumTenants-1:0]                 cur_valid_i,
    input  spt_tag_t           [NumTenants-1:0]                 cur_tag_i,
    // verilator lint_off UNUSEDSIGNAL
    // the stream reads only the counts and the bit layout of its jobs
    input  spt_job_t           [NumTenants-1:0]                 cur_job_i,
    input  logic               [NumTenants-1:0]                 nxt_valid_i,
    input  spt_tag_t           [NumTenants-1:0]                 nxt_tag_i,
    input  spt_job_t           [NumTenants-1:0]                 nxt_job_i,
    // verilator lint_on UNUSEDSIGNAL
    input  spt_tag_t           [NumTenants-1:0]                 pos_i,
    input  spt_tag_t           [           1:0][NumTenants-1:0] other_pos_i,
    output logic               [NumTenants-1:0]                 close_o,
    output logic               [NumTenants-1:0]                 close_next_o,
    output logic               [           1:0]                 rec_valid_o,
    output spt_ing_rec_t       [           1:0]                 rec_o,
    output logic               [NumTenants-1:0]                 take_o,
    output logic               [NumTenants-1:0]                 drop_o,
    input  spt_tag_t           [NumTenants-1:0]                 front_tag_i,
    output logic               [NumTenants-1:0]                 front_closed_next_o,
    output logic               [NumTenants-1:0][    CountW-1:0] front_units_next_o,
    input  spt_tag_t           [NumTenants-1:0]                 cons_tag_i,
    input  logic               [NumTenants-1:0][ElemCountW-1:0] cons_index_i,
    input  logic               [NumTenants-1:0]                 consume_i,
    output logic               [NumTenants-1:0][  ApriOccW-1:0] pend_o,
    output spt_ing_apri_meta_t [NumTenants-1:0]                 head_meta_o,
    output spt_ing_apri_meta_t [NumTenants-1:0]                 next_meta_o,
    output logic                                                unit_valid_o,
    output spt_tenant_t                                         unit_tenant_o,
    output spt_ing_apri_meta_t                                  unit_meta_o,
    input  spt_tenant_t                                         query_tenant_i,
    input  spt_ing_apri_meta_t                                  query_meta_i,
    output logic                                                query_hit_o,
    input  logic                                                rd_en_i,
    input  spt_tenant_t                                         rd_tenant_i,
    input  logic                                                rd_keep_i,
    output logic               [     ApriW-1:0]                 rd_data_o,
    output logic               [NumTenants-1:0]                 release_o,
    output logic               [NumTenants-1:0]                 idle_o
);

  localparam int unsigned StageBeats = ApriW / ApriDataW - 1;
  localparam int unsigned UnitBeatsW = ApriBeatW + 1;
  localparam int unsigned ApriAddrW = TenantW + ApriSlotW;

  typedef struct packed {
    logic [ApriBeatW-1:0]  beat;
    logic [ElemCountW-1:0] elem;
    logic [ElemCountW-1:0] elem_p1;
  } apri_state_t;

  localparam apri_state_t Fresh = '{beat: '0, elem: '0, elem_p1: 1};

  // beats of one unit, ceil(B / 16) for the B coded bits of an element
  function automatic logic [UnitBeatsW-1:0] unit_beats(logic [LayerCountW-1:0] layers,
                                                       logic [MaxLayers-1:0][1:0] qam);
    logic [BitCountW-1:0] bits;
    bits = '0;
    for (int unsigned l = 0; l < MaxLayers; l++) begin
      if (LayerCountW'(l) < layers) begin
        bits += BitCountW'(qam_bits(spt_qam_e'(qam[l])));
      end
    end
    unit_beats = UnitBeatsW'((bits + BitCountW'(ApriKeepW - 1)) >> $clog2(ApriKeepW));
  endfunction

  // stream byte order to layer order: label j of layer l from byte offset(l) + j to byte 8l + j
  function automatic logic [ApriW-1:0] unpack_block(logic [MaxBits-1:0][LlrW-1:0] stream_bytes,
                                                    logic [LayerCountW-1:0] layers,
                                                    logic [MaxLayers-1:0][1:0] qam);
    logic [MaxLayers-1:0][MaxBitsPerLayer-1:0][LlrW-1:0] block;
    logic [BitIndexW-1:0] offset;
    block  = '0;
    offset = '0;
    for (int unsigned l = 0; l < MaxLayers; l++) begin
      if (LayerCountW'(l) < layers) begin
        for (int unsigned j = 0; j < MaxBitsPerLayer; j++) begin
          if (4'(j) < qam_bits(spt_qam_e'(qam[l]))) begin
            block[l][j] = stream_bytes[offset+BitIndexW'(j)];
          end
        end
        offset += BitIndexW'(qam_bits(spt_qam_e'(qam[l])));
      end
    end
    unpack_block = block;
  endfunction

  apri_state_t        [NumTenants-1:0]                                  state_q;
  logic               [NumTenants-1:0][  StageBeats-1:0][ApriDataW-1:0] stage_q;
  logic               [NumTenants-1:0][   ApriSlotW-1:0]                wr_slot_q;
  logic               [NumTenants-1:0][   ApriSlotW-1:0]                cons_slot_q;
  logic               [NumTenants-1:0][   ApriSlotW-1:0]                head_slot_q;
  logic               [NumTenants-1:0][    ApriOccW-1:0]                held_q;
  logic               [NumTenants-1:0][    ApriOccW-1:0]                pend_q;
  logic               [NumTenants-1:0]                                  room;
  spt_ing_apri_meta_t [NumTenants-1:0][ApriBufElems-1:0]                meta_q;

  // beat under judgement and its tag check
  spt_tenant_t                                                          beat_tenant;
  logic                                                                 beat_last;
  logic                                                                 beat_room;
  logic               [ ApriDataW-1:0]                                  beat_data;
  logic                                                                 beat_drop;
  spt_ing_rec_t                                                         cut_rec;
  logic                                                                 handle;
  logic                                                                 cut;
  // verilator lint_off UNUSEDSIGNAL
  // the unit rules read the counts of the job per tenant, and the write only its bit layout
  spt_job_t                                                             job;
  // verilator lint_on UNUSEDSIGNAL
  spt_tag_t                                                             job_tag;

  // unit and close rules
  apri_state_t                                                          state;
  apri_state_t                                                          state_next;
  spt_ing_unit_t                                                        outcome;
  logic                                                                 unit_done;
  logic                                                                 drop;
  logic                                                                 take;
  logic                                                                 complete;
  logic                                                                 last_elem;
  logic                                                                 closing;
  spt_fault_e                                                           close_fault;
  logic               [    CountW-1:0]                                  close_count;
  logic               [NumTenants-1:0]                                  cur_complete;
  logic               [NumTenants-1:0]                                  cur_last;
  logic               [NumTenants-1:0]                                  nxt_complete;
  logic               [NumTenants-1:0]                                  nxt_last;

  // other streams that had closed the ingest or the next job before this beat
  logic               [     RankW-1:0]                                  cur_rank;
  logic               [     RankW-1:0]                                  next_rank;

  assign cur_rank = close_rank(
      cur_tag_i[beat_tenant], other_pos_i[0][beat_tenant], other_pos_i[1][beat_tenant], !Reduced
  );
  assign next_rank = close_rank(
      nxt_tag_i[beat_tenant], other_pos_i[0][beat_tenant], other_pos_i[1][beat_tenant], !Reduced
  );

  if (Reduced) begin : gen_arrival

    // The front-end bit and the vector pairing count the units whose last beat came in the
    // previous cycle, so the reduced build judges a beat in its arrival cycle.
    spt_tag_t       beat_tag;
    spt_ing_judge_t verdict;

    assign beat_tenant = s_axis_apri_tuser_i[InUserW-1:TagW];
    assign beat_tag = s_axis_apri_tuser_i[TagW-1:0];
    assign beat_last = s_axis_apri_tlast_i;
    assign beat_room = room[beat_tenant];
    assign beat_data = s_axis_apri_tdata_i;

    assign verdict = judge_beat(
        s_axis_apri_tvalid_i,
        en_i[beat_tenant] && !flush_i[beat_tenant],
        flush_i[beat_tenant],
        beat_tag,
        cur_valid_i[beat_tenant],
        cur_tag_i[beat_tenant],
        nxt_valid_i[beat_tenant],
        nxt_tag_i[beat_tenant]
    );

    assign handle = verdict.handle;
    assign cut = verdict.cut;
    assign beat_drop = verdict.drop;
    assign job = cut ? nxt_job_i[beat_tenant] : cur_job_i[beat_tenant];
    assign job_tag = cut ? nxt_tag_i[beat_tenant] : cur_tag_i[beat_tenant];

    assign cut_rec = '{
            tenant: beat_tenant,
            tag: cur_tag_i[beat_tenant],
            fault: FaultCut,
            rank: cur_rank,
            count: CountW'(state_q[beat_tenant].elem)
        };

  end else begin : gen_registered

    // The array build registers the stream as the antenna and channel streams, because the tenant
    // bits select among every per-tenant table. The bit is decoded from the registered beat, so it
    // still counts the beat of the previous cycle.
    // verilator lint_off UNUSEDSIGNAL
    // the tag and the enable are judged in the input stage
    spt_ing_beat_t beat;
    // verilator lint_on UNUSEDSIGNAL

    spt_ingress_input #(
        .DataW(ApriDataW)
    ) u_input (
        .clk            (clk),
        .rst_n          (rst_n),
        .en_i           (en_i),
        .flush_i        (flush_i),
        .room_i         (room),
        .s_axis_tdata_i (s_axis_apri_tdata_i),
        .s_axis_tuser_i (s_axis_apri_tuser_i),
        .s_axis_tlast_i (s_axis_apri_tlast_i),
        .s_axis_tvalid_i(s_axis_apri_tvalid_i),
        .cur_valid_i    (cur_valid_i),
        .cur_tag_i      (cur_tag_i),
        .cur_job_i      (cur_job_i),
        .nxt_valid_i    (nxt_valid_i),
        .nxt_tag_i      (nxt_tag_i),
        .nxt_job_i      (nxt_job_i),
        .other_pos_i    (other_pos_i),
        .cut_count_i    (CountW'(state_q[beat_tenant].elem)),
        // verilator lint_off PINCONNECTEMPTY
        // the bit counts the registered beat, so it needs no arriving-beat term
        .start_o        (),
        // verilator lint_on PINCONNECTEMPTY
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
    assign beat_last   = beat.last;
    assign beat_room   = beat.room;

  end

  // Completion and the last element are decoded per tenant from flops, so the judged beat only
  // selects them and the tenant-ready bit of the array build stays a short decode.
  always_comb begin
    for (int unsigned t = 0; t < NumTenants; t++) begin
      cur_complete[t] = UnitBeatsW'(state_q[t].beat) + 1'b1 ==
          unit_beats(cur_job_i[t].desc.layers, cur_job_i[t].desc.qam);
      cur_last[t] = state_q[t].elem_p1 == cur_job_i[t].desc.elems;
      nxt_complete[t] = unit_beats(nxt_job_i[t].desc.layers, nxt_job_i[t].desc.qam) ==
          UnitBeatsW'(1);
      nxt_last[t] = Fresh.elem_p1 == nxt_job_i[t].desc.elems;
    end
  end

  always_comb begin
    state = cut ? Fresh : state_q[beat_tenant];
    rec_valid_o = '0;
    rec_o = '0;
    if (cut) begin
      rec_valid_o[0] = 1'b1;
      rec_o[0] = cut_rec;
    end

    last_elem = cut ? nxt_last[beat_tenant] : cur_last[beat_tenant];

    unit_done = cut ? nxt_complete[beat_tenant] : cur_complete[beat_tenant];
    outcome = unit_close(handle, state.beat == '0, beat_room, unit_done, last_elem, beat_last);
    drop = beat_drop || outcome.overrun;
    take = outcome.take;
    complete = take && unit_done;
    closing = outcome.closing;
    close_fault = outcome.fault;
    close_count = complete && last_elem ? CountW'(state.elem_p1) :
        CountW'(state.elem) + CountW'(complete);

    state_next = state;
    if (take) begin
      state_next.beat = complete ? '0 : state.beat + 1'b1;
      if (complete) begin
        state_next.elem = state.elem_p1;
        state_next.elem_p1 = state.elem_p1 + 1'b1;
      end
    end

    if (closing) begin
      state_next = Fresh;
      rec_valid_o[cut] = 1'b1;
      rec_o[cut] = '{
          tenant: beat_tenant,
          tag: job_tag,
          fault: close_fault,
          rank: cut ? next_rank : cur_rank,
          count: close_count
      };
    end
  end

  always_comb begin
    close_o = '0;
    close_next_o = '0;
    drop_o = '0;
    take_o = '0;
    close_o[beat_tenant] = cut || closing;
    close_next_o[beat_tenant] = cut && closing;
    drop_o[beat_tenant] = drop;
    take_o[beat_tenant] = take;
  end

  // the front-end bit counts the units of its job after every beat of this cycle
  always_comb begin
    for (int unsigned t = 0; t < NumTenants; t++) begin
      logic                  here;
      logic                  live_valid;
      spt_tag_t              live_tag;
      logic     [CountW-1:0] live_count;
      here = beat_tenant == spt_tenant_t'(t) && handle;
      live_valid = cur_valid_i[t];
      live_tag = cur_tag_i[t];
      live_count = CountW'(state_q[t].elem);
      if (here && cut) begin
        live_tag = nxt_tag_i[t];
      end
      if (here) begin
        live_count = CountW'(state_next.elem);
      end
      front_closed_next_o[t] = tag_older(front_tag_i[t], pos_i[t]) ||
          (close_o[t] && cur_valid_i[t] && front_tag_i[t] == cur_tag_i[t]) ||
          (close_next_o[t] && front_tag_i[t] == nxt_tag_i[t]);
      front_units_next_o[t] = live_valid && live_tag == front_tag_i[t] ? live_count : '0;
    end
  end

  // the last beat of a unit is written with the beats before it, a cycle later
  logic                                           write_valid_q;
  spt_tenant_t                                    write_tenant_q;
  logic               [  ApriSlotW-1:0]           write_slot_q;
  spt_ing_apri_meta_t                             write_meta_q;
  logic               [    MaxBits-1:0][LlrW-1:0] write_bytes_q;
  logic               [LayerCountW-1:0]           write_layers_q;
  logic               [  MaxLayers-1:0][     1:0] write_qam_q;
  logic               [      ApriW-1:0]           write_block;
  logic               [      ApriW-1:0]           unit_bytes;
  spt_ing_apri_meta_t                             meta_new;

  always_comb begin
    for (int unsigned k = 0; k <= StageBeats; k++) begin
      if (ApriBeatW'(k) == state.beat || k == StageBeats) begin
        unit_bytes[ApriDataW*k+:ApriDataW] = beat_data;
      end else begin
        unit_bytes[ApriDataW*k+:ApriDataW] = stage_q[beat_tenant][k];
      end
    end
    meta_new = '{tag: job_tag, index: state.elem};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= complete;
    end
  end

  always_ff @(posedge clk) begin
    if (complete) begin
      write_tenant_q <= beat_tenant;
      write_slot_q   <= wr_slot_q[beat_tenant];
      write_meta_q   <= meta_new;
      write_bytes_q  <= unit_bytes;
      write_layers_q <= job.desc.layers;
      write_qam_q    <= job.desc.qam;
    end
    if (take && !complete) begin
      stage_q[beat_tenant][state.beat] <= beat_data;
    end
  end

  assign write_block   = unpack_block(write_bytes_q, write_layers_q, write_qam_q);

  assign unit_valid_o  = write_valid_q && !flush_i[write_tenant_q];
  assign unit_tenant_o = write_tenant_q;
  assign unit_meta_o   = write_meta_q;

  // a-priori buffer
  logic [ApriAddrW-1:0] rd_addr;
  logic [    ApriW-1:0] ram_rdata;
  logic                 keep_q;

  assign rd_addr = {rd_tenant_i, cons_slot_q[rd_tenant_i]};

  spt_ram_1r1w #(
      .Depth(NumTenants * ApriBufElems),
      .Width(ApriW)
  ) u_apri_ram (
      .clk    (clk),
      .wen_i  (write_valid_q),
      .waddr_i({write_tenant_q, write_slot_q}),
      .wdata_i(write_block),
      .ren_i  (rd_en_i),
      .raddr_i(rd_addr),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_q <= 1'b0;
    end else begin
      keep_q <= rd_en_i && rd_keep_i;
    end
  end

  // A front-end vector reads its unit in the cycle after the unit's last beat, while the write
  // register writes it, so the reduced build takes the block from the write register then.
  if (Reduced) begin : gen_bypass
    logic             bypass_q;
    logic [ApriW-1:0] bypass_data_q;
    logic             bypass;

    assign bypass = rd_en_i && write_valid_q && rd_addr == {write_tenant_q, write_slot_q};

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bypass_q <= 1'b0;
      end else begin
        bypass_q <= bypass;
      end
    end

    always_ff @(posedge clk) begin
      if (bypass) begin
        bypass_data_q <= write_block;
      end
    end

    assign rd_data_o = !keep_q ? '0 : bypass_q ? bypass_data_q : ram_rdata;
  end else begin : gen_direct
    assign rd_data_o = keep_q ? ram_rdata : '0;
  end

  // lookup of an element's unit among the waiting units
  logic [NumTenants-1:0] query_hit;

  assign query_hit_o = query_hit[query_tenant_i];

  // per-tenant buffer state
  for (genvar t = 0; t < NumTenants; t++) begin : gen_tenant

    logic                    here;
    logic                    written;
    logic                    release_now;
    logic                    partial_next;
    logic [    ApriOccW-1:0] held_next;
    logic [    ApriOccW-1:0] pend_next;
    logic [    ApriOccW-1:0] skip;
    logic [ApriBufElems-1:0] waiting;
    logic [ApriBufElems-1:0] surplus;
    logic [ApriBufElems-1:0] match;

    assign here = beat_tenant == spt_tenant_t'(t);
    assign written = here && complete;

    // Units older than the consumer's position will never be paired. They form a prefix of the
    // waiting units, so the read pointer passes all of them at once.
    always_comb begin
      for (int unsigned k = 0; k < ApriBufElems; k++) begin
        logic [ApriSlotW-1:0] offset;
        spt_ing_apri_meta_t meta;
        offset = ApriSlotW'(k) - cons_slot_q[t];
        meta = meta_q[t][k];
        waiting[k] = ApriOccW'(offset) < pend_q[t];
        surplus[k] = waiting[k] && (tag_older(meta.tag, cons_tag_i[t]) ||
                                    (meta.tag == cons_tag_i[t] && meta.index < cons_index_i[t]));
        match[k] = waiting[k] && meta == query_meta_i;
      end
    end

    assign skip = ApriOccW'($countones(surplus));
    assign query_hit[t] = |match;

    // every unit read or passed leaves the buffer, one a cycle
    assign release_now = !flush_i[t] && (held_q[t] != pend_q[t] || consume_i[t]);
    assign partial_next = here && handle ? take && !complete && !beat_last : state_q[t].beat != '0;
    assign held_next = held_q[t] + ApriOccW'(written) - ApriOccW'(release_now);
    assign pend_next = pend_q[t] + ApriOccW'(written) - ApriOccW'(consume_i[t]) - skip;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[t]     <= Fresh;
        wr_slot_q[t]   <= '0;
        cons_slot_q[t] <= '0;
        head_slot_q[t] <= '0;
        held_q[t]      <= '0;
        pend_q[t]      <= '0;
      end else if (flush_i[t]) begin
        state_q[t]     <= Fresh;
        wr_slot_q[t]   <= '0;
        cons_slot_q[t] <= '0;
        head_slot_q[t] <= '0;
        held_q[t]      <= '0;
        pend_q[t]      <= '0;
      end else begin
        if (here && handle) begin
          state_q[t] <= state_next;
        end
        if (written) begin
          wr_slot_q[t] <= wr_slot_q[t] + 1'b1;
        end
        cons_slot_q[t] <= cons_slot_q[t] + ApriSlotW'(consume_i[t]) + ApriSlotW'(skip);
        if (release_now) begin
          head_slot_q[t] <= head_slot_q[t] + 1'b1;
        end
        held_q[t] <= held_next;
        pend_q[t] <= pend_next;
      end
    end

    // tenant-ready bit, the units held after the judged beat
    if (Reduced) begin : gen_room_flop
      logic room_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          room_q <= 1'b0;
        end else if (flush_i[t]) begin
          room_q <= 1'b0;
        end else begin
          room_q <= held_next + ApriOccW'(partial_next) < ApriOccW'(ApriBufElems);
        end
      end

      assign room[t] = room_q;
    end else begin : gen_room_live
      // held_q leaves out the release of this cycle, which the bit counts from the next cycle
      assign room[t] = held_q[t] + ApriOccW'(written) + ApriOccW'(partial_next) <
          ApriOccW'(ApriBufElems);
    end

    always_ff @(posedge clk) begin
      if (written) begin
        meta_q[t][wr_slot_q[t]] <= meta_new;
      end
    end

    assign pend_o[t] = pend_q[t];
    assign head_meta_o[t] = meta_q[t][cons_slot_q[t]];
    assign next_meta_o[t] = meta_q[t][cons_slot_q[t]+1'b1];
    assign release_o[t] = release_now;
    assign idle_o[t]      = state_q[t].beat == '0 && held_q[t] == '0 &&
        !(write_valid_q && write_tenant_q == spt_tenant_t'(t));

  end

  assign room_o = room;

endmodule
